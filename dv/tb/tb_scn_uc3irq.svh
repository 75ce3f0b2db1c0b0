// Use case 3 with the safety interrupt on for every source

  localparam logic [31:0] Uc3IrqEvent = 32'h5AFE_1000;
  localparam logic [31:0] Uc3IrqAllSources = (32'h1 << NumErrSrc) - 1;
  localparam int unsigned Uc3IrqSafetySource = 4;
  localparam logic [31:0] Uc3IrqSafetyCause = 32'h8000_0010 + Uc3IrqSafetySource;

  // Report words of the program's safety handler
  localparam logic [31:0] Uc3IrqRuns = ReportAddr;
  localparam logic [31:0] Uc3IrqSticky = ReportAddr + 32'h4;
  localparam logic [31:0] Uc3IrqFill = ReportAddr + 32'h8;
  localparam logic [31:0] Uc3IrqInfo = ReportAddr + 32'hC;
  localparam logic [31:0] Uc3IrqDetail = ReportAddr + 32'h10;

  // Source, class and detail-bad flag of a log entry's first word
  localparam logic [31:0] Uc3IrqInfoMask = 32'h0000_871F;

  int unsigned uc3irq_entries_before;
  int unsigned uc3irq_entries_during;
  longint uc3irq_first_entry = -1;

  function automatic bit uc3irq_owns(string name);
    return name == "uc3_irq";
  endfunction

  task automatic uc3irq_configure();
    if (!uc3irq_owns(test_name)) return;
    host_write(SafInjEnable, 32'h1);
    ends_by_testbench = 1'b1;
    model.stuck_fault = 1'b1;
    model.irq_rule = 1'b1;
  endtask

  // Safety-handler entries before and after the stuck bit starts
  task automatic uc3irq_watch();
    forever begin
      @(posedge clk);
      if (!rst_n || core_reset || !dut.vret.valid || dut.vret.cls != CLS_IRQ) continue;
      if (dut.vret.cause != Uc3IrqSafetyCause) continue;
      if (stuck_start < 0) begin
        uc3irq_entries_before++;
      end else begin
        if (uc3irq_first_entry < 0) uc3irq_first_entry = cycle;
        uc3irq_entries_during++;
      end
    end
  endtask

  // One log-class event before the fault, which the handler must see in the log
  task automatic uc3irq_prefault();
    logic [31:0] value;
    wait_ahb_write(MarkerAddr, 32'h1);
    host_read(SafIrqEnable, value);
    if (value != Uc3IrqAllSources) fail($sformatf("IRQ_ENABLE reads %08h, not every source", value));
    host_read(VicBase + 32'h00C, value);
    if (!value[Uc3IrqSafetySource]) fail($sformatf("VIC ENABLE reads %08h, safety source off", value));
    repeat (1000) @(posedge clk);
    host_write(SafInjEvent, Uc3IrqEvent);
    model.raise(ERR_INJECT, Uc3IrqEvent, '1, cycle);
    wait_ahb_write(Uc3IrqRuns, 32'h1);
    repeat (50) @(posedge clk);
    if (ahb_word(Uc3IrqSticky) != (32'h1 << int'(ERR_INJECT))) begin
      fail($sformatf("the handler saw STICKY %08h", ahb_word(Uc3IrqSticky)));
    end
    if (ahb_word(Uc3IrqFill) != model.expected.size()) begin
      fail($sformatf("the handler read LOG_FILL %0d, the model predicts %0d", ahb_word(Uc3IrqFill),
                     model.expected.size()));
    end
    if ((ahb_word(Uc3IrqInfo) & Uc3IrqInfoMask) != ((32'(int'(ECLS_LOG)) << 8) | 32'(int'(ERR_INJECT)))) begin
      fail($sformatf("the handler read entry info %08h, expected ERR_INJECT of class 0",
                     ahb_word(Uc3IrqInfo)));
    end
    if (ahb_word(Uc3IrqDetail) != Uc3IrqEvent) begin
      fail($sformatf("the handler read detail %08h, expected %08h", ahb_word(Uc3IrqDetail), Uc3IrqEvent));
    end
  endtask

  task automatic uc3irq_run(output bit handled);
    handled = uc3irq_owns(test_name);
    if (!handled) return;
    fork
      run_fixed_sensors();
      uc3irq_watch();
    join_none
    uc3irq_prefault();
    repeat (6000) @(posedge clk);
    host_write(SafInjSel, inj_sel(InjCoreMain, int'(INJ_ALU), 3, 0));
    stuck_start = cycle;
    while (!safe_mode) host_write(SafInjFire, 32'h1);
    repeat (20) @(posedge clk);
    run_done = 1'b1;
  endtask

  task automatic uc3irq_finish();
    if (!uc3irq_owns(test_name)) return;
    finish_escalation();
    model.report_prediction();
    $display("MEASURE uc3_irq: %0d safety-handler entries before the fault, %0d after it began (first at cycle %0d), %0d rollbacks, %0d core resets",
             uc3irq_entries_before, uc3irq_entries_during, uc3irq_first_entry, rollbacks_seen,
             core_resets_seen);
    if (uc3irq_entries_before != 1) fail("the safety handler did not run once for the event before the fault");
    if (core_reset_fall.size() != 1) fail("the ladder did not reach safe mode through one core reset");
    if (rollbacks_seen != 2) fail($sformatf("%0d rollbacks before safe mode, the ladder takes two", rollbacks_seen));
  endtask
