// Recovery unit testbench: retry, retry limit, rollback and the checkpoint's check bits and repair
`timescale 1ns / 1ps

module tb_recovery;
  import dor_pkg::*;
  import dor_recovery_pkg::*;

  localparam int unsigned Watchdog = 400000;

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
  logic [AhbTimeoutW-1:0] ahb_timeout = 16'd256;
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
      .ahb_timeout_i     (ahb_timeout),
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
  logic [63:0] ref_count;
  logic [63:0] ckpt_count;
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
  int rewinds;
  word_t last_vcopy_detail;
  word_t last_walk_detail;
  word_t last_restore_detail;
  int walk_cycle;
  int done_cycle;
  int vcopy_cycle;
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
      if (rewind.valid) begin
        last_rewind <= rewind;
        rewinds <= rewinds + 1;
      end
      if (restart) begin
        restarts <= restarts + 1;
        restart_cycle <= cycle;
      end
      if (err_residue.valid) residues <= residues + 1;
      if (err_limit.valid) limits <= limits + 1;
      if (err_vcopy.valid) begin
        vcopy_errs <= vcopy_errs + 1;
        last_vcopy_detail <= err_vcopy.detail;
        vcopy_cycle <= cycle;
      end
      if (err_walk.valid) begin
        walk_errs <= walk_errs + 1;
        last_walk_detail <= err_walk.detail;
        walk_cycle <= cycle;
      end
      if (err_restore.valid) begin
        restore_errs <= restore_errs + 1;
        last_restore_detail <= err_restore.detail;
      end
      if (rollback_done) begin
        dones <= dones + 1;
        done_cycle <= cycle;
      end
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
    UPSET_WALK_VALID,
    UPSET_CKPT_LOST,
    UPSET_VCOPY_COUNT,
    UPSET_VCOPY_BAD,
    UPSET_REPORTED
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
      UPSET_CKPT_LOST: begin
        upset_word = 64'(~dut.u_checkpoint.u_ckpt_lost.copy_a_q);
        force dut.u_checkpoint.u_ckpt_lost.copy_a_q = upset_word;
        #1 release dut.u_checkpoint.u_ckpt_lost.copy_a_q;
      end
      UPSET_VCOPY_COUNT: begin
        upset_word = 64'(~dut.u_checkpoint.u_vcopy_count.copy_b_q);
        force dut.u_checkpoint.u_vcopy_count.copy_b_q = upset_word;
        #1 release dut.u_checkpoint.u_vcopy_count.copy_b_q;
      end
      UPSET_VCOPY_BAD: begin
        upset_word = 64'(~dut.u_checkpoint.u_vcopy_bad.copy_c_q);
        force dut.u_checkpoint.u_vcopy_bad.copy_c_q = upset_word;
        #1 release dut.u_checkpoint.u_vcopy_bad.copy_c_q;
      end
      UPSET_REPORTED: begin
        upset_word = 64'(~dut.u_checkpoint.u_reported.copy_a_q);
        force dut.u_checkpoint.u_reported.copy_a_q = upset_word;
        #1 release dut.u_checkpoint.u_reported.copy_a_q;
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
    ref_count = ckpt_count;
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
    rewinds = 0;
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
    ref_count = '0;
    ckpt_count = '0;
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
    ref_count = ref_count + 1;
    next_tag = next_tag + 1;
    commit_req = '0;
    if (with_commit) begin
      commit_req.valid = 1'b1;
      commit_req.tag = vret.tag;
    end
    if (with_commit && vcopy_ok) begin
      ckpt_regs = ref_regs;
      ckpt_pc = ref_pc;
      ckpt_count = ref_count;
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
    if (last_restore.csr.minstret != (from_ckpt ? ckpt_count : ref_count)) begin
      $error("%s: minstret restored as %0d, expected %0d", what, last_restore.csr.minstret,
             from_ckpt ? ckpt_count : ref_count);
    end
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
    check({what, " checkpoint corrections"}, walk_errs, int'(!to_vcopy));
    if (!to_vcopy) begin
      check({what, " correction detail"}, int'(last_walk_detail), 32'h0001_0000 + entry);
    end
    check({what, " close request"}, int'(close_req), 0);
  endtask


  // A stuck checkpoint flop, held by writing it back after every edge
  logic stuck = 1'b0;
  logic stuck_value;

  always @(posedge clk) begin
    if (stuck) begin
      #1 dut.u_checkpoint.ckpt_q.regs[9][0] = stuck_value;
    end
  end

  // Checkpoint and verified-copy bits changed in place, as an upset of the stored flop
  task automatic flip_ckpt_reg(int entry, int bit_index);
    dut.u_checkpoint.ckpt_q.regs[entry][bit_index] = !dut.u_checkpoint.ckpt_q.regs[entry][bit_index];
  endtask

  task automatic flip_ckpt_reg_check(int entry, int bit_index);
    dut.u_checkpoint.ckpt_q.regs_check[entry][bit_index] =
        !dut.u_checkpoint.ckpt_q.regs_check[entry][bit_index];
  endtask

  task automatic flip_vcopy_reg(int entry, int bit_index);
    dut.u_checkpoint.vcopy_q.regs[entry][bit_index] = !dut.u_checkpoint.vcopy_q.regs[entry][bit_index];
  endtask

  task automatic start_rollback();
    rollback_req = 1'b1;
    @(posedge clk);
    #1 rollback_req = 1'b0;
  endtask

  // Runs until the rollback sequencer has just entered the given state, then waits n cycles
  task automatic at_rollback_state(logic [2:0] state, int later);
    while (3'(dut.u_rollback.state_q) != state) begin
      @(posedge clk);
      #1;
    end
    repeat (later) @(posedge clk);
    #1;
  endtask

  // A rollback over loads that stay busy for the given number of cycles (forever when negative),
  // with AHB_TIMEOUT at the given value. The wait for busy loads ends after 255 + 5 x T cycles,
  // T being the timeout or 65,536 when it is 0.
  task automatic long_load_rollback(string what, int timeout, int busy_for);
    int limit;
    int start;
    limit = 255 + 5 * ((timeout == 0) ? 65536 : timeout);
    ckpt_setup();
    ahb_timeout = AhbTimeoutW'(timeout);
    loads_idle = 1'b0;
    start = cycle;
    start_rollback();
    if (busy_for >= 0) begin
      repeat (busy_for) @(posedge clk);
      #1 loads_idle = 1'b1;
      wait_idle();
      check({what, ": restore errors"}, restore_errs, 0);
      check({what, ": rollback done"}, dones, 1);
      check_restore(what, 1'b1);
    end else begin
      while (restore_errs == 0 && cycle < start + limit + 8) begin
        @(posedge clk);
        if (cycle - start < limit && !busy) $error("%s: wait ended early", what);
      end
      #1;
      check({what, ": restore errors"}, restore_errs, 1);
      check({what, ": restore detail"}, int'(last_restore_detail), 32'hFFFF_FFFF);
      check({what, ": failed at the limit"},
            int'(cycle - start >= limit + 1 && cycle - start <= limit + 4), 1);
      check({what, ": restores"}, restores, 0);
      loads_idle = 1'b1;
      wait_idle();
    end
    ahb_timeout = AhbTimeoutW'(256);
  endtask

  // A few epochs into a run, one checkpoint taken, the rollback state known to the model
  task automatic ckpt_setup();
    reset_all();
    repeat (4) retire_one(1'b0);
    retire_one(1'b1);
    repeat (3) retire_one(1'b0);
    clear_counts();
  endtask

  task automatic resume_from_ckpt();
    ref_regs = ckpt_regs;
    ref_pc = ckpt_pc;
    ref_count = ckpt_count;
    next_tag = ckpt_tag;
  endtask

  // One checkpoint upset in a given cycle of a rollback. An upset up to the settle cycle is
  // repaired before any restore goes out, with the rewind repeated if the check saw it.
  task automatic ckpt_upset_in(string what, logic [2:0] state, int later, logic tag_bit,
                               int rewinds_want);
    ckpt_setup();
    start_rollback();
    at_rollback_state(state, later);
    if (tag_bit) dut.u_checkpoint.ckpt_q.tag[2] = !dut.u_checkpoint.ckpt_q.tag[2];
    else flip_ckpt_reg(6, 11);
    wait_idle();
    check({what, " restores"}, restores, 1);
    check({what, " rewinds"}, rewinds, rewinds_want);
    check({what, " restore errors"}, restore_errs, 0);
    check({what, " corrections"}, walk_errs, 1);
    check({what, " verified copy errors"}, vcopy_errs, 0);
    check({what, " last rewind tag"}, int'(last_rewind.tag), int'(ckpt_tag));
    check_restore(what, 1'b1);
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
    ref_count = ckpt_count;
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
    ref_count = ckpt_count;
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

    // An upset in the epoch checkpoint is corrected in place two cycles after it shows,
    // reported once, and asks for no close
    reset_all();
    repeat (3) retire_one(1'b0);
    retire_one(1'b1);
    clear_counts();
    inj.valid = 1'b1;
    inj.entry = 6'd3;
    inj.bit_index = 6'd4;
    @(posedge clk);
    #1 inj = '0;
    begin
      automatic int flipped = cycle;
      repeat (NumEntries + 2) @(posedge clk);
      #1;
      check("checkpoint corrections", walk_errs, 1);
      check("correction detail", int'(last_walk_detail), 32'h0001_0000 + 3);
      check("correction latency", walk_cycle - flipped, 2);
      check("no close request", int'(close_req), 0);
      check("checkpoint clean after the repair", int'(dut.u_checkpoint.copy_bad(
            dut.u_checkpoint.ckpt_q)), 0);
    end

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

    // Upset in the checkpoint just before a rollback: repaired before the check
    reset_all();
    retire_one(1'b1);
    clear_counts();
    inj.valid = 1'b1;
    inj.entry = 6'd0;
    inj.bit_index = 6'd1;
    @(posedge clk);
    #1 inj = '0;
    rollback_req = 1'b1;
    @(posedge clk);
    #1 rollback_req = 1'b0;
    wait_idle();
    check("restore after a repair", restores, 1);
    check("no restore error after a repair", restore_errs, 0);
    check("one rewind after a repair", rewinds, 1);
    check_restore("restore after a repair", 1'b1);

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
    ref_count = ckpt_count;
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

    // The hold flag set in all three copies with a good copy (two upsets or a logic fault) is
    // reported and cleared by the reload
    reset_all();
    retire_one(1'b1);
    clear_counts();
    @(negedge clk);
    dut.u_checkpoint.u_vcopy_bad.copy_a_q = 1'b1;
    dut.u_checkpoint.u_vcopy_bad.copy_b_q = 1'b1;
    dut.u_checkpoint.u_vcopy_bad.copy_c_q = 1'b1;
    #1;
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


    // Check bits: a checkpoint check bit is corrected like a data bit, a verified-copy one
    // holds the commits like a data bit
    reset_all();
    retire_one(1'b1);
    clear_counts();
    flip_ckpt_reg_check(5, 3);
    dut.u_checkpoint.ckpt_q.pc_check[6] = !dut.u_checkpoint.ckpt_q.pc_check[6];
    dut.u_checkpoint.ckpt_q.csr_check[4][0] = !dut.u_checkpoint.ckpt_q.csr_check[4][0];
    repeat (10) @(posedge clk);
    #1;
    check("check-bit corrections", walk_errs, 3);
    check("checkpoint clean after check-bit repairs",
          int'(dut.u_checkpoint.copy_bad(dut.u_checkpoint.ckpt_q)), 0);
    check("no close after check-bit repairs", int'(close_req), 0);
    dut.u_checkpoint.vcopy_q.regs_check[8][2] = !dut.u_checkpoint.vcopy_q.regs_check[8][2];
    repeat (NumEntries + 2) @(posedge clk);
    #1;
    check("verified-copy check bit reported", vcopy_errs, 1);
    check("verified-copy check bit detail", int'(last_vcopy_detail), 8);
    check("commit held by a check bit", int'(vcopy_ok), 0);

    // minstret follows the count steps through commits of every kind, rollbacks and retries
    reset_all();
    repeat (3) retire_one(1'b0);
    commit_req.valid = 1'b1;
    commit_req.tag = next_tag - 1;
    ckpt_regs = ref_regs;
    ckpt_pc = ref_pc;
    ckpt_count = ref_count;
    ckpt_tag = next_tag;
    ckpt_valid = 1'b1;
    @(posedge clk);
    #1 commit_req = '0;
    repeat (2) retire_one(1'b0);
    start_rollback();
    wait_idle();
    check_restore("rollback to a late commit", 1'b1);
    resume_from_ckpt();
    retire_one(1'b1);
    csr.minstret = 64'h0000_0001_FFFF_FFF0;
    vret = '0;
    vret.valid = 1'b1;
    vret.tag = next_tag;
    vret.pc = ref_pc;
    vret.npc = ref_pc + 4;
    vret.cls = CLS_CSR;
    vret.serial = 1'b1;
    commit_req.valid = 1'b1;
    commit_req.tag = next_tag;
    ref_pc = ref_pc + 4;
    ref_count = csr.minstret;
    next_tag = next_tag + 1;
    ckpt_regs = ref_regs;
    ckpt_pc = ref_pc;
    ckpt_count = ref_count;
    ckpt_tag = next_tag;
    @(posedge clk);
    #1 vret = '0;
    commit_req = '0;
    repeat (20) retire_one(1'b0);
    raise_flag(next_tag);
    wait_idle();
    check_restore("retry across a carry of the count", 1'b0);
    start_rollback();
    wait_idle();
    check_restore("rollback to a serializing commit", 1'b1);
    resume_from_ckpt();
    retire_one(1'b1);
    repeat (2) retire_one(1'b0);
    start_rollback();
    wait_idle();
    check_restore("rollback to a commit with a count step", 1'b1);

    // A commit in the pick cycle leaves nothing to repair; in the write cycle it wins, and the
    // upset is still reported
    reset_all();
    retire_one(1'b1);
    clear_counts();
    inj.valid = 1'b1;
    inj.entry = 6'd12;
    inj.bit_index = 6'd9;
    @(posedge clk);
    #1 inj = '0;
    retire_one(1'b1);
    repeat (4) @(posedge clk);
    #1;
    check("commit in the pick cycle: reports", walk_errs, 0);
    check("commit in the pick cycle: clean",
          int'(dut.u_checkpoint.copy_bad(dut.u_checkpoint.ckpt_q)), 0);
    inj.valid = 1'b1;
    inj.entry = 6'd12;
    inj.bit_index = 6'd9;
    @(posedge clk);
    #1 inj = '0;
    @(posedge clk);
    #1;
    retire_one(1'b1);
    repeat (4) @(posedge clk);
    #1;
    check("commit in the write cycle: reports", walk_errs, 1);
    check("commit in the write cycle: clean",
          int'(dut.u_checkpoint.copy_bad(dut.u_checkpoint.ckpt_q)), 0);
    start_rollback();
    wait_idle();
    check_restore("rollback after a commit met a repair", 1'b1);

    // Checkpoint upsets during a rollback. In the wait the sequencer waits for the repair. In
    // the check and settle cycles the restore is refused, the wait is entered again and the
    // rewind repeated with the repaired tag.
    ckpt_upset_in("upset in the wait", 3'(dut.u_rollback.ROLLBACK_WAIT), 1, 1'b0, 1);
    ckpt_upset_in("upset of the tag in the check cycle", 3'(dut.u_rollback.ROLLBACK_CHECK), 0,
                  1'b1, 2);
    ckpt_upset_in("upset in the settle cycle", 3'(dut.u_rollback.ROLLBACK_SETTLE), 0, 1'b0, 2);

    // In the restore cycle the upset reaches the cores and the reload. The copy is sampled
    // after the reload and reported when the rollback ends, and the repair waits until then, so
    // the second rollback restores a clean checkpoint.
    ckpt_setup();
    start_rollback();
    at_rollback_state(3'(dut.u_rollback.ROLLBACK_RESTORE), 0);
    dut.u_checkpoint.ckpt_q.pc[6] = !dut.u_checkpoint.ckpt_q.pc[6];
    wait_idle();
    check("restore-cycle upset: restores", restores, 1);
    check("restore-cycle upset: copy reported", vcopy_errs, 1);
    check("restore-cycle upset: detail", int'(last_vcopy_detail), 32'h0008_0000 + EntryPc);
    check("restore-cycle upset: report after done", int'(vcopy_cycle > done_cycle), 1);
    check("restore-cycle upset: corrections", walk_errs, 1);
    check("restore-cycle upset: repair after done", int'(walk_cycle > done_cycle), 1);
    start_rollback();
    wait_idle();
    check("restore-cycle upset: second restore", restores, 2);
    check_restore("second rollback after a restore-cycle upset", 1'b1);
    check("restore-cycle upset: commit free", int'(vcopy_ok), 1);

    // One and two cycles after the restore only the checker can take the upset, which its
    // compare finds. The repair still waits for the done cycle.
    for (int later = 1; later <= 2; later++) begin
      ckpt_setup();
      start_rollback();
      at_rollback_state(3'(dut.u_rollback.ROLLBACK_RESTORE), later);
      flip_ckpt_reg(20, 30);
      wait_idle();
      check($sformatf("upset %0d after the restore: copy reports", later), vcopy_errs, 0);
      check($sformatf("upset %0d after the restore: corrections", later), walk_errs, 1);
      check($sformatf("upset %0d after the restore: repair after done", later),
            int'(walk_cycle > done_cycle), 1);
      check_restore($sformatf("upset %0d after the restore", later), 1'b1);
    end

    // The same sample after a retry's restore
    reset_all();
    repeat (6) retire_one(1'b0);
    clear_counts();
    raise_flag(next_tag);
    while (dut.u_retry.state_q != dut.u_retry.RETRY_RESTORE) begin
      @(posedge clk);
      #1;
    end
    flip_vcopy_reg(2, 17);
    wait_idle();
    check("retry restore-cycle upset: restores", restores, 1);
    check("retry restore-cycle upset: reports", vcopy_errs, 1);
    check("retry restore-cycle upset: detail", int'(last_vcopy_detail), 32'h0008_0000 + 2);

    // Two bits of one checkpoint entry: the walker confirms the finding, the checkpoint is lost
    // until the next commit, and a rollback fails at once with the tag
    ckpt_setup();
    flip_ckpt_reg(7, 1);
    flip_ckpt_reg(7, 2);
    repeat (NumEntries + 4) @(posedge clk);
    #1;
    check("double in the checkpoint: reports", walk_errs, 1);
    check("double in the checkpoint: detail", int'(last_walk_detail), 32'h0002_0000 + 7);
    check("double in the checkpoint: close request", int'(close_req), 1);
    begin
      automatic int requested = cycle;
      start_rollback();
      wait_idle();
      check("double in the checkpoint: restores", restores, 0);
      check("double in the checkpoint: restore errors", restore_errs, 1);
      check("double in the checkpoint: restore detail", int'(last_restore_detail), int'(ckpt_tag));
      check("double in the checkpoint: refused at once", int'(cycle - requested < 20), 1);
    end
    retire_one(1'b1);
    @(posedge clk);
    #1;
    check("double in the checkpoint: close ends with the commit", int'(close_req), 0);

    // Two bits of one verified-copy entry are found by the walker's decode
    reset_all();
    retire_one(1'b1);
    clear_counts();
    flip_vcopy_reg(13, 4);
    flip_vcopy_reg(13, 9);
    repeat (NumEntries + 2) @(posedge clk);
    #1;
    check("double in the verified copy: reports", vcopy_errs, 1);
    check("double in the verified copy: detail", int'(last_vcopy_detail), 13);

    // A decode caught halfway through an upset gives a transient even syndrome; the second
    // decode finds the entry correct and nothing is given up
    ckpt_setup();
    do begin
      @(posedge clk);
      #1;
    end while (32'(dut.u_checkpoint.walk_q) != 9);
    flip_ckpt_reg(9, 0);
    flip_ckpt_reg(9, 1);
    @(posedge clk);
    #1;
    check("transient double: walker stays", int'(dut.u_checkpoint.walk_confirm_q), 1);
    flip_ckpt_reg(9, 0);
    flip_ckpt_reg(9, 1);
    repeat (NumEntries + 2) @(posedge clk);
    #1;
    check("transient double: reports", walk_errs, 0);
    check("transient double: close request", int'(close_req), 0);

    // A stuck checkpoint bit is repaired once and then given up, with two reports in all, and
    // the rollback fails at once with the tag
    ckpt_setup();
    stuck_value = !dut.u_checkpoint.ckpt_q.regs[9][0];
    stuck = 1'b1;
    repeat (100) @(posedge clk);
    #1;
    check("stuck bit: reports", walk_errs, 2);
    check("stuck bit: last detail", int'(last_walk_detail), 32'h0002_0000 + 9);
    check("stuck bit: close request", int'(close_req), 1);
    start_rollback();
    wait_idle();
    check("stuck bit: restore errors", restore_errs, 1);
    check("stuck bit: restore detail", int'(last_restore_detail), int'(ckpt_tag));
    stuck = 1'b0;

    // A repair that never finishes ends the wait with its own detail
    ckpt_setup();
    force dut.u_checkpoint.ckpt_repairing_q = 1'b1;
    start_rollback();
    wait_idle();
    release dut.u_checkpoint.ckpt_repairing_q;
    check("pending repair: restores", restores, 0);
    check("pending repair: restore errors", restore_errs, 1);
    check("pending repair: restore detail", int'(last_restore_detail),
          32'h0004_0000 + int'(ckpt_tag));

    // Device reads that keep the loads busy past the old 255 cycles
    long_load_rollback("read of 600 cycles, timeout 1000", 1000, 600);
    long_load_rollback("read of 1,400 cycles, timeout 256", 256, 1400);
    long_load_rollback("read never answered, timeout 256", 256, -1);
    long_load_rollback("read never answered, timeout 1", 1, -1);
    long_load_rollback("read never answered, timeout off", 0, -1);

    // A lower timeout written during the wait ends it at once
    ckpt_setup();
    ahb_timeout = AhbTimeoutW'(1000);
    loads_idle = 1'b0;
    start_rollback();
    repeat (400) @(posedge clk);
    #1 ahb_timeout = AhbTimeoutW'(1);
    repeat (3) @(posedge clk);
    #1;
    check("lowered timeout: restore errors", restore_errs, 1);
    loads_idle = 1'b1;
    ahb_timeout = AhbTimeoutW'(256);
    wait_idle();

    // A repair still pending when the loads go idle after 255 cycles fails at once
    ckpt_setup();
    force dut.u_checkpoint.ckpt_repairing_q = 1'b1;
    loads_idle = 1'b0;
    start_rollback();
    repeat (600) @(posedge clk);
    #1 loads_idle = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    release dut.u_checkpoint.ckpt_repairing_q;
    check("repair after a long read: restore errors", restore_errs, 1);
    check("repair after a long read: restore detail", int'(last_restore_detail),
          32'h0004_0000 + int'(ckpt_tag));
    wait_idle();

    // Upsets of one copy of each triplicated register while a sequencer is busy
    check_upset("rollback state upset", UPSET_ROLLBACK_STATE, 0, 2);
    check_upset("rollback wait count upset", UPSET_ROLLBACK_WAIT, 0, 3);
    check_upset("rollback error valid upset", UPSET_ROLLBACK_VALID, 0, 1);
    check_upset("retry control upset in its wait", UPSET_RETRY_CONTROL, 1, 2);
    check_upset("retry control upset during a rollback", UPSET_RETRY_CONTROL, 0, 2);
    check_upset("restore source check upset", UPSET_SRC_BAD, 2, 0);
    check_upset("walker report upset", UPSET_WALK_VALID, 1, 1);
    check_upset("lost flag upset during a rollback", UPSET_CKPT_LOST, 0, 2);
    check_upset("verified count upset during a retry", UPSET_VCOPY_COUNT, 1, 2);
    check_upset("bad-copy flag upset during a retry", UPSET_VCOPY_BAD, 1, 2);
    check_upset("bad-copy flag upset during a rollback", UPSET_VCOPY_BAD, 0, 2);
    check_upset("report flag upset during a retry", UPSET_REPORTED, 1, 1);

    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
