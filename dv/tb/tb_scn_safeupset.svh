// Upsets of the safety manager's and the actuator unit's triplicated control registers during the
// short control law, checked against a fault-free run with the same settings

  // The watchdog and the deadline monitor run in both runs, and ERR_DEADLINE and ERR_ACT_CHECK
  // are raised to rollback class, so that a false event of either would cost a rollback
  localparam int unsigned SafeUpsetWdogWindow = 500;
  localparam int unsigned SafeUpsetWdogTimeout = 40000;
  localparam int unsigned SafeUpsetOffset = 150;

  // The deadline monitor's report flag is set only late in a period
  localparam int unsigned SafeUpsetLateOffset = 3000;

  // Bits of the triplicated words
  localparam int unsigned LadderRollbackReq = 3;
  localparam int unsigned LadderFailValid = 1;
  localparam int unsigned ClassEventValid = 3;
  localparam int unsigned SummaryFault = 1;
  localparam int unsigned SummaryIrq = 0;
  localparam int unsigned WdogCountTop = 32;
  localparam int unsigned WdogErrValid = 0;
  localparam int unsigned DeadlineDone = 1;
  localparam int unsigned DeadlineErrValid = 0;
  localparam int unsigned LimitCheckErr = 2;
  localparam int unsigned LimitAppliedErr = 1;
  localparam int unsigned ActIrq = 0;
  localparam int unsigned ActErrValid = 2;
  localparam int unsigned ActErrPendingFirst = 3 + 2 * dor_periph_pkg::NumActChan;
  localparam int unsigned TxCheckErr = 1;

  // +safeupset_only=N plants only the Nth upset of the test, for a replay of one mechanism
  int unsigned safeupset_only;
  int unsigned safeupset_index;
  int unsigned safeupset_steps;
  int unsigned safeupset_flips;
  int unsigned safeupset_events;
  bit          safeupset_safe;
  int unsigned safeupset_faults;
  int unsigned safeupset_resets_before;
  int unsigned safeupset_rollbacks_before;

  function automatic bit safeupset_owns(string name);
    return name inside {"ladder_state_upset", "wdog_count_upset", "act_report_upset"};
  endfunction

  task automatic safeupset_configure();
    if (safeupset_owns(test_name)) begin
      host_write(SafWdogWindow, SafeUpsetWdogWindow);
      host_write(SafWdogTimeout, SafeUpsetWdogTimeout);
      host_write(SafWdogCtrl, 32'h1);
      host_write(SafDlCtrl, 32'h1);
      set_class(ERR_DEADLINE, int'(ECLS_ROLLBACK));
      set_class(ERR_ACT_CHECK, int'(ECLS_ROLLBACK));
    end
  endtask

`define SAFEUPSET_FLIP(PATH, BIT, WHAT) \
    begin \
      logic [255:0] flip_word; \
      safeupset_index++; \
      if (safeupset_only == 0 || safeupset_only == safeupset_index) begin \
        @(negedge clk); \
        flip_word = 256'(PATH); \
        flip_word[BIT] = !flip_word[BIT]; \
        force PATH = flip_word; \
        #1ps; \
        release PATH; \
        safeupset_flips++; \
        $display("safeupset: %s upset at cycle %0d", WHAT, cycle); \
      end \
    end

  task automatic safeupset_wait_step(int unsigned step, int unsigned offset = SafeUpsetOffset);
    while (safeupset_steps < step) begin
      wait_irq_entry();
      safeupset_steps++;
    end
    repeat (offset) @(posedge clk);
  endtask

  // Ladder state to safe mode, a rollback request, ERR_ROLLBACK_FAIL, the class event and the
  // fault and interrupt summary
  task automatic safeupset_ladder();
    safeupset_wait_step(3);
    `SAFEUPSET_FLIP(dut.u_periph.u_safety_unit.u_escalation.u_state.copy_a_q,
                    $bits(dut.u_periph.u_safety_unit.u_escalation.u_state.copy_a_q) - 1, "ladder state")
    safeupset_wait_step(4);
    `SAFEUPSET_FLIP(dut.u_periph.u_safety_unit.u_escalation.u_state.copy_b_q, LadderRollbackReq, "rollback request")
    safeupset_wait_step(5);
    `SAFEUPSET_FLIP(dut.u_periph.u_safety_unit.u_escalation.u_state.copy_c_q, LadderFailValid, "ERR_ROLLBACK_FAIL valid")
    safeupset_wait_step(6);
    `SAFEUPSET_FLIP(dut.u_periph.u_safety_unit.u_collect.u_class_event.copy_b_q, ClassEventValid, "class event valid")
    safeupset_wait_step(7);
    `SAFEUPSET_FLIP(dut.u_periph.u_safety_unit.u_regs.u_summary.copy_c_q, SummaryFault, "fault summary")
    safeupset_wait_step(8);
    `SAFEUPSET_FLIP(dut.u_periph.u_safety_unit.u_regs.u_summary.copy_a_q, SummaryIrq, "safety interrupt")
  endtask

  // Watchdog count past the timeout, ERR_WDOG, the deadline report flag and ERR_DEADLINE
  task automatic safeupset_wdog();
    safeupset_wait_step(3);
    `SAFEUPSET_FLIP(dut.u_periph.u_safety_unit.u_wdog.u_count.copy_a_q, WdogCountTop, "watchdog count")
    safeupset_wait_step(5);
    `SAFEUPSET_FLIP(dut.u_periph.u_safety_unit.u_wdog.u_count.copy_b_q, WdogErrValid, "ERR_WDOG valid")
    safeupset_wait_step(7, SafeUpsetLateOffset);
    `SAFEUPSET_FLIP(dut.u_periph.u_safety_unit.u_deadline.u_control.copy_c_q, DeadlineDone, "deadline report")
    safeupset_wait_step(9);
    `SAFEUPSET_FLIP(dut.u_periph.u_safety_unit.u_deadline.u_control.copy_a_q, DeadlineErrValid, "ERR_DEADLINE valid")
  endtask

  // Limiter flags, the unit's report queue and event, the transmitter's report and the torquer's
  task automatic safeupset_act();
    safeupset_wait_step(3);
    `SAFEUPSET_FLIP(dut.u_periph.u_actuator_unit.gen_wheel[0].u_limit.u_flags.copy_a_q, LimitAppliedErr, "wheel 0 applied error")
    safeupset_wait_step(4);
    `SAFEUPSET_FLIP(dut.u_periph.u_actuator_unit.gen_wheel[1].u_limit.u_flags.copy_b_q, LimitCheckErr, "wheel 1 check error")
    safeupset_wait_step(5);
    `SAFEUPSET_FLIP(dut.u_periph.u_actuator_unit.u_report.copy_c_q, ActErrValid, "ERR_ACT_CHECK valid")
    safeupset_wait_step(6);
    `SAFEUPSET_FLIP(dut.u_periph.u_actuator_unit.u_report.copy_a_q, ActErrPendingFirst, "pending report of wheel 0")
    safeupset_wait_step(7);
    `SAFEUPSET_FLIP(dut.u_periph.u_actuator_unit.gen_wheel[0].u_tx.u_report.copy_b_q, TxCheckErr, "wheel 0 transmitter check error")
    safeupset_wait_step(8);
    `SAFEUPSET_FLIP(dut.u_periph.u_actuator_unit.u_report.copy_b_q, ActIrq, "frame-done interrupt")
`ifndef DOR_BUILD_SMALL
    safeupset_wait_step(9);
    `SAFEUPSET_FLIP(dut.u_periph.u_actuator_unit.gen_mtq[0].u_pwm.u_check_err.copy_c_q, 0, "torquer 0 check error")
`endif
  endtask

`undef SAFEUPSET_FLIP

  // No error event, fault summary or safe mode may follow an upset. The events are taken where
  // the safety manager merges its own sources with the others.
  task automatic safeupset_watch();
    forever begin
      @(posedge clk);
      if (rst_n && por_done) begin
        for (int s = 0; s < NumErrSrc; s++) begin
          err_src_e source = err_src_e'(s);
          if (dut.u_periph.u_safety_unit.events[s].valid) begin
            safeupset_events++;
            $display("safeupset: event %s at cycle %0d", source.name(), cycle);
          end
        end
        if (fault) safeupset_faults++;
        if (safe_mode && !safeupset_safe) begin
          safeupset_safe = 1'b1;
          fail($sformatf("safe mode at cycle %0d", cycle));
        end
      end
    end
  endtask

  // The fault-free run (+safeupset_clean) writes the streams that the upset run compares with
  task automatic scenario_safeupset();
    string wheel_path;
    string ahb_path;
    bit clean = $test$plusargs("safeupset_clean");
    if (!$value$plusargs("safeupset_only=%d", safeupset_only)) safeupset_only = 0;
    if (!clean) begin
      if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
        uc2_read_golden(wheel_path, ahb_path);
      end else begin
        fail("no fault-free wheel and AHB streams to compare with");
      end
    end
    safeupset_resets_before = core_resets_seen;
    safeupset_rollbacks_before = rollbacks_seen;
    fork
      run_fixed_sensors();
      safeupset_watch();
    join_none
    if (!clean) begin
      case (test_name)
        "ladder_state_upset": safeupset_ladder();
        "wdog_count_upset": safeupset_wdog();
        "act_report_upset": safeupset_act();
        default: ;
      endcase
    end
    wait (ahb.mailbox_written);
  endtask

  task automatic safeupset_run(output bit handled);
    handled = safeupset_owns(test_name);
    if (handled) scenario_safeupset();
  endtask

  task automatic safeupset_finish();
    log_entry_t entries[$];
    string path;
    string seen;
    if (safeupset_owns(test_name)) begin
      repeat (6000) @(posedge clk);
      $display("MEASURE %s: %0d upsets, %0d events, %0d rollbacks, %0d core resets", test_name,
               safeupset_flips, safeupset_events, rollbacks_seen - safeupset_rollbacks_before,
               core_resets_seen - safeupset_resets_before);
      if ($value$plusargs("stream_out=%s", path)) write_stream(path);
      if ($value$plusargs("ahb_out=%s", path)) uc2_write_ahb(path);
      if (!$test$plusargs("safeupset_clean")) begin
        if (safeupset_flips == 0) fail("no upset planted before the program ended");
        if (uc2_have_golden) begin
          seen = uc2_difference(1'b1);
          if (seen != "") fail($sformatf("streams differ from the fault-free run: %s", seen));
        end
      end
      if (safeupset_events != 0) fail($sformatf("%0d error events", safeupset_events));
      if (safeupset_faults != 0) fail($sformatf("fault pin high for %0d cycles", safeupset_faults));
      if (rollbacks_seen != safeupset_rollbacks_before) fail("rollback during the run");
      if (core_resets_seen != safeupset_resets_before) fail("core reset during the run");
      check_wheel_streams();
      check_fault_log(entries);
    end
  endtask
