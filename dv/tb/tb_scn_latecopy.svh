// Verified-copy upset late in a commit cycle, after the whole-copy check has settled

  // The simulator has no delays, so the late upset is planted as its outcome: the commit goes
  // ahead, and the flipped bit is in the verified copy and in every register that took the copy
  // at that edge. The register is one that the commit cycle's verified retire does not write.
  // latecopy flips a data bit of x2, latecopy_check one of its check bits.
  localparam int unsigned LateCopyEntry = 1;
  localparam int unsigned LateCopyBit = 5;
  localparam int unsigned LateCopyStep = 3;
  localparam int unsigned LateCopyCheckBit = 3;

  int unsigned latecopy_resets_before;

  // Events after the flip, and the first verified write of the flipped register
  longint latecopy_flip_cycle = -1;
  longint latecopy_walk_cycle = -1;
  word_t latecopy_walk_detail;
  longint latecopy_vcopy_cycle = -1;
  longint latecopy_rewrite_cycle = -1;

  always @(posedge clk) begin
    if (latecopy_flip_cycle >= 0 && rst_n) begin
      if (dut.err_events[ERR_CKPT_WALK].valid && latecopy_walk_cycle < 0) begin
        latecopy_walk_cycle = cycle;
        latecopy_walk_detail = dut.err_events[ERR_CKPT_WALK].detail;
      end
      if (dut.err_events[ERR_VCOPY_PARITY].valid && latecopy_vcopy_cycle < 0) begin
        latecopy_vcopy_cycle = cycle;
      end
      if (dut.vret.valid && dut.vret.rd_we && 32'(dut.vret.rd) == LateCopyEntry + 1 &&
          latecopy_rewrite_cycle < 0 && cycle > latecopy_flip_cycle) begin
        latecopy_rewrite_cycle = cycle;
      end
    end
  end

  function automatic bit latecopy_owns(string name);
    return name == "latecopy" || name == "latecopy_check";
  endfunction

  function automatic bit latecopy_commit_free();
    return dut.commit.valid &&
           !(dut.vret.valid && dut.vret.rd_we && 32'(dut.vret.rd) == LateCopyEntry + 1);
  endfunction

  task automatic latecopy_flip();
    if (test_name == "latecopy_check") begin
      dut.u_recovery_unit.u_checkpoint.vcopy_q.regs_check[LateCopyEntry][LateCopyCheckBit] =
          !dut.u_recovery_unit.u_checkpoint.vcopy_q.regs_check[LateCopyEntry][LateCopyCheckBit];
      dut.u_recovery_unit.u_checkpoint.ckpt_q.regs_check[LateCopyEntry][LateCopyCheckBit] =
          !dut.u_recovery_unit.u_checkpoint.ckpt_q.regs_check[LateCopyEntry][LateCopyCheckBit];
    end else begin
      dut.u_recovery_unit.u_checkpoint.vcopy_q.regs[LateCopyEntry][LateCopyBit] =
          !dut.u_recovery_unit.u_checkpoint.vcopy_q.regs[LateCopyEntry][LateCopyBit];
      dut.u_recovery_unit.u_checkpoint.ckpt_q.regs[LateCopyEntry][LateCopyBit] =
          !dut.u_recovery_unit.u_checkpoint.ckpt_q.regs[LateCopyEntry][LateCopyBit];
    end
  endtask

  task automatic latecopy_plant();
    int unsigned errors_before;
    int unsigned steps = 0;
    while (steps < LateCopyStep) begin
      wait_irq_entry();
      steps++;
    end
    repeat (150) @(posedge clk);
    do begin
      @(posedge clk);
    end while (!latecopy_commit_free());
    @(negedge clk);

    errors_before = scoreboard.errors;
    uc2_now = '{unit: "checkpoint", flop: "vcopy_q",
                field: test_name == "latecopy_check" ? "regs_check" : "regs",
                bit_index: test_name == "latecopy_check" ? LateCopyCheckBit : LateCopyBit,
                flip_cycle: cycle, detect_cycle: -1, detect_src: ERR_RESIDUE,
                detect_class: ECLS_LOG, rolled_back: 1'b0, safe: 1'b0, rewind_cycle: -1,
                rollback: 1'b0, core_reset: 1'b0, resume_cycle: -1};
    uc2_armed = 1'b1;
    latecopy_flip_cycle = cycle;
    latecopy_flip();
    $display("%s: x%0d %s bit %0d flipped as the commit of tag %0d took it, cycle %0d", test_name,
             LateCopyEntry + 1, test_name == "latecopy_check" ? "check" : "data",
             test_name == "latecopy_check" ? LateCopyCheckBit : LateCopyBit,
             dut.u_recovery_unit.u_checkpoint.ckpt_q.tag - 1, cycle);

    while (cycle < uc2_now.flip_cycle + Uc2Window && uc2_now.resume_cycle < 0) @(posedge clk);
    repeat (20) @(posedge clk);
    uc2_armed = 1'b0;
    uc2_report(0, uc2_now);
    void'(uc2_escaped(0, errors_before, 1'b0));
  endtask

  task automatic scenario_latecopy();
    string wheel_path;
    string ahb_path;
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else begin
      fail("no fault-free wheel and AHB streams to compare with");
    end
    latecopy_resets_before = core_resets_seen;
    fork
      run_fixed_sensors();
      replay_monitor();
    join_none
    latecopy_plant();
    wait (ahb.mailbox_written);
  endtask

  // The checkpoint corrects its copy within three cycles. The verified copy then either ends in
  // one rollback, or heals without one when the program writes the register before the walker
  // or a ready commit finds it. Either way there is no core reset and the streams are those of
  // the fault-free run.
  task automatic latecopy_check();
    finish_uc2();
    if (latecopy_walk_cycle < 0 || latecopy_walk_cycle - latecopy_flip_cycle > 3) begin
      fail("latecopy: the checkpoint was not corrected within three cycles");
    end else if (latecopy_walk_detail != 32'h0001_0000 + LateCopyEntry) begin
      fail($sformatf("latecopy: ERR_CKPT_WALK detail %08h", latecopy_walk_detail));
    end
    foreach (uc2_flips[i]) begin
      if (uc2_flips[i].core_reset) fail("latecopy: the upset ended in a core reset");
      if (uc2_flips[i].rewind_cycle >= 0) begin
        if (latecopy_vcopy_cycle < 0) fail("latecopy: rewound without ERR_VCOPY_PARITY");
        $display("latecopy: rolled back, ERR_VCOPY_PARITY %0d cycles after the flip",
                 latecopy_vcopy_cycle - latecopy_flip_cycle);
      end else if (latecopy_vcopy_cycle >= 0) begin
        fail("latecopy: ERR_VCOPY_PARITY without a rewind");
      end else if (latecopy_rewrite_cycle < 0) begin
        fail("latecopy: no rewind, and the register was never written again");
      end else begin
        $display("latecopy: no rollback, x%0d written again %0d cycles after the flip",
                 LateCopyEntry + 1, latecopy_rewrite_cycle - latecopy_flip_cycle);
      end
    end
    if (core_resets_seen != latecopy_resets_before) begin
      fail($sformatf("latecopy: %0d core resets", core_resets_seen - latecopy_resets_before));
    end
  endtask

  task automatic latecopy_configure();
    if (!latecopy_owns(test_name)) return;
    flips_wanted = 1;
  endtask

  task automatic latecopy_run(output bit handled);
    handled = latecopy_owns(test_name);
    if (handled) scenario_latecopy();
  endtask

  task automatic latecopy_finish();
    if (latecopy_owns(test_name)) latecopy_check();
  endtask
