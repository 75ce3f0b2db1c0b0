// Use case 3 through its longest path, with released AHB stores holding the drain, and with an
// AHB load behind the stuck add, after the same stores or alone on the bus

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
    return name inside {"uc3_worst", "uc3_ahb_load", "uc3_ahb_load_alone"};
  endfunction

  function automatic bit uc3load_owns(string name);
    return name inside {"uc3_ahb_load", "uc3_ahb_load_alone"};
  endfunction

  // With the load behind the add, each flag finds the load outstanding, at the AHB port or
  // queued behind the released stores. The model judges every retry's and rollback's wait from
  // the reads the pins left open (recovery_wait_watch), and a load from AHB memory holds none.
  longint load_flag_at[$];

  // +drain_bound=N programs DRAIN_BOUND for a measurement of the path against it. Without it
  // the register keeps its reset value.
  task automatic uc3worst_configure();
    int unsigned drain_bound;
    if (!uc3worst_owns(test_name)) return;
    if ($value$plusargs("drain_bound=%d", drain_bound)) begin
      host_write(SafDrainBound, drain_bound);
      $display("%s: DRAIN_BOUND set to %0d", test_name, drain_bound);
    end
    host_write(SafInjEnable, 32'h1);
    ends_by_testbench = 1'b1;
    model.stuck_fault = 1'b1;
    // Without the twelve stores no released store waits at the core reset or at safe mode
    if (test_name != "uc3_ahb_load_alone") begin
      expect_store_drop = 1'b1;
      model.safe_store_drop = 1'b1;
    end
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

  task automatic uc3load_watch();
    forever begin
      @(posedge clk);
      if (rst_n && por_done && scoreboard.enable && !core_reset && dut.flag.valid) load_flag_at.push_back(cycle);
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
    $display("%s: region %08h to the add at %08h", test_name, worst_lo, worst_add);
    fork
      uc3worst_watch();
      uc3worst_fire();
    join_none
    if (uc3load_owns(test_name)) begin
      fork
        uc3load_watch();
        recovery_wait_watch();
      join_none
    end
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
      $display("%s: +%0d %s", test_name, stamp_to_cycle(entries[i].stamp) - onset,
               entries[i].src.name());
    end
    foreach (worst_rewind_at[i]) begin
      $display("%s: +%0d %s rewind", test_name, worst_rewind_at[i] - onset,
               worst_rewind_rollback[i] ? "rollback" : "retry");
    end
    foreach (load_flag_at[i]) begin
      string text;
      bit outstanding = mem_load_outstanding(load_flag_at[i], onset, text);
      $display("%s: +%0d flag, %s", test_name, load_flag_at[i] - onset, text);
      if (i == 0 && !outstanding) fail("case not reached: the AHB memory load was not outstanding at the first flag");
    end
    $display("%s: +%0d core reset, +%0d reboot, +%0d safe pattern", test_name, worst_reset_at - onset,
             core_reset_fall.size() > 0 ? core_reset_fall[0] - onset : -1, safe_rise - onset);
    if (core_reset_fall.size() != 1) fail("the ladder did not reach safe mode through one core reset");
    if (rollbacks_seen != 4) begin
      fail($sformatf("%0d rollbacks, the longest path takes four", rollbacks_seen));
    end
    if (uc3load_owns(test_name)) begin
      $display("MEASURE %s: %0d flags, %0d retry waits and %0d rollback waits expired, %0d retries, %0d rollbacks requested and %0d restored",
               test_name, load_flag_at.size(), retry_waits_expired, restore_waits_expired, model.retries,
               model.rollbacks, rollbacks_seen);
      if (rollbacks_seen != model.rollbacks) begin
        fail($sformatf("%0d rollbacks restored, the model orders %0d", rollbacks_seen, model.rollbacks));
      end
      if (load_flag_at.size() == 0) fail("no residue flag seen");
    end

    // Drop counts of the core reset and the safe-mode entry
    drops = scoreboard.reset_drops.find with (item != 0);
    logged = entries.find with (item.src == ERR_STORE_DROP);
    $display("MEASURE %s: %0d released AHB stores dropped at the core reset and %0d at the safe-mode entry", test_name,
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
