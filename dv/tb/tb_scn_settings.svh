// Upsets of triplicated software settings during the short control law, and the retry count of
// an instruction that a stuck fault flags three times

  // The watchdog runs in both the fault-free run and the upset run. The program kicks once per
  // control step, 6,000 cycles apart, well inside this window.
  localparam int unsigned SettingsWdogWindow = 500;
  localparam int unsigned SettingsWdogTimeout = 40000;

  // Upsets: a gyro's RANGE copy in step 3, the watchdog window copy in step 5, a whole copy of
  // the SYS settings in step 7 and of the timer's enable and period in step 9
  localparam int unsigned SettingsRangeStep = 3;
  localparam int unsigned SettingsWdogStep = 5;
  localparam int unsigned SettingsSysStep = 7;
  localparam int unsigned SettingsTimerStep = 9;
  localparam int unsigned SettingsOffset = 150;

  // Field masks of one copy: RANGE in sensor_check_cfg_t, WINDOW in wdog_cfg_t, every bit of
  // sys_cfg_t (RUN and CKPT_CTRL included) and of the timer's enable and period
  localparam logic [63:0] SettingsRangeMask = 64'hFFFF_FFFF_0000_0000;
  localparam logic [64:0] SettingsWindowMask = 65'h0_FFFF_FFFF_0000_0000;
  localparam logic [$bits(sys_cfg_t)-1:0] SettingsSysMask = '1;
  localparam logic [32:0] SettingsTimerMask = '1;

  int unsigned settings_steps;
  int unsigned settings_flips;
  int unsigned settings_resets_before;
  int unsigned settings_flags;
  int unsigned settings_irq_cycles;
  tag_t settings_flag_tags[$];

  function automatic bit settings_owns(string name);
    return name inside {"settings_upset", "retry_limit_count", "retry_limit_irq"};
  endfunction

  task automatic settings_configure();
    case (test_name)
      "settings_upset": begin
        host_write(SafWdogWindow, SettingsWdogWindow);
        host_write(SafWdogTimeout, SettingsWdogTimeout);
        host_write(SafWdogCtrl, 32'h1);
      end
      "retry_limit_count": host_write(SafInjEnable, 32'h1);
      "retry_limit_irq": begin
        host_write(SafInjEnable, 32'h1);
        host_write(SafIrqEnable, 32'h1 << ERR_RESIDUE);
      end
      default: ;
    endcase
  endtask

`define SETTINGS_FLIP(PATH, MASK) \
    begin \
      logic [$bits(MASK)-1:0] flip_word; \
      flip_word = PATH ^ MASK; \
      force PATH = flip_word; \
      #1ps; \
      release PATH; \
      settings_flips++; \
    end

  // RANGE of every gyro, one copy each, so that the gyros would all fail their range check
  // without the vote of the copies
  task automatic settings_flip_range();
    @(negedge clk);
    `SETTINGS_FLIP(dut.u_periph.u_sensor_unit.u_regs.gen_spi_cfg[0].u_check_cfg.copy_b_q, SettingsRangeMask)
`ifndef DOR_BUILD_SMALL
    `SETTINGS_FLIP(dut.u_periph.u_sensor_unit.u_regs.gen_spi_cfg[1].u_check_cfg.copy_c_q, SettingsRangeMask)
    `SETTINGS_FLIP(dut.u_periph.u_sensor_unit.u_regs.gen_spi_cfg[2].u_check_cfg.copy_a_q, SettingsRangeMask)
`endif
    $display("settings: RANGE copies of the gyros upset at cycle %0d", cycle);
  endtask

  task automatic settings_flip_window();
    @(negedge clk);
    `SETTINGS_FLIP(dut.u_periph.u_safety_unit.u_regs.u_wdog.copy_b_q, SettingsWindowMask)
    $display("settings: watchdog WINDOW copy upset at cycle %0d", cycle);
  endtask

  task automatic settings_flip_sys();
    @(negedge clk);
    `SETTINGS_FLIP(dut.u_periph.u_sys_regs.u_cfg.copy_c_q, SettingsSysMask)
    $display("settings: SYS settings copy upset at cycle %0d", cycle);
  endtask

  task automatic settings_flip_timer();
    @(negedge clk);
    `SETTINGS_FLIP(dut.u_periph.u_cycle_timer.u_cfg.copy_a_q, SettingsTimerMask)
    $display("settings: timer settings copy upset at cycle %0d", cycle);
  endtask

`undef SETTINGS_FLIP

  function automatic bit settings_copies_agree();
    bit agree = 1'b1;
    agree &= dut.u_periph.u_safety_unit.u_regs.u_wdog.copy_a_q == dut.u_periph.u_safety_unit.u_regs.u_wdog.copy_b_q;
    agree &= dut.u_periph.u_safety_unit.u_regs.u_wdog.copy_b_q == dut.u_periph.u_safety_unit.u_regs.u_wdog.copy_c_q;
    agree &= dut.u_periph.u_sensor_unit.u_regs.gen_spi_cfg[0].u_check_cfg.copy_a_q ==
             dut.u_periph.u_sensor_unit.u_regs.gen_spi_cfg[0].u_check_cfg.copy_b_q;
`ifndef DOR_BUILD_SMALL
    agree &= dut.u_periph.u_sensor_unit.u_regs.gen_spi_cfg[1].u_check_cfg.copy_b_q ==
             dut.u_periph.u_sensor_unit.u_regs.gen_spi_cfg[1].u_check_cfg.copy_c_q;
    agree &= dut.u_periph.u_sensor_unit.u_regs.gen_spi_cfg[2].u_check_cfg.copy_a_q ==
             dut.u_periph.u_sensor_unit.u_regs.gen_spi_cfg[2].u_check_cfg.copy_b_q;
`endif
    agree &= dut.u_periph.u_sys_regs.u_cfg.copy_a_q == dut.u_periph.u_sys_regs.u_cfg.copy_c_q;
    agree &= dut.u_periph.u_sys_regs.u_cfg.copy_b_q == dut.u_periph.u_sys_regs.u_cfg.copy_c_q;
    agree &= dut.u_periph.u_cycle_timer.u_cfg.copy_a_q == dut.u_periph.u_cycle_timer.u_cfg.copy_b_q;
    agree &= dut.u_periph.u_cycle_timer.u_cfg.copy_a_q == dut.u_periph.u_cycle_timer.u_cfg.copy_c_q;
    return agree;
  endfunction

  task automatic settings_wait_step(int unsigned step);
    while (settings_steps < step) begin
      wait_irq_entry();
      settings_steps++;
    end
    repeat (SettingsOffset) @(posedge clk);
  endtask

  // The fault-free run (+settings_clean) writes the streams that the upset run compares with
  task automatic scenario_settings_upset();
    string wheel_path;
    string ahb_path;
    bit clean = $test$plusargs("settings_clean");
    if (!clean) begin
      if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
        uc2_read_golden(wheel_path, ahb_path);
      end else begin
        fail("no fault-free wheel and AHB streams to compare with");
      end
    end
    settings_resets_before = core_resets_seen;
    fork
      run_fixed_sensors();
    join_none
    if (!clean) begin
      settings_wait_step(SettingsRangeStep);
      settings_flip_range();
      @(posedge clk);
      #1ps;
      if (!settings_copies_agree()) fail("settings: RANGE copy not rewritten at the next edge");
      settings_wait_step(SettingsWdogStep);
      settings_flip_window();
      @(posedge clk);
      #1ps;
      if (!settings_copies_agree()) fail("settings: WINDOW copy not rewritten at the next edge");
      settings_wait_step(SettingsSysStep);
      settings_flip_sys();
      @(posedge clk);
      #1ps;
      if (!settings_copies_agree()) fail("settings: SYS copy not rewritten at the next edge");
      settings_wait_step(SettingsTimerStep);
      settings_flip_timer();
      @(posedge clk);
      #1ps;
      if (!settings_copies_agree()) fail("settings: timer copy not rewritten at the next edge");
    end
    wait (ahb.mailbox_written);
  endtask

  // Flags of the residue check, fed to the model's SYS.RETRIES prediction. A thread of this test
  // alone, so that the random streams of other tests stay as they are.
  task automatic settings_watch_flags();
    forever begin
      @(posedge clk);
      if (dut.u_periph.u_safety_unit.irq_o) settings_irq_cycles++;
      if (rst_n && por_done && !core_reset && dut.flag.valid) begin
        settings_flags++;
        settings_flag_tags.push_back(dut.flag.tag);
        model.flag(dut.flag.tag);
      end
    end
  endtask

  // The program's only division is flagged three times by a stuck divider bit: two retries, then
  // the retry limit and a rollback, after which the division runs clean
  task automatic scenario_retry_limit_count();
    fork
      settings_watch_flags();
    join_none
    host_write(SafInjSel, inj_sel(InjCoreMain, int'(INJ_DIV), 5, 0));
    model.stuck_fault = 1'b1;
    for (int k = 0; k < 3; k++) begin
      host_write(SafInjFire, 32'h1);
      if (k < 2) model.inject_result();
      wait (settings_flags == k + 1);
    end
    wait (rollbacks_seen == 1);
    model.stuck_fault = 1'b0;
  endtask

  task automatic settings_run(output bit handled);
    handled = settings_owns(test_name);
    case (test_name)
      "settings_upset": scenario_settings_upset();
      "retry_limit_count", "retry_limit_irq": scenario_retry_limit_count();
      default: ;
    endcase
  endtask

  task automatic settings_finish();
    log_entry_t entries[$];
    string path;
    string seen;
    case (test_name)
      "settings_upset": begin
        repeat (6000) @(posedge clk);
        $display("MEASURE settings_upset: %0d copies upset, %0d core resets", settings_flips,
                 core_resets_seen - settings_resets_before);
        if ($value$plusargs("stream_out=%s", path)) write_stream(path);
        if ($value$plusargs("ahb_out=%s", path)) uc2_write_ahb(path);
        if (!$test$plusargs("settings_clean")) begin
          if (settings_flips == 0) fail("settings: no copy upset before the program ended");
          if (uc2_have_golden) begin
            seen = uc2_difference(1'b1);
            if (seen != "") fail($sformatf("streams differ from the fault-free run: %s", seen));
          end
        end
        if (core_resets_seen != settings_resets_before) fail("settings: core reset during the run");
        if (!settings_copies_agree()) fail("settings: copies disagree at the end");
        check_wheel_streams();
        check_fault_log(entries);
      end
      "retry_limit_count", "retry_limit_irq": begin
        $display("MEASURE %s: %0d flags, %0d retries, %0d predicted for SYS.RETRIES, %0d rollbacks",
                 test_name, settings_flags, model.retries, model.sys_retries, rollbacks_seen);
        if (test_name == "retry_limit_irq" && settings_irq_cycles == 0) fail("the residue flags raised no safety interrupt");
        if (settings_flags != 3) fail($sformatf("%0d flags seen, 3 planted", settings_flags));
        foreach (settings_flag_tags[i]) begin
          if (settings_flag_tags[i] != settings_flag_tags[0]) fail("the flags fell on different instructions");
        end
        // Three flags of one instruction are two retries and the hard fault
        if (model.sys_retries != 2) fail($sformatf("the model predicts %0d retries for three flags", model.sys_retries));
        if (model.retries != 2 || model.rollbacks != 1) begin
          fail($sformatf("%0d retries and %0d rollbacks on the rewind stream, 2 and 1 expected",
                         model.retries, model.rollbacks));
        end
        if (model.pending_injections != 0) fail($sformatf("%0d flips were never retried", model.pending_injections));
        check_counter(SysRetries, model.sys_retries, "SYS.RETRIES");
        check_counter(SysRollbacks, model.rollbacks, "SYS.ROLLBACKS");
        check_fault_log(entries);
      end
      default: ;
    endcase
  endtask
