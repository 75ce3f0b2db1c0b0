// Corner cases of recovery

  // Injection details that name the case in the fault log
  localparam logic [31:0] RcEventFirst = 32'h0C0A_0001;
  localparam logic [31:0] RcEventSecond = 32'h0C0A_0002;

  // Entries of the checkpoint and its injection field: bit 5 of BIT picks the verified copy
  localparam int unsigned RcEntryPc = 31;
  localparam int unsigned RcEntryCsr0 = 32;
  localparam int unsigned RcCsrWords = 18;
  localparam int unsigned RcEntries = 50;
  localparam int unsigned RcVerifiedCopy = 32;
  localparam int unsigned RcInjCheckpoint = 5;
  localparam int unsigned RcInjDtcm = 4;

  localparam logic [31:0] RcSbWatermark = SysBase + 32'h014;
  localparam int unsigned RcWaitLimit = 4000;

  // Where the recovery path stands: running, a rollback from its request to its restart, and
  // the re-execution from that restart to the first commit after it
  typedef enum int {
    RC_RUN,
    RC_ROLLBACK,
    RC_REEXEC
  } rc_phase_e;

  rc_phase_e rc_phase = RC_RUN;
  longint rc_rollback_req = -1;
  longint rc_restart = -1;
  longint rc_retry_rewind = -1;
  tag_t rc_retry_tag;
  longint rc_last_commit = -1;
  tag_t rc_last_commit_tag;
  longint rc_core_inj = -1;
  rc_phase_e rc_core_inj_phase;
  longint rc_core_restart_after_retry = -1;
  int unsigned rc_irq_pulses;
  int unsigned rc_restores;
  longint rc_flag = -1;
  int unsigned rc_hits;
  int unsigned rc_wanted;
  int unsigned rc_planned;

  always @(posedge clk) begin
    if (!rst_n || !por_done || core_reset) begin
      rc_phase = RC_RUN;
    end else begin
      if (dut.rollback_req) begin
        rc_phase = RC_ROLLBACK;
        rc_rollback_req = cycle;
      end
      if (dut.rewind.valid && !dut.rewind.rollback) begin
        rc_retry_rewind = cycle;
        rc_retry_tag = dut.rewind.tag;
      end
      if (dut.core_restart) begin
        if (rc_phase == RC_ROLLBACK) begin
          rc_phase = RC_REEXEC;
          rc_restart = cycle;
        end else begin
          rc_core_restart_after_retry = cycle;
        end
      end
      if (dut.commit.valid) begin
        if (rc_phase == RC_REEXEC) rc_phase = RC_RUN;
        rc_last_commit = cycle;
        rc_last_commit_tag = dut.commit.tag;
      end
      if (dut.restore.valid) rc_restores++;
      if (dut.flag.valid) rc_flag = cycle;
      if (dut.inj.core_main.valid || dut.inj.core_checker.valid) begin
        rc_core_inj = cycle;
        rc_core_inj_phase = rc_phase;
      end
    end
  end

  function automatic bit rc_tag_after(tag_t a, tag_t b);
    tag_t diff = a - b;
    return diff != '0 && !diff[TagW-1];
  endfunction

  // Wait until the ladder may roll back again: running, a checkpoint, and a few commits since
  task automatic rc_settle(int unsigned commits);
    int unsigned seen = 0;
    while (seen < commits || model.state != LADDER_RUN || !model.commit_since_rollback ||
           !model.ckpt_valid || rc_phase != RC_RUN) begin
      @(posedge clk);
      if (dut.commit.valid && !core_reset) seen++;
    end
  endtask

  task automatic rc_rollback(logic [31:0] detail);
    host_write(SafInjEvent, detail);
    model.raise(ERR_INJECT, detail, '1, cycle);
  endtask

  task automatic rc_wait_rollback_req(longint since);
    longint limit = cycle + RcWaitLimit;
    while (rc_rollback_req < since && cycle < limit) @(posedge clk);
    if (rc_rollback_req < since) fail("no rollback followed the rollback-class event");
  endtask

  task automatic rc_wait_retry(longint since, string what);
    longint limit = cycle + RcWaitLimit;
    while (rc_retry_rewind < since && cycle < limit) @(posedge clk);
    if (rc_retry_rewind < since) fail($sformatf("%s: no retry followed", what));
  endtask

  task automatic rc_wait_phase(rc_phase_e phase);
    longint limit = cycle + RcWaitLimit;
    while (rc_phase != phase && cycle < limit) @(posedge clk);
    if (rc_phase != phase) fail($sformatf("recovery never reached phase %s", phase.name()));
  endtask

  task automatic rc_wait_vrets(int unsigned count);
    int unsigned seen = 0;
    while (seen < count) begin
      @(posedge clk);
      if (dut.vret.valid) seen++;
    end
  endtask

  // The checkpoint walker visits the same entry of both copies each cycle. Waiting until it has
  // just passed an entry gives a flip there a whole round before the walker meets it.
  task automatic rc_after_walker(int unsigned entry);
    logic [31:0] position;
    do begin
      @(posedge clk);
      position = 32'(dut.u_recovery_unit.u_checkpoint.walk_q);
    end while (position != (entry + 1) % RcEntries);
  endtask

  task automatic rc_irq_pulse();
    irq[0] <= 1'b1;
    repeat (4) @(posedge clk);
    irq[0] <= 1'b0;
    rc_irq_pulses++;
  endtask

  task automatic rc_count_hit(bit hit, string what);
    rc_wanted++;
    if (hit) rc_hits++;
    else fail($sformatf("case not reached: %s", what));
  endtask

  // Upsets during a rollback: an ALU flip that lands while the restore is under way and one
  // that lands during the re-execution. Each must be retried once, after the rollback. The last
  // round of the large build flips the checker.
  task automatic scn_rb_flip();
    for (int round = 0; round < 3; round++) begin
      longint start;
      int unsigned target = (Build == BUILD_LARGE && round == 2) ? InjCoreChecker : InjCoreMain;
      rc_settle(3);
      host_write(SafInjSel, inj_sel(target, int'(INJ_ALU), 4 + 7 * round, 0));
      start = cycle;
      rc_rollback(RcEventFirst + round);
      rc_wait_rollback_req(start);
      host_write(SafInjFire, 32'h1);
      model.inject_result();
      @(posedge clk);
      $display("rb_flip %0d: flip %0d cycles after the rollback request, phase %s", round,
               rc_core_inj - rc_rollback_req, rc_core_inj_phase.name());
      rc_count_hit(rc_core_inj > rc_rollback_req && rc_core_inj_phase == RC_ROLLBACK,
                   "flip during the restore");
      rc_wait_retry(rc_core_inj, "flip during the restore");

      rc_settle(3);
      host_write(SafInjSel, inj_sel(target, int'(INJ_ALU), 9 + 5 * round, 0));
      rc_rollback(RcEventFirst + 16 + round);
      rc_wait_phase(RC_REEXEC);
      rc_wait_vrets(2);
      host_write(SafInjFire, 32'h1);
      model.inject_result();
      @(posedge clk);
      $display("rb_flip %0d: flip %0d cycles after the restart, phase %s", round,
               rc_core_inj - rc_restart, rc_core_inj_phase.name());
      rc_count_hit(rc_core_inj > rc_restart && rc_core_inj_phase == RC_REEXEC,
                   "flip during the re-execution");
      rc_wait_retry(rc_core_inj, "flip during the re-execution");
    end
  endtask

  int unsigned rc_retries_dropped;

  // Into the arithmetic loop, where an ALU flip applies at once, away from the divisions and
  // the device read of each round
  task automatic rc_wait_alu_run();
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
  task automatic scn_rb_meet();
    int unsigned hits = 0;
    for (int attempt = 0; attempt < 8 && hits < 3; attempt++) begin
      longint start;
      int unsigned restores;
      int unsigned retries_before = model.retries;
      bit overtaken;
      rc_settle(3);
      host_write(SafInjSel, inj_sel(InjCoreMain, int'(INJ_ALU), 5 + 6 * attempt, 0));
      rc_wait_alu_run();
      start = cycle;
      host_write(SafInjFire, 32'h1);
      model.inject_result();
      restores = rc_restores;
      rc_rollback(RcEventFirst + 32 + attempt);
      rc_wait_rollback_req(start);
      rc_wait_phase(RC_RUN);
      repeat (50) @(posedge clk);
      overtaken = rc_flag > start && rc_flag <= rc_rollback_req && rc_rollback_req - rc_flag < 16;
      if (overtaken && model.retries == retries_before) begin
        model.pending_injections--;
        model.expect_entry(ERR_RESIDUE, '0, '0);
        rc_retries_dropped++;
      end
      // A flip applied to a result that the rollback's flush then dropped leaves no trace
      if (rc_flag < start && model.retries == retries_before) model.pending_injections--;
      $display("rb_meet %0d: write at %0d, flip at %0d, flag at %0d, rollback request at %0d, %0s, %0d restores",
               attempt, start, rc_core_inj, rc_flag, rc_rollback_req,
               (model.retries == retries_before) ? "no retry rewind" : "retry rewound", rc_restores - restores);
      if (!overtaken) continue;
      hits++;
      if (rc_restores - restores != 1) fail($sformatf("%0d restores for one rollback over a retry", rc_restores - restores));
      rc_count_hit(1'b1, "rollback request while a retry runs");
    end
    if (hits < 3) rc_count_hit(1'b0, "rollback request while a retry runs");
  endtask

  // A second rollback-class event while the rollback is under way, and another during the
  // re-execution before its first commit. Both must end in ERR_ROLLBACK_FAIL and a core reset.
  task automatic scn_rb_second();
    longint start;
    longint landed;
    rc_settle(3);
    start = cycle;
    rc_rollback(RcEventFirst);
    rc_wait_rollback_req(start);
    host_write(SafInjEvent, RcEventSecond);
    landed = cycle;
    model.raise(ERR_INJECT, RcEventSecond, '1, cycle);
    $display("rb_second: second event %0d cycles after the rollback request, phase %s",
             landed - rc_rollback_req, rc_phase.name());
    rc_count_hit(rc_phase == RC_ROLLBACK || (rc_phase == RC_REEXEC && core_resets_seen == 0),
                 "second event during the restore");
    wait (core_reset_fall.size() == 1);

    rc_settle(3);
    rc_rollback(RcEventFirst + 1);
    rc_wait_phase(RC_REEXEC);
    rc_wait_vrets(2);
    host_write(SafInjEvent, RcEventSecond + 1);
    model.raise(ERR_INJECT, RcEventSecond + 1, '1, cycle);
    $display("rb_second: second event %0d cycles after the restart, phase %s", cycle - rc_restart,
             rc_phase.name());
    rc_count_hit(rc_phase == RC_REEXEC || core_reset, "second event during the re-execution");
    wait (core_reset_fall.size() == 2);
  endtask

  // A verified-copy entry flipped just before a retry: the retry's parity check must fail,
  // report ERR_VCOPY_PARITY and leave the repair to a rollback. Registers the program never
  // writes keep the flip until the check. The flip follows a commit closely, so that no commit
  // copies it into the epoch checkpoint before the retry, and the walker has just passed it.
  task automatic rc_commit_after_walker(int unsigned entry);
    int unsigned passed;
    do begin
      @(posedge clk);
      passed = (32'(dut.u_recovery_unit.u_checkpoint.walk_q) + RcEntries - entry) % RcEntries;
    end while (!(dut.commit.valid && passed >= 1 && passed <= 8));
  endtask

  task automatic scn_vcopy_retry();
    int unsigned entries[3] = '{2, 8, 19};
    foreach (entries[i]) begin
      longint flip;
      longint parity_event = -1;
      longint commit_before;
      int unsigned retries_before;
      bit restarted;
      rc_settle(3);
      host_write(SafInjSel, inj_sel(RcInjCheckpoint, 0, RcVerifiedCopy + 3 + 9 * i, entries[i]));
      rc_commit_after_walker(entries[i]);
      @(posedge clk);
      commit_before = rc_last_commit;
      host_write(SafInjFire, 32'h1);
      flip = cycle;
      retries_before = model.retries;
      host_write(SafInjSel, inj_sel(InjCoreMain, int'(INJ_ALU), 6 + i, 0));
      host_write(SafInjFire, 32'h1);
      model.inject_result();
      rc_wait_retry(flip, "retry over a bad verified copy");
      while (model.retries == retries_before) @(posedge clk);
      model.raise(ERR_VCOPY_PARITY, '0, '0, cycle);
      begin
        longint limit = cycle + 20;
        while (cycle < limit && parity_event < 0) begin
          @(posedge clk);
          if (dut.err_events[ERR_VCOPY_PARITY].valid) parity_event = cycle;
        end
      end
      rc_wait_rollback_req(rc_retry_rewind);
      restarted = rc_core_restart_after_retry > rc_retry_rewind &&
                  rc_core_restart_after_retry < rc_rollback_req;
      $display("vcopy_retry x%0d: flip %0d cycles after a commit, retry %0d cycles after the flip, parity event %0d cycles after the retry rewind, restart between %0b, commit between %0b",
               entries[i] + 1, flip - commit_before, rc_retry_rewind - flip,
               parity_event - rc_retry_rewind, restarted, rc_last_commit > commit_before);
      rc_count_hit(parity_event >= 0 && parity_event - rc_retry_rewind <= 4 && !restarted &&
                   rc_last_commit <= commit_before,
                   "verified-copy parity error at the retry reload");
    end
  endtask

  // A verified-copy entry flipped just after the walker passed it, with a commit before the
  // walker comes round again. The walker's ERR_VCOPY_PARITY must end in a rollback that
  // reloads the copy, as for a flip found before any commit.
  task automatic scn_vcopy_commit();
    int unsigned entry = 8;
    for (int attempt = 0; attempt < 12; attempt++) begin
      longint flip;
      longint seen = -1;
      bit committed = 1'b0;
      rc_settle(2);
      host_write(SafInjSel, inj_sel(RcInjCheckpoint, 0, RcVerifiedCopy + 6, entry));
      rc_after_walker(entry);
      host_write(SafInjFire, 32'h1);
      flip = cycle;
      while (seen < 0 && cycle < flip + 2 * RcEntries) begin
        @(posedge clk);
        if (dut.commit.valid) committed = 1'b1;
        if (dut.err_events[ERR_VCOPY_PARITY].valid) seen = cycle;
      end
      if (seen < 0) begin
        fail("verified-copy flip never reported by the walker");
        return;
      end
      model.raise(ERR_VCOPY_PARITY, '0, '0, cycle);
      $display("vcopy_commit: x%0d flipped, walker report %0d cycles later, commit between %0b",
               entry + 1, seen - flip, committed);
      rc_wait_rollback_req(flip);
      if (committed) begin
        rc_count_hit(1'b1, "commit between a verified-copy flip and its report");
        return;
      end
      rc_wait_phase(RC_RUN);
    end
    rc_count_hit(1'b0, "commit between a verified-copy flip and its report");
  endtask

  // An epoch-checkpoint entry flipped just before a rollback: the restore's parity check must
  // fail with ERR_CKPT_RESTORE, and the core reset follows
  task automatic scn_ckpt_restore();
    int unsigned entries[2] = '{RcEntryPc, RcEntryCsr0 + 4};
    foreach (entries[i]) begin
      longint restore_event = -1;
      longint commit_before;
      rc_settle(3);
      host_write(SafInjSel, inj_sel(RcInjCheckpoint, 0, 5 + 11 * i, entries[i]));
      @(posedge clk iff dut.commit.valid);
      rc_after_walker(entries[i]);
      commit_before = rc_last_commit;
      host_write(SafInjFire, 32'h1);
      rc_rollback(RcEventFirst + i);
      begin
        longint limit = cycle + 400;
        while (cycle < limit && restore_event < 0) begin
          @(posedge clk);
          if (dut.err_events[ERR_CKPT_RESTORE].valid) begin
            restore_event = cycle;
            $display("ckpt_restore entry %0d: ERR_CKPT_RESTORE detail %08h, last commit tag %0d",
                     entries[i], dut.err_events[ERR_CKPT_RESTORE].detail, rc_last_commit_tag);
          end
        end
      end
      model.raise(ERR_CKPT_RESTORE, 32'(tag_t'(rc_last_commit_tag + 1'b1)), 32'((1 << TagW) - 1), cycle);
      rc_count_hit(restore_event >= 0 && rc_last_commit == commit_before,
                   "epoch-checkpoint parity error at the rollback restore");
      wait (core_reset_fall.size() == i + 1);
    end
  endtask

  // Device reads re-executed after a rollback: once after the read was verified, once while it
  // waits for its AHB response. The re-executed load must get the value the device gave, and
  // the device is read once per load of the program.
  task automatic rc_device_value(output tag_t tag, output logic [31:0] value);
    do @(posedge clk); while (!(dut.vret.valid && dut.vret.dev_read));
    tag = dut.vret.tag;
    value = dut.vret.wdata.value;
  endtask

  task automatic rc_check_replayed(tag_t tag, logic [31:0] value, string what);
    longint limit = cycle + RcWaitLimit;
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

  task automatic scn_replay_read();
    for (int round = 0; round < 3; round++) begin
      tag_t tag;
      logic [31:0] value;
      longint commit_before;
      int unsigned pops;
      longint start;

      rc_settle(3);
      rc_device_value(tag, value);
      commit_before = rc_last_commit;
      start = cycle;
      rc_rollback(RcEventFirst + round);
      rc_wait_rollback_req(start);
      rc_count_hit(rc_last_commit == commit_before, "rollback over a verified device read");
      rc_check_replayed(tag, value, "verified read");

      // The read is caught in its data phase, which the wait states make long
      rc_settle(3);
      @(posedge clk iff (htrans[1] && !hwrite && haddr[31:2] == FifoDevAddr[31:2] && hready));
      pops = ahb.fifo_pops;
      start = cycle;
      rc_rollback(RcEventSecond + round);
      rc_count_hit(ahb.fifo_pops == pops && !dut.loads_idle, "rollback while the device read is outstanding");
      rc_wait_rollback_req(start);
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
  task automatic scn_irq_reexec();
    for (int round = 0; round < 3; round++) begin
      tag_t tag;
      logic [31:0] value;
      longint start;
      bit replaying;
      longint limit;
      bit entered = 1'b0;

      rc_settle(3);
      rc_device_value(tag, value);
      start = cycle;
      rc_rollback(RcEventFirst + round);
      rc_wait_rollback_req(start);
      rc_wait_phase(RC_REEXEC);
      replaying = dut.replay_active;
      rc_irq_pulse();
      rc_count_hit(replaying, "interrupt during the replay of a rolled-back epoch");
      limit = cycle + RcWaitLimit;
      while (!entered && cycle < limit) begin
        @(posedge clk);
        if (dut.vret.valid && dut.vret.cls == CLS_IRQ) begin
          entered = 1'b1;
          if (!rc_tag_after(dut.vret.tag, tag)) begin
            fail($sformatf("interrupt entry (tag %0d) taken before the replayed device load (tag %0d)",
                           dut.vret.tag, tag));
          end
        end
      end
      if (!entered) fail("interrupt raised during the replay was never taken");

      rc_settle(3);
      host_write(SafInjSel, inj_sel(InjCoreMain, int'(INJ_ALU), 12 + round, 0));
      start = cycle;
      host_write(SafInjFire, 32'h1);
      model.inject_result();
      rc_wait_retry(start, "flip before the interrupt");
      while (rc_core_restart_after_retry < rc_retry_rewind) @(posedge clk);
      rc_irq_pulse();
      rc_count_hit(cycle - rc_core_restart_after_retry < 20, "interrupt during the re-execution after a retry");
    end
  endtask

  // A division hit in mid-iteration. A flip of the divider's working register in either core
  // is flagged and retried. A CSR difference raised while a core divides is a mismatch, and the
  // rollback aborts the division.
  task automatic rc_wait_dividing(int unsigned core);
    int unsigned busy = 0;
    while (busy < 8) begin
      @(posedge clk);
      if (core == 0) busy = dut.u_core_main.u_div.busy_o ? busy + 1 : 0;
`ifndef DOR_BUILD_SMALL
      else busy = dut.gen_checker.u_core_checker.u_div.busy_o ? busy + 1 : 0;
`endif
    end
    @(negedge clk);
  endtask

  // Forced values live in the module, because a force keeps referring to its right-hand side
  logic [31:0] rc_force_word;
  csr_state_t rc_force_state;

  task automatic rc_flip_div(int unsigned core, int unsigned bit_index);
    if (core == 0) begin
      rc_force_word = dut.u_core_main.u_div.work_q ^ (32'h1 << bit_index);
      force dut.u_core_main.u_div.work_q = rc_force_word;
      #1ps;
      release dut.u_core_main.u_div.work_q;
    end
`ifndef DOR_BUILD_SMALL
    else begin
      rc_force_word = dut.gen_checker.u_core_checker.u_div.work_q ^ (32'h1 << bit_index);
      force dut.gen_checker.u_core_checker.u_div.work_q = rc_force_word;
      #1ps;
      release dut.gen_checker.u_core_checker.u_div.work_q;
    end
`endif
  endtask

  task automatic rc_flip_csr(int unsigned core, string field, int unsigned bit_index);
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
    rc_force_state = state;
    if (core == 0) begin
      force dut.u_core_main.u_csr.state_q = rc_force_state;
      #1ps;
      release dut.u_core_main.u_csr.state_q;
    end
`ifndef DOR_BUILD_SMALL
    else begin
      force dut.gen_checker.u_core_checker.u_csr.state_q = rc_force_state;
      #1ps;
      release dut.gen_checker.u_core_checker.u_csr.state_q;
    end
`endif
  endtask

  task automatic scn_div();
    int unsigned cores = (Build == BUILD_LARGE) ? 2 : 1;
    for (int unsigned core = 0; core < cores; core++) begin
      for (int round = 0; round < 3; round++) begin
        longint flip;
        longint limit;
        bit seen = 1'b0;
        rc_settle(2);
        rc_wait_dividing(core);
        rc_flip_div(core, 3 + 5 * round);
        flip = cycle;
        model.inject_result();
        rc_wait_retry(flip, "divider flip");
        // The retried instruction must be the division
        limit = cycle + RcWaitLimit;
        while (!seen && cycle < limit) begin
          @(posedge clk);
          if (dut.vret.valid && dut.vret.tag == rc_retry_tag) begin
            seen = 1'b1;
            rc_count_hit(dut.vret.cls == CLS_DIV, $sformatf("%s divider flip retried at the division",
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
        rc_settle(2);
        rc_wait_dividing(core);
        start = cycle;
        rc_flip_csr(core, "mscratch", 7 + core);
        model.lockstep_mismatch(cycle);
        do @(posedge clk); while (!dut.core_flush && cycle < start + 200);
        busy_at_flush = dut.u_core_main.u_div.busy_o;
`ifndef DOR_BUILD_SMALL
        if (core == 1) busy_at_flush = dut.gen_checker.u_core_checker.u_div.busy_o;
`endif
        @(posedge clk);
        $display("div: %s core mismatch at cycle %0d, rollback request %0d, flush %0d with the divider busy %0b",
                 core_name(core), start, rc_rollback_req, cycle - 1, busy_at_flush);
        rc_count_hit(busy_at_flush && rc_rollback_req >= start,
                     $sformatf("mismatch while the %s core divides", core_name(core)));
      end
    end
  endtask

  // DR-04: a checker flip on the 128th instruction of an epoch, the only ALU operation in it.
  // The retry must take that instruction and cut the closed epoch just before it, so the epoch
  // commits at the 127th, with no rollback.
  task automatic scn_dr04_last();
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
      rc_wait_retry(start, "checker flip on the last instruction");
      limit = cycle + RcWaitLimit;
      while (!committed && cycle < limit) begin
        @(posedge clk);
        if (dut.commit.valid && rc_tag_after(dut.commit.tag, fence_tag)) begin
          committed = 1'b1;
          commit_tag = dut.commit.tag;
        end
      end
      $display("dr04_last %0d: fence tag %0d, retry at tag %0d, next commit at tag %0d", round,
               fence_tag, rc_retry_tag, commit_tag);
      rc_count_hit(tag_t'(rc_retry_tag - fence_tag) == 128 && committed &&
                   commit_tag == tag_t'(rc_retry_tag - 1'b1), "checker flip on the 128th instruction");
      repeat (50) @(posedge clk);
    end
  endtask

  // DR-11: single flips in mstatus.MIE and mtvec of either core in mid-epoch. Each is a lockstep
  // mismatch and a rollback, and no commit may capture the flipped state. An interrupt after
  // each rollback runs through the restored mtvec and MIE.
  task automatic scn_dr11_csr();
    string fields[4] = '{"mie", "mtvec", "mtvec", "mie"};
    int unsigned cores[4] = '{0, 1, 0, 1};
    foreach (fields[i]) begin
      longint flip;
      int unsigned count;
      rc_settle(3);
      do begin
        @(posedge clk);
        count = 32'(dut.u_epoch_unit.u_epoch_ctrl.count_q);
      end while (count < 20 || count > 100);
      @(negedge clk);
      rc_flip_csr(cores[i], fields[i], 4 + 3 * i);
      flip = cycle;
      model.lockstep_mismatch(cycle);
      rc_wait_rollback_req(flip);
      $display("dr11_csr: %s %s flipped %0d instructions into an epoch, rollback %0d cycles later",
               core_name(cores[i]), fields[i], count, rc_rollback_req - flip);
      rc_count_hit(rc_last_commit < flip, $sformatf("%s %s flip kept out of the checkpoint",
                                                    core_name(cores[i]), fields[i]));
      rc_wait_phase(RC_RUN);
      rc_irq_pulse();
    end
  endtask

  // DR-11, checkpoint side: each CSR word of the epoch checkpoint flipped a few cycles before the
  // walker reaches it, which it must report (ERR_CKPT_WALK) while the next commit rewrites it.
  // Every third word is followed by a rollback to the rewritten checkpoint and an interrupt
  // through its CSRs. Then each CSR word of the verified copy, a rollback each. The minstret
  // words (0 and 1) of the verified copy change with every verified instruction, so they are
  // left out.
  // An attempt in which the entry is rewritten before the walker's visit is made again.
  localparam int unsigned RcMtvecWord = 16;
  localparam int unsigned RcMtvecBit = 7;
  int unsigned rc_vcopy_words[16] = '{16, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 17};
  longint rc_ckpt_inj = -1;
  longint rc_serial_vret = -1;
  int unsigned rc_fire_lead = 8;

  always @(posedge clk) begin
    if (rst_n && por_done && !core_reset) begin
      if (dut.inj.ckpt.valid) rc_ckpt_inj = cycle;
      if (dut.vret.valid && dut.vret.serial) rc_serial_vret = cycle;
    end
  end

  // The verified copy's CSR word against the checker's CSR state, which it copies
  task automatic rc_probe_csr_word(int unsigned word);
    csr_state_t state = dut.u_core_main.u_csr.state_q;
    logic [dor_recovery_pkg::CsrPadW-1:0] want;
    logic [31:0] held;
    logic held_parity;
`ifndef DOR_BUILD_SMALL
    state = dut.gen_checker.u_core_checker.u_csr.state_q;
`endif
    want = dor_recovery_pkg::CsrPadW'(state);
    held = dut.u_recovery_unit.u_checkpoint.vcopy_q.csr[32*word+:32];
    held_parity = dut.u_recovery_unit.u_checkpoint.vcopy_q.csr_par[word];
    $display("%s: verified-copy CSR word %0d holds %08h (parity %0s), the checker's state %08h", test_name,
             word, held, (^{held, held_parity}) ? "bad" : "good", want[32*word+:32]);
  endtask

  task automatic rc_walker_flip(int unsigned entry, int unsigned bit_index, bit verified,
                                err_src_e src, output bit hit);
    for (int attempt = 0; attempt < 8; attempt++) begin
      longint start;
      longint visit;
      longint seen = -1;
      longint rewrite;
      rc_settle(1);
      host_write(SafInjSel, inj_sel(RcInjCheckpoint, 0, bit_index | (verified ? RcVerifiedCopy : 0), entry));
      while (32'(dut.u_recovery_unit.u_checkpoint.walk_q) !=
             (entry + 2 * RcEntries - rc_fire_lead - 2) % RcEntries) begin
        @(posedge clk);
      end
      start = cycle;
      host_write(SafInjFire, 32'h1);
      @(posedge clk);
      rc_fire_lead = rc_ckpt_inj - start;
      while (32'(dut.u_recovery_unit.u_checkpoint.walk_q) != entry) @(posedge clk);
      visit = cycle;
      rewrite = verified ? rc_serial_vret : rc_last_commit;
      for (int wait_cycles = 0; wait_cycles < 5 && seen < 0; wait_cycles++) begin
        @(posedge clk);
        if (dut.err_events[src].valid) seen = cycle;
      end
      if (rewrite > rc_ckpt_inj) begin
        $display("%s: entry %0d rewritten before the walker came, again", test_name, entry);
        if (seen >= 0 && rewrite < visit - 2) fail($sformatf("entry %0d reported after a rewrite", entry));
        if (seen >= 0) model.raise(src, '0, '0, cycle);
        continue;
      end
      $display("%s: %s entry %0d flipped %0d cycles before the walker, event %0d cycles after", test_name,
               verified ? "verified-copy" : "checkpoint", entry, visit - rc_ckpt_inj, seen - visit);
      hit = seen >= 0;
      if (verified && !hit) rc_probe_csr_word(entry - RcEntryCsr0);
      if (hit) model.raise(src, 32'(entry), '0, cycle);
      return;
    end
    hit = 1'b0;
  endtask

  task automatic scn_dr11_ckpt();
    for (int unsigned word = 0; word < RcCsrWords; word++) begin
      bit hit;
      rc_walker_flip(RcEntryCsr0 + word, word % 8, 1'b0, ERR_CKPT_WALK, hit);
      rc_count_hit(hit, $sformatf("walker finds checkpoint CSR word %0d", word));
      if (word % 3 == 0) begin
        longint start;
        rc_settle(1);
        start = cycle;
        rc_rollback(RcEventFirst + word);
        rc_wait_rollback_req(start);
        rc_wait_phase(RC_RUN);
        rc_irq_pulse();
      end
    end
  endtask

  task automatic scn_dr11_vcopy();
    // The mtvec word comes first and is followed by a rollback and an interrupt, so that a flip
    // that stayed in the copies would send the handler entry astray
    foreach (rc_vcopy_words[i]) begin
      bit hit;
      longint start = cycle;
      int unsigned word = rc_vcopy_words[i];
      rc_walker_flip(RcEntryCsr0 + word, (word == RcMtvecWord) ? RcMtvecBit : word % 8, 1'b1,
                     ERR_VCOPY_PARITY, hit);
      rc_count_hit(hit, $sformatf("walker finds verified-copy CSR word %0d", word));
      if (hit) begin
        rc_wait_rollback_req(start);
        rc_wait_phase(RC_RUN);
      end else if (word == RcMtvecWord) begin
        rc_settle(2);
        start = cycle;
        rc_rollback(RcEventSecond);
        rc_wait_rollback_req(start);
        rc_wait_phase(RC_RUN);
      end
      if (i % 3 == 0) rc_irq_pulse();
    end
  endtask

  // An epoch closed by a full store buffer while verification lags: bursts of AHB stores with
  // the watermark at zero and slow drains
  int unsigned rc_full_lagging;
  int unsigned rc_store_commits;
  insn_class_e rc_class_of[tag_t];

  tag_t rc_main_tag;
  tag_t rc_verified_tag;

  always @(posedge clk) begin
    if (test_name == "sb_full" && rst_n && por_done && !core_reset && scoreboard.enable) begin
      if (dut.main_out.retire.valid) rc_main_tag = dut.main_out.retire.tag;
      if (dut.vret.valid) begin
        rc_class_of[dut.vret.tag] = insn_class_e'(dut.vret.cls);
        rc_verified_tag = dut.vret.tag;
      end
      if (&dut.u_epoch_unit.u_store_buffer.valid_q && rc_tag_after(rc_main_tag, rc_verified_tag)) begin
        rc_full_lagging++;
      end
      if (dut.commit.valid && rc_class_of.exists(dut.commit.tag) &&
          rc_class_of[dut.commit.tag] == CLS_STORE) begin
        rc_store_commits++;
      end
    end
  end

  // DR-07 at the top: the program stores to a DTCM word with a single-bit error and loads it
  // after 0 to 15 nops, so the drain meets the load's correction rewrite. The flip is armed on
  // the next DTCM write, which is the program's first store to the word in each round.
  localparam int unsigned RcRaceRounds = 32;
  int unsigned rc_races;
  int unsigned rc_word_races;
  int unsigned rc_corrections;
  longint rc_load_at[logic [29:0]];

  always @(posedge clk) begin
    if (test_name == "tcm_race" && rst_n && por_done && !core_reset) begin
      if (dut.dtcm_load_req.valid && dut.dtcm_load_ready) rc_load_at[dut.dtcm_load_req.addr[31:2]] = cycle;
      // How many reads find the error depends on where the drain falls, so the corrections that
      // occur are fed to the model, which keeps the rest of the log exact
      if (dut.err_events[ERR_TCM_CE].valid) begin
        rc_corrections++;
        model.raise(ERR_TCM_CE, dut.err_events[ERR_TCM_CE].detail, '0, cycle);
      end
      if (dut.dtcm_drain_req.valid && dut.dtcm_drain_ready && dut.dtcm_drain_req.write &&
          rc_load_at.exists(dut.dtcm_drain_req.addr[31:2]) &&
          cycle - rc_load_at[dut.dtcm_drain_req.addr[31:2]] inside {[1:2]}) begin
        rc_races++;
        if (&dut.dtcm_drain_req.strb) rc_word_races++;
        $display("tcm_race: drain to %08h (strobes %b) granted %0d cycles after a load of the word",
                 dut.dtcm_drain_req.addr, dut.dtcm_drain_req.strb,
                 cycle - rc_load_at[dut.dtcm_drain_req.addr[31:2]]);
      end
    end
  end

  task automatic scn_tcm_race();
    for (int unsigned round = 1; round <= RcRaceRounds; round++) begin
      wait (ahb_write_index(MarkerAddr, round) >= 0);
      host_write(SafInjSel, inj_sel(RcInjDtcm, 0, (5 * round) % 32, 0));
      host_write(SafInjFire, 32'h1);
      ahb.poke(32'h8000_0080, round);
    end
  endtask

  task automatic recovery_configure();
    case (test_name)
      "rb_flip", "replay_read", "irq_reexec", "dr04_last": rc_planned = 6;
      "rb_second", "ckpt_restore": rc_planned = 2;
      "vcopy_retry": rc_planned = 3;
      "vcopy_commit": rc_planned = 1;
      "rb_meet": rc_planned = 3;
      "div": rc_planned = (Build == BUILD_LARGE) ? 8 : 3;
      "dr11_csr": rc_planned = 4;
      "dr11_ckpt": rc_planned = RcCsrWords;
      "dr11_vcopy": rc_planned = RcCsrWords - 2;
      default: ;
    endcase
    case (test_name)
      "rb_flip", "rb_meet", "vcopy_retry", "vcopy_commit", "replay_read", "irq_reexec", "div", "dr11_csr", "dr11_ckpt",
      "dr11_vcopy": begin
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
      "sb_full": host_write(RcSbWatermark, 32'h0);
      "tcm_race": begin
        host_write(SafInjEnable, 32'h1);
        host_write(RcSbWatermark, 32'd15);
      end
      default: ;
    endcase
  endtask

  task automatic recovery_run(output bit handled);
    handled = 1'b1;
    case (test_name)
      "rb_flip": scn_rb_flip();
      "rb_second": scn_rb_second();
      "rb_meet": scn_rb_meet();
      "vcopy_retry": scn_vcopy_retry();
      "vcopy_commit": scn_vcopy_commit();
      "ckpt_restore": scn_ckpt_restore();
      "replay_read": scn_replay_read();
      "irq_reexec": scn_irq_reexec();
      "div": scn_div();
      "dr04_last": scn_dr04_last();
      "dr11_csr": scn_dr11_csr();
      "dr11_ckpt": scn_dr11_ckpt();
      "dr11_vcopy": scn_dr11_vcopy();
      "sb_full": ;
      "tcm_race": scn_tcm_race();
      default: handled = 1'b0;
    endcase
  endtask

  // Common checks: the fault log and the counters against the model, and that every case was
  // reached before the program ended
  task automatic rc_finish_common();
    log_entry_t entries[$];
    if (rc_wanted != rc_planned) fail($sformatf("the program ended after %0d of %0d cases", rc_wanted, rc_planned));
    $display("MEASURE %s: %0d of %0d cases reached, %0d retries, %0d rollbacks, %0d core resets",
             test_name, rc_hits, rc_wanted, model.retries, model.rollbacks, model.core_resets);
    if (model.pending_injections != 0) fail($sformatf("%0d flips were never retried", model.pending_injections));
    if (model.unmatched_retries != 0) fail("retry without a planted flip");
    check_fault_log(entries);
    // A retry that a rollback overtook before its rewind has started, and the counter keeps it
    check_counter(SysRetries, model.retries + rc_retries_dropped, "SYS.RETRIES");
    check_counter(SysRollbacks, model.rollbacks, "SYS.ROLLBACKS");
    check_counter(SysCoreResets, model.core_resets, "SYS.CORE_RESETS");
  endtask

  task automatic recovery_finish();
    case (test_name)
      "rb_flip", "rb_meet", "rb_second", "vcopy_retry", "vcopy_commit", "ckpt_restore", "div", "dr04_last", "dr11_ckpt",
      "dr11_vcopy": begin
        rc_finish_common();
        if (test_name inside {"dr11_ckpt", "dr11_vcopy"} && ahb_word(ReportAddr) != rc_irq_pulses) begin
          fail($sformatf("handler ran %0d times for %0d interrupts", ahb_word(ReportAddr), rc_irq_pulses));
        end
      end
      "replay_read", "irq_reexec", "dr11_csr": begin
        rc_finish_common();
        $display("MEASURE %s: %0d device reads, %0d interrupts raised, handler ran %0d times",
                 test_name, ahb.fifo_pops, rc_irq_pulses, ahb_word(ReportAddr));
        if (ahb_word(ReportAddr) != rc_irq_pulses) begin
          fail($sformatf("handler ran %0d times for %0d interrupts", ahb_word(ReportAddr), rc_irq_pulses));
        end
        if (ahb.fifo_pops != ahb_word(ReportAddr + 8) + 1) begin
          fail($sformatf("device read %0d times for %0d loads", ahb.fifo_pops, ahb_word(ReportAddr + 8) + 1));
        end
      end
      "sb_full": begin
        rc_finish_common();
        $display("MEASURE sb_full: %0d cycles full with unverified stores, %0d epochs ended at a store",
                 rc_full_lagging, rc_store_commits);
        if (rc_full_lagging == 0) fail("the store buffer never filled while verification lagged");
        if (rc_store_commits == 0) fail("no epoch closed at a store");
      end
      "tcm_race": begin
        rc_finish_common();
        $display("MEASURE tcm_race: %0d of %0d rounds with the drain granted between the read and its rewrite",
                 rc_races, RcRaceRounds);
        $display("MEASURE tcm_race: %0d corrected reads", rc_corrections);
        if (rc_word_races == 0) fail("no whole-word drain met a correction rewrite");
        if (rc_races == rc_word_races) fail("no read-modify-write drain met a correction rewrite");
        if (rc_corrections < RcRaceRounds / 2) fail("fewer corrected reads than rounds with a load first");
      end
      default: ;
    endcase
  endtask
