// A rollback over a slow AHB device read, on the bus or queued behind released stores

  // The program (slow_read, slow_read_queued) reads the popping device at SlowReadAddr twelve
  // times and stores each running sum to AHB memory. A rollback-class event through INJ_EVENT
  // comes while one read is outstanding. The rollback must wait for that read's answer or its
  // timeout, log it, and complete, and the re-executed load must take the logged value.
  localparam logic [31:0] SlowReadAddr = 32'h8000_1000;
  localparam logic [31:0] SlowReadSums = 32'h4000_0200;
  localparam int unsigned SlowReadCount = 12;
  localparam int unsigned SlowReadTimeoutCount = 4;
  localparam logic [31:0] SlowReadEvent = 32'h510A_0D00;

  int unsigned slowread_target = 3;
  int unsigned slowread_delay = 100;
  int unsigned slowread_timeout = 1000;
  int unsigned slowread_wait = 600;
  longint slowread_event_at = -1;
  longint slowread_phase_at = -1;
  int unsigned slowread_pops_at_event;
  int unsigned slowread_phases_at_event;
  int unsigned slowread_resets_before;
  int unsigned slowread_rollbacks_before;
  bit slowread_started;

  function automatic bit slowread_owns(string name);
    return name inside {"slow_read", "slow_read_queued", "slow_read_timeout"};
  endfunction

  task automatic slowread_configure();
    if (!slowread_owns(test_name)) return;
    void'($value$plusargs("slow_target=%d", slowread_target));
    void'($value$plusargs("slow_delay=%d", slowread_delay));
    void'($value$plusargs("slow_timeout=%d", slowread_timeout));
    void'($value$plusargs("slow_wait=%d", slowread_wait));
    ahb.fifo_addr = SlowReadAddr;
    ahb.slow_read_addr = SlowReadAddr;
    ahb.slow_read_wait = slowread_wait;
    host_write(SysAhbTimeout, slowread_timeout);
    host_write(SafInjEnable, 32'h1);
    set_class(ERR_INJECT, int'(ECLS_ROLLBACK));
  endtask

  // Address phases of the device reads that the subordinate took
  int unsigned slowread_phases;
  always @(posedge clk) begin
    if (rst_n && slowread_started && hready && htrans[1] && !hwrite && haddr[31:2] == SlowReadAddr[31:2]) begin
      slowread_phases++;
      slowread_phase_at = cycle;
    end
  end

  // Every timeout goes to the model, which orders the log with it. Its count and detail are
  // checked at the end.
  int unsigned slowread_timeouts;
  logic [31:0] slowread_timeout_detail[$];
  always @(posedge clk) begin
    if (rst_n && slowread_started && dut.err_events[ERR_AHB_TIMEOUT].valid) begin
      slowread_timeouts++;
      slowread_timeout_detail.push_back(dut.err_events[ERR_AHB_TIMEOUT].detail);
      model.ahb_timeout(dut.err_events[ERR_AHB_TIMEOUT].detail, cycle);
    end
  end

  // On the bus: the event comes slowread_delay cycles into the data phase of read
  // slowread_target. Queued: the event comes slowread_delay cycles after the core's load of
  // read slowread_target leaves the core, while the read still waits behind the stores.
  task automatic slowread_fire();
    if (test_name == "slow_read_queued") begin
      int unsigned loads = 0;
      forever begin
        @(posedge clk);
        if (!core_reset && dut.main_out.dreq.valid && dut.main_in.dreq_ready && !dut.main_out.dreq.write &&
            dut.main_out.dreq.addr[31:2] == SlowReadAddr[31:2]) begin
          loads++;
          if (loads == slowread_target) break;
        end
      end
    end else begin
      wait (slowread_phases == slowread_target);
      @(posedge clk);
    end
    repeat (slowread_delay) @(posedge clk);
    slowread_event_at = cycle;
    slowread_pops_at_event = ahb.fifo_pops;
    slowread_phases_at_event = slowread_phases;
    host_write(SafInjEvent, SlowReadEvent);
    model.raise(ERR_INJECT, SlowReadEvent, '1, cycle);
  endtask

  task automatic slowread_run(output bit handled);
    handled = slowread_owns(test_name);
    if (!handled) return;
    slowread_resets_before = core_resets_seen;
    slowread_rollbacks_before = rollbacks_seen;
    slowread_started = 1'b1;
    slowread_fire();
    wait (ahb.mailbox_written);
  endtask

  // Each architectural read pops the device once, and sum k is the sum of pops 0 to k
  function automatic void slowread_check_sums();
    logic [31:0] sum = 0;
    logic [31:0] value;
    if (ahb.fifo_pops != SlowReadCount) begin
      fail($sformatf("device popped %0d times for %0d loads", ahb.fifo_pops, SlowReadCount));
    end
    for (int k = 0; k < SlowReadCount; k++) begin
      int writes = 0;
      sum += 32'hF1F0_0000 + k;
      foreach (ahb.writes[i]) if (ahb.writes[i].addr == SlowReadSums + 4 * k) writes++;
      value = ahb_word(SlowReadSums + 4 * k);
      if (value != sum) fail($sformatf("sum %0d reads %08h, expected %08h", k, value, sum));
      if (writes != 1) fail($sformatf("sum %0d written %0d times", k, writes));
    end
  endfunction

  task automatic slowread_finish();
    log_entry_t entries[$];
    if (!slowread_owns(test_name)) return;
    $display("MEASURE %s: event at cycle %0d, %0d device pops then, read %0d address phase at %0d, %0d pops for %0d loads, %0d rollbacks, %0d core resets",
             test_name, slowread_event_at, slowread_pops_at_event, slowread_phases, slowread_phase_at,
             ahb.fifo_pops, (test_name == "slow_read_timeout") ? SlowReadTimeoutCount : SlowReadCount, rollbacks_seen - slowread_rollbacks_before,
             core_resets_seen - slowread_resets_before);
    if (slowread_event_at < 0) fail("no event raised");

    // The read must still be unanswered at the event
    if (test_name == "slow_read_queued") begin
      if (slowread_phases_at_event != slowread_target - 1) begin
        fail($sformatf("case not reached: %0d device address phases at the event, read %0d not queued",
                       slowread_phases_at_event, slowread_target));
      end
    end else if (slowread_pops_at_event != slowread_target - 1) begin
      fail($sformatf("case not reached: %0d pops at the event, read %0d not in its data phase",
                     slowread_pops_at_event, slowread_target));
    end

    // A timed-out read still pops the device once when its data phase ends, and the program
    // checks its own faults
    if (test_name == "slow_read_timeout") begin
      if (ahb.fifo_pops != SlowReadTimeoutCount) begin
        fail($sformatf("device popped %0d times for %0d loads", ahb.fifo_pops, SlowReadTimeoutCount));
      end
      if (slowread_timeouts != SlowReadTimeoutCount) begin
        fail($sformatf("%0d ERR_AHB_TIMEOUT events for %0d timed-out reads", slowread_timeouts,
                       SlowReadTimeoutCount));
      end
      foreach (slowread_timeout_detail[i]) begin
        if (slowread_timeout_detail[i] != SlowReadAddr) begin
          fail($sformatf("ERR_AHB_TIMEOUT detail %08h", slowread_timeout_detail[i]));
        end
      end
      if (ahb_word(ReportAddr) != SlowReadTimeoutCount) begin
        fail($sformatf("program counted %0d load faults", ahb_word(ReportAddr)));
      end
    end else begin
      slowread_check_sums();
    end

    // One rollback, no core reset, no safe mode
    if (rollbacks_seen - slowread_rollbacks_before != 1) begin
      fail($sformatf("%0d rollbacks after one rollback-class event", rollbacks_seen - slowread_rollbacks_before));
    end
    if (core_resets_seen != slowread_resets_before) fail("core reset during the run");
    if (safe_rise >= 0) fail("safe mode entered");
    check_counter(SysRollbacks, 1, "SYS.ROLLBACKS");
    check_counter(SysCoreResets, 0, "SYS.CORE_RESETS");
    check_fault_log(entries);
    if (first_entry(entries, ERR_CKPT_RESTORE) >= 0) begin
      fail($sformatf("ERR_CKPT_RESTORE logged, detail %08h",
                     entries[first_entry(entries, ERR_CKPT_RESTORE)].detail));
    end
    if (first_entry(entries, ERR_ROLLBACK_FAIL) >= 0) fail("ERR_ROLLBACK_FAIL logged");
  endtask
