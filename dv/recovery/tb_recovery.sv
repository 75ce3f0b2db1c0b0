// Recovery unit testbench: retry, retry limit, rollback and checkpoint parity
`timescale 1ns / 1ps

module tb_recovery;
  import dor_pkg::*;
  import dor_recovery_pkg::*;

  localparam int unsigned Watchdog = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  retire_t    vret;
  csr_state_t csr;
  tag_event_t flag;
  word_t      flag_pc;
  tag_event_t commit_req;
  tag_event_t commit;
  logic       commit_ready;
  logic       vcopy_ok;
  logic       ckpt_valid;
  logic       loads_idle;
  logic       rollback_req;
  ckpt_inj_t  inj;
  logic       flush;
  restore_t   restore;
  logic       restart;
  rewind_t    rewind;
  logic       rollback_done;
  logic       busy;
  logic       close_req;
  err_event_t err_residue;
  err_event_t err_limit;
  err_event_t err_vcopy;
  err_event_t err_walk;
  err_event_t err_restore;

  dor_recovery_unit dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .vret_i            (vret),
      .m_csr_i           (csr),
      .c_csr_i           (csr),
      .all_verified_i    (1'b0),
      .flag_i            (flag),
      .flag_pc_i         (flag_pc),
      .commit_i          (commit),
      .commit_ready_i    (commit_ready),
      .ckpt_valid_i      (ckpt_valid),
      .loads_idle_i      (loads_idle),
      .rollback_req_i    (rollback_req),
      .inj_i             (inj),
      .flush_o           (flush),
      .restore_o         (restore),
      .restart_o         (restart),
      .rewind_o          (rewind),
      .rollback_done_o   (rollback_done),
      .busy_o            (busy),
      .ckpt_close_req_o  (close_req),
      .vcopy_ok_o        (vcopy_ok),
      .err_residue_o     (err_residue),
      .err_retry_limit_o (err_limit),
      .err_vcopy_parity_o(err_vcopy),
      .err_ckpt_walk_o   (err_walk),
      .err_ckpt_restore_o(err_restore)
  );

  // The epoch unit's gate: a commit that is ready goes out only while the copy is good
  assign commit_ready = commit_req.valid;
  assign commit.valid = commit_req.valid && vcopy_ok;
  assign commit.tag = commit_req.tag;

  // Reference model of the architectural state, written from the retire stream
  rword_t ref_regs[NumCkptRegs];
  rword_t ckpt_regs[NumCkptRegs];
  word_t ref_pc;
  word_t ckpt_pc;
  tag_t next_tag;
  tag_t ckpt_tag;

  // Event counters
  int flushes;
  int restores;
  int restarts;
  int residues;
  int limits;
  int vcopy_errs;
  int walk_errs;
  int restore_errs;
  int dones;
  word_t last_vcopy_detail;
  restore_t last_restore;
  rewind_t last_rewind;
  int restore_cycle;
  int restart_cycle;
  int cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (flush) flushes <= flushes + 1;
      if (restore.valid) begin
        restores <= restores + 1;
        last_restore <= restore;
        restore_cycle <= cycle;
      end
      // the rewind comes two cycles ahead of its restore
      if (rewind.valid) last_rewind <= rewind;
      if (restart) begin
        restarts <= restarts + 1;
        restart_cycle <= cycle;
      end
      if (err_residue.valid) residues <= residues + 1;
      if (err_limit.valid) limits <= limits + 1;
      if (err_vcopy.valid) begin
        vcopy_errs <= vcopy_errs + 1;
        last_vcopy_detail <= err_vcopy.detail;
      end
      if (err_walk.valid) walk_errs <= walk_errs + 1;
      if (err_restore.valid) restore_errs <= restore_errs + 1;
      if (rollback_done) dones <= dones + 1;
    end
  end

  // Output trace for the upset runs
  typedef struct packed {
    logic       flush;
    restore_t   restore;
    logic       restart;
    rewind_t    rewind;
    logic       rollback_done;
    logic       busy;
    logic       close_req;
    logic       vcopy_ok;
    err_event_t err_residue;
    err_event_t err_limit;
    err_event_t err_vcopy;
    err_event_t err_walk;
    err_event_t err_restore;
  } trace_t;

  logic tracing = 1'b0;
  logic fixed_data = 1'b0;
  trace_t trace[$];

  always @(posedge clk) begin
    if (tracing) begin
      trace.push_back('{flush, restore, restart, rewind, rollback_done, busy, close_req, vcopy_ok,
                        err_residue, err_limit, err_vcopy, err_walk, err_restore});
    end
  end

  // One copy of a triplicated register, flipped in every bit for the rest of the cycle
  typedef enum int {
    UPSET_NONE,
    UPSET_ROLLBACK_STATE,
    UPSET_ROLLBACK_WAIT,
    UPSET_ROLLBACK_VALID,
    UPSET_RETRY_CONTROL,
    UPSET_SRC_BAD,
    UPSET_WALK_VALID
  } upset_e;

  logic [63:0] upset_word;

  task automatic upset_copy(upset_e upset);
    @(negedge clk);
    unique case (upset)
      UPSET_ROLLBACK_STATE: begin
        upset_word = 64'(~dut.u_rollback.u_state.copy_a_q);
        force dut.u_rollback.u_state.copy_a_q = upset_word;
        #1 release dut.u_rollback.u_state.copy_a_q;
      end
      UPSET_ROLLBACK_WAIT: begin
        upset_word = 64'(~dut.u_rollback.u_wait.copy_b_q);
        force dut.u_rollback.u_wait.copy_b_q = upset_word;
        #1 release dut.u_rollback.u_wait.copy_b_q;
      end
      UPSET_ROLLBACK_VALID: begin
        upset_word = 64'(~dut.u_rollback.u_restore_valid.copy_c_q);
        force dut.u_rollback.u_restore_valid.copy_c_q = upset_word;
        #1 release dut.u_rollback.u_restore_valid.copy_c_q;
      end
      UPSET_RETRY_CONTROL: begin
        upset_word = 64'(~dut.u_retry.u_control.copy_a_q);
        force dut.u_retry.u_control.copy_a_q = upset_word;
        #1 release dut.u_retry.u_control.copy_a_q;
      end
      UPSET_SRC_BAD: begin
        upset_word = 64'(~dut.u_checkpoint.u_src_bad.copy_b_q);
        force dut.u_checkpoint.u_src_bad.copy_b_q = upset_word;
        #1 release dut.u_checkpoint.u_src_bad.copy_b_q;
      end
      UPSET_WALK_VALID: begin
        upset_word = 64'(~dut.u_checkpoint.u_walk_valid.copy_c_q);
        force dut.u_checkpoint.u_walk_valid.copy_c_q = upset_word;
        #1 release dut.u_checkpoint.u_walk_valid.copy_c_q;
      end
      default: ;
    endcase
  endtask

  // A rollback and then a retry, each held in its wait by busy loads. The upset comes in the
  // given cycle of the rollback's wait (phase 0), of the retry's wait (phase 1), or in the
  // rollback's restore cycle (phase 2).
  task automatic upset_run(upset_e upset, int phase, int at);
    fixed_data = 1'b1;
    reset_all();
    repeat (5) retire_one(1'b0);
    retire_one(1'b1);
    repeat (4) retire_one(1'b0);
    trace.delete();
    tracing = 1'b1;
    loads_idle = 1'b0;
    rollback_req = 1'b1;
    @(posedge clk);
    #1 rollback_req = 1'b0;
    repeat (at) @(posedge clk);
    if (phase == 0) upset_copy(upset);
    repeat (6) @(posedge clk);
    #1 loads_idle = 1'b1;
    if (phase == 2) begin
      while (dut.u_rollback.state_q != dut.u_rollback.ROLLBACK_RESTORE) begin
        @(posedge clk);
        #1;
      end
      upset_copy(upset);
    end
    wait_idle();
    ref_regs = ckpt_regs;
    ref_pc   = ckpt_pc;
    next_tag = ckpt_tag;
    repeat (3) retire_one(1'b0);
    loads_idle = 1'b0;
    raise_flag(next_tag);
    repeat (at) @(posedge clk);
    if (phase == 1) upset_copy(upset);
    repeat (6) @(posedge clk);
    #1 loads_idle = 1'b1;
    wait_idle();
    repeat (NumEntries + 2) @(posedge clk);
    #1 tracing = 1'b0;
  endtask

  // Each upset run must give the outputs of the run without an upset, cycle by cycle
  task automatic check_upset(string what, upset_e upset, int phase, int at);
    trace_t clean[$];
    upset_run(UPSET_NONE, phase, at);
    clean = trace;
    upset_run(upset, phase, at);
    check({what, " trace length"}, trace.size(), clean.size());
    foreach (clean[i]) begin
      if (i < trace.size() && trace[i] != clean[i]) begin
        $error("%s: outputs differ in cycle %0d of the trace", what, i);
        break;
      end
    end
  endtask

  task automatic clear_counts();
    flushes = 0;
    restores = 0;
    restarts = 0;
    residues = 0;
    limits = 0;
    vcopy_errs = 0;
    walk_errs = 0;
    restore_errs = 0;
    dones = 0;
  endtask

  task automatic reset_all();
    vret = '0;
    csr = '0;
    csr.priv = PRIV_M;
    flag = '0;
    flag_pc = '0;
    commit_req = '0;
    ckpt_valid = 1'b0;
    loads_idle = 1'b1;
    rollback_req = 1'b0;
    inj = '0;
    rst_n = 1'b0;
    for (int r = 0; r < NumCkptRegs; r++) begin
      ref_regs[r]  = '0;
      ckpt_regs[r] = '0;
    end
    ref_pc   = ResetVector;
    ckpt_pc  = ResetVector;
    next_tag = '0;
    ckpt_tag = '0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    clear_core_counts();
  endtask

  task automatic clear_core_counts();
    @(posedge clk);
    #1 clear_counts();
  endtask

  // One verified retire writing x(1 + tag % 31)
  task automatic retire_one(logic with_commit);
    rword_t value;
    reg_addr_t rd;
    value.value = fixed_data ? word_t'(32'h9E37_79B9 * (int'(next_tag) + 1)) : $urandom();
    value.residue = residue32(value.value);
    rd = reg_addr_t'(1 + int'(next_tag) % 31);
    vret = '0;
    vret.valid = 1'b1;
    vret.tag = next_tag;
    vret.pc = ref_pc;
    vret.npc = ref_pc + 4;
    vret.cls = CLS_ALU;
    vret.rd = rd;
    vret.rd_we = 1'b1;
    vret.wdata = value;
    ref_regs[rd-1] = value;
    ref_pc = ref_pc + 4;
    next_tag = next_tag + 1;
    commit_req = '0;
    if (with_commit) begin
      commit_req.valid = 1'b1;
      commit_req.tag = vret.tag;
    end
    if (with_commit && vcopy_ok) begin
      ckpt_regs = ref_regs;
      ckpt_pc = ref_pc;
      ckpt_tag = next_tag;
      ckpt_valid = 1'b1;
    end
    @(posedge clk);
    #1 vret = '0;
    commit_req = '0;
  endtask

  task automatic plant_vcopy(int entry, int bit_index);
    inj.valid = 1'b1;
    inj.entry = 6'(entry);
    inj.bit_index = 6'd32 + 6'(bit_index);
    @(posedge clk);
    #1 inj = '0;
  endtask

  task automatic raise_flag(tag_t tag);
    flag.valid = 1'b1;
    flag.tag = tag;
    flag_pc = 32'h100 + word_t'(tag);
    @(posedge clk);
    #1 flag = '0;
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (busy && guard < 400) begin
      @(posedge clk);
      guard++;
    end
    repeat (3) @(posedge clk);
    #1;
  endtask

  task automatic check(string what, int seen, int want);
    if (seen != want) begin
      $error("%s is %0d, expected %0d", what, seen, want);
    end
  endtask

  task automatic check_restore(string what, logic from_ckpt);
    for (int r = 0; r < NumCkptRegs; r++) begin
      if (last_restore.regs[r+1] != (from_ckpt ? ckpt_regs[r] : ref_regs[r])) begin
        $error("%s: x%0d restored as %h", what, r + 1, last_restore.regs[r+1]);
      end
    end
    check({what, " pc"}, int'(last_restore.pc), int'(from_ckpt ? ckpt_pc : ref_pc));
    check({what, " tag"}, int'(last_restore.tag), int'(from_ckpt ? ckpt_tag : next_tag));
  endtask

  // Plant one flipped bit in an entry of either copy and let the walker go round once
  task automatic walk_flip(string what, int entry, logic to_vcopy);
    reset_all();
    repeat (3) retire_one(1'b0);
    retire_one(1'b1);
    inj.valid = 1'b1;
    inj.entry = 6'(entry);
    inj.bit_index = {to_vcopy, 5'd7};
    @(posedge clk);
    #1 inj = '0;
    repeat (NumEntries + 2) @(posedge clk);
    #1;
    check({what, " verified copy errors"}, int'(vcopy_errs > 0), int'(to_vcopy));
    check({what, " checkpoint errors"}, int'(walk_errs > 0), int'(!to_vcopy));
    check({what, " close request"}, int'(close_req), int'(!to_vcopy));
  endtask

  initial begin
    cycle = 0;
    clear_counts();

    // Retry: flush at once, reload from the verified copy, rewind to the flagged tag
    reset_all();
    repeat (10) retire_one(1'b0);
    raise_flag(next_tag);
    wait_idle();
    check("retry flushes", flushes, 1);
    check("retry restores", restores, 1);
    check("retry restarts", restarts, 1);
    check("restart delay", restart_cycle - restore_cycle, 1);
    check("residue events", residues, 1);
    check_restore("retry", 1'b0);
    check("rewind is a retry", int'(last_rewind.rollback), 0);
    check("rewind tag", int'(last_rewind.tag), int'(next_tag));

    // Third flag on one instruction is the retry limit
    clear_counts();
    raise_flag(next_tag);
    wait_idle();
    raise_flag(next_tag);
    wait_idle();
    check("second retry restores", restores, 1);
    check("limit events", limits, 1);
    check("residue events", residues, 2);

    // Rollback: from the epoch checkpoint, verified copy reloaded too
    reset_all();
    repeat (5) retire_one(1'b0);
    retire_one(1'b1);
    repeat (4) retire_one(1'b0);
    rollback_req = 1'b1;
    @(posedge clk);
    #1 rollback_req = 1'b0;
    wait_idle();
    check("rollback restores", restores, 1);
    check("rollback done", dones, 1);
    check_restore("rollback", 1'b1);
    check("rewind is a rollback", int'(last_rewind.rollback), 1);
    check("rewind tag", int'(last_rewind.tag), int'(ckpt_tag));
    ref_regs = ckpt_regs;
    ref_pc   = ckpt_pc;
    next_tag = ckpt_tag;
    clear_counts();
    raise_flag(next_tag);
    wait_idle();
    check_restore("retry after rollback", 1'b0);

    // Rollback request during a retry wins
    clear_counts();
    loads_idle = 1'b0;
    raise_flag(next_tag);
    repeat (3) @(posedge clk);
    #1 rollback_req = 1'b1;
    @(posedge clk);
    #1 rollback_req = 1'b0;
    repeat (4) @(posedge clk);
    #1 loads_idle = 1'b1;
    wait_idle();
    check("one restore", restores, 1);
    check("rollback done", dones, 1);
    check_restore("rollback over retry", 1'b1);

    // A rollback clears the flag count, so the re-executed instruction is retried again
    reset_all();
    repeat (3) retire_one(1'b0);
    retire_one(1'b1);
    repeat (2) retire_one(1'b0);
    clear_counts();
    repeat (3) begin
      raise_flag(next_tag);
      wait_idle();
    end
    check("retries before the limit", restores, 2);
    check("limit before the rollback", limits, 1);
    rollback_req = 1'b1;
    @(posedge clk);
    #1 rollback_req = 1'b0;
    wait_idle();
    check_restore("rollback after the limit", 1'b1);
    ref_regs = ckpt_regs;
    ref_pc   = ckpt_pc;
    next_tag = ckpt_tag;
    repeat (2) retire_one(1'b0);
    clear_counts();
    raise_flag(next_tag);
    wait_idle();
    check("retry after the rollback", restores, 1);
    check("limit after the rollback", limits, 0);
    check_restore("retry after the limit and rollback", 1'b0);

    // No rollback without a checkpoint
    reset_all();
    retire_one(1'b0);
    rollback_req = 1'b1;
    @(posedge clk);
    #1 rollback_req = 1'b0;
    repeat (10) @(posedge clk);
    check("no flush without a checkpoint", flushes, 0);

    // Walker finds an upset in the epoch checkpoint and asks for a close
    reset_all();
    repeat (3) retire_one(1'b0);
    retire_one(1'b1);
    inj.valid = 1'b1;
    inj.entry = 6'd3;
    inj.bit_index = 6'd4;
    @(posedge clk);
    #1 inj = '0;
    repeat (NumEntries + 2) @(posedge clk);
    #1;
    check("walker finds the checkpoint", int'(walk_errs > 0), 1);
    check("close request", int'(close_req), 1);
    retire_one(1'b1);
    @(posedge clk);
    #1;
    check("close request after commit", int'(close_req), 0);

    // Clean copies: one whole walk reports nothing, and every report is a known value
    reset_all();
    retire_one(1'b1);
    repeat (NumEntries + 2) begin
      @(posedge clk);
      #1;
      if (err_walk.valid !== 1'b0 || err_vcopy.valid !== 1'b0 || close_req !== 1'b0) begin
        $error("walker reports %b/%b/%b on clean copies", err_walk.valid, err_vcopy.valid,
               close_req);
      end
    end

    // Every kind of entry is walked: the last register, the PC and the CSR words
    walk_flip("x31 in the checkpoint", EntryPc - 1, 1'b0);
    walk_flip("PC in the checkpoint", EntryPc, 1'b0);
    walk_flip("PC in the verified copy", EntryPc, 1'b1);
    walk_flip("first CSR word in the checkpoint", EntryCsr0, 1'b0);
    walk_flip("last CSR word in the verified copy", NumEntries - 1, 1'b1);

    // An upset CSR word of the verified copy stays bad through count steps
    reset_all();
    retire_one(1'b1);
    clear_counts();
    inj.valid = 1'b1;
    inj.entry = 6'(EntryCsr0 + 16);
    inj.bit_index = {1'b1, 5'd4};
    @(posedge clk);
    #1 inj = '0;
    repeat (NumEntries + 2) retire_one(1'b0);
    check("verified copy errors after count steps", int'(vcopy_errs > 0), 1);

    // Upset in the checkpoint found at the restore
    reset_all();
    retire_one(1'b1);
    inj.valid = 1'b1;
    inj.entry = 6'd0;
    inj.bit_index = 6'd1;
    @(posedge clk);
    #1 inj = '0;
    rollback_req = 1'b1;
    @(posedge clk);
    #1 rollback_req = 1'b0;
    wait_idle();
    check("restore refused", restores, 0);
    check("restore error", restore_errs, 1);

    // Upset in the verified copy: the retry's restore check refuses it and reports the tag
    reset_all();
    repeat (4) retire_one(1'b0);
    inj.valid = 1'b1;
    inj.entry = 6'd2;
    inj.bit_index = 6'd32 + 6'd9;
    @(posedge clk);
    #1 inj = '0;
    raise_flag(next_tag);
    wait_idle();
    check("retry refused", restores, 0);
    check("verified copy error", int'(vcopy_errs > 0), 1);
    check("retry detail", int'(last_vcopy_detail), 32'h0002_0000 + int'(next_tag));

    // The retry's report stands for the upset: the walker and a due commit stay quiet after it
    clear_counts();
    repeat (NumEntries + 2) @(posedge clk);
    retire_one(1'b1);
    #1;
    check("one report after a refused retry", vcopy_errs, 0);
    check("commit held after a refused retry", int'(vcopy_ok), 0);

    // A commit that falls due over a bad copy is held, reported once with the entry, and stays
    // held after the program writes the entry again, until the rollback reloads the copy
    reset_all();
    repeat (3) retire_one(1'b0);
    retire_one(1'b1);
    repeat (2) retire_one(1'b0);
    clear_counts();
    plant_vcopy(10, 3);
    retire_one(1'b1);
    repeat (2) @(posedge clk);
    #1;
    check("commit-held reports", vcopy_errs, 1);
    check("commit-held detail", int'(last_vcopy_detail), 32'h0001_0000 + 10);
    check("commit held", int'(vcopy_ok), 0);
    // x11 is written by the retire of tag 10 + 31k; heal it and go round the walker
    while (int'(next_tag) % 31 != 10) retire_one(1'b0);
    retire_one(1'b1);
    repeat (NumEntries + 2) @(posedge clk);
    #1;
    check("reports after the entry healed", vcopy_errs, 1);
    check("commit held after the entry healed", int'(vcopy_ok), 0);
    rollback_req = 1'b1;
    @(posedge clk);
    #1 rollback_req = 1'b0;
    wait_idle();
    check("rollback over a held commit", dones, 1);
    check_restore("rollback over a held commit", 1'b1);
    check("commit free after the reload", int'(vcopy_ok), 1);
    ref_regs = ckpt_regs;
    ref_pc   = ckpt_pc;
    next_tag = ckpt_tag;
    clear_counts();
    retire_one(1'b1);
    repeat (NumEntries + 2) @(posedge clk);
    #1;
    check("reports after the reload", vcopy_errs, 0);

    // The walker finds the copy first: one report, and a later due commit is held without one
    reset_all();
    retire_one(1'b1);
    clear_counts();
    plant_vcopy(EntryPc, 6);
    repeat (NumEntries + 2) @(posedge clk);
    retire_one(1'b1);
    repeat (NumEntries + 2) @(posedge clk);
    #1;
    check("walker reports", vcopy_errs, 1);
    check("walker detail", int'(last_vcopy_detail), EntryPc);
    check("commit held after the walker", int'(vcopy_ok), 0);

    // An upset of the hold flag itself, with a good copy, is reported and cleared by the reload
    reset_all();
    retire_one(1'b1);
    clear_counts();
    @(negedge clk);
    force dut.u_checkpoint.vcopy_bad_q = 1'b1;
    #1 release dut.u_checkpoint.vcopy_bad_q;
    repeat (3) @(posedge clk);
    #1;
    check("flag upset reports", vcopy_errs, 1);
    check("flag upset detail", int'(last_vcopy_detail), 32'h0004_0000);
    check("commit held by the flag upset", int'(vcopy_ok), 0);
    rollback_req = 1'b1;
    @(posedge clk);
    #1 rollback_req = 1'b0;
    wait_idle();
    check("rollback after the flag upset", dones, 1);
    check("commit free after the flag upset", int'(vcopy_ok), 1);

    // A copy found bad while a rollback runs is left to its reload, without a report
    reset_all();
    repeat (2) retire_one(1'b0);
    retire_one(1'b1);
    clear_counts();
    loads_idle = 1'b0;
    rollback_req = 1'b1;
    @(posedge clk);
    #1 rollback_req = 1'b0;
    plant_vcopy(EntryCsr0 + 3, 2);
    commit_req.valid = 1'b1;
    commit_req.tag = next_tag - 1;
    @(posedge clk);
    #1 commit_req = '0;
    repeat (NumEntries + 2) @(posedge clk);
    #1 loads_idle = 1'b1;
    wait_idle();
    check("no report during a rollback", vcopy_errs, 0);
    check("rollback over a bad copy", dones, 1);
    check("commit free after that rollback", int'(vcopy_ok), 1);

    // Upsets of one copy of each triplicated register while a sequencer is busy
    check_upset("rollback state upset", UPSET_ROLLBACK_STATE, 0, 2);
    check_upset("rollback wait count upset", UPSET_ROLLBACK_WAIT, 0, 3);
    check_upset("rollback error valid upset", UPSET_ROLLBACK_VALID, 0, 1);
    check_upset("retry control upset in its wait", UPSET_RETRY_CONTROL, 1, 2);
    check_upset("retry control upset during a rollback", UPSET_RETRY_CONTROL, 0, 2);
    check_upset("restore source check upset", UPSET_SRC_BAD, 2, 0);
    check_upset("walker report upset", UPSET_WALK_VALID, 1, 1);

    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
