// Verified-copy upset late in a commit cycle, after the whole-copy check has settled

  // The simulator has no delays, so the late upset is planted as its outcome: the commit goes
  // ahead, and the flipped bit is in the verified copy and in every register that took the copy
  // at that edge. The register is one that the commit cycle's verified retire does not write.
  localparam int unsigned LateCopyEntry = 1;
  localparam int unsigned LateCopyBit = 5;
  localparam int unsigned LateCopyStep = 3;

  int unsigned latecopy_resets_before;

  function automatic bit latecopy_owns(string name);
    return name == "latecopy";
  endfunction

  function automatic bit latecopy_commit_free();
    return dut.commit.valid &&
           !(dut.vret.valid && dut.vret.rd_we && 32'(dut.vret.rd) == LateCopyEntry + 1);
  endfunction

  task automatic latecopy_flip();
    dut.u_recovery_unit.u_checkpoint.vcopy_q.regs[LateCopyEntry][LateCopyBit] =
        !dut.u_recovery_unit.u_checkpoint.vcopy_q.regs[LateCopyEntry][LateCopyBit];
    dut.u_recovery_unit.u_checkpoint.ckpt_q.regs[LateCopyEntry][LateCopyBit] =
        !dut.u_recovery_unit.u_checkpoint.ckpt_q.regs[LateCopyEntry][LateCopyBit];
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
    uc2_now = '{unit: "checkpoint", flop: "vcopy_q", field: "regs", bit_index: LateCopyBit,
                flip_cycle: cycle, detect_cycle: -1, detect_src: ERR_RESIDUE,
                detect_class: ECLS_LOG, rolled_back: 1'b0, safe: 1'b0, rewind_cycle: -1,
                rollback: 1'b0, core_reset: 1'b0, resume_cycle: -1};
    uc2_armed = 1'b1;
    latecopy_flip();
    $display("latecopy: x%0d bit %0d flipped as the commit of tag %0d took it, cycle %0d",
             LateCopyEntry + 1, LateCopyBit, dut.u_recovery_unit.u_checkpoint.ckpt_q.tag - 1, cycle);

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

  // One upset must end in a rewind, never in a core reset, and the streams must be those of the
  // fault-free run
  task automatic latecopy_check();
    finish_uc2();
    foreach (uc2_flips[i]) begin
      if (uc2_flips[i].core_reset) fail("latecopy: the upset ended in a core reset");
      if (uc2_flips[i].detect_cycle < 0 || uc2_flips[i].rewind_cycle < 0) begin
        fail("latecopy: the upset was not rewound");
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
