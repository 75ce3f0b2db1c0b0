// Upsets of the error event registers and status flags of the epoch unit, the TCMs and the
// recovery unit during the short control law, compared with a fault-free run of the same build

  localparam int unsigned EvupOffset = 150;

  // Bits of the comparator's triplicated control word: the mismatch event's valid bit, the held
  // request difference, its explained flag and the next tag to verify, the signature difference
  // and the planted-fault flag sit above the halted flag
  localparam int unsigned EvupLockInjPend = 38;
  localparam int unsigned EvupLockSigPend = 39;
  localparam int unsigned EvupLockPendValid = 41 + dor_pkg::TagW;
  localparam int unsigned EvupLockMismatch = 42 + dor_pkg::TagW;

  typedef struct {
    string       flop;
    int unsigned bit_index;
    int unsigned step;
  } evup_flip_t;

  evup_flip_t  evup_plan[$];
  int unsigned evup_resets_before;
  int unsigned evup_rollbacks_before;
  int unsigned evup_steps;
  int unsigned evup_number;
  logic [FlipWordW-1:0] evup_word;

  function automatic bit evup_owns(string name);
    return name inside {"replay_event_upset", "tcm_init_upset", "tcm_event_upset",
                        "recovery_event_upset"};
  endfunction

  // One flip per control step at most, in step order
  function automatic void evup_plan_of(string name);
    bit is_large = Build == BUILD_LARGE;
    case (name)
      "replay_event_upset": begin
        evup_plan = '{'{"log_replay_valid", 0, 3}, '{"log_parity_valid", 0, 6}};
      end
      "tcm_init_upset": begin
        evup_plan = '{'{"itcm_init_busy", 0, 3}, '{"dtcm_init_busy", 0, 6}};
      end
      "tcm_event_upset": begin
        evup_plan = '{'{"itcm_inj_pending", 0, 2}, '{"dtcm_inj_pending", 0, 4},
                      '{"merge_ce_count", 0, 6}, '{"merge_scrub_ue_count", 0, 8},
                      '{"merge_ue_load_count", 0, 10}};
      end
      "recovery_event_upset": begin
        evup_plan = '{'{"ckpt_vcopy_bad", 0, 3}};
        if (is_large) begin
          evup_plan.push_back('{"lockstep_mismatch_valid", EvupLockMismatch, 5});
          evup_plan.push_back('{"lockstep_pend_valid", EvupLockPendValid, 7});
          evup_plan.push_back('{"lockstep_inj_pend", EvupLockInjPend, 9});
          evup_plan.push_back('{"lockstep_sig_pend", EvupLockSigPend, 11});
        end
      end
      default: evup_plan = {};
    endcase
  endfunction

  task automatic evup_configure();
    if (!evup_owns(test_name)) return;
    evup_plan_of(test_name);
    flips_wanted = evup_plan.size();
`ifndef DOR_BUILD_SMALL
    if ($bits(dut.u_lockstep.gen_lockstep.control_q) != EvupLockMismatch + 1) begin
      fail("evup: the comparator's control word no longer has the mismatch valid bit on top");
    end
`endif
  endtask

`define EVUP_FLIP(PATH) \
      begin \
        evup_word = FlipWordW'(PATH) ^ (FlipWordW'(1) << bit_index); \
        force PATH = evup_word; \
        #1ps; \
        release PATH; \
      end

  task automatic evup_force(string flop, int unsigned bit_index);
    case (flop)
      "log_replay_valid": `EVUP_FLIP(dut.u_epoch_unit.u_io_log.u_err_replay_valid.copy_b_q)
      "log_parity_valid": `EVUP_FLIP(dut.u_epoch_unit.u_io_log.u_err_parity_valid.copy_c_q)
      "itcm_init_busy": `EVUP_FLIP(dut.u_itcm.u_init_busy.copy_a_q)
      "dtcm_init_busy": `EVUP_FLIP(dut.u_dtcm.u_init_busy.copy_b_q)
      "itcm_inj_pending": `EVUP_FLIP(dut.u_itcm.u_inj_pending.copy_c_q)
      "dtcm_inj_pending": `EVUP_FLIP(dut.u_dtcm.u_inj_pending.copy_a_q)
      "merge_ce_count": `EVUP_FLIP(dut.u_merge_ce.u_count.copy_b_q)
      "merge_scrub_ue_count": `EVUP_FLIP(dut.u_merge_scrub_ue.u_count.copy_c_q)
      "merge_ue_load_count": `EVUP_FLIP(dut.u_merge_ue_load.u_count.copy_a_q)
      "ckpt_vcopy_bad": `EVUP_FLIP(dut.u_recovery_unit.u_checkpoint.u_vcopy_bad.copy_b_q)
`ifndef DOR_BUILD_SMALL
      "lockstep_mismatch_valid", "lockstep_pend_valid":
      `EVUP_FLIP(dut.u_lockstep.gen_lockstep.u_control.copy_c_q)
      "lockstep_inj_pend", "lockstep_sig_pend":
      `EVUP_FLIP(dut.u_lockstep.gen_lockstep.u_control.copy_a_q)
`endif
      default: fail($sformatf("evup: no force for %s", flop));
    endcase
  endtask

`undef EVUP_FLIP

  // One flip with the bookkeeping of a replay, planted at a falling edge
  task automatic evup_plant(evup_flip_t flip);
    int unsigned errors_before = scoreboard.errors;
    while (evup_steps < flip.step) begin
      wait_irq_entry();
      evup_steps++;
    end
    repeat (EvupOffset) @(posedge clk);
    uc2_now = '{unit: "", flop: flip.flop, field: "", bit_index: flip.bit_index, flip_cycle: 0,
                detect_cycle: -1, detect_src: ERR_RESIDUE, detect_class: ECLS_LOG,
                rolled_back: 1'b0, safe: 1'b0, rewind_cycle: -1, rollback: 1'b0,
                core_reset: 1'b0, resume_cycle: -1};
    @(negedge clk);
    uc2_now.flip_cycle = cycle;
    uc2_armed = 1'b1;
    evup_force(flip.flop, flip.bit_index);
    $display("evup: %s bit %0d flipped at cycle %0d", flip.flop, flip.bit_index, cycle);
    repeat (20) @(posedge clk);
    uc2_armed = 1'b0;
    uc2_report(evup_number, uc2_now);
    void'(uc2_escaped(evup_number, errors_before, 1'b0));
    evup_number++;
  endtask

  task automatic evup_run(output bit handled);
    string wheel_path;
    string ahb_path;
    handled = evup_owns(test_name);
    if (!handled) return;
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else begin
      fail("no fault-free wheel and AHB streams to compare with");
    end
    evup_resets_before = core_resets_seen;
    evup_rollbacks_before = rollbacks_seen;
    fork
      run_fixed_sensors();
      replay_monitor();
    join_none
    foreach (evup_plan[i]) evup_plant(evup_plan[i]);
    wait (ahb.mailbox_written);
  endtask

  // An outvoted upset leaves no trace: no error event, no rollback, no core reset, and the
  // streams equal the fault-free run
  task automatic evup_finish();
    if (!evup_owns(test_name)) return;
    finish_uc2();
    $display("MEASURE %s: %0d flips, %0d error events, %0d rollbacks, %0d core resets", test_name,
             uc2_flips.size(), replay_event_cycle.size(), rollbacks_seen - evup_rollbacks_before,
             core_resets_seen - evup_resets_before);
    if (core_resets_seen != evup_resets_before) fail("evup: the upsets ended in a core reset");
    if (replay_event_cycle.size() != 0) fail("evup: an error event followed the upsets");
    if (rollbacks_seen != evup_rollbacks_before) fail("evup: a rollback followed the upsets");
  endtask
