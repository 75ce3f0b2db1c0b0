// Two upsets in one ladder window, and the same pair with the second after the window closed

  // The first upset, a checker x26 bit, lies latent until the next control step reads x26 and
  // is rolled back there. The second, a main-core minstret bit, lands either before the first
  // commit after that rollback, which is the second rollback to the same checkpoint and still
  // within the ladder's budget of two, or after it, which is a new single error. Both cost a
  // rollback only. The core-reset path below serves pairs whose second error spends the budget.
  typedef struct {
    err_src_e    events[$];
    int unsigned rollbacks;
    int unsigned core_resets;
    int unsigned missing_steps;
    bit          before_commit;
  } dbl_expect_t;

  dbl_expect_t dbl_expect;

  // Fault-free streams: the run of the same program, and a longer run of the same control law
  // for the steps that a rebooted program sends after the first run would have ended
  shortint dbl_golden_wheel[NumWheel][$];
  shortint dbl_long_wheel[NumWheel][$];
  logic [31:0] dbl_golden_ahb[$][3];

  int unsigned dbl_resets_before;
  longint dbl_rollback_cycle[$];
  longint dbl_restart_cycle = -1;
  longint dbl_commit_after_rollback = -1;
  longint dbl_reset_cycle = -1;
  longint dbl_release_cycle = -1;
  int unsigned dbl_frames_at_reset[NumWheel];
  int unsigned dbl_mismatches_at_reset;
  int unsigned dbl_verified_after_reboot;

  function automatic bit dbl_owns(string name);
    return name inside {"double_upset_reset", "double_upset_late"};
  endfunction

  // The late case's second flip lands 250 cycles later than the reset case's, at cycle 40,521,
  // which is after the first commit that follows the rollback (40,412)
  function automatic void dbl_plan_of(string name);
    case (name)
      "double_upset_reset": begin
        replay_plan = '{'{"checker", "u_regfile.regs_q", 862, 4, 187},
                        '{"main", "u_csr.state_q", 16, 5, 199}};
        dbl_expect = '{events: '{ERR_LOCKSTEP, ERR_LOCKSTEP}, rollbacks: 2, core_resets: 0,
                       missing_steps: 0, before_commit: 1'b1};
      end
      "double_upset_late": begin
        replay_plan = '{'{"checker", "u_regfile.regs_q", 862, 4, 187},
                        '{"main", "u_csr.state_q", 16, 5, 449}};
        dbl_expect = '{events: '{ERR_LOCKSTEP, ERR_LOCKSTEP}, rollbacks: 2, core_resets: 0,
                       missing_steps: 0, before_commit: 1'b0};
      end
      default: replay_plan = {};
    endcase
  endfunction

  task automatic dbl_read_wheels(string path, output shortint streams[NumWheel][$]);
    int fd;
    int w;
    int value;
    foreach (streams[w]) streams[w].delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("no fault-free wheel stream in %s", path));
      return;
    end
    while ($fscanf(fd, "%d %d", w, value) == 2) streams[w].push_back(shortint'(value));
    $fclose(fd);
    for (int w = 0; w < NumWheel; w++) begin
      if (streams[w].size() == 0) fail($sformatf("wheel %0d has no frame in %s", w, path));
    end
  endtask

  task automatic dbl_read_ahb(string path);
    int fd;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] strb;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("no fault-free AHB writes in %s", path));
      return;
    end
    while ($fscanf(fd, "%h %h %h", addr, data, strb) == 3) dbl_golden_ahb.push_back('{addr, data, strb});
    $fclose(fd);
    if (dbl_golden_ahb.size() == 0) fail($sformatf("no AHB write in %s", path));
  endtask

  // The longer run must agree with the program's own run over the steps they share
  task automatic dbl_read_golden();
    string path;
    if ($value$plusargs("stream_in=%s", path)) dbl_read_wheels(path, dbl_golden_wheel);
    else fail("no fault-free wheel stream to compare with");
    if ($value$plusargs("ahb_in=%s", path)) dbl_read_ahb(path);
    else fail("no fault-free AHB writes to compare with");
    if (dbl_expect.core_resets == 0) return;
    if ($value$plusargs("stream_long=%s", path)) dbl_read_wheels(path, dbl_long_wheel);
    else fail("no longer fault-free wheel stream for the steps after the reboot");
    for (int w = 0; w < NumWheel; w++) begin
      if (dbl_long_wheel[w].size() <= dbl_golden_wheel[w].size()) begin
        fail($sformatf("the longer fault-free run sends wheel %0d only %0d frames", w,
                       dbl_long_wheel[w].size()));
      end
      for (int i = 0; i < dbl_golden_wheel[w].size(); i++) begin
        if (i < dbl_long_wheel[w].size() && dbl_long_wheel[w][i] != dbl_golden_wheel[w][i]) begin
          fail($sformatf("wheel %0d frame %0d: the longer fault-free run sends %0d, the program's own %0d",
                         w, i, dbl_long_wheel[w][i], dbl_golden_wheel[w][i]));
        end
      end
    end
  endtask

  // Error events into the recovery model. The lockstep detail depends on which compare sees the
  // difference first, which the flip alone does not fix, so the model leaves it open.
  task automatic dbl_monitor();
    forever begin
      @(posedge clk);
      if (rst_n && por_done && scoreboard.enable && !core_reset) begin
        for (int s = 0; s < NumErrSrc; s++) begin
          err_src_e src = err_src_e'(s);
          if (dut.err_events[s].valid && src != ERR_RESIDUE) begin
            model.raise(src, '0, '0, cycle);
            $display("dbl: %s detail %08h at cycle %0d", src.name(), dut.err_events[s].detail, cycle);
          end
        end
        if (dut.rewind.valid && dut.rewind.rollback) begin
          dbl_rollback_cycle.push_back(cycle);
          $display("dbl: rollback at cycle %0d", cycle);
        end

        // Commits before the restart belong to the discarded epochs, as in the model
        if (dut.vret.valid && dbl_rollback_cycle.size() > 0 && dbl_restart_cycle < 0) begin
          dbl_restart_cycle = cycle;
        end
        if (dut.commit.valid && dbl_restart_cycle >= 0 && dbl_commit_after_rollback < 0 &&
            dbl_reset_cycle < 0) begin
          dbl_commit_after_rollback = cycle;
          $display("dbl: first commit after the rollback at cycle %0d", cycle);
        end
        if (dut.vret.valid && dbl_release_cycle >= 0) dbl_verified_after_reboot++;
      end
    end
  endtask

  // Mismatches the scoreboard still holds at a core reset are counted here for the report. The
  // scoreboard fails the test on each of them as well.
  task automatic dbl_reset_watch();
    @(posedge core_reset);
    dbl_reset_cycle = cycle;
    dbl_mismatches_at_reset = scoreboard.pending.size();
    for (int w = 0; w < NumWheel; w++) begin
      shortint seen[$];
      wheel_commands(w, seen);
      dbl_frames_at_reset[w] = seen.size();
    end
    $display("dbl: core reset at cycle %0d, %0d wheel 0 frames sent", cycle, dbl_frames_at_reset[0]);
    @(negedge core_reset);
    dbl_release_cycle = cycle;
    $display("dbl: core complex released at cycle %0d", cycle);
  endtask

  task automatic scenario_dbl();
    dbl_read_golden();
    foreach (replay_plan[i]) begin
      int unsigned bit_number;
      bit found;
      replay_find(replay_plan[i], bit_number, found);
      if (!found) begin
        fail($sformatf("dbl: no bit %0d of %s in the %s core's flop list", replay_plan[i].bit_index,
                       replay_plan[i].flop, replay_plan[i].unit));
        return;
      end
      replay_population.push_back(bit_number);
    end
    dbl_resets_before = core_resets_seen;
    fork
      run_fixed_sensors();
      dbl_monitor();
      dbl_reset_watch();
    join_none
    foreach (replay_plan[i]) replay_plant(i);
    wait (ahb.mailbox_written);
  endtask

  // Without a core reset the frames must be the fault-free run's. The rebooted program counts
  // its steps from zero again and sends a whole run's frames, so after a core reset they must
  // be the longer fault-free run's with at most one step left out, the same for every wheel,
  // and none left out before the frames sent ahead of the reset. A frame that no such step
  // explains is one the fault-free run does not send at that step.
  function automatic void dbl_check_wheels();
    shortint seen[NumWheel][$];
    int unsigned first = 0;
    int lost = -2;
    for (int w = 0; w < NumWheel; w++) begin
      wheel_commands(w, seen[w]);
      if (wheel_crc_errors(w) != 0) fail($sformatf("wheel %0d saw %0d bad CRCs", w, wheel_crc_errors(w)));
      if (dbl_frames_at_reset[w] > first) first = dbl_frames_at_reset[w];
    end

    if (dbl_reset_cycle < 0) begin
      lost = -1;
      for (int w = 0; w < NumWheel; w++) if (seen[w] != dbl_golden_wheel[w]) lost = -2;
    end else begin
      bit complete = 1'b1;
      for (int w = 0; w < NumWheel; w++) begin
        if (seen[w].size() != dbl_frames_at_reset[w] + dbl_golden_wheel[w].size()) complete = 1'b0;
      end
      if (!complete) fail("the rebooted program did not send a whole run's frames");

      // Lost step, or -1 for none
      for (int step = -1; step <= int'(dbl_long_wheel[0].size()) && lost < -1 && complete; step++) begin
        bit fits = (step < 0) || (step >= int'(first) && dbl_expect.missing_steps > 0);
        for (int w = 0; w < NumWheel && fits; w++) begin
          for (int i = 0; i < seen[w].size(); i++) begin
            int unsigned place = (step < 0 || i < step) ? i : i + 1;
            if (place >= dbl_long_wheel[w].size() || seen[w][i] != dbl_long_wheel[w][place]) fits = 1'b0;
          end
        end
        if (fits) lost = step;
      end
    end

    if (lost == -1) begin
      $display("MEASURE %s: wheel streams equal to the fault-free run", test_name);
    end else if (lost >= 0) begin
      string commands = "";
      for (int w = 0; w < NumWheel; w++) commands = {commands, $sformatf(" %0d", dbl_long_wheel[w][lost])};
      $display("MEASURE %s: wheel streams equal to the fault-free run without step %0d (frame %0d, commands%s), %0d frames per wheel before the core reset",
               test_name, lost, lost, commands, first);
    end else begin
      for (int w = 0; w < NumWheel; w++) begin
        string text = "";
        shortint reference[$];
        if (dbl_reset_cycle < 0) reference = dbl_golden_wheel[w];
        else reference = dbl_long_wheel[w];
        for (int i = 0; i < seen[w].size(); i++) text = {text, $sformatf(" %0d", seen[w][i])};
        $display("dbl: wheel %0d frames%s", w, text);
        text = "";
        foreach (reference[i]) text = {text, $sformatf(" %0d", reference[i])};
        $display("dbl: wheel %0d fault-free%s", w, text);
      end
      fail($sformatf("wheel streams are not the fault-free ones with at most %0d step(s) lost after the first %0d frames",
                     dbl_expect.missing_steps, first));
    end
  endfunction

  // The control law writes the AHB only for its result, so a lost step loses no AHB write
  function automatic void dbl_check_ahb();
    if (ahb.writes.size() != dbl_golden_ahb.size()) begin
      fail($sformatf("%0d AHB writes, the fault-free run makes %0d", ahb.writes.size(), dbl_golden_ahb.size()));
    end
    foreach (ahb.writes[i]) begin
      if (i >= dbl_golden_ahb.size()) break;
      if (ahb.writes[i].addr != dbl_golden_ahb[i][0] || ahb.writes[i].data != dbl_golden_ahb[i][1] ||
          32'(ahb.writes[i].strb) != dbl_golden_ahb[i][2]) begin
        fail($sformatf("AHB write %0d %08h=%08h (%b), fault-free %08h=%08h", i, ahb.writes[i].addr,
                       ahb.writes[i].data, ahb.writes[i].strb, dbl_golden_ahb[i][0], dbl_golden_ahb[i][1]));
      end
    end
  endfunction

  // Sources the model was fed and the entries it predicts must be the ladder's sequence for
  // these two flips, and the log must hold exactly that, the rollback failure with its detail
  task automatic dbl_check_log();
    log_entry_t entries[$];
    log_entry_t kept[$];
    int unsigned lost;
    int unsigned residues;
    string want = "";
    string predicted = "";
    string logged = "";
    foreach (dbl_expect.events[i]) want = {want, " ", dbl_expect.events[i].name()};
    foreach (model.expected[i]) predicted = {predicted, " ", model.expected[i].src.name()};
    if (predicted != want) fail($sformatf("the model predicts%s, the ladder demands%s", predicted, want));

    read_fault_log(entries, lost);
    model.significant(entries, kept, residues);
    foreach (entries[i]) logged = {logged, " ", entries[i].src.name()};
    if (logged != want) fail($sformatf("fault log holds%s, the ladder demands%s", logged, want));
    if (lost != 0) fail($sformatf("LOG_LOST reads %0d", lost));
    foreach (kept[i]) begin
      if (kept[i].src == ERR_ROLLBACK_FAIL && kept[i].detail != FailNoCommit) begin
        fail($sformatf("ERR_ROLLBACK_FAIL detail %08h, the model predicts %08h (no commit since the rollback)",
                       kept[i].detail, FailNoCommit));
      end
    end
  endtask

  task automatic dbl_check();
    longint second_flip;
    finish_uc2();
    dbl_check_log();
    dbl_check_wheels();
    dbl_check_ahb();

    // The case must be the one it claims: the second flip before or after the first commit
    // that follows the rollback
    if (uc2_flips.size() == 2 && dbl_rollback_cycle.size() > 0) begin
      second_flip = uc2_flips[1].flip_cycle;
      $display("MEASURE %s: second flip %0d cycles after the rollback, %s", test_name,
               second_flip - dbl_rollback_cycle[0], (dbl_commit_after_rollback < 0) ?
               "no commit after it before the core reset" :
               $sformatf("first commit after it at cycle %0d", dbl_commit_after_rollback));
      if (second_flip < dbl_rollback_cycle[0]) fail("the second flip came before the first rollback");
      if (dbl_expect.before_commit && dbl_commit_after_rollback >= 0 &&
          dbl_commit_after_rollback < second_flip) begin
        fail("the second flip came after the first commit that followed the rollback");
      end
      if (!dbl_expect.before_commit && (dbl_commit_after_rollback < 0 || dbl_commit_after_rollback > second_flip)) begin
        fail("the second flip came before the first commit that followed the rollback");
      end
    end else begin
      fail($sformatf("%0d flips and %0d rollbacks, the case needs both flips and a rollback",
                     uc2_flips.size(), dbl_rollback_cycle.size()));
    end

    // Ladder outcome against the model
    $display("MEASURE %s: %0d rollbacks, %0d core resets, %0d safe-mode entries (model %0d, %0d, %0d)",
             test_name, rollbacks_seen, core_resets_seen - dbl_resets_before, safe_rise >= 0,
             model.rollbacks, model.core_resets, model.safe_entries);
    if (model.rollbacks != dbl_expect.rollbacks || model.core_resets != dbl_expect.core_resets) begin
      fail($sformatf("the model orders %0d rollbacks and %0d core resets, the ladder demands %0d and %0d",
                     model.rollbacks, model.core_resets, dbl_expect.rollbacks, dbl_expect.core_resets));
    end
    if (rollbacks_seen != model.rollbacks) fail($sformatf("%0d rollbacks on the rewind stream", rollbacks_seen));
    if (core_resets_seen - dbl_resets_before != model.core_resets) begin
      fail($sformatf("%0d core resets", core_resets_seen - dbl_resets_before));
    end
    if (model.safe_entries != 0 || safe_rise >= 0 || safe_mode) fail("safe mode entered");
    check_counter(SysRollbacks, model.rollbacks, "SYS.ROLLBACKS");
    check_counter(SysCoreResets, model.core_resets, "SYS.CORE_RESETS");

    // Verified stream against the reference model up to the reset and after the reboot
    if (dbl_reset_cycle >= 0) begin
      $display("MEASURE %s: %0d mismatches held at the core reset, %0d retires verified after the reboot",
               test_name, dbl_mismatches_at_reset, dbl_verified_after_reboot);
      if (dbl_mismatches_at_reset != 0) fail("verified retires differed from the reference model before the core reset");
      if (dbl_release_cycle < 0 || dbl_verified_after_reboot == 0) fail("no verified retire after the reboot");
    end
    if (scoreboard.core_resets != model.core_resets) fail("the scoreboard saw another number of core resets");
  endtask

  task automatic dbl_configure();
    if (!dbl_owns(test_name)) return;
    dbl_plan_of(test_name);
    flips_wanted = replay_plan.size();
  endtask

  task automatic dbl_run(output bit handled);
    handled = dbl_owns(test_name);
    if (handled) scenario_dbl();
  endtask

  task automatic dbl_finish();
    if (dbl_owns(test_name)) dbl_check();
  endtask
