// A retry and a rollback over an AHB memory load queued behind released stores

  // Retry and rollback over an AHB memory load. The program (ahb_load_recovery) runs the
  // use-case-3 region with the load behind its add between two wheel releases. Both tests take
  // the bus setting of uc3_worst. The fault-free run (+ahb_load_clean) writes the streams that
  // the upset runs compare with.
  localparam int unsigned AhbLoadSettle = 6000;

  longint ahbload_fire_at = -1;
  longint ahbload_flag_at = -1;
  longint ahbload_event_at = -1;
  longint ahbload_rewind_at[$];
  bit ahbload_rewind_rollback[$];
  bit ahbload_clean;
  int unsigned ahbload_resets_before;
  int unsigned ahbload_rollbacks_before;
  int unsigned ahbload_writes_at_onset;
  logic [31:0] ahbload_lo;
  logic [31:0] ahbload_add;
  logic [31:0] ahbload_last_pc;

  function automatic bit ahbload_owns(string name);
    return name inside {"ahb_load_retry", "ahb_load_rollback"};
  endfunction

  task automatic ahbload_configure();
    if (!ahbload_owns(test_name)) return;
    ahbload_clean = $test$plusargs("ahb_load_clean");
    host_write(SafInjEnable, 32'h1);
    if (test_name == "ahb_load_rollback") set_class(ERR_INJECT, int'(ECLS_ROLLBACK));
  endtask

  task automatic ahbload_watch();
    forever begin
      @(posedge clk);
      if (core_reset) continue;
      if (dut.main_out.retire.valid) ahbload_last_pc = dut.main_out.retire.pc;
      if (rst_n && por_done && scoreboard.enable && dut.flag.valid && ahbload_flag_at < 0) begin
        ahbload_flag_at = cycle;
        if (test_name == "ahb_load_retry") ahbload_writes_at_onset = ahb.writes.size();
      end
      if (dut.rewind.valid) begin
        ahbload_rewind_at.push_back(cycle);
        ahbload_rewind_rollback.push_back(dut.rewind.rollback);
      end
    end
  endtask

  function automatic bit ahbload_in_region();
    return ahbload_last_pc >= ahbload_lo && ahbload_last_pc <= ahbload_add;
  endfunction

  // One ALU flip, fired once the main core is in the region, so that the add takes it. The
  // region does not use the ALU before the add.
  task automatic ahbload_fire_retry();
    host_write(SafInjSel, inj_sel(InjCoreMain, int'(INJ_ALU), 3, 0));
    do @(posedge clk); while (core_reset || !ahbload_in_region());
    ahbload_fire_at = cycle;
    host_write(SafInjFire, 32'h1);
    model.inject_result();
  endtask

  // A rollback-class event while the load waits behind the stores. The event is raised a little
  // after the load leaves the core, so that the load is still queued behind the released stores
  // whatever the design's exact issue cycle.
  localparam int unsigned AhbLoadEventDelay = 40;

  task automatic ahbload_fire_rollback();
    int unsigned loads_before = mem_load_issued.size();
    do @(posedge clk); while (mem_load_issued.size() == loads_before);
    repeat (AhbLoadEventDelay) @(posedge clk);
    ahbload_event_at = cycle;
    ahbload_writes_at_onset = ahb.writes.size();
    host_write(SafInjEvent, 32'hA4B1_0AD0);
    model.raise(ERR_INJECT, 32'hA4B1_0AD0, '1, cycle);
  endtask

  task automatic ahbload_run(output bit handled);
    string path;
    string wheel_path;
    string ahb_path;
    int fd;
    handled = ahbload_owns(test_name);
    if (!handled) return;
    if (!$value$plusargs("worst_region=%s", path)) begin
      fail("no +worst_region file with the region's first and last address");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0 || $fscanf(fd, "%h %h", ahbload_lo, ahbload_add) != 2) begin
      fail($sformatf("cannot read the region's addresses from %s", path));
      return;
    end
    $fclose(fd);
    if (!ahbload_clean) begin
      if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
        uc2_read_golden(wheel_path, ahb_path);
      end else begin
        fail("no fault-free wheel and AHB streams to compare with");
      end
    end
    ahbload_resets_before = core_resets_seen;
    ahbload_rollbacks_before = rollbacks_seen;
    fork
      recovery_wait_watch();
      ahbload_watch();
    join_none
    if (!ahbload_clean) begin
      if (test_name == "ahb_load_retry") ahbload_fire_retry();
      else ahbload_fire_rollback();
    end
    wait (ahb.mailbox_written);
  endtask

  task automatic ahbload_finish();
    log_entry_t entries[$];
    string path;
    string seen;
    string text;
    longint onset;
    longint rollback_at = -1;
    int unsigned retries_seen = 0;
    int unsigned rollbacks = 0;
    string onset_name;
    if (!ahbload_owns(test_name)) return;
    if (test_name == "ahb_load_retry") onset_name = "flag";
    else onset_name = "event";
    repeat (AhbLoadSettle) @(posedge clk);
    if ($value$plusargs("stream_out=%s", path)) write_stream(path);
    if ($value$plusargs("ahb_out=%s", path)) uc2_write_ahb(path);
    foreach (ahbload_rewind_at[i]) begin
      if (ahbload_rewind_rollback[i]) begin
        rollbacks++;
        if (rollback_at < 0) rollback_at = ahbload_rewind_at[i];
      end else begin
        retries_seen++;
      end
    end
    onset = (test_name == "ahb_load_retry") ? ahbload_flag_at : ahbload_event_at;
    $display("MEASURE %s: %0d retries, %0d rollbacks, %0d core resets, %0d AHB writes done at the %s",
             test_name, retries_seen, rollbacks, core_resets_seen - ahbload_resets_before,
             ahbload_writes_at_onset, onset_name);
    if (!ahbload_clean) begin
      if (onset < 0) begin
        fail($sformatf("no %s seen", onset_name));
      end else begin
        // The load must be outstanding at the flag or the event, and at the rewind that follows
        bit at_onset = mem_load_outstanding(onset, onset, text);
        $display("%s: %s at +0: %s", test_name, onset_name, text);
        if (!at_onset) fail("case not reached: the AHB memory load was not outstanding at the onset");
        foreach (ahbload_rewind_at[i]) begin
          bit at_rewind = mem_load_outstanding(ahbload_rewind_at[i], onset, text);
          $display("%s: %s rewind at +%0d: %s", test_name, rewind_name(ahbload_rewind_rollback[i]),
                   ahbload_rewind_at[i] - onset, text);
          if (i == 0 && !at_rewind) fail("case not reached: the AHB memory load was answered before the first rewind");
        end
      end
      if (test_name == "ahb_load_retry") begin
        if (ahbload_fire_at < 0) fail("the flip was never fired");
        if (retries_seen != 1) fail($sformatf("%0d retries, one flip gives one", retries_seen));
        if (rollbacks != 0) fail($sformatf("%0d rollbacks after one transient flip", rollbacks));
      end else begin
        if (rollbacks != 1) fail($sformatf("%0d rollbacks after one rollback-class event", rollbacks));
        if (retries_seen != 0) fail($sformatf("%0d retries with no flip planted", retries_seen));
      end
      if (rollbacks_seen - ahbload_rollbacks_before != model.rollbacks) begin
        fail($sformatf("%0d rollbacks restored, the model orders %0d", rollbacks_seen - ahbload_rollbacks_before,
                       model.rollbacks));
      end
      if (uc2_have_golden) begin
        seen = uc2_difference(1'b1);
        if (seen != "") fail($sformatf("streams differ from the fault-free run: %s", seen));
      end
    end else if (ahbload_rewind_at.size() != 0) begin
      fail("rewind in the fault-free run");
    end
    if (core_resets_seen != ahbload_resets_before) fail("core reset during the run");
    if (model.core_resets != 0) fail($sformatf("the model orders %0d core resets", model.core_resets));
    check_wheel_streams();
    check_fault_log(entries);
    if (first_entry(entries, ERR_CKPT_RESTORE) >= 0) fail("ERR_CKPT_RESTORE logged");
  endtask
