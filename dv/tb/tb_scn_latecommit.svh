// Late commit: a flag in the main core while the commit of an older epoch is held

  localparam int unsigned LateWantedHits = 6;
  localparam int unsigned LateTries = 48;
  localparam int unsigned LateFlipReg = 21;
  localparam int unsigned LateWaitLimit = 6000;

  // Forced values live in the module, because a force keeps referring to its right-hand side
  logic [NumRegs-1:1][RWordW-1:0] late_force_regs;
  csr_state_t late_force_csr;

  int unsigned late_hits;
  int unsigned late_tries;
  int unsigned late_misaligned;
  int unsigned late_flags;
  bit late_held;
  tag_t late_held_last;
  tag_t late_flag_tag;
  int late_distances[$];

  // The case itself: the verified stream passes the last tag of a due epoch while csr_ok holds
  // its commit. The misalignment check is the checkpoint's own rule, counted here so that it
  // fails the test whatever the simulator does with an assertion error.
  task automatic late_watch();
    forever begin
      @(posedge clk);
      if (rst_n && por_done && !core_reset) begin
        if (dut.u_epoch_unit.u_epoch_ctrl.oldest_done && !dut.csr_ok && dut.vret.valid &&
            dut.vret.tag != dut.u_epoch_unit.u_epoch_ctrl.closed_q[0].last && !late_held) begin
          late_held = 1'b1;
          late_held_last = dut.u_epoch_unit.u_epoch_ctrl.closed_q[0].last;
        end
        if (dut.flag.valid) begin
          late_flags++;
          late_flag_tag = dut.flag.tag;
        end
        if (dut.commit.valid &&
            !(dut.vret.valid && dut.vret.tag == dut.commit.tag) &&
            dut.u_recovery_unit.u_checkpoint.vcopy_q.tag != dut.commit.tag + tag_t'(1)) begin
          late_misaligned++;
          $display("late: commit of tag %0d takes the verified copy with next tag %0d at cycle %0d",
                   dut.commit.tag, dut.u_recovery_unit.u_checkpoint.vcopy_q.tag, cycle);
        end
      end
    end
  endtask

  // At the top a held commit can only come from a main-core flag two places after the epoch
  // end, so a late commit finds one closed epoch, no verified retire in its cycle and the verified
  // stream one past the end. The controller's other late-commit cases are covered by its unit
  // test alone, and a change that makes them reachable here must be covered at the top first.
  LateCommitShape: assert property (@(posedge clk) disable iff (!rst_n || !por_done)
      dut.u_epoch_unit.u_epoch_ctrl.late_commit |->
          (dut.u_epoch_unit.u_epoch_ctrl.closed_count_q == 2'd1) && !dut.vret.valid &&
          (dut.commit.tag == dut.u_epoch_unit.u_epoch_ctrl.closed_q[0].last + tag_t'(1)))
    else fail($sformatf("late commit at cycle %0d outside the one case reachable at the top", cycle));

  task automatic latecommit_configure();
  endtask

  task automatic latecommit_run(output bit handled);
    handled = 1'b1;
    case (test_name)
      "late_commit": begin
        fork
          late_watch();
        join_none
        scenario_late_commit();
      end
      default: handled = 1'b0;
    endcase
  endtask

  // Running, a checkpoint in place and a commit since the last rollback
  task automatic late_settle();
    int unsigned seen = 0;
    longint limit = cycle + LateWaitLimit;
    while ((seen < 2 || model.state != LADDER_RUN || !model.commit_since_rollback ||
            !model.ckpt_valid) && cycle < limit) begin
      @(posedge clk);
      if (dut.commit.valid && !core_reset) seen++;
    end
    if (cycle >= limit) fail("late: no two commits before a round");
  endtask

  // Flip the residue of s5 in the main core's register file when the instruction in decode reads
  // it and lies DISTANCE after an epoch end: the epoch that has just closed, or else the end of
  // the open one by the length rule. s5 is never written inside the program's loop.
  task automatic late_flip(int unsigned distance, output bit done);
    longint limit = cycle + LateWaitLimit;
    done = 1'b0;
    while (!done && cycle < limit) begin
      tag_t predicted;
      logic reads;
      @(negedge clk);
      if (dut.u_epoch_unit.u_epoch_ctrl.closed_count_q == 2'd1) begin
        predicted = dut.u_epoch_unit.u_epoch_ctrl.closed_q[0].last;
      end else begin
        predicted = dut.u_epoch_unit.u_epoch_ctrl.open_first_q + tag_t'(EpochLen - 1);
      end
      reads = (dut.u_core_main.id_op.use_rs1 && dut.u_core_main.id_op.rs1 == reg_addr_t'(LateFlipReg)) ||
              (dut.u_core_main.id_op.use_rs2 && dut.u_core_main.id_op.rs2 == reg_addr_t'(LateFlipReg));
      if (!core_reset && dut.u_epoch_unit.u_epoch_ctrl.mode_q &&
          dut.u_epoch_unit.u_epoch_ctrl.closed_count_q != 2'd2 && dut.u_core_main.id_valid &&
          reads && dut.u_core_main.tag_q == predicted + tag_t'(distance)) begin
        late_force_regs = dut.u_core_main.u_regfile.regs_q;
        late_force_regs[LateFlipReg][0] = !late_force_regs[LateFlipReg][0];
        force dut.u_core_main.u_regfile.regs_q = late_force_regs;
        #1ps;
        release dut.u_core_main.u_regfile.regs_q;
        done = 1'b1;
      end
    end
  endtask

  // A CSR upset in the checker: a lockstep mismatch, which the safety manager rolls back
  task automatic late_flip_checker_csr(int unsigned bit_index);
`ifndef DOR_BUILD_SMALL
    late_force_csr = dut.gen_checker.u_core_checker.u_csr.state_q;
    late_force_csr.mscratch[bit_index] = !late_force_csr.mscratch[bit_index];
    force dut.gen_checker.u_core_checker.u_csr.state_q = late_force_csr;
    #1ps;
    release dut.gen_checker.u_core_checker.u_csr.state_q;
`else
    fail($sformatf("late: no checker core for the CSR flip of bit %0d", bit_index));
`endif
  endtask

  // Each round flips s5 two to five instructions past an epoch end. When the commit of that
  // epoch was held and the verified stream went past it, a lockstep mismatch right after the
  // first commit that follows forces a rollback to the checkpoint that commit wrote.
  task automatic scenario_late_commit();
    // Under Verilator a wait on a function call never wakes. We poll at the falling edge,
    // because a poll at the rising edge would race the AHB model's record of the write.
    while (ahb_write_index(MarkerAddr, 32'h1) < 0) @(negedge clk);
    while (late_hits < LateWantedHits && late_tries < LateTries) begin
      int unsigned distance = 2 + late_tries % 4;
      int unsigned flags_before;
      int unsigned rollbacks_before;
      longint limit;
      bit flipped;
      bit committed = 1'b0;

      late_tries++;
      late_settle();
      late_held = 1'b0;
      flags_before = late_flags;
      late_flip(distance, flipped);
      if (!flipped) begin
        fail($sformatf("late: no reader of s5 at distance %0d within %0d cycles", distance,
                       LateWaitLimit));
        break;
      end
      model.inject_result();

      // The retry, its restart and the first commit after it
      limit = cycle + LateWaitLimit;
      while (late_flags == flags_before && cycle < limit) @(posedge clk);
      while (!dut.core_restart && cycle < limit) @(posedge clk);
      while (!committed && cycle < limit) begin
        @(posedge clk);
        committed = dut.commit.valid && !core_reset;
      end
      if (!committed) begin
        fail($sformatf("late: round %0d never committed after the retry", late_tries));
        break;
      end
      if (!late_held) continue;

      late_hits++;
      late_distances.push_back(int'(tag_t'(late_flag_tag - late_held_last)));
      $display("late: round %0d, epoch end %0d, flag on %0d, commit of tag %0d at cycle %0d",
               late_tries, late_held_last, late_flag_tag, dut.commit.tag, cycle);
      rollbacks_before = rollbacks_seen;
      @(negedge clk);
      late_flip_checker_csr(3 + late_hits);
      model.lockstep_mismatch(cycle);
      limit = cycle + LateWaitLimit;
      while (rollbacks_seen == rollbacks_before && cycle < limit) @(posedge clk);
      if (rollbacks_seen == rollbacks_before) begin
        fail($sformatf("late: round %0d, no rollback after the checker CSR flip", late_tries));
        break;
      end
    end
  endtask

  task automatic latecommit_finish();
    log_entry_t entries[$];
    string distances = "";
    if (test_name != "late_commit") return;
    foreach (late_distances[i]) distances = {distances, $sformatf(" %0d", late_distances[i])};
    $display("MEASURE late_commit: %0d rounds, %0d held commits (flag distances%s), %0d misaligned commits, %0d retries, %0d rollbacks",
             late_tries, late_hits, distances, late_misaligned, model.retries, rollbacks_seen);
    if (late_hits == 0) fail("late: no round held a commit while the verified stream went past it");
    if (late_misaligned != 0) fail($sformatf("late: %0d commits took a verified copy of another tag", late_misaligned));
    if (model.pending_injections != 0) fail($sformatf("late: %0d flips were never retried", model.pending_injections));
    if (model.unmatched_retries != 0) fail("late: retry without a planted flip");
    if (rollbacks_seen != model.rollbacks) fail("late: rollbacks differ from the model");
    if (core_resets_seen != model.core_resets) fail("late: core resets differ from the model");
    check_counter(SysRollbacks, model.rollbacks, "SYS.ROLLBACKS");
    check_fault_log(entries);
  endtask
