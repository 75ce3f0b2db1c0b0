// Verified-copy upsets that meet an epoch commit

  // x16 is written once a round, right after the device read; x14 is the spin-loop counter
  localparam int unsigned VcopyHeldEntry = 15;
  localparam int unsigned VcopyWalkEntry = 13;
  localparam int unsigned VcopyTries = 40;
  localparam int unsigned VcopyWaitLimit = 4000;

  // A commit falls due when the oldest closed epoch is verified, csr_ok is high and no rewind
  // runs. Read from the epoch controller, so the cycle is known even where the commit is held.
  function automatic bit vcopy_due();
    return dut.u_epoch_unit.u_epoch_ctrl.mode_q && dut.u_epoch_unit.u_epoch_ctrl.oldest_done &&
           dut.csr_ok && !dut.rewind.valid;
  endfunction

  longint vcopy_due_at[$];

  // What follows a planted flip, each the first cycle after it
  int unsigned vcopy_entry;
  longint vcopy_flip_at = -1;
  longint vcopy_first_due = -1;
  longint vcopy_first_write = -1;
  longint vcopy_first_visit = -1;
  longint vcopy_first_report = -1;
  longint vcopy_first_commit = -1;
  longint vcopy_first_rewind = -1;
  bit vcopy_due_bad;

  function automatic bit vcopy_bad_now();
    return dut.u_recovery_unit.u_checkpoint.copy_bad(dut.u_recovery_unit.u_checkpoint.vcopy_q);
  endfunction

  // A thread of the test rather than a static process, so that the other tests keep their
  // random streams
  task automatic vcopy_watch();
    bit due_before = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n || !por_done || core_reset) begin
        due_before = 1'b0;
        continue;
      end
      if (vcopy_due() && !due_before && corner_phase == CORNER_RUN) vcopy_due_at.push_back(cycle);
      due_before = vcopy_due();
      if (dut.inj.ckpt.valid) begin
        vcopy_flip_at = cycle;
        vcopy_first_due = -1;
        vcopy_first_write = -1;
        vcopy_first_visit = -1;
        vcopy_first_report = -1;
        vcopy_first_commit = -1;
        vcopy_first_rewind = -1;
        vcopy_due_bad = 1'b0;
      end else if (vcopy_flip_at >= 0) begin
        if (vcopy_due() && vcopy_first_due < 0) begin
          vcopy_first_due = cycle;
          vcopy_due_bad = vcopy_bad_now();
        end
        if (dut.vret.valid && dut.vret.rd_we && 32'(dut.vret.rd) == vcopy_entry + 1 &&
            vcopy_first_write < 0) begin
          vcopy_first_write = cycle;
        end
        if (32'(dut.u_recovery_unit.u_checkpoint.walk_q) == vcopy_entry && vcopy_first_visit < 0) begin
          vcopy_first_visit = cycle;
        end
        if (dut.err_events[ERR_VCOPY_PARITY].valid && vcopy_first_report < 0) vcopy_first_report = cycle;
        if (dut.commit.valid && vcopy_first_commit < 0) vcopy_first_commit = cycle;
        if (dut.rewind.valid && dut.rewind.rollback && vcopy_first_rewind < 0) vcopy_first_rewind = cycle;
      end
    end
  endtask

  // The program repeats the same rounds, so with no recovery in between the gaps between
  // commits repeat with a period of two. We predict the next due cycles from the last three.
  localparam int unsigned VcopyPredicted = 24;

  task automatic vcopy_predict(output longint dues[$]);
    longint gaps[2];
    longint next;
    int unsigned count;
    dues.delete();
    corner_settle(1);
    vcopy_due_at.delete();
    while (vcopy_due_at.size() < 3) @(posedge clk);
    count = vcopy_due_at.size();
    gaps[0] = vcopy_due_at[count-2] - vcopy_due_at[count-3];
    gaps[1] = vcopy_due_at[count-1] - vcopy_due_at[count-2];
    next = vcopy_due_at[count-1];
    for (int k = 0; k < VcopyPredicted; k++) begin
      next += gaps[k % 2];
      dues.push_back(next);
    end
  endtask

  function automatic int unsigned vcopy_walk_at(longint at);
    return (32'(dut.u_recovery_unit.u_checkpoint.walk_q) + 32'(at - cycle)) % CornerEntries;
  endfunction

  // Fires the selected flip so that it lands in cycle at. The fire path's latency is measured
  // at each shot.
  int unsigned vcopy_fire_lead = 5;

  task automatic vcopy_fire_at(longint at);
    longint start;
    while (cycle < at - vcopy_fire_lead) @(posedge clk);
    start = cycle;
    host_write(SafInjFire, 32'h1);
    @(posedge clk);
    vcopy_fire_lead = corner_ckpt_inj - start;
  endtask

  // After a flip: a report is a rollback-class event for the model; wait for the recovery
  task automatic vcopy_after_flip(longint flip);
    longint limit = flip + 2 * CornerEntries + 20;
    bit by_commit;
    while (cycle < limit && vcopy_first_report < 0) @(posedge clk);
    if (vcopy_first_report >= 0) begin
      // A due commit that met the bad copy first names the entry with bit 16 set
      by_commit = vcopy_first_due >= 0 && vcopy_due_bad &&
                    (vcopy_first_visit < 0 || vcopy_first_due <= vcopy_first_visit);
      model.raise(ERR_VCOPY_PARITY, (by_commit ? 32'h0001_0000 : 32'h0) | vcopy_entry, '1,
                  vcopy_first_report);
      corner_wait_rollback_req(flip);
      corner_wait_phase(CORNER_RUN);
    end
  endtask

  // Case A: x16 flipped just after the walker passed it, so that a commit falls due before the
  // walker comes round and before the program writes x16 again. The commit must not take the
  // bad copy: ERR_VCOPY_PARITY, a rollback to the older checkpoint, no core reset. A
  // rollback-class event right after the first commit that follows checks that this commit
  // holds its own epoch's state.
  task automatic vcopy_held();
    int unsigned hits = 0;
    vcopy_entry = VcopyHeldEntry;
    for (int attempt = 0; attempt < VcopyTries && hits == 0; attempt++) begin
      longint dues[$];
      longint due = -1;
      longint flip = -1;
      longint start;
      bit hit;
      host_write(SafInjSel, inj_sel(CornerInjCheckpoint, 0, CornerVerifiedCopy + 3 + attempt % 20, vcopy_entry));
      vcopy_predict(dues);
      // The walker passes the entry once in every 50 cycles; the flip lands just after the pass
      // that comes more than 4 and less than 50 cycles before the due cycle
      foreach (dues[k]) begin
        longint at = dues[k] - 5;
        while (vcopy_walk_at(at - 1) != vcopy_entry) at--;
        if (at - vcopy_fire_lead > cycle + 2) begin
          due = dues[k];
          flip = at;
          break;
        end
      end
      if (flip < 0) continue;
      vcopy_fire_at(flip);
      flip = vcopy_flip_at;
      vcopy_after_flip(flip);
      hit = vcopy_first_due > flip && vcopy_due_bad &&
            (vcopy_first_write < 0 || vcopy_first_write > vcopy_first_due) &&
            vcopy_first_visit > vcopy_first_due;
      $display("vcopy_held %0d (lead %0d): x%0d flipped, commit due %0d (predicted %0d), written %0d, walker %0d, report %0d, commit %0d, rollback %0d cycles later",
               attempt, vcopy_fire_lead, vcopy_entry + 1, vcopy_first_due - flip, due - flip, vcopy_first_write - flip,
               vcopy_first_visit - flip, vcopy_first_report - flip, vcopy_first_commit - flip,
               vcopy_first_rewind - flip);
      if (!hit) continue;
      hits++;
      if (vcopy_first_report < 0) fail("commit due over a bad verified copy, and no ERR_VCOPY_PARITY");
      if (vcopy_first_commit >= 0 && (vcopy_first_rewind < 0 || vcopy_first_commit < vcopy_first_rewind)) begin
        fail($sformatf("commit %0d cycles after a verified-copy flip, before the rollback",
                       vcopy_first_commit - flip));
      end
      corner_count_hit(vcopy_first_report >= 0, "commit due over a bad verified copy");

      // The recovery has just seen its first commit; a rollback to that checkpoint follows
      while ((model.state != LADDER_RUN || !model.commit_since_rollback) && cycle < flip + VcopyWaitLimit) begin
        @(posedge clk);
      end
      start = cycle;
      corner_rollback(CornerEventFirst + attempt);
      corner_wait_rollback_req(start);
      corner_wait_phase(CORNER_RUN);
    end
    if (hits == 0) corner_count_hit(1'b0, "commit due over a bad verified copy");
    vcopy_flag_upset();
  endtask

  // The hold flag set in all three copies with a good copy (two upsets or a logic fault): it
  // must be reported and rolled back like a bad copy, not hold the commits until the watchdog
  task automatic vcopy_set_flag();
    dut.u_recovery_unit.u_checkpoint.u_vcopy_bad.copy_a_q = 1'b1;
    dut.u_recovery_unit.u_checkpoint.u_vcopy_bad.copy_b_q = 1'b1;
    dut.u_recovery_unit.u_checkpoint.u_vcopy_bad.copy_c_q = 1'b1;
  endtask

  task automatic vcopy_flag_upset();
    longint start;
    longint seen = -1;
    corner_settle(2);
    @(negedge clk);
    vcopy_set_flag();
    #1;
    start = cycle;
    while (seen < 0 && cycle < start + 20) begin
      @(posedge clk);
      if (dut.err_events[ERR_VCOPY_PARITY].valid) seen = cycle;
    end
    $display("vcopy_held: hold flag upset, report %0d cycles later", seen - start);
    corner_count_hit(seen >= 0, "hold flag upset reported");
    if (seen >= 0) model.raise(ERR_VCOPY_PARITY, 32'h0004_0000, '1, seen);
    corner_wait_rollback_req(start);
    if (corner_rollback_req - start > 12) begin
      fail($sformatf("rollback %0d cycles after a hold flag upset", corner_rollback_req - start));
    end
    corner_wait_phase(CORNER_RUN);
  endtask

  // Case B: x14, which the spin loop writes every few cycles, flipped two cycles before the
  // walker reads it, with a commit falling due after the report and before the rollback's
  // rewind. The program writes x14 again meanwhile, so the copy heals while the commit waits.
  task automatic vcopy_walk();
    int unsigned hits = 0;
    vcopy_entry = VcopyWalkEntry;
    for (int attempt = 0; attempt < VcopyTries && hits == 0; attempt++) begin
      longint dues[$];
      longint due = -1;
      longint flip = -1;
      bit hit;
      host_write(SafInjSel, inj_sel(CornerInjCheckpoint, 0, CornerVerifiedCopy + 2 + attempt % 24, vcopy_entry));
      // A due cycle that comes one to three cycles after the walker's visit
      for (int round = 0; round < 8 && flip < 0; round++) begin
        vcopy_predict(dues);
        foreach (dues[k]) begin
          for (int lead = 1; lead <= 3 && flip < 0; lead++) begin
            if (vcopy_walk_at(dues[k] - lead) == vcopy_entry && dues[k] - lead - 2 - vcopy_fire_lead > cycle + 2) begin
              due = dues[k];
              flip = dues[k] - lead - 2;
            end
          end
          if (flip >= 0) break;
        end
      end
      if (flip < 0) continue;
      vcopy_fire_at(flip);
      flip = vcopy_flip_at;
      vcopy_after_flip(flip);
      hit = vcopy_first_report >= 0 && vcopy_first_due >= vcopy_first_report && vcopy_due_bad &&
            vcopy_first_rewind >= 0 && vcopy_first_due < vcopy_first_rewind &&
            (vcopy_first_write < 0 || vcopy_first_write > vcopy_first_visit);
      $display("vcopy_walk %0d: x%0d flipped, walker %0d (predicted due %0d), report %0d, commit due %0d, written %0d, commit %0d, rollback %0d cycles later",
               attempt, vcopy_entry + 1, vcopy_first_visit - flip, due - flip, vcopy_first_report - flip,
               vcopy_first_due - flip, vcopy_first_write - flip, vcopy_first_commit - flip,
               vcopy_first_rewind - flip);
      if (!hit) continue;
      hits++;
      if (vcopy_first_commit >= 0 && vcopy_first_commit < vcopy_first_rewind) begin
        fail($sformatf("commit %0d cycles after a verified-copy flip, before the rollback",
                       vcopy_first_commit - flip));
      end
      corner_count_hit(1'b1, "commit due between the walker's report and the rollback");
    end
    if (hits == 0) corner_count_hit(1'b0, "commit due between the walker's report and the rollback");
  endtask

  // A hold over the epoch that ends at an interrupt entry: the hold flag is upset as the main
  // core retires the entry, so the entry's epoch is held when the checker verifies it and the
  // rollback then undoes an entry that the VIC has already acknowledged. The handler must still
  // run once per interrupt.
  task automatic vcopy_irq();
    int unsigned hits = 0;
    for (int round = 0; round < 3; round++) begin
      longint entry_at = -1;
      longint verified_at = -1;
      longint start;
      corner_settle(3);
      fork
        corner_irq_pulse();
        begin
          do @(posedge clk); while (!(dut.main_out.retire.valid && dut.main_out.retire.cls == CLS_IRQ));
          entry_at = cycle;
          @(negedge clk);
          vcopy_set_flag();
          #1;
        end
      join
      start = cycle;
      while (cycle < start + 20 && corner_rollback_req < entry_at) begin
        @(posedge clk);
        if (dut.vret.valid && dut.vret.cls == CLS_IRQ) verified_at = cycle;
        if (dut.err_events[ERR_VCOPY_PARITY].valid) model.raise(ERR_VCOPY_PARITY, 32'h0004_0000, '1, cycle);
      end
      corner_wait_rollback_req(entry_at);
      $display("vcopy_irq %0d: entry retired at %0d, verified at %0d, rollback at %0d", round, entry_at,
               verified_at, corner_rollback_req);
      if (verified_at >= 0 && verified_at <= corner_rollback_req) hits++;
      corner_wait_phase(CORNER_RUN);
    end
    corner_count_hit(hits > 0, "interrupt entry verified in a held epoch");
  endtask

  task automatic vcopy_configure();
    case (test_name)
      "vcopy_held", "vcopy_walk", "vcopy_irq": begin
        corner_planned = (test_name == "vcopy_held") ? 2 : 1;
        host_write(SafInjEnable, 32'h1);
        set_class(ERR_INJECT, int'(ECLS_ROLLBACK));
      end
      default: ;
    endcase
  endtask

  task automatic vcopy_run(output bit handled);
    handled = 1'b1;
    if (test_name inside {"vcopy_held", "vcopy_walk", "vcopy_irq"}) begin
      fork
        vcopy_watch();
      join_none
    end
    case (test_name)
      "vcopy_held": vcopy_held();
      "vcopy_walk": vcopy_walk();
      "vcopy_irq": vcopy_irq();
      default: handled = 1'b0;
    endcase
  endtask

  task automatic vcopy_finish();
    case (test_name)
      "vcopy_held", "vcopy_walk", "vcopy_irq": begin
        corner_finish_common();
        if (ahb_word(ReportAddr) != corner_irq_pulses) begin
          fail($sformatf("handler ran %0d times for %0d interrupts", ahb_word(ReportAddr), corner_irq_pulses));
        end
        $display("MEASURE %s: %0d device reads for %0d loads", test_name, ahb.fifo_pops, ahb_word(ReportAddr + 8) + 1);
        if (ahb.fifo_pops != ahb_word(ReportAddr + 8) + 1) begin
          fail($sformatf("device read %0d times for %0d loads", ahb.fifo_pops, ahb_word(ReportAddr + 8) + 1));
        end
      end
      default: ;
    endcase
  endtask
