// One copy of a triplicated register in every unit upset for a cycle or held during the short
// control law, against the model's triplication reports and a fault-free run of the same build

  localparam int unsigned TmrOffset = 150;
  localparam int unsigned TmrSpacing = 400;
  localparam int unsigned TmrSettle = 40;
  localparam int unsigned TmrHold = 300;
  localparam int unsigned TmrPerStep = 3;
  localparam int unsigned TmrFirstStep = 2;

  typedef enum int unsigned {
    TMR_FLIP,
    TMR_HOLD,
    TMR_CLEAR
  } tmr_action_e;

  typedef struct {
    tmr_action_e action;
    string       flop;
    report_unit_e   unit;
    int unsigned copy;
    int unsigned bit_index;
    int unsigned step;
    int unsigned slot;
    tmr_units_t  clear;
  } tmr_item_t;

  // Cycles of a hold whose ERR_TMR_STUCK the log must stamp inside it
  typedef struct {
    longint first;
    longint last;
  } tmr_window_t;

  tmr_item_t   tmr_plan[$];
  tmr_window_t tmr_windows[$];
  tmr_units_t  tmr_pulse = '0;
  tmr_units_t  tmr_held = '0;
  bit          tmr_absent;
  int unsigned tmr_steps;
  int unsigned tmr_number;
  int unsigned tmr_other_events;
  int unsigned tmr_resets_before;
  int unsigned tmr_rollbacks_before;
  longint      tmr_entry_cycle;
  longint      tmr_hold_start;
  logic [FlipWordW-1:0] tmr_hold_word;

  function automatic bit tmr_owns(string name);
    return name inside {"tmr_transient", "tmr_stuck"};
  endfunction

  // Three items a control step, each TmrSpacing cycles after the last, and the copy turns with
  // the item
  function automatic void tmr_add(tmr_action_e action, string flop, report_unit_e unit,
                                  int unsigned bit_index, tmr_units_t clear = '0);
    int unsigned number = tmr_plan.size();
    tmr_plan.push_back('{action, flop, unit, number % 3, bit_index,
                         TmrFirstStep + number / TmrPerStep, number % TmrPerStep, clear});
  endfunction

  // One register of each unit, then the other blocks of the units that gather several
  function automatic void tmr_plan_transient();
    tmr_add(TMR_FLIP, "u_core_main.u_halted", UNIT_MAIN, 0);
    if (Build == BUILD_LARGE) tmr_add(TMR_FLIP, "gen_checker.u_core_checker.u_halted", UNIT_CHECKER, 0);
    tmr_add(TMR_FLIP, "u_recovery_unit.u_rollback.u_wait", UNIT_RECOVERY, 3);
    tmr_add(TMR_FLIP, "u_epoch_unit.u_epoch_ctrl.u_count", UNIT_EPOCH, 2);
    tmr_add(TMR_FLIP, "u_itcm.u_init_row", UNIT_ITCM, 5);
    tmr_add(TMR_FLIP, "u_dtcm.u_arb.u_wait", UNIT_DTCM, 7);
    tmr_add(TMR_FLIP, "u_periph.u_vic.u_prio", UNIT_BUS, 17);
    tmr_add(TMR_FLIP, "u_periph.u_sensor_unit.u_regs.u_enables", UNIT_SENSOR, 1);
    tmr_add(TMR_FLIP, "u_periph.u_actuator_unit.u_regs.u_clamp", UNIT_ACTUATOR, 4);
    tmr_add(TMR_FLIP, "u_periph.u_safety_unit.u_regs.u_classes", UNIT_SAFETY, 10);

    if (Build == BUILD_LARGE) tmr_add(TMR_FLIP, "u_lockstep.gen_lockstep.u_control", UNIT_RECOVERY, 5);
    tmr_add(TMR_FLIP, "u_recovery_unit.u_checkpoint.u_vcopy_count", UNIT_RECOVERY, 9);
    tmr_add(TMR_FLIP, "u_recovery_unit.u_retry.u_control", UNIT_RECOVERY, 1);
    tmr_add(TMR_FLIP, "u_epoch_unit.u_store_buffer.u_head", UNIT_EPOCH, 1);
    tmr_add(TMR_FLIP, "u_epoch_unit.u_io_log.u_tail", UNIT_EPOCH, 2);
    tmr_add(TMR_FLIP, "u_epoch_unit.u_data_router.u_head", UNIT_EPOCH, 0);
    tmr_add(TMR_FLIP, "u_epoch_unit.u_entry_open", UNIT_EPOCH, 0);
    tmr_add(TMR_FLIP, "u_ahb_mgr.u_state", UNIT_BUS, 20);
    tmr_add(TMR_FLIP, "u_merge_ce.u_count", UNIT_BUS, 1);
    tmr_add(TMR_FLIP, "u_periph.u_apb_sub.u_ctrl", UNIT_BUS, 2);
    tmr_add(TMR_FLIP, "u_periph.u_regbus.u_route", UNIT_BUS, 3);
    tmr_add(TMR_FLIP, "u_periph.u_cycle_timer.u_phase", UNIT_BUS, 4);
    tmr_add(TMR_FLIP, "u_periph.u_sys_regs.u_cfg", UNIT_BUS, 6);
    tmr_add(TMR_FLIP, "u_periph.u_sensor_unit.gen_uart[0].u_rx.u_count", UNIT_SENSOR, 3);
    tmr_add(TMR_FLIP, "u_periph.u_actuator_unit.gen_wheel[0].u_tx.u_regs", UNIT_ACTUATOR, 72);
    tmr_add(TMR_FLIP, "u_periph.u_safety_unit.u_log.u_seq", UNIT_SAFETY, 0);
  endfunction

  // Settings that nothing writes during the run and a flag that stays low, so a held copy
  // differs from the other two in every cycle. The second hold of the bus unit comes while its
  // TMR_STUCK bit is set, and the last one after the bit was cleared.
  function automatic void tmr_plan_stuck();
    tmr_add(TMR_HOLD, "u_periph.u_sys_regs.u_cfg", UNIT_BUS, 3);
    tmr_add(TMR_HOLD, "u_periph.u_cycle_timer.u_cfg", UNIT_BUS, 5);
    tmr_add(TMR_CLEAR, "", UNIT_BUS, 0, tmr_units_t'(1) << UNIT_BUS);
    tmr_add(TMR_HOLD, "u_periph.u_safety_unit.u_regs.u_classes", UNIT_SAFETY, 7);
    tmr_add(TMR_HOLD, "u_core_main.u_halted", UNIT_MAIN, 0);
    tmr_add(TMR_HOLD, "u_periph.u_sensor_unit.u_regs.u_enables", UNIT_SENSOR, 0);
    tmr_add(TMR_CLEAR, "", UNIT_BUS, 0, (tmr_units_t'(1) << UNIT_SAFETY) | (tmr_units_t'(1) << UNIT_MAIN) |
            (tmr_units_t'(1) << UNIT_SENSOR));
    tmr_add(TMR_HOLD, "u_periph.u_sys_regs.u_cfg", UNIT_BUS, 3);
    tmr_add(TMR_CLEAR, "", UNIT_BUS, 0, tmr_units_t'(1) << UNIT_BUS);
  endfunction

  task automatic tmr_configure();
    if (!tmr_owns(test_name)) return;
    if (test_name == "tmr_transient") tmr_plan_transient();
    else tmr_plan_stuck();
    flips_wanted = 0;
    foreach (tmr_plan[i]) if (tmr_plan[i].action != TMR_CLEAR) flips_wanted++;
  endtask

  // Registers of the transient flips, the first list in both builds
`define TMR_FLIPPED_COMMON \
    `TMR_ARM("u_core_main.u_halted", dut.u_core_main.u_halted) \
    `TMR_ARM("u_recovery_unit.u_rollback.u_wait", dut.u_recovery_unit.u_rollback.u_wait) \
    `TMR_ARM("u_epoch_unit.u_epoch_ctrl.u_count", dut.u_epoch_unit.u_epoch_ctrl.u_count) \
    `TMR_ARM("u_itcm.u_init_row", dut.u_itcm.u_init_row) \
    `TMR_ARM("u_dtcm.u_arb.u_wait", dut.u_dtcm.u_arb.u_wait) \
    `TMR_ARM("u_periph.u_vic.u_prio", dut.u_periph.u_vic.u_prio) \
    `TMR_ARM("u_periph.u_sensor_unit.u_regs.u_enables", dut.u_periph.u_sensor_unit.u_regs.u_enables) \
    `TMR_ARM("u_periph.u_actuator_unit.u_regs.u_clamp", dut.u_periph.u_actuator_unit.u_regs.u_clamp) \
    `TMR_ARM("u_periph.u_safety_unit.u_regs.u_classes", dut.u_periph.u_safety_unit.u_regs.u_classes) \
    `TMR_ARM("u_recovery_unit.u_checkpoint.u_vcopy_count", dut.u_recovery_unit.u_checkpoint.u_vcopy_count) \
    `TMR_ARM("u_recovery_unit.u_retry.u_control", dut.u_recovery_unit.u_retry.u_control) \
    `TMR_ARM("u_epoch_unit.u_store_buffer.u_head", dut.u_epoch_unit.u_store_buffer.u_head) \
    `TMR_ARM("u_epoch_unit.u_io_log.u_tail", dut.u_epoch_unit.u_io_log.u_tail) \
    `TMR_ARM("u_epoch_unit.u_data_router.u_head", dut.u_epoch_unit.u_data_router.u_head) \
    `TMR_ARM("u_epoch_unit.u_entry_open", dut.u_epoch_unit.u_entry_open) \
    `TMR_ARM("u_ahb_mgr.u_state", dut.u_ahb_mgr.u_state) \
    `TMR_ARM("u_merge_ce.u_count", dut.u_merge_ce.u_count) \
    `TMR_ARM("u_periph.u_apb_sub.u_ctrl", dut.u_periph.u_apb_sub.u_ctrl) \
    `TMR_ARM("u_periph.u_regbus.u_route", dut.u_periph.u_regbus.u_route) \
    `TMR_ARM("u_periph.u_cycle_timer.u_phase", dut.u_periph.u_cycle_timer.u_phase) \
    `TMR_ARM("u_periph.u_sys_regs.u_cfg", dut.u_periph.u_sys_regs.u_cfg) \
    `TMR_ARM("u_periph.u_sensor_unit.gen_uart[0].u_rx.u_count", dut.u_periph.u_sensor_unit.gen_uart[0].u_rx.u_count) \
    `TMR_ARM("u_periph.u_actuator_unit.gen_wheel[0].u_tx.u_regs", dut.u_periph.u_actuator_unit.gen_wheel[0].u_tx.u_regs) \
    `TMR_ARM("u_periph.u_safety_unit.u_log.u_seq", dut.u_periph.u_safety_unit.u_log.u_seq)

`define TMR_FLIPPED_LARGE \
    `TMR_ARM("gen_checker.u_core_checker.u_halted", dut.gen_checker.u_core_checker.u_halted) \
    `TMR_ARM("u_lockstep.gen_lockstep.u_control", dut.u_lockstep.gen_lockstep.u_control)

  // Registers of the holds. Only these copies are forced anywhere, because every forced
  // variable costs Verilator a lookup in each evaluation.
`define TMR_HELD \
    `TMR_ARM("u_periph.u_sys_regs.u_cfg", dut.u_periph.u_sys_regs.u_cfg) \
    `TMR_ARM("u_periph.u_cycle_timer.u_cfg", dut.u_periph.u_cycle_timer.u_cfg) \
    `TMR_ARM("u_periph.u_safety_unit.u_regs.u_classes", dut.u_periph.u_safety_unit.u_regs.u_classes) \
    `TMR_ARM("u_core_main.u_halted", dut.u_core_main.u_halted) \
    `TMR_ARM("u_periph.u_sensor_unit.u_regs.u_enables", dut.u_periph.u_sensor_unit.u_regs.u_enables)

  // A flip is a write of the copy at the falling edge, which the next rising edge overwrites
`define TMR_ARM(NAME, INST) \
      NAME: begin \
        found = 1'b1; \
        if (bit_index >= $bits(INST.copy_a_q)) begin \
          fail($sformatf("tmr: %s has no bit %0d", NAME, bit_index)); \
        end else begin \
          case (copy) \
            0: INST.copy_a_q[bit_index] = ~INST.copy_a_q[bit_index]; \
            1: INST.copy_b_q[bit_index] = ~INST.copy_b_q[bit_index]; \
            default: INST.copy_c_q[bit_index] = ~INST.copy_c_q[bit_index]; \
          endcase \
        end \
      end

  task automatic tmr_flip(string flop, int unsigned copy, int unsigned bit_index, output bit found);
    found = 1'b0;
    case (flop)
      `TMR_FLIPPED_COMMON
`ifndef DOR_BUILD_SMALL
      `TMR_FLIPPED_LARGE
`endif
      default: ;
    endcase
  endtask

`undef TMR_ARM
`define TMR_ARM(NAME, INST) \
      NAME: return INST.copy_a_q === INST.copy_b_q && INST.copy_b_q === INST.copy_c_q;

  function automatic bit tmr_copies_agree(string flop);
    case (flop)
      `TMR_FLIPPED_COMMON
`ifndef DOR_BUILD_SMALL
      `TMR_FLIPPED_LARGE
`endif
      `TMR_HELD
      default: return 1'b0;
    endcase
  endfunction

`undef TMR_ARM
`define TMR_ARM(NAME, INST) \
      NAME: return FlipWordW'(INST.q_o);

  function automatic logic [FlipWordW-1:0] tmr_voted(string flop);
    case (flop)
      `TMR_HELD
      default: return 'x;
    endcase
  endfunction

  // The register's own assertions pause while a copy is held, because a copy that ignores its
  // clock is no state the register can reach
`undef TMR_ARM
`define TMR_ARM(NAME, INST) \
      NAME: begin \
        found = 1'b1; \
        $assertoff(0, INST); \
        case (copy) \
          0: begin \
            tmr_hold_word = FlipWordW'(INST.copy_a_q) ^ (FlipWordW'(1) << bit_index); \
            force INST.copy_a_q = type(INST.copy_a_q)'(tmr_hold_word); \
          end \
          1: begin \
            tmr_hold_word = FlipWordW'(INST.copy_b_q) ^ (FlipWordW'(1) << bit_index); \
            force INST.copy_b_q = type(INST.copy_b_q)'(tmr_hold_word); \
          end \
          default: begin \
            tmr_hold_word = FlipWordW'(INST.copy_c_q) ^ (FlipWordW'(1) << bit_index); \
            force INST.copy_c_q = type(INST.copy_c_q)'(tmr_hold_word); \
          end \
        endcase \
      end

  task automatic tmr_hold(string flop, int unsigned copy, int unsigned bit_index, output bit found);
    found = 1'b0;
    case (flop)
      `TMR_HELD
      default: ;
    endcase
  endtask

`undef TMR_ARM
`define TMR_ARM(NAME, INST) \
      NAME: begin \
        case (copy) \
          0: release INST.copy_a_q; \
          1: release INST.copy_b_q; \
          default: release INST.copy_c_q; \
        endcase \
        $asserton(0, INST); \
      end

  task automatic tmr_release(string flop, int unsigned copy);
    case (flop)
      `TMR_HELD
      default: ;
    endcase
  endtask

`undef TMR_ARM
`undef TMR_HELD
`undef TMR_FLIPPED_LARGE
`undef TMR_FLIPPED_COMMON

  // The unit bits that the planted copies give reach the model once a cycle
  always @(posedge clk) begin
    if (tmr_owns(test_name) && rst_n && por_done) begin
      model.tmr_cycle(tmr_pulse | tmr_held, cycle);
      tmr_pulse = '0;
    end
  end

  // ERR_TMR_STUCK may reach the safety manager from outside it or be raised inside, so only
  // the other sources are watched here
  always @(posedge clk) begin
    if (tmr_owns(test_name) && rst_n && por_done && scoreboard.enable && !core_reset) begin
      for (int s = 0; s < NumErrSrc; s++) begin
        if (dut.err_events[s].valid && s != int'(ERR_TMR_STUCK)) begin
          tmr_other_events++;
          $display("tmr: %s event at cycle %0d, detail %08h", source_name(err_src_e'(s)), cycle,
                   dut.err_events[s].detail);
        end
      end
    end
  end

  // The report registers as the host sees them. The first error response ends every further
  // access, so a design without the registers fails once and the run goes on to its end.
  task automatic tmr_access(bit write, logic [31:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit ok);
    logic err;
    ok = 1'b0;
    rdata = 'x;
    if (tmr_absent) return;
    apb_lock.get();
    if (write) apb.write(addr, wdata, err);
    else apb.read(addr, rdata, err);
    apb_lock.put();
    if (err) begin
      tmr_absent = 1'b1;
      fail($sformatf("tmr: %s of %08h answered with an error, the design has no triplication reports",
                     write ? "write" : "read", addr));
      return;
    end
    ok = 1'b1;
  endtask

  task automatic tmr_check_registers(string when);
    logic [31:0] corrections;
    logic [31:0] stuck;
    bit ok;
    tmr_access(1'b0, SysTmrCorrections, '0, corrections, ok);
    if (!ok) return;
    tmr_access(1'b0, SysTmrStuck, '0, stuck, ok);
    if (!ok) return;
    $display("tmr: %s: TMR_CORRECTIONS %0d, TMR_STUCK %03h, the model predicts %0d and %03h", when,
             corrections, stuck, model.tmr.corrections, model.tmr.stuck);
    if (corrections !== 32'(model.tmr.corrections)) begin
      fail($sformatf("tmr: %s: TMR_CORRECTIONS reads %0d, the model predicts %0d", when,
                     corrections, model.tmr.corrections));
    end
    if (stuck !== 32'(model.tmr.stuck)) begin
      fail($sformatf("tmr: %s: TMR_STUCK reads %08h, the model predicts %08h", when, stuck,
                     32'(model.tmr.stuck)));
    end
  endtask

  function automatic string tmr_copy_name(int unsigned copy);
    return (copy == 0) ? "copy_a_q" : (copy == 1) ? "copy_b_q" : "copy_c_q";
  endfunction

  task automatic tmr_wait(tmr_item_t item);
    while (tmr_steps < item.step) begin
      wait_irq_entry();
      tmr_steps++;
      tmr_entry_cycle = cycle;
    end
    while (cycle < tmr_entry_cycle + TmrOffset + item.slot * TmrSpacing) @(posedge clk);
  endtask

  function automatic void tmr_arm(tmr_item_t item);
    uc2_now = '{unit: item.unit.name(), flop: {item.flop, ".", tmr_copy_name(item.copy)},
                field: "", bit_index: item.bit_index, flip_cycle: cycle, detect_cycle: -1,
                detect_src: ERR_RESIDUE, detect_class: ECLS_LOG, rolled_back: 1'b0, safe: 1'b0,
                rewind_cycle: -1, rollback: 1'b0, core_reset: 1'b0, resume_cycle: -1};
    uc2_armed = 1'b1;
  endfunction

  task automatic tmr_report();
    int unsigned errors_before = scoreboard.errors;
    repeat (20) @(posedge clk);
    uc2_armed = 1'b0;
    uc2_report(tmr_number, uc2_now);
    void'(uc2_escaped(tmr_number, errors_before, 1'b0));
    tmr_number++;
  endtask

  // One copy for the cycle up to the next rising edge, after which all three agree again
  task automatic tmr_plant_flip(tmr_item_t item);
    bit found;
    @(negedge clk);
    tmr_arm(item);
    tmr_flip(item.flop, item.copy, item.bit_index, found);
    if (!found) begin
      fail($sformatf("tmr: no flip of %s in this build", item.flop));
      return;
    end
    tmr_pulse[item.unit] = 1'b1;
    $display("tmr: %s.%s bit %0d flipped at cycle %0d", item.flop, tmr_copy_name(item.copy),
             item.bit_index, cycle);
    @(posedge clk);
    #1ps;
    if (!tmr_copies_agree(item.flop)) fail($sformatf("tmr: %s: upset copy not rewritten", item.flop));
    tmr_report();
  endtask

  // One copy forced for TmrHold cycles. The register must keep its value meanwhile, or the
  // held copy would agree with the other two in some cycle and the model would not know it.
  task automatic tmr_plant_hold(tmr_item_t item);
    logic [FlipWordW-1:0] voted;
    bit found;
    @(negedge clk);
    voted = tmr_voted(item.flop);
    tmr_arm(item);
    tmr_hold(item.flop, item.copy, item.bit_index, found);
    if (!found) begin
      fail($sformatf("tmr: no hold of %s in this build", item.flop));
      return;
    end
    tmr_held[item.unit] = 1'b1;
    tmr_hold_start = cycle;
    $display("tmr: %s.%s bit %0d held from cycle %0d", item.flop, tmr_copy_name(item.copy),
             item.bit_index, cycle);
    repeat (TmrHold) begin
      @(negedge clk);
      if (tmr_voted(item.flop) !== voted) begin
        fail($sformatf("tmr: %s changed its value at cycle %0d while a copy was held", item.flop, cycle));
        voted = tmr_voted(item.flop);
      end
    end
    tmr_release(item.flop, item.copy);
    tmr_held[item.unit] = 1'b0;
    tmr_pulse[item.unit] = 1'b1;
    $display("tmr: %s.%s released at cycle %0d", item.flop, tmr_copy_name(item.copy), cycle);
    if (model.tmr.events.size() > tmr_windows.size()) tmr_windows.push_back('{tmr_hold_start, cycle});
    @(posedge clk);
    #1ps;
    if (!tmr_copies_agree(item.flop)) fail($sformatf("tmr: %s: held copy not rewritten", item.flop));
    tmr_report();
  endtask

  task automatic tmr_clear(tmr_units_t bits);
    logic [31:0] unused;
    bit ok;
    tmr_access(1'b1, SysTmrStuck, 32'(bits), unused, ok);
    model.tmr.clear(bits);
    $display("tmr: TMR_STUCK cleared with %03h at cycle %0d", bits, cycle);
  endtask

  task automatic tmr_run(output bit handled);
    string wheel_path;
    string ahb_path;
    string pwm_path;
    handled = tmr_owns(test_name);
    if (!handled) return;
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else begin
      fail("no fault-free wheel and AHB streams to compare with");
    end
    if ($value$plusargs("pwm_in=%s", pwm_path)) uc2_read_pwm(pwm_path);
    tmr_resets_before = core_resets_seen;
    tmr_rollbacks_before = rollbacks_seen;
    fork
      run_fixed_sensors();
      uc2_watch_gates();
    join_none
    tmr_check_registers("start");
    foreach (tmr_plan[i]) begin
      tmr_wait(tmr_plan[i]);
      unique case (tmr_plan[i].action)
        TMR_FLIP: tmr_plant_flip(tmr_plan[i]);
        TMR_HOLD: tmr_plant_hold(tmr_plan[i]);
        TMR_CLEAR: tmr_clear(tmr_plan[i].clear);
      endcase
      repeat (TmrSettle) @(posedge clk);
      tmr_check_registers($sformatf("item %0d", i));
    end
    wait (ahb.mailbox_written);
  endtask

  // Each ERR_TMR_STUCK of the log, in order, arrives while the hold that the model charges it
  // to is on
  task automatic tmr_check_stamps();
    log_entry_t entries[$];
    int unsigned lost;
    int unsigned found = 0;
    read_fault_log(entries, lost);
    foreach (entries[i]) begin
      longint arrival;
      if (entries[i].src != ERR_TMR_STUCK) continue;
      arrival = stamp_to_cycle(entries[i].stamp);
      if (found < tmr_windows.size()) begin
        $display("MEASURE %s: ERR_TMR_STUCK %0d with detail %03h %0d cycles after the hold began",
                 test_name, found, entries[i].detail, arrival - tmr_windows[found].first);
        if (arrival < tmr_windows[found].first || arrival > tmr_windows[found].last) begin
          fail($sformatf("tmr: ERR_TMR_STUCK %0d arrived at cycle %0d, outside its hold from %0d to %0d",
                         found, arrival, tmr_windows[found].first, tmr_windows[found].last));
        end
      end
      found++;
    end
  endtask

  // Beyond the counts nothing changes: no other error event, no rollback, no core reset, and the
  // streams of the fault-free run
  task automatic tmr_finish();
    logic [31:0] count;
    bit ok;
    if (!tmr_owns(test_name)) return;
    finish_uc2();
    tmr_check_registers("end");
    tmr_access(1'b0, SafCountBase + 4 * int'(ERR_TMR_STUCK), '0, count, ok);
    if (ok && count[15:0] != 16'(model.tmr.events.size())) begin
      fail($sformatf("tmr: COUNT[ERR_TMR_STUCK] reads %0d, the model predicts %0d", count[15:0],
                     model.tmr.events.size()));
    end
    tmr_check_stamps();
    $display("MEASURE %s: %0d upsets, %0d TMR_CORRECTIONS and %0d ERR_TMR_STUCK predicted, %0d other error events, %0d rollbacks, %0d core resets",
             test_name, uc2_flips.size(), model.tmr.corrections, model.tmr.events.size(),
             tmr_other_events, rollbacks_seen - tmr_rollbacks_before,
             core_resets_seen - tmr_resets_before);
    if (tmr_other_events != 0) fail("tmr: an error event other than ERR_TMR_STUCK followed the upsets");
    if (rollbacks_seen != tmr_rollbacks_before) fail("tmr: a rollback followed the upsets");
    if (core_resets_seen != tmr_resets_before) fail("tmr: the upsets ended in a core reset");
  endtask
