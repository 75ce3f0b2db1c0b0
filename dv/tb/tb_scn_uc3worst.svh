// Use case 3 through its longest path, with released AHB stores holding the drain

  // The program's region runs from its fence to the add that meets the stuck bit. The ALU flip
  // is fired only while the main core is in the region, so it waits for that add whatever runs
  // before it, as a stuck bit would that the other adds of the program never expose.
  logic [31:0] worst_lo;
  logic [31:0] worst_add;
  logic [31:0] worst_last_pc;
  longint worst_rewind_at[$];
  bit worst_rewind_rollback[$];
  longint worst_reset_at = -1;

  function automatic bit uc3worst_owns(string name);
    return name == "uc3_worst";
  endfunction

  // +drain_bound=N programs DRAIN_BOUND for a measurement of the path against it. Without it
  // the register keeps its reset value.
  task automatic uc3worst_configure();
    int unsigned drain_bound;
    if (!uc3worst_owns(test_name)) return;
    if ($value$plusargs("drain_bound=%d", drain_bound)) begin
      host_write(SafDrainBound, drain_bound);
      $display("uc3_worst: DRAIN_BOUND set to %0d", drain_bound);
    end
    host_write(SafInjEnable, 32'h1);
    ends_by_testbench = 1'b1;
    expect_store_drop = 1'b1;
    model.safe_store_drop = 1'b1;
    model.stuck_fault = 1'b1;
  endtask

  function automatic bit uc3worst_in_region();
    return worst_last_pc >= worst_lo && worst_last_pc <= worst_add;
  endfunction

  task automatic uc3worst_watch();
    forever begin
      @(posedge clk);
      if (core_reset) begin
        if (worst_reset_at < 0) worst_reset_at = cycle;
        worst_last_pc = '0;
        continue;
      end
      if (dut.main_out.retire.valid) worst_last_pc = dut.main_out.retire.pc;
      if (dut.rewind.valid) begin
        worst_rewind_at.push_back(cycle);
        worst_rewind_rollback.push_back(dut.rewind.rollback);
      end
    end
  endtask

  task automatic uc3worst_fire();
    host_write(SafInjSel, inj_sel(InjCoreMain, int'(INJ_ALU), 3, 0));
    while (!safe_mode) begin
      @(posedge clk);
      if (!core_reset && uc3worst_in_region()) begin
        if (stuck_start < 0) stuck_start = cycle;
        host_write(SafInjFire, 32'h1);
      end
    end
  endtask

  task automatic uc3worst_run(output bit handled);
    string path;
    int fd;
    handled = uc3worst_owns(test_name);
    if (!handled) return;
    if (!$value$plusargs("worst_region=%s", path)) begin
      fail("no +worst_region file with the region's first and last address");
      run_done = 1'b1;
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0 || $fscanf(fd, "%h %h", worst_lo, worst_add) != 2) begin
      fail($sformatf("cannot read the region's addresses from %s", path));
      run_done = 1'b1;
      return;
    end
    $fclose(fd);
    $display("uc3_worst: region %08h to the add at %08h", worst_lo, worst_add);
    fork
      uc3worst_watch();
      uc3worst_fire();
    join_none
    wait (safe_mode);
    repeat (20) @(posedge clk);
    run_done = 1'b1;
  endtask

  // The escalation checks, and the timeline from the first flag to the safe pattern
  task automatic uc3worst_finish();
    log_entry_t entries[$];
    log_entry_t logged[$];
    int unsigned drops[$];
    int unsigned lost;
    longint onset;
    if (!uc3worst_owns(test_name)) return;
    finish_escalation();
    read_fault_log(entries, lost);
    if (entries.size() == 0) return;
    onset = stamp_to_cycle(entries[0].stamp);
    foreach (entries[i]) begin
      $display("uc3_worst: +%0d %s", stamp_to_cycle(entries[i].stamp) - onset,
               entries[i].src.name());
    end
    foreach (worst_rewind_at[i]) begin
      $display("uc3_worst: +%0d %s rewind", worst_rewind_at[i] - onset,
               worst_rewind_rollback[i] ? "rollback" : "retry");
    end
    $display("uc3_worst: +%0d core reset, +%0d reboot, +%0d safe pattern", worst_reset_at - onset,
             core_reset_fall.size() > 0 ? core_reset_fall[0] - onset : -1, safe_rise - onset);
    if (core_reset_fall.size() != 1) fail("the ladder did not reach safe mode through one core reset");
    if (rollbacks_seen != 4) fail($sformatf("%0d rollbacks, the longest path takes four", rollbacks_seen));

    // Drop counts of the core reset and the safe-mode entry
    drops = scoreboard.reset_drops.find with (item != 0);
    logged = entries.find with (item.src == ERR_STORE_DROP);
    $display("MEASURE uc3_worst: %0d released AHB stores dropped at the core reset and %0d at the safe-mode entry",
             (scoreboard.reset_drops.size() > 0) ? scoreboard.reset_drops[0] : 0,
             (scoreboard.reset_drops.size() > 1) ? scoreboard.reset_drops[1] : 0);
    if (logged.size() != drops.size()) begin
      fail($sformatf("%0d ERR_STORE_DROP entries, the scoreboard dropped stores at %0d requests",
                     logged.size(), drops.size()));
    end
    foreach (logged[i]) begin
      if (i < drops.size() && logged[i].detail != drops[i]) begin
        fail($sformatf("ERR_STORE_DROP detail %0d, the scoreboard dropped %0d", logged[i].detail, drops[i]));
      end
    end
  endtask
