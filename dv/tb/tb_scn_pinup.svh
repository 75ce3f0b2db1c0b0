// Upsets of the last registers before the bus pins during the short control law: one copy of
// the AHB write data while a write is in its data phase, or of the APB read data while a host
// read ends, against a fault-free run of the same build

  localparam int unsigned PinupStep = 3;
  localparam int unsigned PinupWaitLimit = 2000;

  int unsigned pinup_steps;
  int unsigned pinup_events;
  int unsigned pinup_resets_before;
  int unsigned pinup_rollbacks_before;
  tmr_units_t  pinup_pulse = '0;
  bit          pinup_planted;

  function automatic bit pinup_owns(string name);
    return name inside {"ahb_wdata_upset", "apb_rdata_upset"};
  endfunction

  // The flip comes as +uc2_flip0=OFFSET:UNIT:REGISTER:BIT with a register of the flop list. It
  // goes OFFSET cycles into control step PinupStep, at the next write data phase or host read.
  task automatic pinup_configure();
    if (!pinup_owns(test_name)) return;
    uc2_read_plan();
    flips_wanted = 1;
    if (uc2_plan.size() != 1) fail($sformatf("pinup: %0d planned flips, one wanted", uc2_plan.size()));
  endtask

  // The planted copy differs for one cycle, which the model counts as one correction
  always @(posedge clk) begin
    if (pinup_owns(test_name) && rst_n && por_done) begin
      model.tmr_cycle(pinup_pulse, cycle);
      pinup_pulse = '0;
    end
  end

  always @(posedge clk) begin
    if (pinup_owns(test_name) && rst_n && por_done && scoreboard.enable && !core_reset) begin
      for (int s = 0; s < NumErrSrc; s++) begin
        if (dut.err_events[s].valid) begin
          pinup_events++;
          $display("pinup: %s event at cycle %0d, detail %08h", source_name(err_src_e'(s)), cycle,
                   dut.err_events[s].detail);
        end
      end
    end
  end

  // The flop list's flip table covers the large build only, so the small build takes the two
  // registers by their paths, which both builds share
`define PINUP_FLIP(NAME, PATH) \
      NAME: PATH = PATH ^ (32'(1) << plan.bit_index);

  task automatic pinup_flip(uc2_plan_t plan);
`ifdef DOR_BUILD_SMALL
    uc2_now.unit = plan.unit;
    uc2_now.flop = plan.flop;
    uc2_now.field = plan.flop.substr(plan.flop.len() - 8, plan.flop.len() - 1);
    uc2_now.bit_index = plan.bit_index;
    if (plan.bit_index >= 32) fail($sformatf("pinup: %s has no bit %0d", plan.flop, plan.bit_index));
    case ({plan.unit, " ", plan.flop})
      `PINUP_FLIP("ahb_manager u_hwdata.copy_a_q", dut.u_ahb_mgr.u_hwdata.copy_a_q)
      `PINUP_FLIP("ahb_manager u_hwdata.copy_b_q", dut.u_ahb_mgr.u_hwdata.copy_b_q)
      `PINUP_FLIP("ahb_manager u_hwdata.copy_c_q", dut.u_ahb_mgr.u_hwdata.copy_c_q)
      `PINUP_FLIP("apb u_rdata.copy_a_q", dut.u_periph.u_apb_sub.u_rdata.copy_a_q)
      `PINUP_FLIP("apb u_rdata.copy_b_q", dut.u_periph.u_apb_sub.u_rdata.copy_b_q)
      `PINUP_FLIP("apb u_rdata.copy_c_q", dut.u_periph.u_apb_sub.u_rdata.copy_c_q)
      default: fail($sformatf("pinup: no flip of %s %s in the small build", plan.unit, plan.flop));
    endcase
    #1ps;
`else
    flip_planned(plan, uc2_now.unit, uc2_now.flop, uc2_now.field, uc2_now.bit_index);
`endif
  endtask

`undef PINUP_FLIP

  // The planned flip at this falling edge. The pin that the register drives must not move.
  // The flip is recorded at once, because the mailbox write can end the run at the next rising
  // edge, and the error events of the whole run are counted instead of a window's.
  task automatic pinup_plant(string pin);
    logic [31:0] pin_value = (pin == "HWDATA") ? hwdata : prdata;
    logic [31:0] pin_now;
    uc2_now = '{unit: "", flop: "", field: "", bit_index: 0, flip_cycle: cycle, detect_cycle: -1,
                detect_src: ERR_RESIDUE, detect_class: ECLS_LOG, rewind_cycle: -1, rollback: 1'b0,
                rolled_back: 1'b0, safe: 1'b0, core_reset: 1'b0, resume_cycle: -1};
    pinup_flip(uc2_plan[0]);
    pinup_pulse[UNIT_BUS] = 1'b1;
    pinup_planted = 1'b1;
    pin_now = (pin == "HWDATA") ? hwdata : prdata;
    $display("pinup: %s %s bit %0d flipped at cycle %0d, %s %08h", uc2_now.unit, uc2_now.flop,
             uc2_now.bit_index, cycle, pin, pin_value);
    if (pin_now !== pin_value) fail($sformatf("pinup: %s moved from %08h to %08h", pin, pin_value, pin_now));
    uc2_report(0, uc2_now);
  endtask

  task automatic pinup_wait_step();
    while (pinup_steps < PinupStep) begin
      wait_irq_entry();
      pinup_steps++;
    end
    repeat (uc2_plan[0].offset) @(posedge clk);
  endtask

  // A write's address phase ends at the rising edge after a falling edge that sees it with
  // HREADY high, and the falling edge after that lies in its data phase. The short control law
  // writes the AHB once, to the mailbox at its end.
  task automatic pinup_ahb();
    logic [31:0] addr;
    bit address_ends = 1'b0;
    pinup_wait_step();
    while (!pinup_planted && !ahb.mailbox_written) begin
      @(negedge clk);
      if (address_ends) begin
        $display("pinup: data phase of the write to %08h", addr);
        pinup_plant("HWDATA");
      end
      address_ends = (htrans == 2'b10) && hwrite && hready;
      addr = haddr;
    end
    if (!pinup_planted) fail($sformatf("pinup: no AHB write after control step %0d", PinupStep));
  endtask

  // SYS.ID, whose value the register map gives, read with the flip in the cycle of PREADY
  task automatic pinup_apb();
    logic [31:0] value;
    pinup_wait_step();
    fork
      host_read(SysId, value);
      begin
        for (int n = 0; n < PinupWaitLimit && !pinup_planted; n++) begin
          @(negedge clk);
          if (psel && penable && pready && !pwrite && paddr == SysId) pinup_plant("PRDATA");
        end
        if (!pinup_planted) fail("pinup: the host read of SYS.ID never ended");
      end
    join
    $display("pinup: SYS.ID read %08h", value);
    if (value !== SysIdValue) fail($sformatf("pinup: SYS.ID read %08h, the register holds %08h", value, SysIdValue));
  endtask

  task automatic pinup_run(output bit handled);
    string wheel_path;
    string ahb_path;
    string pwm_path;
    handled = pinup_owns(test_name);
    if (!handled) return;
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else begin
      fail("no fault-free wheel and AHB streams to compare with");
    end
    if ($value$plusargs("pwm_in=%s", pwm_path)) uc2_read_pwm(pwm_path);
    pinup_resets_before = core_resets_seen;
    pinup_rollbacks_before = rollbacks_seen;
    fork
      run_fixed_sensors();
      uc2_watch_gates();
    join_none
    tmr_check_registers("start");
    if (uc2_plan.size() == 1) begin
      if (test_name == "ahb_wdata_upset") pinup_ahb();
      else pinup_apb();
    end
    wait (ahb.mailbox_written);
  endtask

  // The vote hides the flip: the streams of the fault-free run, one count in TMR_CORRECTIONS,
  // and no error event, rollback or core reset
  task automatic pinup_finish();
    if (!pinup_owns(test_name)) return;
    finish_uc2();
    tmr_check_registers("end");
    $display("MEASURE %s: %0d flips, %0d TMR_CORRECTIONS predicted, %0d error events, %0d rollbacks, %0d core resets",
             test_name, uc2_flips.size(), model.tmr.corrections, pinup_events,
             rollbacks_seen - pinup_rollbacks_before, core_resets_seen - pinup_resets_before);
    if (model.tmr.corrections != 1) fail($sformatf("pinup: the model predicts %0d corrections, one wanted", model.tmr.corrections));
    if (pinup_events != 0) fail("pinup: an error event followed the upset");
    if (rollbacks_seen != pinup_rollbacks_before) fail("pinup: a rollback followed the upset");
    if (core_resets_seen != pinup_resets_before) fail("pinup: the upset ended in a core reset");
  endtask
