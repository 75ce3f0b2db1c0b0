// Upsets of the recovery unit's, lockstep's and VIC's protected registers during the short control law

  // One upset: unit and register as the flop list names them, bit of that register, and the
  // moment. The moment counts from the verified entry of a control step: an offset in cycles
  // (busy), the next verified retire after the offset (retire), or a busy rollback or retry
  // that a planted flip starts at the offset (rollback, retry). A protected register must
  // recover its upset on its own (quiet) or through an error event and a rewind (recover).
  typedef enum {
    HARDREC_BUSY,
    HARDREC_RETIRE,
    HARDREC_ROLLBACK,
    HARDREC_RETRY
  } hardrec_moment_e;

  typedef struct {
    string           unit;
    string           flop;
    int unsigned     bit_index;
    hardrec_moment_e moment;
    int unsigned     step;
    int unsigned     offset;
    bit              recover;
  } hardrec_flip_t;

  hardrec_flip_t hardrec_plan[$];
  int unsigned hardrec_steps;
  int unsigned hardrec_resets_before;

  // Bits of the triplicated and parity-checked registers
  localparam int unsigned HrRollbackRestore = 2;
  localparam int unsigned HrRetryStateLow = 40;
  localparam int unsigned HrRetryResidueValid = 2;
  localparam int unsigned HrRetryLimitValid = 1;
  localparam int unsigned HrLockHalted = 37;
  localparam int unsigned HrLockSupValid = 32;
  localparam int unsigned HrLockFlagValid = 10;
  localparam int unsigned HrSingleSupValid = 32;
  localparam int unsigned HrSingleFlagValid = 21;
  localparam int unsigned HrVretNpc2 = 119;
  localparam int unsigned HrVicUnconfirmed1 = 7;
  localparam int unsigned HrVicPending1 = 39;

  function automatic bit hardrec_owns(string name);
    return name inside {"hardrec_rollback_state", "hardrec_rollback_busy", "hardrec_rollback_valid",
                        "hardrec_retry_valid", "hardrec_retry_busy", "hardrec_ckpt_valid",
                        "hardrec_lockstep_control", "hardrec_vret_npc", "hardrec_vic_pending",
                        "hardrec_vic_rollback"};
  endfunction

  function automatic void hardrec_plan_of(string name);
    bit is_large = Build == BUILD_LARGE;
    case (name)
      "hardrec_rollback_state": begin
        hardrec_plan = '{'{"rollback", "u_state.copy_a_q", HrRollbackRestore, HARDREC_BUSY, 3, 150, 1'b0}};
      end
      "hardrec_rollback_busy": begin
        hardrec_plan = '{'{"rollback", "u_state.copy_b_q", 0, HARDREC_ROLLBACK, 3, 150, 1'b0}};
      end
      "hardrec_rollback_valid": begin
        hardrec_plan = '{'{"rollback", "u_restore_valid.copy_c_q", 0, HARDREC_BUSY, 3, 150, 1'b0}};
      end
      "hardrec_retry_valid": begin
        hardrec_plan = '{'{"retry", "u_control.copy_a_q", HrRetryResidueValid, HARDREC_BUSY, 3, 150, 1'b0},
                         '{"retry", "u_control.copy_b_q", HrRetryLimitValid, HARDREC_BUSY, 6, 150, 1'b0}};
      end
      "hardrec_retry_busy": begin
        hardrec_plan = '{'{"retry", "u_control.copy_c_q", HrRetryStateLow, HARDREC_RETRY, 3, 150, 1'b0}};
      end
      "hardrec_ckpt_valid": begin
        hardrec_plan = '{'{"checkpoint", "u_src_bad.copy_a_q", 0, HARDREC_BUSY, 3, 150, 1'b0},
                         '{"checkpoint", "u_walk_valid.copy_b_q", 0, HARDREC_BUSY, 6, 150, 1'b0}};
      end
      "hardrec_lockstep_control": begin
        if (is_large) begin
          hardrec_plan = '{'{"lockstep", "gen_lockstep.u_control.copy_a_q", HrLockHalted, HARDREC_BUSY, 3, 150, 1'b0},
                           '{"lockstep", "gen_lockstep.u_control.copy_b_q", HrLockSupValid, HARDREC_BUSY, 5, 150, 1'b0},
                           '{"lockstep", "gen_lockstep.u_control.copy_c_q", HrLockFlagValid, HARDREC_BUSY, 7, 150, 1'b0}};
        end else begin
          hardrec_plan = '{'{"lockstep", "gen_single.u_control.copy_b_q", HrSingleSupValid, HARDREC_BUSY, 5, 150, 1'b0},
                           '{"lockstep", "gen_single.u_control.copy_c_q", HrSingleFlagValid, HARDREC_BUSY, 7, 150, 1'b0}};
        end
      end
      "hardrec_vret_npc": begin
        hardrec_plan = '{'{"lockstep", is_large ? "gen_lockstep.vret_q" : "gen_single.vret_q", HrVretNpc2,
                           HARDREC_RETIRE, 3, 150, 1'b1}};
      end
      "hardrec_vic_pending": begin
        hardrec_plan = '{'{"vic", "u_state.copy_b_q", HrVicPending1, HARDREC_BUSY, 3, 3000, 1'b0}};
      end
      "hardrec_vic_rollback": begin
        hardrec_plan = '{'{"vic", "u_state.copy_c_q", HrVicUnconfirmed1, HARDREC_ROLLBACK, 3, 3000, 1'b0}};
      end
      default: hardrec_plan = {};
    endcase
  endfunction

  // Registers that the flop list does not hold: the VIC in both builds, and every register of the
  // small build, whose units the list leaves out
`define HARDREC_FLIP(PATH) \
    begin \
      found = 1'b1; \
      flip_word = FlipWordW'(PATH) ^ (FlipWordW'(1) << bit_index); \
      force PATH = flip_word; \
      #1ps; \
      release PATH; \
    end

  task automatic hardrec_flip_path(string unit, string flop, int unsigned bit_index, output bit found);
    found = 1'b0;
    case ({unit, " ", flop})
      "vic u_state.copy_b_q": `HARDREC_FLIP(dut.u_periph.u_vic.u_state.copy_b_q)
      "vic u_state.copy_c_q": `HARDREC_FLIP(dut.u_periph.u_vic.u_state.copy_c_q)
`ifdef DOR_BUILD_SMALL
      "rollback u_state.copy_a_q": `HARDREC_FLIP(dut.u_recovery_unit.u_rollback.u_state.copy_a_q)
      "rollback u_state.copy_b_q": `HARDREC_FLIP(dut.u_recovery_unit.u_rollback.u_state.copy_b_q)
      "rollback u_restore_valid.copy_c_q": `HARDREC_FLIP(dut.u_recovery_unit.u_rollback.u_restore_valid.copy_c_q)
      "retry u_control.copy_a_q": `HARDREC_FLIP(dut.u_recovery_unit.u_retry.u_control.copy_a_q)
      "retry u_control.copy_b_q": `HARDREC_FLIP(dut.u_recovery_unit.u_retry.u_control.copy_b_q)
      "retry u_control.copy_c_q": `HARDREC_FLIP(dut.u_recovery_unit.u_retry.u_control.copy_c_q)
      "checkpoint u_src_bad.copy_a_q": `HARDREC_FLIP(dut.u_recovery_unit.u_checkpoint.u_src_bad.copy_a_q)
      "checkpoint u_walk_valid.copy_b_q": `HARDREC_FLIP(dut.u_recovery_unit.u_checkpoint.u_walk_valid.copy_b_q)
      "lockstep gen_single.u_control.copy_b_q": `HARDREC_FLIP(dut.u_lockstep.gen_single.u_control.copy_b_q)
      "lockstep gen_single.u_control.copy_c_q": `HARDREC_FLIP(dut.u_lockstep.gen_single.u_control.copy_c_q)
      "lockstep gen_single.vret_q": `HARDREC_FLIP(dut.u_lockstep.gen_single.vret_q)
`endif
      default: ;
    endcase
  endtask

`undef HARDREC_FLIP

  // Start of a busy rollback or retry: a comparator flip ends in a lockstep mismatch, a main-core
  // ALU flip in a residue flag
  task automatic hardrec_start(hardrec_moment_e moment);
    if (moment == HARDREC_ROLLBACK) begin
      fire_injection(inj_sel(InjComparator, 0, 5, 0));
      while (!dut.u_recovery_unit.u_rollback.busy_o) @(posedge clk);
    end else begin
      fire_injection(inj_sel(InjCoreMain, int'(INJ_ALU), 3, 0));
      model.inject_result();
      while (!dut.u_recovery_unit.u_retry.busy_o) @(posedge clk);
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic hardrec_plant(int unsigned number);
    hardrec_flip_t flip = hardrec_plan[number];
    int unsigned errors_before;
    int unsigned bit_number;
    bit found;
    while (hardrec_steps < flip.step) begin
      wait_irq_entry();
      hardrec_steps++;
    end
    repeat (flip.offset) @(posedge clk);
    if (flip.moment inside {HARDREC_ROLLBACK, HARDREC_RETRY}) hardrec_start(flip.moment);
    errors_before = scoreboard.errors;
    uc2_now = '{unit: flip.unit, flop: flip.flop, field: "", bit_index: flip.bit_index,
                flip_cycle: 0, detect_cycle: -1, detect_src: ERR_RESIDUE, detect_class: ECLS_LOG,
                rolled_back: 1'b0, safe: 1'b0, rewind_cycle: -1, rollback: 1'b0, core_reset: 1'b0,
                resume_cycle: -1};
    @(negedge clk);
    if (flip.moment == HARDREC_RETIRE) while (!dut.vret.valid) @(negedge clk);
    uc2_now.flip_cycle = cycle;
    uc2_armed = 1'b1;

    // The flop list where it holds the register, else a path of this file
    replay_find('{unit: flip.unit, flop: flip.flop, bit_index: flip.bit_index, step: 0, offset: 0},
                bit_number, found);
    if (found) begin
      flip_population_bit(bit_number, uc2_now.unit, uc2_now.flop, uc2_now.field, uc2_now.bit_index);
    end else begin
      hardrec_flip_path(flip.unit, flip.flop, flip.bit_index, found);
    end
    if (!found) begin
      fail($sformatf("hardrec: no bit %0d of %s in the %s unit", flip.bit_index, flip.flop, flip.unit));
      uc2_armed = 1'b0;
      return;
    end
    $display("hardrec: flip %0d of %s %s bit %0d in step %0d at cycle %0d", number, flip.unit,
             flip.flop, flip.bit_index, flip.step, cycle);

    while (cycle < uc2_now.flip_cycle + Uc2Window && uc2_now.resume_cycle < 0) @(posedge clk);
    repeat (20) @(posedge clk);
    uc2_armed = 1'b0;
    uc2_report(number, uc2_now);
    void'(uc2_escaped(number, errors_before, 1'b0));
  endtask

  task automatic scenario_hardrec();
    string wheel_path;
    string ahb_path;
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else begin
      fail("no fault-free wheel and AHB streams to compare with");
    end
    hardrec_resets_before = core_resets_seen;
    fork
      run_fixed_sensors();
      replay_monitor();
    join_none
    foreach (hardrec_plan[i]) hardrec_plant(i);
    wait (ahb.mailbox_written);
  endtask

  // The streams, the reference model and the fault log must be those of the fault-free run. A
  // quiet upset raises no event of its own; a parity-checked one ends in a rewind, never in a reset.
  task automatic hardrec_check();
    finish_uc2();
    foreach (uc2_flips[i]) begin
      hardrec_flip_t flip = hardrec_plan[i];
      if (uc2_flips[i].core_reset) fail($sformatf("hardrec: flip %0d ended in a core reset", i));
      if (flip.recover && (uc2_flips[i].detect_cycle < 0 || uc2_flips[i].rewind_cycle < 0)) begin
        fail($sformatf("hardrec: flip %0d was not rewound", i));
      end
      if (!flip.recover && uc2_flips[i].detect_cycle >= 0) begin
        fail($sformatf("hardrec: flip %0d raised %s", i, uc2_flips[i].detect_src.name()));
      end
    end
    if (core_resets_seen != hardrec_resets_before) begin
      fail($sformatf("hardrec: %0d core resets", core_resets_seen - hardrec_resets_before));
    end
  endtask

  task automatic hardrec_configure();
    if (!hardrec_owns(test_name)) return;
    hardrec_plan_of(test_name);
    flips_wanted = hardrec_plan.size();
    host_write(SafInjEnable, 32'h1);
  endtask

  task automatic hardrec_run(output bit handled);
    handled = hardrec_owns(test_name);
    if (handled) scenario_hardrec();
  endtask

  task automatic hardrec_finish();
    if (hardrec_owns(test_name)) hardrec_check();
  endtask
