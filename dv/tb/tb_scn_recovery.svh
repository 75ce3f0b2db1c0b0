// Corner cases of recovery

  // Injection details that name the case in the fault log
  localparam logic [31:0] CornerEventFirst = 32'h0C0A_0001;
  localparam logic [31:0] CornerEventSecond = 32'h0C0A_0002;
  localparam logic [31:0] CornerEventThird = 32'h0C0A_0103;

  // Entries of the checkpoint and its injection field: bit 5 of BIT picks the verified copy
  localparam int unsigned CornerEntryPc = 31;
  localparam int unsigned CornerEntryCsr0 = 32;
  localparam int unsigned CornerCsrWords = 18;
  localparam int unsigned CornerEntries = 50;
  localparam int unsigned CornerVerifiedCopy = 32;
  localparam int unsigned CornerInjCheckpoint = 5;
  localparam int unsigned CornerInjDtcm = 4;

  localparam logic [31:0] CornerSbWatermark = SysBase + 32'h014;
  localparam int unsigned CornerWaitLimit = 4000;

  // Where the recovery path stands: running, a rollback from its request to its restart, and
  // the re-execution from that restart to the first commit after it
  typedef enum int {
    CORNER_RUN,
    CORNER_ROLLBACK,
    CORNER_REEXECUTION
  } corner_phase_e;

  corner_phase_e corner_phase = CORNER_RUN;
  longint corner_rollback_req = -1;
  longint corner_restart = -1;
  longint corner_retry_rewind = -1;
  tag_t corner_retry_tag;
  longint corner_last_commit = -1;
  tag_t corner_last_commit_tag;
  longint corner_core_inj = -1;
  corner_phase_e corner_core_inj_phase;
  longint corner_core_restart_after_retry = -1;
  int unsigned corner_irq_pulses;
  int unsigned corner_restores;
  longint corner_flag = -1;
  int unsigned corner_hits;
  int unsigned corner_wanted;
  int unsigned corner_planned;

  always @(posedge clk) begin
    if (!rst_n || !por_done || core_reset) begin
      corner_phase = CORNER_RUN;
    end else begin
      if (dut.rollback_req) begin
        corner_phase = CORNER_ROLLBACK;
        corner_rollback_req = cycle;
      end
      if (dut.rewind.valid && !dut.rewind.rollback) begin
        corner_retry_rewind = cycle;
        corner_retry_tag = dut.rewind.tag;
      end
      if (dut.core_restart) begin
        if (corner_phase == CORNER_ROLLBACK) begin
          corner_phase = CORNER_REEXECUTION;
          corner_restart = cycle;
        end else begin
          corner_core_restart_after_retry = cycle;
        end
      end
      if (dut.commit.valid) begin
        if (corner_phase == CORNER_REEXECUTION) corner_phase = CORNER_RUN;
        corner_last_commit = cycle;
        corner_last_commit_tag = dut.commit.tag;
      end
      if (dut.restore.valid) corner_restores++;
      if (dut.flag.valid) corner_flag = cycle;
      if (dut.inj.core_main.valid || dut.inj.core_checker.valid) begin
        corner_core_inj = cycle;
        corner_core_inj_phase = corner_phase;
      end
    end
  end

  // Cycle of the last checkpoint injection and of the last verified serializing retire
  longint corner_ckpt_inj = -1;
  longint corner_serial_vret = -1;
  int unsigned corner_fire_lead = 8;

  always @(posedge clk) begin
    if (rst_n && por_done && !core_reset) begin
      if (dut.inj.ckpt.valid) corner_ckpt_inj = cycle;
      if (dut.vret.valid && dut.vret.serial) corner_serial_vret = cycle;
    end
  end

  function automatic bit corner_tag_after(tag_t a, tag_t b);
    tag_t diff = a - b;
    return diff != '0 && !diff[TagW-1];
  endfunction

  // Wait until the ladder may roll back again: running, a checkpoint, and a few commits since
  task automatic corner_settle(int unsigned commits);
    int unsigned seen = 0;
    while (seen < commits || model.state != LADDER_RUN || !model.commit_since_rollback ||
           !model.ckpt_valid || corner_phase != CORNER_RUN) begin
      @(posedge clk);
      if (dut.commit.valid && !core_reset) seen++;
    end
  endtask

  task automatic corner_rollback(logic [31:0] detail);
    host_write(SafInjEvent, detail);
    model.raise(ERR_INJECT, detail, '1, cycle);
  endtask

  task automatic corner_wait_rollback_req(longint since);
    longint limit = cycle + CornerWaitLimit;
    while (corner_rollback_req < since && cycle < limit) @(posedge clk);
    if (corner_rollback_req < since) fail("no rollback followed the rollback-class event");
  endtask

  task automatic corner_wait_retry(longint since, string what);
    longint limit = cycle + CornerWaitLimit;
    while (corner_retry_rewind < since && cycle < limit) @(posedge clk);
    if (corner_retry_rewind < since) fail($sformatf("%s: no retry followed", what));
  endtask

  task automatic corner_wait_phase(corner_phase_e phase);
    longint limit = cycle + CornerWaitLimit;
    while (corner_phase != phase && cycle < limit) @(posedge clk);
    if (corner_phase != phase) fail($sformatf("recovery never reached phase %s", phase.name()));
  endtask

  task automatic corner_wait_vrets(int unsigned count);
    int unsigned seen = 0;
    while (seen < count) begin
      @(posedge clk);
      if (dut.vret.valid) seen++;
    end
  endtask

  // The checkpoint walker visits the same entry of both copies each cycle. Waiting until it has
  // just passed an entry gives a flip there a whole round before the walker meets it.
  task automatic corner_after_walker(int unsigned entry);
    logic [31:0] position;
    do begin
      @(posedge clk);
      position = 32'(dut.u_recovery_unit.u_checkpoint.walk_q);
    end while (position != (entry + 1) % CornerEntries);
  endtask

  task automatic corner_irq_pulse();
    irq[0] <= 1'b1;
    repeat (4) @(posedge clk);
    irq[0] <= 1'b0;
    corner_irq_pulses++;
  endtask

  task automatic corner_count_hit(bit hit, string what);
    corner_wanted++;
    if (hit) corner_hits++;
    else fail($sformatf("case not reached: %s", what));
  endtask

  // Upsets during a rollback: an ALU flip that lands while the restore is under way and one
  // that lands during the re-execution. Each must be retried once, after the rollback. The last
  // round of the large build flips the checker.
  task automatic recovery_rb_flip();
    for (int round = 0; round < 3; round++) begin
      longint start;
      int unsigned target = (Build == BUILD_LARGE && round == 2) ? InjCoreChecker : InjCoreMain;
      corner_settle(3);
      host_write(SafInjSel, inj_sel(target, int'(INJ_ALU), 4 + 7 * round, 0));
      start = cycle;
      corner_rollback(CornerEventFirst + round);
      corner_wait_rollback_req(start);
      host_write(SafInjFire, 32'h1);
      model.inject_result();
      @(posedge clk);
      $display("rb_flip %0d: flip %0d cycles after the rollback request, phase %s", round,
               corner_core_inj - corner_rollback_req, corner_core_inj_phase.name());
      corner_count_hit(corner_core_inj > corner_rollback_req && corner_core_inj_phase == CORNER_ROLLBACK,
                   "flip during the restore");
      corner_wait_retry(corner_core_inj, "flip during the restore");

      corner_settle(3);
      host_write(SafInjSel, inj_sel(target, int'(INJ_ALU), 9 + 5 * round, 0));
      corner_rollback(CornerEventFirst + 16 + round);
      corner_wait_phase(CORNER_REEXECUTION);
      corner_wait_vrets(2);
      host_write(SafInjFire, 32'h1);
      model.inject_result();
      @(posedge clk);
      $display("rb_flip %0d: flip %0d cycles after the restart, phase %s", round,
               corner_core_inj - corner_restart, corner_core_inj_phase.name());
      corner_count_hit(corner_core_inj > corner_restart && corner_core_inj_phase == CORNER_REEXECUTION,
                   "flip during the re-execution");
      corner_wait_retry(corner_core_inj, "flip during the re-execution");
    end
  endtask

  int unsigned corner_retries_dropped;

  // Into the arithmetic loop, where an ALU flip applies at once, away from the divisions and
  // the device read of each round
  task automatic corner_wait_alu_run();
    int unsigned run = 0;
    do @(posedge clk); while (!(dut.vret.valid && dut.vret.dev_read));
    while (run < 16) begin
      @(posedge clk);
      if (dut.vret.valid) run = (dut.vret.cls inside {CLS_ALU, CLS_BRANCH}) ? run + 1 : 0;
    end
  endtask

  // A rollback request while a retry runs: the flip is fired just ahead of the rollback-class
  // event, so its flag starts a retry that the rollback overtakes. The flag is logged, only one
  // restore goes out, and the dropped retry still counts in SYS.RETRIES.
  task automatic recovery_rb_meet();
    int unsigned hits = 0;
    for (int attempt = 0; attempt < 8 && hits < 3; attempt++) begin
      longint start;
      int unsigned restores;
      int unsigned retries_before = model.retries;
      bit overtaken;
      corner_settle(3);
      host_write(SafInjSel, inj_sel(InjCoreMain, int'(INJ_ALU), 5 + 6 * attempt, 0));
      corner_wait_alu_run();
      start = cycle;
      host_write(SafInjFire, 32'h1);
      model.inject_result();
      restores = corner_restores;
      corner_rollback(CornerEventFirst + 32 + attempt);
      corner_wait_rollback_req(start);
      corner_wait_phase(CORNER_RUN);
      repeat (50) @(posedge clk);
      overtaken = corner_flag > start && corner_flag <= corner_rollback_req && corner_rollback_req - corner_flag < 16;
      if (overtaken && model.retries == retries_before) begin
        model.pending_injections--;
        model.expect_entry(ERR_RESIDUE, '0, '0);
        corner_retries_dropped++;
      end
      // A flip applied to a result that the rollback's flush then dropped leaves no trace
      if (corner_flag < start && model.retries == retries_before) model.pending_injections--;
      $display("rb_meet %0d: write at %0d, flip at %0d, flag at %0d, rollback request at %0d, %0s, %0d restores",
               attempt, start, corner_core_inj, corner_flag, corner_rollback_req,
               (model.retries == retries_before) ? "no retry rewind" : "retry rewound", corner_restores - restores);
      if (!overtaken) continue;
      hits++;
      if (corner_restores - restores != 1) fail($sformatf("%0d restores for one rollback over a retry", corner_restores - restores));
      corner_count_hit(1'b1, "rollback request while a retry runs");
    end
    if (hits < 3) corner_count_hit(1'b0, "rollback request while a retry runs");
  endtask

  // Two rollbacks to one checkpoint are allowed, so the third rollback-class event before a
  // commit must end in ERR_ROLLBACK_FAIL and a core reset. In the first case the second event
  // comes while the rollback is under way, in the second case during the re-execution.
  task automatic recovery_rb_second();
    longint start;
    longint landed;
    corner_settle(3);
    start = cycle;
    corner_rollback(CornerEventFirst);
    corner_wait_rollback_req(start);
    host_write(SafInjEvent, CornerEventSecond);
    landed = cycle;
    model.raise(ERR_INJECT, CornerEventSecond, '1, cycle);
    $display("rb_second: second event %0d cycles after the rollback request, phase %s",
             landed - corner_rollback_req, corner_phase.name());
    corner_count_hit(corner_phase == CORNER_ROLLBACK || (corner_phase == CORNER_REEXECUTION && core_resets_seen == 0),
                 "second event during the restore");
    corner_third_event(landed, CornerEventThird);
    wait (core_reset_fall.size() == 1);

    corner_settle(3);
    start = cycle;
    corner_rollback(CornerEventFirst + 1);
    corner_wait_phase(CORNER_REEXECUTION);
    corner_wait_vrets(2);
    host_write(SafInjEvent, CornerEventSecond + 1);
    landed = cycle;
    model.raise(ERR_INJECT, CornerEventSecond + 1, '1, cycle);
    $display("rb_second: second event %0d cycles after the restart, phase %s", cycle - corner_restart,
             corner_phase.name());
    corner_count_hit(corner_phase == CORNER_REEXECUTION, "second event during the re-execution");
    corner_third_event(landed, CornerEventThird + 1);
    wait (core_reset_fall.size() == 2);
  endtask

  // The second rollback runs, and a third event early in its re-execution spends the budget
  task automatic corner_third_event(longint since, logic [31:0] detail);
    corner_wait_rollback_req(since);
    corner_wait_phase(CORNER_REEXECUTION);
    corner_wait_vrets(2);
    if (corner_phase != CORNER_REEXECUTION) fail("the second rollback's re-execution committed before the third event");
    host_write(SafInjEvent, detail);
    model.raise(ERR_INJECT, detail, '1, cycle);
  endtask

  // A verified-copy entry flipped just before a retry: the retry's parity check must fail,
  // report ERR_VCOPY_PARITY and leave the repair to a rollback. Registers the program never
  // writes keep the flip until the check. The flip follows a commit closely, so that no commit
  // copies it into the epoch checkpoint before the retry, and the walker has just passed it.
  task automatic corner_commit_after_walker(int unsigned entry);
    int unsigned passed;
    do begin
      @(posedge clk);
      passed = (32'(dut.u_recovery_unit.u_checkpoint.walk_q) + CornerEntries - entry) % CornerEntries;
    end while (!(dut.commit.valid && passed >= 1 && passed <= 8));
  endtask

  task automatic recovery_vcopy_retry();
    int unsigned entries[3] = '{2, 8, 19};
    foreach (entries[i]) begin
      longint flip;
      longint parity_event = -1;
      longint commit_before;
      int unsigned retries_before;
      bit restarted;
      corner_settle(3);
      host_write(SafInjSel, inj_sel(CornerInjCheckpoint, 0, CornerVerifiedCopy + 3 + 9 * i, entries[i]));
      corner_commit_after_walker(entries[i]);
      @(posedge clk);
      commit_before = corner_last_commit;
      host_write(SafInjFire, 32'h1);
      flip = cycle;
      retries_before = model.retries;
      host_write(SafInjSel, inj_sel(InjCoreMain, int'(INJ_ALU), 6 + i, 0));
      host_write(SafInjFire, 32'h1);
      model.inject_result();
      corner_wait_retry(flip, "retry over a bad verified copy");
      while (model.retries == retries_before) @(posedge clk);
      model.raise(ERR_VCOPY_PARITY, '0, '0, cycle);
      begin
        longint limit = cycle + 20;
        while (cycle < limit && parity_event < 0) begin
          @(posedge clk);
          if (dut.err_events[ERR_VCOPY_PARITY].valid) parity_event = cycle;
        end
      end
      corner_wait_rollback_req(corner_retry_rewind);
      restarted = corner_core_restart_after_retry > corner_retry_rewind &&
                  corner_core_restart_after_retry < corner_rollback_req;
      $display("vcopy_retry x%0d: flip %0d cycles after a commit, retry %0d cycles after the flip, parity event %0d cycles after the retry rewind, restart between %0b, commit between %0b",
               entries[i] + 1, flip - commit_before, corner_retry_rewind - flip,
               parity_event - corner_retry_rewind, restarted, corner_last_commit > commit_before);
      corner_count_hit(parity_event >= 0 && parity_event - corner_retry_rewind <= 4 && !restarted &&
                   corner_last_commit <= commit_before,
                   "verified-copy parity error at the retry reload");
    end
  endtask

  // A verified-copy entry flipped just after the walker passed it, with a commit falling due
  // before the walker comes round again. The commit must be held, and ERR_VCOPY_PARITY must end
  // in a rollback that reloads the copy from the older checkpoint, as for a flip found before
  // any commit.
  task automatic recovery_vcopy_commit();
    int unsigned entry = 8;
    for (int attempt = 0; attempt < 12; attempt++) begin
      longint flip;
      longint seen = -1;
      longint committed = -1;
      bit due = 1'b0;
      corner_settle(2);
      host_write(SafInjSel, inj_sel(CornerInjCheckpoint, 0, CornerVerifiedCopy + 6, entry));
      corner_after_walker(entry);
      host_write(SafInjFire, 32'h1);
      flip = cycle;
      while (seen < 0 && cycle < flip + 2 * CornerEntries) begin
        @(posedge clk);
        if (dut.u_epoch_unit.u_epoch_ctrl.commit_ready) due = 1'b1;
        if (dut.commit.valid && committed < 0) committed = cycle;
        if (dut.err_events[ERR_VCOPY_PARITY].valid) seen = cycle;
      end
      if (seen < 0) begin
        fail("verified-copy flip never reported");
        return;
      end
      // A copy found bad by a due commit names the entry with bit 16 set, the walker the entry
      model.raise(ERR_VCOPY_PARITY, (due ? 32'h0001_0000 : 32'h0) | entry, '1, cycle);
      $display("vcopy_commit: x%0d flipped, report %0d cycles later, commit due between %0b, detail %08h",
               entry + 1, seen - flip, due, dut.err_events[ERR_VCOPY_PARITY].detail);
      corner_wait_rollback_req(flip);
      if (committed >= 0 && committed < corner_rollback_req) begin
        fail($sformatf("commit %0d cycles after a verified-copy flip, before the rollback", committed - flip));
      end
      if (due) begin
        corner_count_hit(1'b1, "commit due between a verified-copy flip and its report");
        return;
      end
      corner_wait_phase(CORNER_RUN);
    end
    corner_count_hit(1'b0, "commit due between a verified-copy flip and its report");
  endtask

  // Checkpoint bits changed in place during a rollback, as an upset of the stored flop
  function automatic void corner_flip_ckpt(int unsigned entry, int unsigned bit_index);
    if (entry < CornerEntryPc) begin
      dut.u_recovery_unit.u_checkpoint.ckpt_q.regs[entry][bit_index] =
          !dut.u_recovery_unit.u_checkpoint.ckpt_q.regs[entry][bit_index];
    end else if (entry == CornerEntryPc) begin
      dut.u_recovery_unit.u_checkpoint.ckpt_q.pc[bit_index] =
          !dut.u_recovery_unit.u_checkpoint.ckpt_q.pc[bit_index];
    end else begin
      dut.u_recovery_unit.u_checkpoint.ckpt_q.csr[32*(entry-CornerEntryCsr0)+bit_index] =
          !dut.u_recovery_unit.u_checkpoint.ckpt_q.csr[32*(entry-CornerEntryCsr0)+bit_index];
    end
  endfunction

  task automatic corner_wait_walk_event(longint limit, output longint seen, output logic [31:0] detail);
    seen = -1;
    while (cycle < limit && seen < 0) begin
      @(posedge clk);
      if (dut.err_events[ERR_CKPT_WALK].valid) begin
        seen = cycle;
        detail = dut.err_events[ERR_CKPT_WALK].detail;
      end
    end
  endtask

  // Part 1: an epoch-checkpoint entry flipped by software just before a rollback is corrected in
  // place, and the restore goes ahead. Part 2: two bits of the entry just ahead of the walker,
  // planted while a rollback waits, are given up when the walker confirms them, so the restore
  // fails with the checkpoint tag and the core complex is reset.
  task automatic recovery_ckpt_restore();
    begin
      longint fired;
      longint seen;
      logic [31:0] detail = '0;
      int unsigned restores_before;
      int unsigned resets_before = core_resets_seen;
      corner_settle(3);
      host_write(SafInjSel, inj_sel(CornerInjCheckpoint, 0, 5, CornerEntryPc));
      @(posedge clk iff dut.commit.valid);
      corner_after_walker(CornerEntryPc);
      restores_before = corner_restores;
      host_write(SafInjFire, 32'h1);
      fired = cycle;
      corner_wait_walk_event(cycle + 8, seen, detail);
      if (seen >= 0) model.raise(ERR_CKPT_WALK, detail, '1, cycle);
      $display("ckpt_restore: PC entry flipped, ERR_CKPT_WALK %08h %0d cycles after the injection",
               detail, seen - corner_ckpt_inj);
      fired = cycle;
      corner_rollback(CornerEventFirst);
      corner_wait_rollback_req(fired);
      corner_wait_phase(CORNER_RUN);
      corner_count_hit(seen >= 0 && seen - corner_ckpt_inj <= 3 && detail == 32'h0001_0000 + CornerEntryPc &&
                       corner_restores == restores_before + 1 && core_resets_seen == resets_before,
                       "corrected checkpoint entry restored by a rollback");
    end
    begin
      longint seen;
      longint restore_event = -1;
      logic [31:0] detail = '0;
      int unsigned entry;
      longint start;
      corner_settle(3);
      start = cycle;
      corner_rollback(CornerEventFirst + 1);
      while (corner_rollback_req < start) @(posedge clk);
      @(negedge clk);
      entry = (32'(dut.u_recovery_unit.u_checkpoint.walk_q) + 1) % CornerEntries;
      corner_flip_ckpt(entry, 0);
      corner_flip_ckpt(entry, 1);
      corner_wait_walk_event(cycle + 8, seen, detail);
      if (seen >= 0) model.raise(ERR_CKPT_WALK, detail, '1, cycle);
      begin
        longint limit = cycle + 400;
        while (cycle < limit && restore_event < 0) begin
          @(posedge clk);
          if (dut.err_events[ERR_CKPT_RESTORE].valid) begin
            restore_event = cycle;
            $display("ckpt_restore: entry %0d lost, ERR_CKPT_RESTORE detail %08h, last commit tag %0d",
                     entry, dut.err_events[ERR_CKPT_RESTORE].detail, corner_last_commit_tag);
          end
        end
      end
      model.raise(ERR_CKPT_RESTORE, 32'(tag_t'(corner_last_commit_tag + 1'b1)), '1, cycle);
      corner_count_hit(seen >= 0 && detail == 32'h0002_0000 + entry && restore_event >= 0,
                       "lost checkpoint entry refused at the restore");
      wait (core_reset_fall.size() == 1);
    end
  endtask

  // Checkpoint upsets inside a rollback: a tag bit in the check cycle, which the restore's
  // sticky check refuses, so the rewind is repeated with the repaired tag; then a PC bit and a
  // tag bit in the restore cycle, which reach both cores and the reload, so the sample after the
  // reload reports the copy and a second rollback restores the repaired checkpoint
  task automatic recovery_ckpt_rewind();
    for (int round = 0; round < 3; round++) begin
      longint start;
      longint seen_walk;
      logic [31:0] walk_detail = '0;
      longint seen_vcopy = -1;
      logic [31:0] vcopy_detail = '0;
      int unsigned rewinds = 0;
      int unsigned restores_before;
      int unsigned resets_before = core_resets_seen;
      int unsigned bit_index = round == 1 ? 6 : 1;
      bit in_check = round == 0;
      corner_settle(3);
      restores_before = corner_restores;
      start = cycle;
      corner_rollback(CornerEventFirst + round);
      while (corner_rollback_req < start) @(posedge clk);
      do begin
        @(posedge clk);
        #1;
      end while (dut.u_recovery_unit.u_rollback.state_q != (in_check ? dut.u_recovery_unit.u_rollback.ROLLBACK_CHECK :
                                                              dut.u_recovery_unit.u_rollback.ROLLBACK_RESTORE));
      if (round == 1) corner_flip_ckpt(CornerEntryPc, bit_index);
      else dut.u_recovery_unit.u_checkpoint.ckpt_q.tag[bit_index] = !dut.u_recovery_unit.u_checkpoint.ckpt_q.tag[bit_index];
      seen_walk = -1;
      begin
        longint limit = cycle + 60;
        while (cycle < limit) begin
          @(posedge clk);
          if (dut.rewind.valid && dut.rewind.rollback) rewinds++;
          if (dut.err_events[ERR_CKPT_WALK].valid && seen_walk < 0) begin
            seen_walk = cycle;
            walk_detail = dut.err_events[ERR_CKPT_WALK].detail;
            model.raise(ERR_CKPT_WALK, walk_detail, '1, cycle);
          end
          if (dut.err_events[ERR_VCOPY_PARITY].valid && seen_vcopy < 0) begin
            seen_vcopy = cycle;
            vcopy_detail = dut.err_events[ERR_VCOPY_PARITY].detail;
            model.raise(ERR_VCOPY_PARITY, vcopy_detail, '1, cycle);
          end
        end
      end
      corner_wait_phase(CORNER_RUN);
      $display("ckpt_rewind round %0d: %0d rewinds, %0d restores, ERR_CKPT_WALK %08h, ERR_VCOPY_PARITY %08h",
               round, rewinds, corner_restores - restores_before, walk_detail, vcopy_detail);
      if (in_check) begin
        corner_count_hit(rewinds == 2 && corner_restores == restores_before + 1 && seen_vcopy < 0 &&
                         walk_detail == 32'h0001_0000 + CornerEntryPc && core_resets_seen == resets_before,
                         "checkpoint tag upset in the check cycle, rewind repeated");
      end else begin
        corner_count_hit(seen_vcopy >= 0 && vcopy_detail == 32'h0008_0000 + CornerEntryPc &&
                         corner_restores == restores_before + 2 && core_resets_seen == resets_before,
                         "checkpoint upset in the restore cycle, second rollback");
      end
    end
  endtask

  // Device reads re-executed after a rollback: once after the read was verified, once while it
  // waits for its AHB response. The re-executed load must get the value the device gave, and
  // the device is read once per load of the program.
  task automatic corner_device_value(output tag_t tag, output logic [31:0] value);
    do @(posedge clk); while (!(dut.vret.valid && dut.vret.dev_read));
    tag = dut.vret.tag;
    value = dut.vret.wdata.value;
  endtask

  task automatic corner_check_replayed(tag_t tag, logic [31:0] value, string what);
    longint limit = cycle + CornerWaitLimit;
    bit seen = 1'b0;
    while (!seen && cycle < limit) begin
      @(posedge clk);
      if (dut.vret.valid && dut.vret.dev_read && dut.vret.tag == tag) begin
        seen = 1'b1;
        if (dut.vret.wdata.value != value) begin
          fail($sformatf("%s: re-executed device load got %08h, the device gave %08h", what,
                         dut.vret.wdata.value, value));
        end
      end
    end
    if (!seen) fail($sformatf("%s: device load of tag %0d never verified again", what, tag));
  endtask

  task automatic recovery_replay_read();
    for (int round = 0; round < 3; round++) begin
      tag_t tag;
      logic [31:0] value;
      longint commit_before;
      int unsigned pops;
      longint start;

      corner_settle(3);
      corner_device_value(tag, value);
      commit_before = corner_last_commit;
      start = cycle;
      corner_rollback(CornerEventFirst + round);
      corner_wait_rollback_req(start);
      corner_count_hit(corner_last_commit == commit_before, "rollback over a verified device read");
      corner_check_replayed(tag, value, "verified read");

      // The read is caught in its data phase, which the wait states make long
      corner_settle(3);
      @(posedge clk iff (htrans[1] && !hwrite && haddr[31:2] == FifoDevAddr[31:2] && hready));
      pops = ahb.fifo_pops;
      start = cycle;
      corner_rollback(CornerEventSecond + round);
      corner_count_hit(ahb.fifo_pops == pops && !dut.loads_idle, "rollback while the device read is outstanding");
      corner_wait_rollback_req(start);
      begin
        logic [31:0] first_value;
        do @(posedge clk); while (!(dut.vret.valid && dut.vret.dev_read));
        first_value = dut.vret.wdata.value;
        if (first_value != 32'hF1F0_0000 + pops) begin
          fail($sformatf("outstanding read: first device load after the rollback got %08h, the device gave %08h",
                         first_value, 32'hF1F0_0000 + pops));
        end
      end
    end
  endtask

  // An interrupt raised during the re-execution of a rolled-back epoch that holds a device read,
  // and during the re-execution after a retry. The VIC holds it off while the replay runs, and
  // the handler runs once per interrupt.
  task automatic recovery_irq_reexec();
    for (int round = 0; round < 3; round++) begin
      tag_t tag;
      logic [31:0] value;
      longint start;
      bit replaying;
      longint limit;
      bit entered = 1'b0;

      corner_settle(3);
      corner_device_value(tag, value);
      start = cycle;
      corner_rollback(CornerEventFirst + round);
      corner_wait_rollback_req(start);
      corner_wait_phase(CORNER_REEXECUTION);
      replaying = dut.replay_active;
      corner_irq_pulse();
      corner_count_hit(replaying, "interrupt during the replay of a rolled-back epoch");
      limit = cycle + CornerWaitLimit;
      while (!entered && cycle < limit) begin
        @(posedge clk);
        if (dut.vret.valid && dut.vret.cls == CLS_IRQ) begin
          entered = 1'b1;
          if (!corner_tag_after(dut.vret.tag, tag)) begin
            fail($sformatf("interrupt entry (tag %0d) taken before the replayed device load (tag %0d)",
                           dut.vret.tag, tag));
          end
        end
      end
      if (!entered) fail("interrupt raised during the replay was never taken");

      corner_settle(3);
      host_write(SafInjSel, inj_sel(InjCoreMain, int'(INJ_ALU), 12 + round, 0));
      start = cycle;
      host_write(SafInjFire, 32'h1);
      model.inject_result();
      corner_wait_retry(start, "flip before the interrupt");
      while (corner_core_restart_after_retry < corner_retry_rewind) @(posedge clk);
      corner_irq_pulse();
      corner_count_hit(cycle - corner_core_restart_after_retry < 20, "interrupt during the re-execution after a retry");
    end
  endtask

  // A division hit in mid-iteration. A flip of the divider's working register in either core
  // is flagged and retried. A CSR difference raised while a core divides is a mismatch, and the
  // rollback aborts the division.
  task automatic corner_wait_dividing(int unsigned core);
    int unsigned busy = 0;
    while (busy < 8) begin
      @(posedge clk);
      if (core == 0) busy = dut.u_core_main.u_ex.u_div.busy_o ? busy + 1 : 0;
`ifndef DOR_BUILD_SMALL
      else busy = dut.gen_checker.u_core_checker.u_ex.u_div.busy_o ? busy + 1 : 0;
`endif
    end
    @(negedge clk);
  endtask

  // Planted values
  logic [31:0] corner_force_word;
  csr_state_t corner_force_state;

  task automatic corner_flip_div(int unsigned core, int unsigned bit_index);
    if (core == 0) begin
      corner_force_word = dut.u_core_main.u_ex.u_div.work_q ^ (32'h1 << bit_index);
      dut.u_core_main.u_ex.u_div.work_q = corner_force_word;
      #1ps;
    end
`ifndef DOR_BUILD_SMALL
    else begin
      corner_force_word = dut.gen_checker.u_core_checker.u_ex.u_div.work_q ^ (32'h1 << bit_index);
      dut.gen_checker.u_core_checker.u_ex.u_div.work_q = corner_force_word;
      #1ps;
    end
`endif
  endtask

  task automatic corner_flip_csr(int unsigned core, string field, int unsigned bit_index);
    csr_state_t state;
    if (core == 0) state = dut.u_core_main.u_csr.state_q;
`ifndef DOR_BUILD_SMALL
    else state = dut.gen_checker.u_core_checker.u_csr.state_q;
`endif
    case (field)
      "mie": state.mstatus_mie = ~state.mstatus_mie;
      "mtvec": state.mtvec[bit_index] = ~state.mtvec[bit_index];
      default: state.mscratch[bit_index] = ~state.mscratch[bit_index];
    endcase
    corner_force_state = state;
    if (core == 0) begin
      dut.u_core_main.u_csr.state_q = corner_force_state;
      #1ps;
    end
`ifndef DOR_BUILD_SMALL
    else begin
      dut.gen_checker.u_core_checker.u_csr.state_q = corner_force_state;
      #1ps;
    end
`endif
  endtask

  task automatic recovery_div();
    int unsigned cores = (Build == BUILD_LARGE) ? 2 : 1;
    for (int unsigned core = 0; core < cores; core++) begin
      for (int round = 0; round < 3; round++) begin
        longint flip;
        longint limit;
        bit seen = 1'b0;
        corner_settle(2);
        corner_wait_dividing(core);
        corner_flip_div(core, 3 + 5 * round);
        flip = cycle;
        model.inject_result();
        corner_wait_retry(flip, "divider flip");
        // The retried instruction must be the division
        limit = cycle + CornerWaitLimit;
        while (!seen && cycle < limit) begin
          @(posedge clk);
          if (dut.vret.valid && dut.vret.tag == corner_retry_tag) begin
            seen = 1'b1;
            corner_count_hit(dut.vret.cls == CLS_DIV, $sformatf("%s divider flip retried at the division",
                                                            core_name(core)));
          end
        end
        if (!seen) fail("retried division never verified");
      end
    end
    if (Build == BUILD_LARGE) begin
      for (int unsigned core = 0; core < 2; core++) begin
        longint start;
        bit busy_at_flush;
        corner_settle(2);
        corner_wait_dividing(core);
        start = cycle;
        corner_flip_csr(core, "mscratch", 7 + core);
        model.lockstep_mismatch(cycle);
        do @(posedge clk); while (!dut.core_flush && cycle < start + 200);
        busy_at_flush = dut.u_core_main.u_ex.u_div.busy_o;
`ifndef DOR_BUILD_SMALL
        if (core == 1) busy_at_flush = dut.gen_checker.u_core_checker.u_ex.u_div.busy_o;
`endif
        @(posedge clk);
        $display("div: %s core mismatch at cycle %0d, rollback request %0d, flush %0d with the divider busy %0b",
                 core_name(core), start, corner_rollback_req, cycle - 1, busy_at_flush);
        corner_count_hit(busy_at_flush && corner_rollback_req >= start,
                     $sformatf("mismatch while the %s core divides", core_name(core)));
      end
    end
  endtask

  // DR-04: a checker flip on the 128th instruction of an epoch, the only ALU operation in it.
  // The retry must take that instruction and cut the closed epoch just before it, so the epoch
  // commits at the 127th, with no rollback.
  task automatic recovery_dr04_last();
    for (int round = 0; round < 6; round++) begin
      tag_t fence_tag;
      tag_t commit_tag;
      longint start;
      longint limit;
      bit committed = 1'b0;
      host_write(SafInjSel, inj_sel(InjCoreChecker, int'(INJ_ALU), (round % 2 == 0) ? round : 10 + round, 0));
      do @(posedge clk); while (!(dut.vret.valid && dut.vret.cls == CLS_FENCE));
      fence_tag = dut.vret.tag;
      start = cycle;
      host_write(SafInjFire, 32'h1);
      model.inject_result();
      corner_wait_retry(start, "checker flip on the last instruction");
      limit = cycle + CornerWaitLimit;
      while (!committed && cycle < limit) begin
        @(posedge clk);
        if (dut.commit.valid && corner_tag_after(dut.commit.tag, fence_tag)) begin
          committed = 1'b1;
          commit_tag = dut.commit.tag;
        end
      end
      $display("dr04_last %0d: fence tag %0d, retry at tag %0d, next commit at tag %0d", round,
               fence_tag, corner_retry_tag, commit_tag);
      corner_count_hit(tag_t'(corner_retry_tag - fence_tag) == 128 && committed &&
                   commit_tag == tag_t'(corner_retry_tag - 1'b1), "checker flip on the 128th instruction");
      repeat (50) @(posedge clk);
    end
  endtask

  // DR-11: single flips in mstatus.MIE and mtvec of either core in mid-epoch. Each is a lockstep
  // mismatch and a rollback, and no commit may capture the flipped state. An interrupt after
  // each rollback runs through the restored mtvec and MIE.
  task automatic recovery_dr11_csr();
    string fields[4] = '{"mie", "mtvec", "mtvec", "mie"};
    int unsigned cores[4] = '{0, 1, 0, 1};
    foreach (fields[i]) begin
      longint flip;
      int unsigned count;
      corner_settle(3);
      do begin
        @(posedge clk);
        count = 32'(dut.u_epoch_unit.u_epoch_ctrl.count_q);
      end while (count < 20 || count > 100);
      @(negedge clk);
      corner_flip_csr(cores[i], fields[i], 4 + 3 * i);
      flip = cycle;
      model.lockstep_mismatch(cycle);
      corner_wait_rollback_req(flip);
      $display("dr11_csr: %s %s flipped %0d instructions into an epoch, rollback %0d cycles later",
               core_name(cores[i]), fields[i], count, corner_rollback_req - flip);
      corner_count_hit(corner_last_commit < flip, $sformatf("%s %s flip kept out of the checkpoint",
                                                    core_name(cores[i]), fields[i]));
      corner_wait_phase(CORNER_RUN);
      corner_irq_pulse();
    end
  endtask

  // DR-11, checkpoint side: each CSR word of the epoch checkpoint flipped a few cycles before the
  // walker reaches it, which it must report (ERR_CKPT_WALK) while the next commit rewrites it.
  // Every third word is followed by a rollback to the rewritten checkpoint and an interrupt
  // through its CSRs. Then each CSR word of the verified copy, a rollback each. The minstret
  // words (0 and 1) of the verified copy change with every verified instruction, so they are
  // left out.
  // An attempt in which the entry is rewritten before the walker's visit is made again.
  localparam int unsigned CornerMtvecWord = 16;
  localparam int unsigned CornerMtvecBit = 7;
  int unsigned corner_vcopy_words[16] = '{16, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 17};
  // The verified copy's CSR word against the checker's CSR state, which it copies
  task automatic corner_probe_csr_word(int unsigned word);
    csr_state_t state = dut.u_core_main.u_csr.state_q;
    logic [dor_recovery_pkg::CsrPadW-1:0] want;
    logic [31:0] held;
    logic [6:0] held_check;
`ifndef DOR_BUILD_SMALL
    state = dut.gen_checker.u_core_checker.u_csr.state_q;
`endif
    want = dor_recovery_pkg::CsrPadW'(state);
    held = dut.u_recovery_unit.u_checkpoint.vcopy_q.csr[32*word+:32];
    held_check = dut.u_recovery_unit.u_checkpoint.vcopy_q.csr_check[word];
    $display("%s: verified-copy CSR word %0d holds %08h (check bits %0s), the checker's state %08h", test_name,
             word, held, (^{held, held_check}) ? "bad" : "good", want[32*word+:32]);
  endtask

  task automatic corner_walker_flip(int unsigned entry, int unsigned bit_index, bit verified,
                                err_src_e src, output bit hit);
    for (int attempt = 0; attempt < 8; attempt++) begin
      longint start;
      longint visit;
      longint seen = -1;
      longint rewrite;
      corner_settle(1);
      host_write(SafInjSel, inj_sel(CornerInjCheckpoint, 0, bit_index | (verified ? CornerVerifiedCopy : 0), entry));
      while (32'(dut.u_recovery_unit.u_checkpoint.walk_q) !=
             (entry + 2 * CornerEntries - corner_fire_lead - 2) % CornerEntries) begin
        @(posedge clk);
      end
      start = cycle;
      host_write(SafInjFire, 32'h1);
      @(posedge clk);
      corner_fire_lead = corner_ckpt_inj - start;
      while (32'(dut.u_recovery_unit.u_checkpoint.walk_q) != entry) @(posedge clk);
      visit = cycle;
      rewrite = verified ? corner_serial_vret : corner_last_commit;
      for (int wait_cycles = 0; wait_cycles < 5 && seen < 0; wait_cycles++) begin
        @(posedge clk);
        if (dut.err_events[src].valid) seen = cycle;
      end
      if (rewrite > corner_ckpt_inj) begin
        $display("%s: entry %0d rewritten before the walker came, again", test_name, entry);
        if (seen >= 0 && rewrite < visit - 2) fail($sformatf("entry %0d reported after a rewrite", entry));
        if (seen >= 0) model.raise(src, '0, '0, cycle);
        continue;
      end
      $display("%s: %s entry %0d flipped %0d cycles before the walker, event %0d cycles after", test_name,
               verified ? "verified-copy" : "checkpoint", entry, visit - corner_ckpt_inj, seen - visit);
      hit = seen >= 0;
      if (verified && !hit) corner_probe_csr_word(entry - CornerEntryCsr0);
      if (hit) model.raise(src, 32'(entry), '0, cycle);
      return;
    end
    hit = 1'b0;
  endtask

  // Every CSR word of the checkpoint, flipped by software: corrected within three cycles of the
  // injection, with the entry in the detail and no close request. A commit that meets the repair
  // leaves nothing to report, so that word is tried again.
  task automatic recovery_dr11_ckpt();
    for (int unsigned word = 0; word < CornerCsrWords; word++) begin
      bit hit = 1'b0;
      for (int attempt = 0; attempt < 8 && !hit; attempt++) begin
        longint seen;
        logic [31:0] detail = '0;
        bit closed = 1'b0;
        corner_settle(1);
        host_write(SafInjSel, inj_sel(CornerInjCheckpoint, 0, word % 8, CornerEntryCsr0 + word));
        host_write(SafInjFire, 32'h1);
        @(posedge clk);
        corner_wait_walk_event(corner_ckpt_inj + 4, seen, detail);
        for (int c = 0; c < 4; c++) begin
          if (dut.ckpt_close_req) closed = 1'b1;
          @(posedge clk);
        end
        if (seen >= 0) model.raise(ERR_CKPT_WALK, detail, '1, seen);
        if (corner_last_commit >= corner_ckpt_inj && corner_last_commit <= corner_ckpt_inj + 3) begin
          $display("%s: a commit met the repair of word %0d, again", test_name, word);
          continue;
        end
        hit = seen >= 0 && seen - corner_ckpt_inj <= 3 && detail == 32'h0001_0000 + CornerEntryCsr0 + word &&
              !closed;
        $display("%s: checkpoint CSR word %0d corrected %0d cycles after the injection, detail %08h", test_name,
                 word, seen - corner_ckpt_inj, detail);
      end
      corner_count_hit(hit, $sformatf("checkpoint CSR word %0d corrected in place", word));
      if (word % 3 == 0) begin
        longint start;
        corner_settle(1);
        start = cycle;
        corner_rollback(CornerEventFirst + word);
        corner_wait_rollback_req(start);
        corner_wait_phase(CORNER_RUN);
        corner_irq_pulse();
      end
    end
  endtask

  task automatic recovery_dr11_vcopy();
    // The mtvec word comes first and is followed by a rollback and an interrupt, so that a flip
    // that stayed in the copies would send the handler entry astray
    foreach (corner_vcopy_words[i]) begin
      bit hit;
      longint start = cycle;
      int unsigned word = corner_vcopy_words[i];
      corner_walker_flip(CornerEntryCsr0 + word, (word == CornerMtvecWord) ? CornerMtvecBit : word % 8, 1'b1,
                     ERR_VCOPY_PARITY, hit);
      corner_count_hit(hit, $sformatf("walker finds verified-copy CSR word %0d", word));
      if (hit) begin
        corner_wait_rollback_req(start);
        corner_wait_phase(CORNER_RUN);
      end else if (word == CornerMtvecWord) begin
        corner_settle(2);
        start = cycle;
        corner_rollback(CornerEventSecond);
        corner_wait_rollback_req(start);
        corner_wait_phase(CORNER_RUN);
      end
      if (i % 3 == 0) corner_irq_pulse();
    end
  endtask

  // An epoch closed by a full store buffer while verification lags: bursts of AHB stores with
  // the watermark at zero and slow drains
  int unsigned corner_full_lagging;
  int unsigned corner_store_commits;
  insn_class_e corner_class_of[tag_t];

  tag_t corner_main_tag;
  tag_t corner_verified_tag;

  always @(posedge clk) begin
    if (test_name == "sb_full" && rst_n && por_done && !core_reset && scoreboard.enable) begin
      if (dut.main_out.retire.valid) corner_main_tag = dut.main_out.retire.tag;
      if (dut.vret.valid) begin
        corner_class_of[dut.vret.tag] = insn_class_e'(dut.vret.cls);
        corner_verified_tag = dut.vret.tag;
      end
      if (&dut.u_epoch_unit.u_store_buffer.valid_q && corner_tag_after(corner_main_tag, corner_verified_tag)) begin
        corner_full_lagging++;
      end
      if (dut.commit.valid && corner_class_of.exists(dut.commit.tag) &&
          corner_class_of[dut.commit.tag] == CLS_STORE) begin
        corner_store_commits++;
      end
    end
  end

  // DR-07 at the top: the program stores to a DTCM word with a single-bit error and loads it
  // after 0 to 15 nops, so the drain meets the load's correction rewrite. The flip is armed on
  // the next DTCM write, which is the program's first store to the word in each round.
  localparam int unsigned CornerRaceRounds = 32;
  int unsigned corner_races;
  int unsigned corner_word_races;
  int unsigned corner_corrections;
  longint corner_load_at[logic [29:0]];

  always @(posedge clk) begin
    if (test_name == "tcm_race" && rst_n && por_done && !core_reset) begin
      if (dut.dtcm_load_req.valid && dut.dtcm_load_ready) corner_load_at[dut.dtcm_load_req.addr[31:2]] = cycle;
      // How many reads find the error depends on where the drain falls, so the corrections that
      // occur are fed to the model, which keeps the rest of the log exact
      if (dut.err_events[ERR_TCM_CE].valid) begin
        corner_corrections++;
        model.raise(ERR_TCM_CE, dut.err_events[ERR_TCM_CE].detail, '0, cycle);
      end
      if (dut.dtcm_drain_req.valid && dut.dtcm_drain_ready && dut.dtcm_drain_req.write &&
          corner_load_at.exists(dut.dtcm_drain_req.addr[31:2]) &&
          cycle - corner_load_at[dut.dtcm_drain_req.addr[31:2]] inside {[1:2]}) begin
        corner_races++;
        if (&dut.dtcm_drain_req.strb) corner_word_races++;
        $display("tcm_race: drain to %08h (strobes %b) granted %0d cycles after a load of the word",
                 dut.dtcm_drain_req.addr, dut.dtcm_drain_req.strb,
                 cycle - corner_load_at[dut.dtcm_drain_req.addr[31:2]]);
      end
    end
  end

  task automatic recovery_tcm_race();
    for (int unsigned round = 1; round <= CornerRaceRounds; round++) begin
      wait_ahb_write(MarkerAddr, round);
      host_write(SafInjSel, inj_sel(CornerInjDtcm, 0, (5 * round) % 32, 0));
      host_write(SafInjFire, 32'h1);
      ahb.poke(32'h8000_0080, round);
    end
  endtask

  // DR-07 with the scrubber: the testbench names a DTCM word a little ahead of the scrubber,
  // arms a flip of the program's first store to it, and releases the second store when the
  // scrubber is a few words short of it, so that in some rounds the drain is offered between the
  // scrub read and its rewrite.
  localparam int unsigned CornerScrubRounds = 24;
  localparam logic [31:0] CornerScrubTarget = 32'h8000_0084;
  localparam int unsigned CornerScrubFirst = 1024;
  localparam int unsigned CornerScrubLast = 6144;
  localparam logic [31:0] CornerDtcmScrub = SysBase + 32'h01C;
  localparam int unsigned CornerScrubLead = (Build == BUILD_LARGE) ? 16 : 12;
  longint corner_scrub_at[logic [29:0]];
  longint corner_ce_at[logic [29:0]];
  logic [29:0] corner_raced_words[$];
  int unsigned corner_scrub_races;
  int unsigned corner_scrub_logged;

  always @(posedge clk) begin
    if (test_name == "tcm_scrub_race" && rst_n && por_done && !core_reset) begin
      if (dut.u_dtcm.u_scrubber.req_o && dut.u_dtcm.u_scrubber.grant_i) begin
        corner_scrub_at[30'(dut.u_dtcm.u_scrubber.word_o)] = cycle;
      end
      if (dut.err_events[ERR_TCM_CE].valid) begin
        corner_corrections++;
        corner_ce_at[30'((dut.err_events[ERR_TCM_CE].detail - DtcmBase) >> 2)] = cycle;
        model.raise(ERR_TCM_CE, dut.err_events[ERR_TCM_CE].detail, '0, cycle);
      end
      // The drain may be granted at once or held behind the rewrite; either way it is offered
      // while the correction of its word is under way
      if (dut.dtcm_drain_req.valid && dut.dtcm_drain_req.write &&
          corner_scrub_at.exists(dut.dtcm_drain_req.addr[31:2]) &&
          cycle - corner_scrub_at[dut.dtcm_drain_req.addr[31:2]] inside {[1:2]} &&
          (corner_raced_words.size() == 0 || corner_raced_words[$] != dut.dtcm_drain_req.addr[31:2])) begin
        corner_raced_words.push_back(dut.dtcm_drain_req.addr[31:2]);
        $display("tcm_scrub_race: drain to %08h offered %0d cycles after the scrub read of the word",
                 dut.dtcm_drain_req.addr, cycle - corner_scrub_at[dut.dtcm_drain_req.addr[31:2]]);
      end
    end
  end

  function automatic int unsigned corner_scrub_word();
    return 32'(dut.u_dtcm.u_scrubber.word_o);
  endfunction

  task automatic recovery_tcm_scrub_race();
    for (int unsigned round = 1; round <= CornerScrubRounds; round++) begin
      int unsigned target;
      wait_ahb_write(MarkerAddr, 2 * round - 1);
      while (!(corner_scrub_word() inside {[CornerScrubFirst:CornerScrubLast - 500]})) @(posedge clk);
      // The program polls about every ten cycles, so the word is moved by one from round to
      // round to vary where the scrub read falls against the poll that sees the release
      target = corner_scrub_word() + 300 + round % 10;
      ahb.poke(CornerScrubTarget, DtcmBase + 4 * target);
      host_write(SafInjSel, inj_sel(CornerInjDtcm, 0, (3 * round) % 32, 0));
      host_write(SafInjFire, 32'h1);
      ahb.poke(32'h8000_0080, 2 * round - 1);
      wait_ahb_write(MarkerAddr, 2 * round);
      while (corner_scrub_word() != target - CornerScrubLead) @(posedge clk);
      ahb.poke(32'h8000_0080, 2 * round);
    end
  endtask

  task automatic recovery_configure();
    case (test_name)
      "rb_flip", "replay_read", "irq_reexec", "dr04_last": corner_planned = 6;
      "rb_second", "ckpt_restore": corner_planned = 2;
      "ckpt_rewind": corner_planned = 3;
      "vcopy_retry": corner_planned = 3;
      "vcopy_commit": corner_planned = 1;
      "rb_meet": corner_planned = 3;
      "div": corner_planned = (Build == BUILD_LARGE) ? 8 : 3;
      "dr11_csr": corner_planned = 4;
      "dr11_ckpt": corner_planned = CornerCsrWords;
      "dr11_vcopy": corner_planned = CornerCsrWords - 2;
      default: ;
    endcase
    case (test_name)
      "rb_flip", "rb_meet", "vcopy_retry", "vcopy_commit", "replay_read", "irq_reexec", "div", "dr11_csr", "dr11_ckpt",
      "dr11_vcopy", "ckpt_rewind": begin
        host_write(SafInjEnable, 32'h1);
        set_class(ERR_INJECT, int'(ECLS_ROLLBACK));
      end
      "rb_second", "ckpt_restore": begin
        host_write(SafInjEnable, 32'h1);
        set_class(ERR_INJECT, int'(ECLS_ROLLBACK));
        host_write(SafRebootWindow, 32'h0);
        model.reboot_window = 0;
      end
      "dr04_last": host_write(SafInjEnable, 32'h1);
      "sb_full": host_write(CornerSbWatermark, 32'h0);
      "tcm_race": begin
        host_write(SafInjEnable, 32'h1);
        host_write(CornerSbWatermark, 32'd15);
      end
      "tcm_scrub_race": begin
        host_write(SafInjEnable, 32'h1);
        host_write(CornerSbWatermark, 32'd15);
        host_write(CornerDtcmScrub, 32'd1);
      end
      default: ;
    endcase
  endtask

  task automatic recovery_run(output bit handled);
    handled = 1'b1;
    case (test_name)
      "rb_flip": recovery_rb_flip();
      "rb_second": recovery_rb_second();
      "rb_meet": recovery_rb_meet();
      "vcopy_retry": recovery_vcopy_retry();
      "vcopy_commit": recovery_vcopy_commit();
      "ckpt_restore": recovery_ckpt_restore();
      "ckpt_rewind": recovery_ckpt_rewind();
      "replay_read": recovery_replay_read();
      "irq_reexec": recovery_irq_reexec();
      "div": recovery_div();
      "dr04_last": recovery_dr04_last();
      "dr11_csr": recovery_dr11_csr();
      "dr11_ckpt": recovery_dr11_ckpt();
      "dr11_vcopy": recovery_dr11_vcopy();
      "sb_full": ;
      "tcm_race": recovery_tcm_race();
      "tcm_scrub_race": recovery_tcm_scrub_race();
      default: handled = 1'b0;
    endcase
  endtask

  // Common checks: the fault log and the counters against the model, and that every case was
  // reached before the program ended
  task automatic corner_finish_common();
    log_entry_t entries[$];
    if (corner_wanted != corner_planned) fail($sformatf("the program ended after %0d of %0d cases", corner_wanted, corner_planned));
    $display("MEASURE %s: %0d of %0d cases reached, %0d retries, %0d rollbacks, %0d core resets",
             test_name, corner_hits, corner_wanted, model.retries, model.rollbacks, model.core_resets);
    if (model.pending_injections != 0) fail($sformatf("%0d flips were never retried", model.pending_injections));
    if (model.unmatched_retries != 0) fail("retry without a planted flip");
    check_fault_log(entries);
    // A retry that a rollback overtook before its rewind has started, and the counter keeps it
    check_counter(SysRetries, model.retries + corner_retries_dropped, "SYS.RETRIES");
    check_counter(SysRollbacks, model.rollbacks, "SYS.ROLLBACKS");
    check_counter(SysCoreResets, model.core_resets, "SYS.CORE_RESETS");
  endtask

  task automatic recovery_finish();
    case (test_name)
      "rb_flip", "rb_meet", "rb_second", "vcopy_retry", "vcopy_commit", "ckpt_restore", "div", "dr04_last", "dr11_ckpt",
      "dr11_vcopy": begin
        corner_finish_common();
        if (test_name inside {"dr11_ckpt", "dr11_vcopy"} && ahb_word(ReportAddr) != corner_irq_pulses) begin
          fail($sformatf("handler ran %0d times for %0d interrupts", ahb_word(ReportAddr), corner_irq_pulses));
        end
      end
      "replay_read", "irq_reexec", "dr11_csr": begin
        corner_finish_common();
        $display("MEASURE %s: %0d device reads, %0d interrupts raised, handler ran %0d times",
                 test_name, ahb.fifo_pops, corner_irq_pulses, ahb_word(ReportAddr));
        if (ahb_word(ReportAddr) != corner_irq_pulses) begin
          fail($sformatf("handler ran %0d times for %0d interrupts", ahb_word(ReportAddr), corner_irq_pulses));
        end
        if (ahb.fifo_pops != ahb_word(ReportAddr + 8) + 1) begin
          fail($sformatf("device read %0d times for %0d loads", ahb.fifo_pops, ahb_word(ReportAddr + 8) + 1));
        end
      end
      "sb_full": begin
        corner_finish_common();
        $display("MEASURE sb_full: %0d cycles full with unverified stores, %0d epochs ended at a store",
                 corner_full_lagging, corner_store_commits);
        if (corner_full_lagging == 0) fail("the store buffer never filled while verification lagged");
        if (corner_store_commits == 0) fail("no epoch closed at a store");
      end
      "tcm_scrub_race": begin
        // The scrub read found the planted error, since nothing read the word after the plant;
        // whether the dropped rewrite still logs ERR_TCM_CE is reported, not checked
        foreach (corner_raced_words[i]) begin
          logic [29:0] word = corner_raced_words[i];
          corner_scrub_races++;
          if (corner_ce_at.exists(word) && corner_ce_at[word] >= corner_scrub_at[word]) corner_scrub_logged++;
        end
        corner_finish_common();
        $display("MEASURE tcm_scrub_race: %0d of %0d rounds with the drain offered between the scrub read and its rewrite (%0d of them logged ERR_TCM_CE), %0d corrected reads",
                 corner_scrub_races, CornerScrubRounds, corner_scrub_logged, corner_corrections);
        if (corner_scrub_races == 0) fail("no drain met a scrub correction");
      end
      "tcm_race": begin
        corner_finish_common();
        $display("MEASURE tcm_race: %0d of %0d rounds with the drain granted between the read and its rewrite",
                 corner_races, CornerRaceRounds);
        $display("MEASURE tcm_race: %0d corrected reads", corner_corrections);
        if (corner_word_races == 0) fail("no whole-word drain met a correction rewrite");
        if (corner_races == corner_word_races) fail("no read-modify-write drain met a correction rewrite");
        if (corner_corrections < CornerRaceRounds / 2) fail("fewer corrected reads than rounds with a load first");
      end
      default: ;
    endcase
  endtask
