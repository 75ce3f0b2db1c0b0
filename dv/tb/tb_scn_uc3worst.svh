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

  // With the load behind the add, each flag finds the load at the AHB port, where it takes at
  // least its 200 wait states. When no AHB read completes within the retry's wait for idle loads
  // (16 cycles from the flush), the flag must end in ERR_RETRY_LIMIT with no retry. The rollback
  // that follows waits for the same load, and when no read completes within its 255 cycles in
  // WAIT, it must end in ERR_CKPT_RESTORE. The model is told at the end of each wait, from what
  // the AHB pins showed, and a read that completes within a few cycles of either end leaves the
  // case undecided, which fails the test.
  localparam int unsigned RetryWaitCycles = 16;
  localparam int unsigned RestoreWaitCycles = 255;
  localparam int unsigned LoadJudgeSlack = 4;

  // One entry per flag. The request is 0 for a rung that asked for no rollback.
  longint load_flag_at[$];
  longint load_read_at[$];
  longint load_request_at[$];
  bit load_held[$];
  bit load_flag_judged[$];
  bit load_wait_judged[$];
  int unsigned load_restore_expired;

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

  // Flags, the first AHB read completed after each and the rollback request of its rung. The
  // flag's retry waits from the cycle after the flush, and the rollback's WAIT from the cycle
  // after the request.
  task automatic uc3load_watch();
    int unsigned reads_seen = ahb.read_count;
    forever begin
      @(posedge clk);
      if (ahb.read_count != reads_seen) begin
        reads_seen = ahb.read_count;
        foreach (load_read_at[i]) if (load_read_at[i] < 0) load_read_at[i] = cycle;
      end
      foreach (load_flag_at[i]) begin
        if (!load_flag_judged[i] && cycle >= load_flag_at[i] + 1 + RetryWaitCycles) begin
          load_flag_judged[i] = 1'b1;
          load_held[i] = load_read_at[i] < 0;
          if (load_held[i]) model.retry_wait_expired(cycle);
        end
        if (load_held[i] && load_request_at[i] < 0 && dut.rollback_req) load_request_at[i] = cycle;
        if (load_request_at[i] > 0 && !load_wait_judged[i] &&
            cycle >= load_request_at[i] + 1 + RestoreWaitCycles) begin
          load_wait_judged[i] = 1'b1;
          if (load_read_at[i] < 0) begin
            load_restore_expired++;
            model.restore_wait_expired(cycle);
          end
        end
      end
      if (rst_n && por_done && scoreboard.enable && !core_reset && dut.flag.valid) begin
        // A rung that ended without a rollback request (the budget spent) takes none later
        foreach (load_request_at[i]) if (load_request_at[i] < 0) load_request_at[i] = 0;
        load_flag_at.push_back(cycle);
        load_read_at.push_back(-1);
        load_request_at.push_back(-1);
        load_held.push_back(1'b0);
        load_flag_judged.push_back(1'b0);
        load_wait_judged.push_back(1'b0);
      end
    end
  endtask

  function automatic bit uc3load_near(longint seen, longint bound);
    return seen >= 0 && seen + LoadJudgeSlack >= bound && seen <= bound + LoadJudgeSlack;
  endfunction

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
      longint read = load_read_at[i];
      longint request = load_request_at[i];
      $display("%s: +%0d flag, rollback request %0s, next AHB read completed %0s", test_name,
               load_flag_at[i] - onset, request <= 0 ? "none" : $sformatf("+%0d", request - onset),
               read < 0 ? "never" : $sformatf("%0d cycles after the flag", read - load_flag_at[i]));
      if (!load_held[i]) fail($sformatf("case not reached: an AHB read completed within the retry's wait after the flag at cycle %0d",
                                        load_flag_at[i]));
      if (uc3load_near(read, load_flag_at[i] + 1 + RetryWaitCycles) ||
          (request > 0 && uc3load_near(read, request + 1 + RestoreWaitCycles))) begin
        fail($sformatf("undecided: the AHB read after the flag at cycle %0d completed at %0d, at the end of a wait",
                       load_flag_at[i], read));
      end
    end
    $display("%s: +%0d core reset, +%0d reboot, +%0d safe pattern", test_name, worst_reset_at - onset,
             core_reset_fall.size() > 0 ? core_reset_fall[0] - onset : -1, safe_rise - onset);
    if (core_reset_fall.size() != 1) fail("the ladder did not reach safe mode through one core reset");
    if (test_name inside {"uc3_worst", "uc3_ahb_load_alone"} && rollbacks_seen != 4) begin
      fail($sformatf("%0d rollbacks, the longest path takes four", rollbacks_seen));
    end
    if (uc3load_owns(test_name)) begin
      $display("MEASURE %s: %0d flags, %0d retry waits and %0d rollback waits expired, %0d retries, %0d rollbacks requested and %0d restored",
               test_name, load_flag_at.size(), model.wait_limits, load_restore_expired, model.retries, model.rollbacks,
               rollbacks_seen);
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
