// Unit testbench of the safety manager; the test is chosen with +test=NAME
`timescale 1ns / 1ps
`include "dor_tb_flip.svh"

module tb_safety;
  import dor_pkg::*;
  import dor_build_pkg::*;
  import dor_safety_pkg::*;

  localparam realtime ClkPeriod = 15.625ns;
  localparam int unsigned MaxCycles = 400000;
  localparam logic [15:0] SafetyBase = 16'h1000;
  localparam int unsigned TickPeriod = 100;
  localparam int unsigned LogDetailBadBit = 15;
  localparam int unsigned LogDoubleBit = 14;

  // Clock, reset, time
  logic  clk;
  logic  rst_n;
  word_t now;

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  always @(negedge clk) begin
    now <= now + 1;
  end

  // DUT
  dor_reg_bfm bfm (.clk_i(clk));

  err_event_t [NumErrSrc-1:0] err;
  logic                       tick;
  logic                       tick_enable;
  logic                       ckpt_valid;
  tag_event_t                 commit;
  logic                       rollback_done;
  logic       [ SbCountW-1:0] released_pending;
  logic                       rollback_req;
  logic                       core_reset_req;
  logic                       safe_mode;
  inj_bus_t                   inj;
  logic                       fault;
  logic                       irq;
  logic                       reset_start;
  logic [AhbTimeoutW-1:0]     ahb_timeout = 16'd256;
  logic                       device_hold;

  dor_safety_unit #(
      .Build(DefaultBuild)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .reg_req_i         (bfm.req),
      .reg_rsp_o         (bfm.rsp),
      .err_i             (err),
      .time_i            (now),
      .tick_i            (tick),
      .ckpt_valid_i      (ckpt_valid),
      .commit_i          (commit),
      .rollback_done_i   (rollback_done),
      .released_pending_i(released_pending),
      .ahb_timeout_i     (ahb_timeout),
      .rollback_req_o    (rollback_req),
      .core_reset_req_o  (core_reset_req),
      .safe_mode_o       (safe_mode),
      .inj_o             (inj),
      .fault_o           (fault),
      .irq_o             (irq),
      .device_hold_o     (device_hold),
      .core_reset_start_o(reset_start)
  );

  // Control tick from the testbench
  always @(negedge clk) begin
    tick <= tick_enable && (now % TickPeriod == TickPeriod - 1);
  end

  // Minimum classes of the ladder table, tracked through class writes
  err_class_e model_class[NumErrSrc];

  function automatic err_class_e spec_min_class(int unsigned src);
    case (src)
      ERR_RESIDUE: return ECLS_RETRY;
      ERR_RETRY_LIMIT, ERR_LOCKSTEP, ERR_VCOPY_PARITY, ERR_ITCM_UE_FETCH, ERR_DTCM_UE_LOAD,
      ERR_SB_UNCOMMIT:
      return ECLS_ROLLBACK;
      ERR_CKPT_RESTORE, ERR_REPLAY_DIV, ERR_LOG_PARITY, ERR_SB_COMMIT, ERR_WDOG, ERR_ROLLBACK_FAIL:
      return ECLS_RESET;
      default: return ECLS_LOG;
    endcase
  endfunction

  function automatic bit is_internal(int unsigned src);
    return src inside {ERR_WDOG, ERR_DEADLINE, ERR_INJECT, ERR_ROLLBACK_FAIL, ERR_STORE_DROP};
  endfunction

  // Expected log contents
  typedef struct {
    int unsigned src;
    err_class_e  cls;
    word_t       detail;
    bit          detail_known;
    word_t       stamp;
    bit          stamp_known;
    bit          detail_bad;
  } expected_t;

  expected_t expected[$];
  int        errors;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NumErrSrc; s++) begin
        if (err[s].valid) begin
          expected.push_back('{s, model_class[s], err[s].detail, 1'b1, now, 1'b1,
                               even_parity_bad(err[s].detail, err[s].parity)});
        end
      end
    end
  end

  // Even parity over the detail and its parity bit, written out bit by bit
  function automatic bit even_parity_bad(word_t detail, logic parity);
    bit ones = parity;
    for (int b = 0; b < $bits(word_t); b++) ones ^= detail[b];
    return ones;
  endfunction

  // Output monitors
  int rollback_count;
  int reset_count;
  int inj_pulses;
  int last_reset_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rollback_req) rollback_count++;
      if (reset_start) begin
        reset_count++;
      end
      if (inj != '0) inj_pulses++;
    end
  end

  always @(posedge core_reset_req) last_reset_cycle = now;

  // Helpers
  function automatic logic [15:0] addr(reg_off_t offset);
    return SafetyBase | 16'(offset);
  endfunction

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic raise(err_src_e src, word_t detail, bit parity_ok = 1'b1);
    @(negedge clk);
    err[src].valid  = 1'b1;
    err[src].detail = detail;
    err[src].parity = (^detail) ^ !parity_ok;
    @(negedge clk);
    err[src].valid = 1'b0;
  endtask

  task automatic pulse_done();
    @(negedge clk);
    rollback_done = 1'b1;
    @(negedge clk);
    rollback_done = 1'b0;
  endtask

  task automatic pulse_commit();
    @(negedge clk);
    commit = '{valid: 1'b1, tag: '0};
    @(negedge clk);
    commit = '0;
  endtask

  task automatic expect_internal(err_src_e src, err_class_e cls, word_t detail,
                                 bit detail_known = 1'b1);
    expected.push_back('{int'(src), cls, detail, detail_known, '0, 1'b0, 1'b0});
  endtask

  task automatic set_class(err_src_e src, err_class_e cls);
    bfm.write(addr(SafClassBase + reg_off_t'(4 * src)), word_t'(cls));
    model_class[src] = (cls < spec_min_class(src)) ? spec_min_class(src) : cls;
  endtask

  task automatic wait_reset_start(int limit, output int waited);
    waited = 0;
    while (!core_reset_req && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (!core_reset_req) fail($sformatf("core reset not requested within %0d cycles", limit));
  endtask

  task automatic wait_release(int limit);
    int waited;
    waited = 0;
    while (core_reset_req && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (core_reset_req) fail($sformatf("core reset not released within %0d cycles", limit));
  endtask

  task automatic expect_status(int unsigned bit_index, logic value, string what);
    word_t status;
    bfm.read(addr(SafStatusOff), status);
    if (status[bit_index] !== value) begin
      fail($sformatf("STATUS.%s is %0b, expected %0b", what, status[bit_index], value));
    end
  endtask

  // Reads the whole log, oldest entry first, and matches it against the expectations
  task automatic check_log(int lost_expected = 0);
    word_t               fill;
    word_t               index;
    word_t               lost;
    word_t               word0;
    word_t               detail;
    word_t               stamp;
    int                  oldest;
    int                  entry;
    int                  found;
    logic  [LogSeqW-1:0] seq_prev;

    bfm.read(addr(SafLogFillOff), fill);
    bfm.read(addr(SafLogIndexOff), index);
    bfm.read(addr(SafLogLostOff), lost);
    if (int'(lost) != lost_expected) begin
      fail($sformatf("LOG_LOST is %0d, expected %0d", lost, lost_expected));
    end
    oldest = (fill == FaultLogDepth) ? int'(index) : 0;
    if (fill < FaultLogDepth && expected.size() != int'(fill)) begin
      fail($sformatf("log holds %0d entries, expected %0d", fill, expected.size()));
    end
    for (int i = 0; i < int'(fill); i++) begin
      entry = (oldest + i) % FaultLogDepth;
      bfm.read(addr(SafLogBase + reg_off_t'(16 * entry)), word0);
      bfm.read(addr(SafLogBase + reg_off_t'(16 * entry + 4)), detail);
      bfm.read(addr(SafLogBase + reg_off_t'(16 * entry + 8)), stamp);
      if (i > 0 && word0[31:16] != LogSeqW'(seq_prev + 1'b1)) begin
        fail($sformatf("log entry %0d has sequence %0d after %0d", entry, word0[31:16], seq_prev));
      end
      seq_prev = word0[31:16];
      found = -1;
      foreach (expected[k]) begin
        if (found < 0 && expected[k].src == word0[4:0] && expected[k].cls == word0[10:8] &&
            expected[k].detail_bad == word0[LogDetailBadBit] &&
            (!expected[k].detail_known || expected[k].detail == detail) &&
            (!expected[k].stamp_known || expected[k].stamp == stamp)) begin
          found = k;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "unexpected log entry %0d: source %0d class %0d detail 0x%08h (bad %0b) time %0d",
             entry,
             word0[4:0],
             word0[10:8],
             detail,
             word0[LogDetailBadBit],
             stamp
             ));
      end else begin
        expected.delete(found);
      end
    end
    if (fill < FaultLogDepth) begin
      foreach (expected[k]) begin
        fail($sformatf(
             "missing log entry: source %0d class %0d detail 0x%08h",
             expected[k].src,
             expected[k].cls,
             expected[k].detail
             ));
      end
    end
    expected.delete();
  endtask

  // Tests
  task automatic test_ladder_retry();
    ckpt_valid = 1'b1;
    raise(ERR_RESIDUE, 32'h100);
    raise(ERR_TCM_CE, 32'h1000_0040);
    cycles(10);
    if (rollback_count != 0 || core_reset_req || safe_mode) fail("retry-class error escalated");
    check_log();
  endtask

  task automatic test_ladder_rollback();
    int waited;
    ckpt_valid = 1'b1;

    // Rollback, completion, first commit
    raise(ERR_LOCKSTEP, 32'h0000_0200);
    @(negedge clk);
    if (!rollback_req) fail("rollback request not high after the second edge");
    cycles(3);
    if (rollback_count != 1) fail("lockstep mismatch did not request a rollback");
    expect_status(StatRollbackBit, 1'b1, "ROLLBACK");
    expect_status(StatAwaitBit, 1'b1, "AWAIT");
    pulse_done();
    cycles(2);
    expect_status(StatRollbackBit, 1'b0, "ROLLBACK");
    expect_status(StatAwaitBit, 1'b1, "AWAIT");
    pulse_commit();
    cycles(2);
    expect_status(StatAwaitBit, 1'b0, "AWAIT");

    // Two more rollbacks before any commit, then a third error
    raise(ERR_VCOPY_PARITY, 32'h0000_0204);
    cycles(4);
    if (rollback_count != 2) fail("second rollback not requested");
    pulse_done();
    raise(ERR_DTCM_UE_LOAD, 32'h1000_0100);
    cycles(4);
    if (rollback_count != 3) fail("second rollback before a commit not requested");
    if (core_reset_req) fail("second rollback before a commit reset the core");
    pulse_done();
    raise(ERR_LOCKSTEP, 32'h0000_0208);
    expect_internal(ERR_ROLLBACK_FAIL, ECLS_RESET, 32'h2);
    wait_reset_start(20, waited);
    if (rollback_count != 3) fail("third rollback requested before the first commit");
    wait_release(40);
    expect_status(StatWindowBit, 1'b1, "WINDOW");
    expect_status(StatAwaitBit, 1'b0, "AWAIT");

    // After the reset, an error during a rollback waits for it, and one more is a rollback
    // failure inside the window
    raise(ERR_RETRY_LIMIT, 32'h0000_0300);
    cycles(4);
    if (rollback_count != 4) fail("rollback after the reboot not requested");
    raise(ERR_SB_UNCOMMIT, 32'h0000_0304);
    cycles(4);
    if (rollback_count != 4) fail("rollback requested while one is under way");
    pulse_done();
    cycles(2);
    if (rollback_count != 5) fail("pending rollback not requested after the first ended");
    raise(ERR_LOCKSTEP, 32'h0000_0308);
    expect_internal(ERR_ROLLBACK_FAIL, ECLS_RESET, 32'h2);
    cycles(10);
    if (!safe_mode || !core_reset_req)
      fail("rollback failure inside the reboot window did not enter safe mode");
    if (reset_count != 1) fail($sformatf("%0d core resets, expected 1", reset_count));
    check_log();
  endtask

  // Rollback count and pending flag at the corners where they meet commits and completions
  task automatic test_ladder_budget();
    int waited;
    int resets_before;
    bfm.write(addr(SafRebootWinOff), 32'd0);
    ckpt_valid = 1'b1;

    // A commit during a rollback does not count; an error during it is pending
    raise(ERR_LOCKSTEP, 32'h0000_0A00);
    cycles(3);
    if (rollback_count != 1) fail("first rollback not requested");
    pulse_commit();
    raise(ERR_VCOPY_PARITY, 32'h0000_0A04);
    raise(ERR_LOCKSTEP, 32'h0000_0A08);
    cycles(3);
    if (rollback_count != 1) fail("rollback requested during a rollback");
    expect_status(StatRollbackBit, 1'b1, "ROLLBACK");
    @(negedge clk);
    rollback_done = 1'b1;
    @(negedge clk);
    rollback_done = 1'b0;
    if (!rollback_req) fail("pending rollback not requested after the edge that samples the end");
    cycles(3);
    if (rollback_count != 2) fail("two errors during one rollback gave more than one rollback");
    pulse_done();
    cycles(2);
    expect_status(StatAwaitBit, 1'b1, "AWAIT");

    // The first commit after the rollback ends restores the budget
    pulse_commit();
    cycles(2);
    expect_status(StatAwaitBit, 1'b0, "AWAIT");
    raise(ERR_ITCM_UE_FETCH, 32'h0000_0A0C);
    cycles(3);
    if (rollback_count != 3) fail("rollback after the budget returned not requested");

    // An error in the cycle of the completion is pending as well
    @(negedge clk);
    err[ERR_LOCKSTEP] = '{valid: 1'b1, detail: 32'h0000_0A10, parity: 1'b1};
    @(negedge clk);
    err[ERR_LOCKSTEP] = '0;
    rollback_done = 1'b1;
    @(negedge clk);
    rollback_done = 1'b0;
    cycles(3);
    if (rollback_count != 4) fail("error in the cycle of the completion not rolled back");
    pulse_done();
    cycles(2);

    // Budget spent: a commit in the cycle the ladder takes the error does not count
    @(negedge clk);
    err[ERR_DTCM_UE_LOAD] = '{valid: 1'b1, detail: 32'h1000_0A14, parity: 1'b1};
    @(negedge clk);
    err[ERR_DTCM_UE_LOAD] = '0;
    commit = '{valid: 1'b1, tag: '0};
    @(negedge clk);
    commit = '0;
    expect_internal(ERR_ROLLBACK_FAIL, ECLS_RESET, 32'h2);
    wait_reset_start(20, waited);
    if (rollback_count != 4) fail("rollback with the budget spent");
    wait_release(40);
    expect_status(StatAwaitBit, 1'b0, "AWAIT");

    // After the core reset the budget is whole; a third error during the second rollback fails
    raise(ERR_SB_UNCOMMIT, 32'h0000_0A18);
    raise(ERR_LOCKSTEP, 32'h0000_0A1C);
    cycles(3);
    pulse_done();
    cycles(3);
    if (rollback_count != 6) fail("pending rollback after the reboot not requested");
    resets_before = reset_count;
    raise(ERR_RETRY_LIMIT, 32'h0000_0A20);
    expect_internal(ERR_ROLLBACK_FAIL, ECLS_RESET, 32'h2);
    wait_reset_start(20, waited);
    wait_release(40);
    if (reset_count != resets_before + 1) fail("third error during a rollback did not reset the core");

    // A rollback that times out drops the pending one
    raise(ERR_LOCKSTEP, 32'h0000_0A24);
    raise(ERR_LOCKSTEP, 32'h0000_0A28);
    expect_internal(ERR_ROLLBACK_FAIL, ECLS_RESET, 32'h4);
    wait_reset_start(3400, waited);
    wait_release(40);
    cycles(10);
    if (rollback_count != 7) fail($sformatf("%0d rollbacks, expected 7", rollback_count));
    if (safe_mode) fail("safe mode with the reboot window off");
    check_log();
  endtask

  // The rollback time-out is 2,048 + 5 x AHB_TIMEOUT cycles, and device loads are held at their
  // gate from the error until the ladder runs again
  task automatic test_ladder_timeout();
    int start;
    int waited;
    ckpt_valid = 1'b1;
    ahb_timeout = AhbTimeoutW'(1000);
    if (device_hold) fail("device loads held while running");
    raise(ERR_LOCKSTEP, 32'h0000_0B00);
    pulse_done();
    cycles(3);
    if (device_hold) fail("device loads still held after the rollback");

    start = int'(now);
    raise(ERR_LOCKSTEP, 32'h0000_0B04);
    expect_internal(ERR_ROLLBACK_FAIL, ECLS_RESET, 32'h4);
    cycles(2);
    while (!core_reset_req && int'(now) - start < 8000) begin
      if (!device_hold) fail("device loads not held during the rollback or the reset");
      @(negedge clk);
    end
    if (int'(now) - start < 2048 + 5 * 1000) begin
      fail($sformatf("rollback timed out %0d cycles after the error", int'(now) - start));
    end
    wait_reset_start(10, waited);
    if (!device_hold) fail("device loads not held in the core reset");
    wait_release(40);
    cycles(2);
    if (device_hold) fail("device loads still held after the release");

    // With the timeout off the rollback may take five data phases of 65,536 cycles
    ahb_timeout = '0;
    pulse_commit();
    raise(ERR_LOCKSTEP, 32'h0000_0B08);
    cycles(8000);
    if (core_reset_req || !device_hold) fail("rollback given up with the AHB timeout off");
    pulse_done();
    cycles(3);
    if (device_hold) fail("device loads still held after the slow rollback");
    ahb_timeout = AhbTimeoutW'(256);
    check_log();
  endtask

  task automatic test_ladder_no_ckpt();
    int waited;
    ckpt_valid = 1'b0;
    raise(ERR_ITCM_UE_FETCH, 32'h0000_0400);
    expect_internal(ERR_ROLLBACK_FAIL, ECLS_RESET, 32'h1);
    wait_reset_start(20, waited);
    if (rollback_count != 0) fail("rollback requested without a valid checkpoint");
    wait_release(40);
    if (safe_mode) fail("safe mode after a single reset");
    check_log();
  endtask

  task automatic test_ladder_drain();
    int start;
    int waited;
    bfm.write(addr(SafDrainBoundOff), 32'd40);
    bfm.write(addr(SafRebootWinOff), 32'd50);

    // Stores drain in time: nothing dropped
    released_pending = 3;
    raise(ERR_REPLAY_DIV, 32'h0000_0500);
    cycles(20);
    if (core_reset_req) fail("core held in reset while released stores drain");
    expect_status(StatResetBit, 1'b1, "RESET");
    released_pending = 0;
    wait_reset_start(4, waited);
    wait_release(40);
    cycles(60);

    // Stores stuck: reset after the bound, drop logged
    released_pending = 5;
    start = now;
    raise(ERR_SB_COMMIT, 32'h0000_0504);
    expect_internal(ERR_STORE_DROP, ECLS_LOG, 32'd5);
    wait_reset_start(60, waited);
    if (int'(now) - start < 40 || int'(now) - start > 46) begin
      fail($sformatf(
           "core reset %0d cycles after the error, expected the 40-cycle bound", int'(now) - start
           ));
    end
    // The stores stay in the buffer until the reset takes it, one edge later
    cycles(1);
    released_pending = 0;
    wait_release(40);
    if (safe_mode || reset_count != 2) fail("drain sequence did not end in two plain resets");
    check_log();
  endtask

  task automatic test_ladder_reset_pending();
    bfm.write(addr(SafDrainBoundOff), 32'd1000);
    released_pending = 2;
    raise(ERR_LOG_PARITY, 32'h0000_0600);
    cycles(10);
    if (safe_mode) fail("safe mode entered too early");
    raise(ERR_CKPT_RESTORE, 32'h0000_0604);
    expect_internal(ERR_STORE_DROP, ECLS_LOG, 32'd2);
    @(negedge clk);
    if (!safe_mode) fail("safe mode not entered after the second edge");
    cycles(2);
    if (!safe_mode || !core_reset_req)
      fail("reset-class error during the drain did not enter safe mode");
    expect_status(StatSafeBit, 1'b1, "SAFE");
    check_log();
  endtask

  // The drop count is taken in the first cycle of the reset request, from the released stores
  // of that cycle. A commit at the edge that ends the drain, a store released at the bound and
  // a safe-mode entry with stores waiting all count.
  task automatic test_ladder_drop();
    int waited;
    bfm.write(addr(SafDrainBoundOff), 32'd40);
    bfm.write(addr(SafRebootWinOff), 32'd50);
    set_class(ERR_AHB_TIMEOUT, ECLS_SAFE);

    // Drain complete, then a commit releases four stores as the hold starts
    released_pending = 0;
    raise(ERR_REPLAY_DIV, 32'h0000_0a00);
    wait_reset_start(4, waited);
    released_pending = 4;
    expect_internal(ERR_STORE_DROP, ECLS_LOG, 32'd4);
    cycles(1);
    released_pending = 0;
    wait_release(40);
    cycles(60);

    // Bound reached with five stores, and a commit adds two more at that edge
    released_pending = 5;
    raise(ERR_SB_COMMIT, 32'h0000_0a04);
    wait_reset_start(60, waited);
    released_pending = 7;
    expect_internal(ERR_STORE_DROP, ECLS_LOG, 32'd7);
    cycles(1);
    released_pending = 0;
    wait_release(40);
    cycles(60);

    // Drain complete and nothing released in the first hold cycle: no drop
    raise(ERR_REPLAY_DIV, 32'h0000_0a08);
    wait_reset_start(4, waited);
    wait_release(40);
    cycles(60);

    // Safe mode from running with three released stores; the count is taken once
    released_pending = 3;
    raise(ERR_AHB_TIMEOUT, 32'h8000_0a0c);
    expect_internal(ERR_STORE_DROP, ECLS_LOG, 32'd3);
    cycles(3);
    if (!safe_mode) fail("safe-class error did not enter safe mode");
    cycles(10);
    released_pending = 0;
    if (reset_count != 3) fail($sformatf("%0d core resets, expected 3", reset_count));
    check_log();
  endtask

  task automatic test_ladder_window();
    int waited;
    bfm.write(addr(SafRebootWinOff), 32'd100);
    raise(ERR_REPLAY_DIV, 32'h0000_0700);
    cycles(1);
    if (core_reset_req) fail("core reset requested before the third edge");
    cycles(1);
    if (!core_reset_req) fail("core reset not requested after the third edge");
    wait_reset_start(10, waited);
    wait_release(40);
    cycles(150);
    expect_status(StatWindowBit, 1'b0, "WINDOW");
    raise(ERR_REPLAY_DIV, 32'h0000_0704);
    wait_reset_start(10, waited);
    wait_release(40);
    if (safe_mode || reset_count != 2) fail("reset after the window closed entered safe mode");
    cycles(30);
    raise(ERR_REPLAY_DIV, 32'h0000_0708);
    cycles(4);
    if (!safe_mode) fail("reset-class error inside the reboot window did not enter safe mode");
    check_log();
  endtask

  task automatic test_safe_release();
    set_class(ERR_AHB_TIMEOUT, ECLS_SAFE);
    // Keys outside safe mode do nothing
    bfm.write(addr(SafKeyOff), SafeKeyFirst);
    bfm.write(addr(SafKeyOff), SafeKeySecond);
    if (safe_mode || core_reset_req) fail("keys outside safe mode changed the ladder");

    raise(ERR_AHB_TIMEOUT, 32'h8000_0010);
    cycles(3);
    if (!safe_mode || !core_reset_req) fail("safe-class error did not enter safe mode");

    // Keys from the core side, in the wrong order or interrupted are refused
    bfm.write(addr(SafKeyOff), SafeKeyFirst, REG_SRC_DRAIN);
    bfm.write(addr(SafKeyOff), SafeKeySecond, REG_SRC_DRAIN);
    bfm.write(addr(SafKeyOff), SafeKeySecond);
    bfm.write(addr(SafKeyOff), SafeKeyFirst);
    bfm.write(addr(SafKeyOff), 32'h1234_5678);
    bfm.write(addr(SafKeyOff), SafeKeySecond);
    bfm.write(addr(SafKeyOff), SafeKeyFirst, REG_SRC_APB, 4'h7);
    bfm.write(addr(SafKeyOff), SafeKeySecond);
    cycles(2);
    if (!safe_mode) fail("safe mode released without the key sequence");

    bfm.write(addr(SafKeyOff), SafeKeyFirst);
    expect_status(StatKeyArmedBit, 1'b1, "KEY_ARMED");
    bfm.write(addr(SafKeyOff), SafeKeySecond);
    cycles(1);
    if (safe_mode || core_reset_req) fail("keyed release did not leave safe mode");
    expect_status(StatWindowBit, 1'b1, "WINDOW");
    check_log();
  endtask

  task automatic test_class_raise();
    word_t value;
    logic  err_flag;
    ckpt_valid = 1'b1;
    for (int s = 0; s < NumErrSrc; s++) begin
      bfm.expect_read(addr(SafClassBase + reg_off_t'(4 * s)), word_t'(spec_min_class(s)));
    end

    set_class(ERR_TCM_CE, ECLS_ROLLBACK);
    bfm.expect_read(addr(SafClassBase + reg_off_t'(4 * ERR_TCM_CE)), ECLS_ROLLBACK);
    raise(ERR_TCM_CE, 32'h1000_0080);
    cycles(4);
    if (rollback_count != 1) fail("raised class did not request a rollback");
    pulse_done();
    pulse_commit();

    set_class(ERR_LOCKSTEP, ECLS_RETRY);
    bfm.expect_read(addr(SafClassBase + reg_off_t'(4 * ERR_LOCKSTEP)), ECLS_ROLLBACK);
    set_class(ERR_TCM_CE, ECLS_LOG);
    bfm.expect_read(addr(SafClassBase + reg_off_t'(4 * ERR_TCM_CE)), ECLS_LOG);
    set_class(ERR_WDOG, ECLS_LOG);
    bfm.expect_read(addr(SafClassBase + reg_off_t'(4 * ERR_WDOG)), ECLS_RESET);
    bfm.write(addr(SafClassBase + reg_off_t'(4 * ERR_SCRUB_UE)), 32'd7);
    model_class[ERR_SCRUB_UE] = ECLS_SAFE;
    bfm.expect_read(addr(SafClassBase + reg_off_t'(4 * ERR_SCRUB_UE)), ECLS_SAFE);

    // Lowered back to its minimum, the source only logs again
    raise(ERR_TCM_CE, 32'h1000_0084);
    cycles(4);
    if (rollback_count != 1) fail("class lowered to its minimum still escalates");

    bfm.expect_error(1'b0, addr(SafClassBase + reg_off_t'(4 * NumErrSrc)));
    bfm.expect_error(1'b1, addr(12'h0FC));
    bfm.access(1'b0, addr(SafStatusOff), '0, REG_SRC_CORE, 4'hF, value, err_flag);
    if (err_flag) fail("STATUS read answered with an error");
    check_log();
  endtask

  task automatic test_lock();
    bfm.write(addr(SafRebootWinOff), 32'd1234);
    bfm.write(addr(SafDrainBoundOff), 32'd77);
    bfm.write(addr(SafWdogWindowOff), 32'd10);
    bfm.write(addr(SafWdogTimeoutOff), 32'd5000);
    bfm.write(addr(SafWdogCtrlOff), 32'd1);
    bfm.write(addr(SafInjEnableOff), 32'd0);
    set_class(ERR_AHB_STORE, ECLS_ROLLBACK);
    bfm.write(addr(SafLockOff), 32'd1);
    expect_status(StatLockedBit, 1'b1, "LOCKED");

    bfm.write(addr(SafRebootWinOff), 32'd1);
    bfm.write(addr(SafDrainBoundOff), 32'd1);
    bfm.write(addr(SafWdogWindowOff), 32'd0);
    bfm.write(addr(SafWdogTimeoutOff), 32'd1);
    bfm.write(addr(SafWdogCtrlOff), 32'd0);
    bfm.write(addr(SafInjEnableOff), 32'd1);
    bfm.write(addr(SafClassBase + reg_off_t'(4 * ERR_AHB_STORE)), ECLS_SAFE);
    bfm.write(addr(SafLockOff), 32'd0);

    bfm.expect_read(addr(SafRebootWinOff), 32'd1234);
    bfm.expect_read(addr(SafDrainBoundOff), 32'd77);
    bfm.expect_read(addr(SafWdogWindowOff), 32'd10);
    bfm.expect_read(addr(SafWdogTimeoutOff), 32'd5000);
    bfm.expect_read(addr(SafWdogCtrlOff), 32'd1);
    bfm.expect_read(addr(SafInjEnableOff), 32'd0);
    bfm.expect_read(addr(SafClassBase + reg_off_t'(4 * ERR_AHB_STORE)), ECLS_ROLLBACK);
    bfm.expect_read(addr(SafLockOff), 32'd1);

    // Unlocked registers and the kick keep working
    bfm.write(addr(SafIrqEnableOff), 32'h0000_0003);
    bfm.expect_read(addr(SafIrqEnableOff), 32'h0000_0003);
    cycles(20);
    bfm.write(addr(SafWdogKickOff), WdogKickKey, REG_SRC_DRAIN);
    cycles(5);
    bfm.expect_read(addr(SafWdogCountOff), 32'd0, 32'hFFFF_FFF0);
    check_log();
  endtask

  task automatic test_log_wrap();
    localparam int unsigned NumEvents = 70;
    err_src_e  sources   [4] = '{ERR_TCM_CE, ERR_SCRUB_UE, ERR_AHB_STORE, ERR_ACT_CHECK};
    expected_t all_events[$];
    word_t     word0;
    word_t     value;
    int        entry;

    for (int i = 0; i < NumEvents; i++) begin
      raise(sources[i%4], 32'hD000_0000 + i);
      cycles(1);
    end
    cycles(5);
    all_events = expected;
    bfm.expect_read(addr(SafLogFillOff), FaultLogDepth);
    bfm.expect_read(addr(SafLogWrapsOff), 32'd1);
    bfm.expect_read(addr(SafLogIndexOff), NumEvents - FaultLogDepth);

    // Physical entry k holds event k, or event 64 + k once the log has wrapped past it
    for (int k = 0; k < FaultLogDepth; k++) begin
      int ev;
      ev = (k < NumEvents - FaultLogDepth) ? FaultLogDepth + k : k;
      bfm.read(addr(SafLogBase + reg_off_t'(16 * k)), word0);
      if (word0[4:0] != all_events[ev].src || word0[31:16] != ev) begin
        fail($sformatf(
             "entry %0d: source %0d sequence %0d, expected event %0d",
             k,
             word0[4:0],
             word0[31:16],
             ev
             ));
      end
      bfm.expect_read(addr(SafLogBase + reg_off_t'(16 * k + 4)), all_events[ev].detail);
      bfm.expect_read(addr(SafLogBase + reg_off_t'(16 * k + 8)), all_events[ev].stamp);
      bfm.expect_read(addr(SafLogBase + reg_off_t'(16 * k + 12)), 32'd0);
    end
    expected.delete();

    // Clear, then the next event is entry 0 with sequence 0
    bfm.write(addr(SafLogClearOff), 32'd1, REG_SRC_DRAIN);
    bfm.expect_read(addr(SafLogFillOff), 32'd0);
    bfm.expect_read(addr(SafLogIndexOff), 32'd0);
    bfm.expect_read(addr(SafLogWrapsOff), 32'd0);
    bfm.expect_read(addr(SafLogBase + 4), 32'd0);
    raise(ERR_TCM_CE, 32'hE000_0001);
    cycles(4);
    bfm.read(addr(SafLogBase), value);
    if (value != {16'd0, 5'd0, 3'(ECLS_LOG), 3'd0, 5'(ERR_TCM_CE)}) begin
      fail($sformatf("first entry after clear reads 0x%08h", value));
    end
    check_log();
    entry = 0;
  endtask

  task automatic test_burst();
    int unsigned raised;
    int          external;
    word_t       lost;
    ckpt_valid = 1'b1;
    bfm.write(addr(SafIrqEnableOff), 32'h1 << ERR_RESIDUE);
    raised = 0;
    @(negedge clk);
    for (int round = 0; round < 2; round++) begin
      for (int s = 0; s < NumErrSrc; s++) begin
        if (!is_internal(s)) begin
          err[s].valid  = 1'b1;
          err[s].detail = 32'hB000_0000 + 256 * round + s;
          err[s].parity = ^err[s].detail;
          raised++;
        end
      end
      @(negedge clk);
    end
    err = '0;
    cycles(60);
    external = raised / 2;

    // The first burst is logged whole; of the second only the source draining at that moment
    bfm.read(addr(SafLogLostOff), lost);
    bfm.expect_read(addr(SafLogFillOff), raised - lost);
    if (lost != external - 1) fail($sformatf("%0d events lost, expected %0d", lost, external - 1));
    for (int s = 0; s < NumErrSrc; s++) begin
      bfm.expect_read(addr(SafCountBase + reg_off_t'(4 * s)), is_internal(s) ? 0 : 2);
    end
    bfm.expect_read(addr(SafPendingOff), 32'd0);
    if (!irq) fail("safety interrupt not raised by an enabled sticky source");
    if (!fault) fail("fault summary not set");
    bfm.write(addr(SafStickyOff), 32'h1 << ERR_RESIDUE);
    cycles(2);
    if (irq) fail("safety interrupt still raised after the sticky bit was cleared");
    bfm.write(addr(SafStatusOff), 32'h1 << StatFaultBit);
    cycles(1);
    if (!fault) fail("fault summary cleared while in safe mode");

    // Every logged entry matches one raised event
    begin
      word_t fill;
      word_t word0;
      word_t detail;
      word_t stamp;
      int    found;
      bfm.read(addr(SafLogFillOff), fill);
      for (int e = 0; e < int'(fill); e++) begin
        bfm.read(addr(SafLogBase + reg_off_t'(16 * e)), word0);
        bfm.read(addr(SafLogBase + reg_off_t'(16 * e + 4)), detail);
        bfm.read(addr(SafLogBase + reg_off_t'(16 * e + 8)), stamp);
        found = -1;
        foreach (expected[k]) begin
          if (found < 0 && expected[k].src == word0[4:0] && expected[k].cls == word0[10:8] &&
              expected[k].detail == detail && expected[k].stamp == stamp) begin
            found = k;
          end
        end
        if (found < 0) fail($sformatf("log entry %0d matches no raised event", e));
        else expected.delete(found);
      end
    end
    expected.delete();
  endtask

  task automatic test_wdog();
    int waited;
    bfm.write(addr(SafRebootWinOff), 32'd0);
    bfm.write(addr(SafWdogWindowOff), 32'd50);
    bfm.write(addr(SafWdogTimeoutOff), 32'd200);
    bfm.write(addr(SafWdogCtrlOff), 32'd1);

    // Good kicks inside the window
    for (int i = 0; i < 3; i++) begin
      cycles(100);
      bfm.write(addr(SafWdogKickOff), WdogKickKey, REG_SRC_DRAIN);
    end
    cycles(5);
    if (core_reset_req || reset_count != 0) fail("good kicks caused a reset");

    // Early kick
    cycles(10);
    bfm.write(addr(SafWdogKickOff), WdogKickKey, REG_SRC_DRAIN);
    expect_internal(ERR_WDOG, ECLS_RESET, 32'h4000_0000, 1'b0);
    wait_reset_start(10, waited);
    wait_release(40);

    // Wrong key inside the window
    cycles(100);
    bfm.write(addr(SafWdogKickOff), 32'h0BAD_0BAD, REG_SRC_DRAIN);
    expect_internal(ERR_WDOG, ECLS_RESET, 32'hC000_0000, 1'b0);
    wait_reset_start(10, waited);
    wait_release(40);

    // No kick: timeout
    wait_reset_start(260, waited);
    if (waited < 195) fail($sformatf("watchdog expired after %0d cycles", waited));
    expect_internal(ERR_WDOG, ECLS_RESET, 32'h8000_0000 + 200, 1'b1);
    wait_release(40);
    bfm.write(addr(SafWdogCtrlOff), 32'd0);
    cycles(5);

    // Check the cause codes of the three events
    begin
      word_t detail;
      word_t fill;
      logic [1:0] causes[$];
      bfm.read(addr(SafLogFillOff), fill);
      for (int e = 0; e < int'(fill); e++) begin
        bfm.read(addr(SafLogBase + reg_off_t'(16 * e + 4)), detail);
        causes.push_back(detail[31:30]);
      end
      if (causes.size() != 3 || causes[0] != 2'd1 || causes[1] != 2'd3 || causes[2] != 2'd2) begin
        fail($sformatf("watchdog causes %p, expected early, bad key, late", causes));
      end
    end
    if (reset_count != 3 || safe_mode) fail("watchdog errors did not give three plain resets");
    check_log();
  endtask

  task automatic test_deadline();
    word_t value;
    tick_enable = 1'b1;
    bfm.write(addr(SafDlCtrlOff), 32'd1);

    // Not armed until the first report
    cycles(3 * TickPeriod);
    bfm.expect_read(addr(SafDlMissesOff), 32'd0);

    for (int period = 0; period < 4; period++) begin
      while (now % TickPeriod != 40) @(negedge clk);
      bfm.write(addr(SafDlDoneOff), 32'd1, REG_SRC_DRAIN);
    end
    bfm.expect_read(addr(SafDlMissesOff), 32'd0);
    bfm.expect_read(addr(SafDlCyclesOff), 32'd4);
    bfm.read(addr(SafDlLastOff), value);
    if (value < 35 || value > 45) fail($sformatf("DL_LAST is %0d, expected about 40", value));

    // Skip one period
    while (now % TickPeriod != 40) @(negedge clk);
    cycles(2 * TickPeriod);
    bfm.expect_read(addr(SafDlMissesOff), 32'd2);
    expect_internal(ERR_DEADLINE, ECLS_LOG, 32'd1);
    expect_internal(ERR_DEADLINE, ECLS_LOG, 32'd2);
    if (core_reset_req) fail("deadline miss escalated beyond the log");
    tick_enable = 1'b0;
    cycles(5);
    check_log();
  endtask

  task automatic test_inject();
    inj_sel_t sel;
    inj_bus_t seen;

    // Disabled: nothing fires
    bfm.write(addr(SafInjSelOff), 32'h0);
    bfm.write(addr(SafInjFireOff), 32'd1);
    bfm.write(addr(SafInjEventOff), 32'h1111);
    cycles(4);
    if (inj_pulses != 0) fail("injection fired while disabled");

    bfm.write(addr(SafInjEnableOff), 32'd1);
    for (int target = 0; target <= INJ_TGT_SENSOR; target++) begin
      sel           = '0;
      sel.target    = inj_target_e'(target);
      sel.unit      = INJ_MUL;
      sel.bit_index = 6'(33 - target);
      sel.index     = 6'(17 + target);
      bfm.write(addr(SafInjSelOff), word_t'(sel));
      inj_pulses = 0;
      fork
        bfm.write(addr(SafInjFireOff), 32'd1, REG_SRC_DRAIN);
        begin
          @(posedge clk iff inj != '0);
          seen = inj;
        end
      join
      cycles(3);
      if (inj_pulses != 1) fail($sformatf("target %0d: %0d injection cycles", target, inj_pulses));
      case (target)
        INJ_TGT_CORE_MAIN, INJ_TGT_CORE_CHECKER: begin
          core_inj_t flip;
          flip = (target == INJ_TGT_CORE_MAIN) ? seen.core_main : seen.core_checker;
          if (!flip.valid || flip.unit != INJ_MUL || flip.bit_index != 33 - target ||
              flip.reg_index != 17 + target)
            fail($sformatf("core flip %p", flip));
        end
        INJ_TGT_COMPARATOR:
        if (!seen.comparator.valid || seen.comparator.bit_index != 31) fail("comparator flip");
        INJ_TGT_ITCM: if (!seen.itcm.valid || seen.itcm.bit_index != 30) fail("ITCM flip");
        INJ_TGT_DTCM: if (!seen.dtcm.valid || seen.dtcm.bit_index != 29) fail("DTCM flip");
        INJ_TGT_CKPT:
        if (!seen.ckpt.valid || seen.ckpt.entry != 22 || seen.ckpt.bit_index != 28) begin
          fail("checkpoint flip");
        end
        default:
        if (!seen.sensor.valid || seen.sensor.channel != 3'(23) || seen.sensor.bit_index != 27)
          fail("sensor flip");
      endcase
    end

    bfm.write(addr(SafInjEventOff), 32'hABCD_0123);
    expect_internal(ERR_INJECT, ECLS_LOG, 32'hABCD_0123);
    cycles(4);
    check_log();
  endtask

  // Events whose detail fails its parity are logged with the detail-bad flag, and their
  // neighbours in the same burst are not
  task automatic test_detail_parity();
    word_t word0;

    raise(ERR_TCM_CE, 32'h1000_0040);
    raise(ERR_AHB_STORE, 32'h8000_0104, 1'b0);
    raise(ERR_ACT_CHECK, 32'h0000_0000, 1'b0);
    @(negedge clk);
    err[ERR_SCRUB_UE] = '{valid: 1'b1, detail: 32'h0000_0700, parity: 1'b0};
    err[ERR_AHB_TIMEOUT] = '{valid: 1'b1, detail: 32'h0000_0003, parity: 1'b0};
    @(negedge clk);
    err = '0;
    cycles(5);

    // The flag is the only change to word 0 of a good entry
    bfm.read(addr(SafLogBase), word0);
    if (word0 != {16'd0, 1'b0, 4'd0, 3'(ECLS_LOG), 3'd0, 5'(ERR_TCM_CE)}) begin
      fail($sformatf("good entry reads 0x%08h", word0));
    end
    bfm.read(addr(SafLogBase + 16), word0);
    if (word0 != {16'd1, 1'b1, 4'd0, 3'(ECLS_LOG), 3'd0, 5'(ERR_AHB_STORE)}) begin
      fail($sformatf("entry with a bad detail reads 0x%08h", word0));
    end
    check_log();
  endtask

  // An upset of the injector's event register while the event is out: the log keeps the
  // upset detail and marks it bad
  task automatic test_detail_upset();
    localparam word_t Detail = 32'h1234_5678;
    localparam word_t FlipMask = 32'h0000_0010;
    word_t upset_detail;

    bfm.write(addr(SafInjEnableOff), 32'd1);
    fork
      bfm.write(addr(SafInjEventOff), Detail);
      begin
        @(negedge clk iff dut.u_inject.err_valid_q);
        upset_detail = dut.u_inject.err_detail_q ^ FlipMask;
        force dut.u_inject.err_detail_q = upset_detail;
        #1ps;
        release dut.u_inject.err_detail_q;
      end
    join
    expected.push_back('{int'(ERR_INJECT), ECLS_LOG, Detail ^ FlipMask, 1'b1, '0, 1'b0, 1'b1});
    cycles(5);
    bfm.write(addr(SafInjEnableOff), 32'd0);
    check_log();
  endtask

  task automatic test_reset();
    int waited;
    word_t value;
    logic err_flag;

    // A core reset leaves the safety manager's own state alone
    bfm.write(addr(SafIrqEnableOff), 32'h5);
    bfm.write(addr(SafRebootWinOff), 32'd10);
    raise(ERR_REPLAY_DIV, 32'h0000_0900);
    wait_reset_start(10, waited);
    wait_release(40);
    bfm.expect_read(addr(SafIrqEnableOff), 32'h5);
    bfm.expect_read(addr(SafLogFillOff), 32'd1);
    bfm.expect_read(addr(SafCountBase + reg_off_t'(4 * ERR_REPLAY_DIV)), 32'd1);

    // Power-on reset in mid-traffic: a rollback and a drain are under way
    ckpt_valid = 1'b1;
    released_pending = 4;
    cycles(20);
    raise(ERR_LOCKSTEP, 32'h0000_0904);
    cycles(2);
    // A write is on the fabric when the reset hits; it must leave no trace
    @(negedge clk);
    bfm.req = '{
        valid: 1'b1,
        write: 1'b1,
        addr: addr(SafWdogWindowOff),
        wdata: 32'd99,
        strb: 4'hF,
        src: REG_SRC_APB
    };
    @(posedge clk);
    #3ns;
    rst_n = 1'b0;
    #1ns;
    if (safe_mode !== 1'b0 || core_reset_req !== 1'b0 || rollback_req !== 1'b0 ||
        bfm.rsp.valid !== 1'b0 || inj !== '0 || irq !== 1'b0) begin
      fail("outputs not at their reset values during power-on reset");
    end
    bfm.req = '0;
    released_pending = 0;
    expected.delete();
    cycles(3);

    // Release just after an edge; the very next edge samples a request
    @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    bfm.access(1'b0, addr(SafStatusOff), '0, REG_SRC_APB, 4'hF, value, err_flag);
    if (err_flag || value != (word_t'(DefaultBuild == BUILD_SMALL) << StatWdogOnlyBit)) begin
      fail($sformatf("STATUS in the first cycle after reset reads 0x%08h", value));
    end
    bfm.expect_read(addr(SafIrqEnableOff), 32'h0);
    bfm.expect_read(addr(SafRebootWinOff), RebootWindowReset);
    bfm.expect_read(addr(SafLogFillOff), 32'd0);
    bfm.expect_read(addr(SafWdogWindowOff), WdogWindowReset);
    bfm.expect_read(addr(SafClassBase + reg_off_t'(4 * ERR_LOCKSTEP)), ECLS_ROLLBACK);
    if (safe_mode || core_reset_req) fail("ladder not idle after power-on reset");

    // A rollback-class error right after reset still rolls back
    rollback_count = 0;
    raise(ERR_LOCKSTEP, 32'h0000_0908);
    cycles(4);
    if (rollback_count != 1) fail("no rollback after power-on reset");
    check_log();
  endtask

  // Upsets of the triplicated settings. Slots: lock and armed key, classes, drain bound and
  // reboot window, watchdog, injection enable and select, interrupt and deadline enables.
  localparam int unsigned UpsetW = 256;
  localparam int unsigned UpsetSlots = 6;

  int upset_slot = -1;
  int upset_copy;
  int unsigned upsets_done;
  logic [UpsetW-1:0] upset_word;
  logic [UpsetW-1:0] upset_voted;

  // Every bit of one copy is inverted at a falling edge. The voted value must not move, and
  // after the next rising edge the three copies must agree again.
`define TB_UPSET_COPY(INST, COPY, WHAT) \
      begin \
        upset_voted = UpsetW'(INST.q_o); \
        upset_word = ~UpsetW'(INST.COPY); \
        force INST.COPY = upset_word; \
        #1ps; \
        release INST.COPY; \
        if (UpsetW'(INST.q_o) !== upset_voted) fail($sformatf("%s: voted value moved", WHAT)); \
        @(posedge clk); \
        #1ps; \
        if (INST.copy_a_q !== INST.copy_b_q || INST.copy_b_q !== INST.copy_c_q) begin \
          fail($sformatf("%s: copy %0d not rewritten", WHAT, upset_copy)); \
        end \
        upsets_done++; \
      end

`define TB_UPSET(INST, WHAT) \
      case (upset_copy) \
        0: `TB_UPSET_COPY(INST, copy_a_q, WHAT) \
        1: `TB_UPSET_COPY(INST, copy_b_q, WHAT) \
        default: `TB_UPSET_COPY(INST, copy_c_q, WHAT) \
      endcase

  always @(negedge clk) begin
    case (upset_slot)
      0: `TB_UPSET(dut.u_regs.u_lock, "lock")
      1: `TB_UPSET(dut.u_regs.u_classes, "classes")
      2: `TB_UPSET(dut.u_regs.u_ladder, "drain bound and reboot window")
      3: `TB_UPSET(dut.u_regs.u_wdog, "watchdog")
      4: `TB_UPSET(dut.u_regs.u_inject, "injection")
      5: `TB_UPSET(dut.u_regs.u_notify, "interrupt and deadline enables")
      default: ;
    endcase
  end

`undef TB_UPSET
`undef TB_UPSET_COPY

  task automatic upset_all_copies(int spacing);
    for (int s = 0; s < UpsetSlots; s++) begin
      for (int k = 0; k < 3; k++) begin
        repeat (spacing) @(posedge clk);
        upset_copy = k;
        upset_slot = s;
        wait (upsets_done == 3 * s + k + 1);
        upset_slot = -1;
      end
    end
  endtask

  // Good kicks while every copy of every setting is upset in turn: no event, no reset and no
  // injection, and every setting reads back as written. One copy of the injector's request and
  // of its event valid bit is upset as well, with injection off and on.
  task automatic test_upset();
    inj_sel_t   sel;
    word_t      value;

    sel           = '0;
    sel.target    = INJ_TGT_CORE_MAIN;
    sel.unit      = INJ_ALU;
    sel.bit_index = 6'd9;
    set_class(ERR_DEADLINE, ECLS_ROLLBACK);
    bfm.write(addr(SafDrainBoundOff), 32'd500);
    bfm.write(addr(SafRebootWinOff), 32'h0001_2345);
    bfm.write(addr(SafIrqEnableOff), 32'h5);
    bfm.write(addr(SafInjSelOff), word_t'(sel));
    bfm.write(addr(SafWdogWindowOff), 32'd50);
    bfm.write(addr(SafWdogTimeoutOff), 32'd200);
    bfm.write(addr(SafWdogCtrlOff), 32'd1);

    upsets_done = 0;
    fork
      upset_all_copies(40);
      for (int i = 0; i < 12; i++) begin
        cycles(100);
        bfm.write(addr(SafWdogKickOff), WdogKickKey, REG_SRC_DRAIN);
      end
    join
    if (upsets_done != 3 * UpsetSlots) fail($sformatf("%0d of %0d upsets", upsets_done, 3 * UpsetSlots));

    // One copy of the injector's request and of its event valid bit, with injection off and on
    for (int enabled = 0; enabled < 2; enabled++) begin
      bfm.write(addr(SafInjEnableOff), 32'(enabled));
      @(negedge clk);
      force dut.u_inject.u_inj.copy_a_q = '1;
      force dut.u_inject.u_err_valid.copy_b_q = 1'b1;
      force dut.u_inject.err_detail_q = 32'hDEAD_0001;
      #1ps;
      release dut.u_inject.u_inj.copy_a_q;
      release dut.u_inject.u_err_valid.copy_b_q;
      release dut.u_inject.err_detail_q;
      cycles(4);
    end
    bfm.write(addr(SafInjEnableOff), 32'd0);

    bfm.write(addr(SafWdogCtrlOff), 32'd0);
    cycles(5);
    if (reset_count != 0 || rollback_count != 0 || safe_mode) fail("an upset setting changed the ladder");
    if (inj_pulses != 0) fail($sformatf("%0d injection cycles after upsets of one copy", inj_pulses));
    bfm.expect_read(addr(SafLockOff), 32'd0);
    bfm.expect_read(addr(SafClassBase + reg_off_t'(4 * ERR_DEADLINE)), word_t'(ECLS_ROLLBACK));
    bfm.expect_read(addr(SafDrainBoundOff), 32'd500);
    bfm.expect_read(addr(SafRebootWinOff), 32'h0001_2345);
    bfm.expect_read(addr(SafIrqEnableOff), 32'h5);
    bfm.expect_read(addr(SafInjSelOff), word_t'(sel));
    bfm.expect_read(addr(SafInjEnableOff), 32'd0);
    bfm.expect_read(addr(SafWdogWindowOff), 32'd50);
    bfm.expect_read(addr(SafWdogTimeoutOff), 32'd200);
    bfm.read(addr(SafStatusOff), value);
    if (value[StatKeyArmedBit]) fail("release key armed by an upset");

    // Settings still take writes, so no upset set the lock
    bfm.write(addr(SafDrainBoundOff), 32'd600);
    bfm.expect_read(addr(SafDrainBoundOff), 32'd600);
    check_log();
  endtask

  // The interrupt enable of ERR_RESIDUE only raises the interrupt. The retry limit that follows
  // two residue flags must still roll back, with the interrupt high and the sticky bit set.
  task automatic test_irq_retry_limit();
    int rollbacks_before;
    ckpt_valid = 1'b1;
    bfm.write(addr(SafIrqEnableOff), 32'h1 << ERR_RESIDUE);
    raise(ERR_RESIDUE, 32'h0000_0400);
    cycles(3);
    if (!irq) fail("interrupt not raised by the enabled residue flag");
    raise(ERR_RESIDUE, 32'h0000_0400);
    cycles(3);
    if (rollback_count != 0) fail("a residue flag started a rollback");
    rollbacks_before = rollback_count;
    raise(ERR_RETRY_LIMIT, 32'h0000_0400);
    cycles(3);
    if (rollback_count != rollbacks_before + 1) begin
      fail("retry limit with the residue interrupt enabled gave no rollback");
    end
    if (!irq) fail("interrupt dropped by the rollback");
    expect_status(StatRollbackBit, 1'b1, "ROLLBACK");
    pulse_done();
    cycles(5);
    pulse_commit();
    cycles(5);

    // The same with the sticky bit cleared in the cycle of the retry limit
    raise(ERR_RESIDUE, 32'h0000_0404);
    raise(ERR_RESIDUE, 32'h0000_0404);
    fork
      raise(ERR_RETRY_LIMIT, 32'h0000_0404);
      bfm.write(addr(SafStickyOff), 32'h1 << ERR_RESIDUE);
    join
    cycles(3);
    if (rollback_count != rollbacks_before + 2) fail("retry limit with a sticky clear gave no rollback");
    pulse_done();
    cycles(5);
    if (core_reset_req || safe_mode) fail("core reset after two retry limits in two epochs");
    check_log();
  endtask

  // Upsets of the triplicated control registers. Slots: ladder state and timers, rollback
  // budget, class event, sticky bits, fault and interrupt summary, watchdog, deadline monitor.
  localparam int unsigned CtrlSlots = 7;
  localparam int unsigned CtrlSpacing = 5;

  bit                ctrl_active;
  int unsigned       ctrl_upsets;
  int unsigned       ctrl_irq_cycles;
  logic [UpsetW-1:0] ctrl_word;
  logic [UpsetW-1:0] ctrl_voted;

  // One random bit of the copy chosen by the upset count
`define TB_CTRL_UPSET(INST, WHAT) \
      `DOR_TB_UPSET_VOTED(INST, (ctrl_upsets / CtrlSlots) % 3, ctrl_word, ctrl_voted, WHAT)

  always @(negedge clk) begin
    if (ctrl_active) begin
      case (ctrl_upsets % CtrlSlots)
        0: `TB_CTRL_UPSET(dut.u_escalation.u_state, "ladder state")
        1: `TB_CTRL_UPSET(dut.u_escalation.u_budget, "rollback budget")
        2: `TB_CTRL_UPSET(dut.u_collect.u_class_event, "class event")
        3: `TB_CTRL_UPSET(dut.u_collect.u_sticky, "sticky bits")
        4: `TB_CTRL_UPSET(dut.u_regs.u_summary, "fault and interrupt summary")
        5: `TB_CTRL_UPSET(dut.u_wdog.u_count, "watchdog")
        default: `TB_CTRL_UPSET(dut.u_deadline.u_control, "deadline monitor")
      endcase
      ctrl_upsets++;
      repeat (CtrlSpacing - 1) @(negedge clk);
    end
  end

`undef TB_CTRL_UPSET

  always @(posedge clk) begin
    if (rst_n && irq) ctrl_irq_cycles++;
  end

  // Good kicks and reported periods, then a rollback and a core reset with a drain, while one
  // copy of a control register is upset every few cycles. The outcome must be that of the same
  // sequence without upsets: one rollback, one reset, the raised events logged and nothing else.
  task automatic test_ctrl_upset();
    int waited;
    set_class(ERR_DEADLINE, ECLS_ROLLBACK);
    bfm.write(addr(SafIrqEnableOff), 32'h1 << ERR_WDOG);
    bfm.write(addr(SafDrainBoundOff), 32'd200);
    bfm.write(addr(SafWdogWindowOff), 32'd50);
    bfm.write(addr(SafWdogTimeoutOff), 32'd200);
    bfm.write(addr(SafWdogCtrlOff), 32'd1);
    bfm.write(addr(SafDlCtrlOff), 32'd1);
    tick_enable = 1'b1;
    ctrl_upsets = 0;
    ctrl_irq_cycles = 0;
    ctrl_active = 1'b1;

    // Running: a kick and a report 60 cycles after every tick
    for (int period = 0; period < 12; period++) begin
      @(posedge tick);
      cycles(60);
      bfm.write(addr(SafWdogKickOff), WdogKickKey, REG_SRC_DRAIN);
      bfm.write(addr(SafDlDoneOff), 32'd1, REG_SRC_DRAIN);
    end
    bfm.write(addr(SafWdogCtrlOff), 32'd0);
    bfm.write(addr(SafDlCtrlOff), 32'd0);
    tick_enable = 1'b0;
    if (rollback_count != 0 || reset_count != 0 || core_reset_req) fail("ladder moved while running");

    // Rollback, completion and commit
    ckpt_valid = 1'b1;
    raise(ERR_LOCKSTEP, 32'h0000_0C01);
    cycles(50);
    expect_status(StatRollbackBit, 1'b1, "ROLLBACK");
    pulse_done();
    cycles(20);
    pulse_commit();
    cycles(20);
    expect_status(StatAwaitBit, 1'b0, "AWAIT");

    // Core reset with a drain that completes, hold, release into the reboot window
    released_pending = 3;
    raise(ERR_SB_COMMIT, 32'h0000_0C02);
    cycles(30);
    if (core_reset_req) fail("core held in reset while released stores drain");
    released_pending = 0;
    wait_reset_start(4, waited);
    wait_release(40);
    cycles(100);
    expect_status(StatWindowBit, 1'b1, "WINDOW");
    ctrl_active = 1'b0;
    cycles(2 * CtrlSpacing);

    if (ctrl_upsets < 3 * CtrlSlots) fail($sformatf("only %0d upsets", ctrl_upsets));
    if (rollback_count != 1) fail($sformatf("%0d rollbacks, 1 expected", rollback_count));
    if (reset_count != 1) fail($sformatf("%0d core resets, 1 expected", reset_count));
    if (safe_mode) fail("safe mode after upsets");
    if (ctrl_irq_cycles != 0) fail($sformatf("interrupt raised for %0d cycles", ctrl_irq_cycles));
    bfm.expect_read(addr(SafDlMissesOff), 32'd0);
    $display("ctrl_upset: %0d copies upset", ctrl_upsets);
    check_log();
  endtask

  // Upsets of the fault log's triplicated pointers, counts and flags. Slots: write index, fill,
  // wraps, lost count, sequence number, and the collector's holding valid bits, write-stage valid
  // bit and source, and lost count.
  localparam int unsigned LogSlots = 9;
  localparam int unsigned LogSpacing = 3;

  bit                log_upset_active;
  int unsigned       log_upsets;
  logic [UpsetW-1:0] log_word;
  logic [UpsetW-1:0] log_voted;

  // One random bit of the copy chosen by the upset count, as for the control registers
`define TB_LOG_UPSET(INST, WHAT) \
      `DOR_TB_UPSET_VOTED(INST, (log_upsets / LogSlots) % 3, log_word, log_voted, WHAT)

  always @(negedge clk) begin
    if (log_upset_active) begin
      case (log_upsets % LogSlots)
        0: `TB_LOG_UPSET(dut.u_log.u_write_index, "log write index")
        1: `TB_LOG_UPSET(dut.u_log.u_fill, "log fill")
        2: `TB_LOG_UPSET(dut.u_log.u_wraps, "log wraps")
        3: `TB_LOG_UPSET(dut.u_log.u_lost, "log lost count")
        4: `TB_LOG_UPSET(dut.u_log.u_seq, "log sequence number")
        5: `TB_LOG_UPSET(dut.u_collect.u_held, "holding valid bits")
        6: `TB_LOG_UPSET(dut.u_collect.u_log_valid, "log write valid bit")
        7: `TB_LOG_UPSET(dut.u_collect.u_log_src, "log write source")
        default: `TB_LOG_UPSET(dut.u_collect.u_lost, "lost count of the cycle")
      endcase
      log_upsets++;
      repeat (LogSpacing - 1) @(negedge clk);
    end
  end

`undef TB_LOG_UPSET

  // The traffic of log_wrap while one copy of a log pointer, count or flag is upset every few
  // cycles: 70 events wrap the log, then a clear, a few more events and two bursts that lose
  // events. Every entry, the fill, index, wraps and lost count must read as without upsets.
  task automatic test_log_upset();
    localparam int unsigned NumEvents = 70;
    localparam int unsigned EventsAfterClear = 9;
    localparam int unsigned BurstSources = 4;
    err_src_e  sources   [BurstSources] = '{ERR_TCM_CE, ERR_SCRUB_UE, ERR_AHB_STORE, ERR_ACT_CHECK};
    err_src_e  lowest;
    expected_t all_events[$];
    word_t     word0;
    int        ev;

    log_upsets       = 0;
    log_upset_active = 1'b1;
    for (int i = 0; i < NumEvents; i++) begin
      raise(sources[i%4], 32'hD100_0000 + i);
      cycles(1);
    end
    cycles(5);
    all_events = expected;
    bfm.expect_read(addr(SafLogFillOff), FaultLogDepth);
    bfm.expect_read(addr(SafLogWrapsOff), 32'd1);
    bfm.expect_read(addr(SafLogIndexOff), NumEvents - FaultLogDepth);
    bfm.expect_read(addr(SafLogLostOff), 32'd0);

    // Physical entry k holds event k, or event 64 + k once the log has wrapped past it
    for (int k = 0; k < FaultLogDepth; k++) begin
      ev = (k < NumEvents - FaultLogDepth) ? FaultLogDepth + k : k;
      bfm.read(addr(SafLogBase + reg_off_t'(16 * k)), word0);
      if (word0[4:0] != all_events[ev].src || word0[10:8] != all_events[ev].cls ||
          word0[31:16] != ev) begin
        fail($sformatf(
             "entry %0d: source %0d class %0d sequence %0d, expected event %0d",
             k,
             word0[4:0],
             word0[10:8],
             word0[31:16],
             ev
             ));
      end
      bfm.expect_read(addr(SafLogBase + reg_off_t'(16 * k + 4)), all_events[ev].detail);
      bfm.expect_read(addr(SafLogBase + reg_off_t'(16 * k + 8)), all_events[ev].stamp);
      bfm.expect_read(addr(SafLogBase + reg_off_t'(16 * k + 12)), 32'd0);
    end
    expected.delete();

    // Clear and refill part of the log, still under upsets
    bfm.write(addr(SafLogClearOff), 32'd1, REG_SRC_DRAIN);
    bfm.expect_read(addr(SafLogFillOff), 32'd0);
    bfm.expect_read(addr(SafLogIndexOff), 32'd0);
    bfm.expect_read(addr(SafLogWrapsOff), 32'd0);
    for (int i = 0; i < EventsAfterClear; i++) begin
      raise(sources[i%4], 32'hE100_0000 + i);
      cycles(1);
    end
    cycles(5);
    bfm.expect_read(addr(SafLogBase + 16 * EventsAfterClear), 32'd0);

    // Two bursts in a row: of the second, only the lowest source is logged, because its first
    // event is draining at that moment
    lowest = sources[0];
    foreach (sources[i]) if (sources[i] < lowest) lowest = sources[i];
    @(negedge clk);
    for (int round = 0; round < 2; round++) begin
      foreach (sources[i]) begin
        err[sources[i]].valid  = 1'b1;
        err[sources[i]].detail = 32'hE200_0000 + 16 * round + i;
        err[sources[i]].parity = ^err[sources[i]].detail;
      end
      @(negedge clk);
    end
    err = '0;
    cycles(10);
    foreach (sources[i]) begin
      if (sources[i] != lowest) begin
        for (int k = expected.size() - 1; k >= 0; k--) begin
          if (expected[k].detail == 32'hE200_0010 + i) expected.delete(k);
        end
      end
    end
    check_log(BurstSources - 1);
    log_upset_active = 1'b0;
    cycles(2 * LogSpacing);
    if (log_upsets < 3 * LogSlots) fail($sformatf("only %0d upsets", log_upsets));
    $display("log_upset: %0d copies upset", log_upsets);
  endtask

  // Fault log codewords. Targets: the stored source, detail and class words of one entry, the
  // holding detail and class words of one source, and the write stage's detail and class words.
  localparam int unsigned LogWordTargets = 7;
  localparam int unsigned LogWordCount = 4;

  typedef word_t entry_words_t[LogWordCount];

  function automatic int unsigned log_word_width(int unsigned target);
    case (target)
      0: return $bits(log_source_word_t);
      1, 3, 5: return $bits(log_detail_word_t);
      default: return $bits(log_class_word_t);
    endcase
  endfunction

  // Which of the three words of an entry a target belongs to: 0 source, 1 detail, 2 class
  function automatic int unsigned log_word_kind(int unsigned target);
    case (target)
      0: return 0;
      1, 3, 5: return 1;
      default: return 2;
    endcase
  endfunction

  // Inverts the bits of mask in one codeword at a falling edge. The register keeps the value
  // until its next load, so a stored word keeps it until the entry is overwritten.
  task automatic flip_log_word(int unsigned target, int unsigned index, logic [63:0] mask);
    case (target)
      0:
      dut.u_log.u_source_ram.mem_q[index] =
          dut.u_log.u_source_ram.mem_q[index] ^ mask[$bits(log_source_word_t)-1:0];
      1:
      dut.u_log.u_detail_ram.mem_q[index] =
          dut.u_log.u_detail_ram.mem_q[index] ^ mask[$bits(log_detail_word_t)-1:0];
      2:
      dut.u_log.u_class_ram.mem_q[index] =
          dut.u_log.u_class_ram.mem_q[index] ^ mask[$bits(log_class_word_t)-1:0];
      3:
      dut.u_collect.held_detail_word_q[index] = log_detail_word_t'(
          dut.u_collect.held_detail_word_q[index] ^ mask[$bits(log_detail_word_t)-1:0]);
      4:
      dut.u_collect.held_class_word_q[index] = log_class_word_t'(
          dut.u_collect.held_class_word_q[index] ^ mask[$bits(log_class_word_t)-1:0]);
      5:
      dut.u_collect.log_detail_word_q = log_detail_word_t'(
          dut.u_collect.log_detail_word_q ^ mask[$bits(log_detail_word_t)-1:0]);
      default:
      dut.u_collect.log_class_word_q = log_class_word_t'(
          dut.u_collect.log_class_word_q ^ mask[$bits(log_class_word_t)-1:0]);
    endcase
  endtask

  // The four words of an entry, by the specification, for an event of the testbench's record.
  // With a double error in word kind double_kind, the fields of that word are left unchecked and
  // the flags are set.
  task automatic expect_entry_words(expected_t event_seen, int unsigned seq, int double_kind,
                                    output entry_words_t want, output entry_words_t care);
    want[0] = {
      16'(seq), event_seen.detail_bad, 1'b0, 3'd0, 3'(event_seen.cls), 3'd0, 5'(event_seen.src)
    };
    want[1] = event_seen.detail;
    want[2] = event_seen.stamp;
    want[3] = '0;
    care    = '{default: '1};
    if (double_kind >= 0) begin
      want[0][LogDoubleBit] = 1'b1;
      want[3] = word_t'(1) << double_kind;
      case (double_kind)
        0: care[0] = 32'h0000_FFE0;
        1: begin
          want[0][LogDetailBadBit] = 1'b1;
          care[1] = '0;
        end
        default: begin
          care[0] = 32'hFFFF_F8FF;
          care[2] = '0;
        end
      endcase
    end
  endtask

  task automatic check_entry_words(int unsigned entry, entry_words_t want, entry_words_t care,
                                   string what);
    word_t value;
    for (int w = 0; w < LogWordCount; w++) begin
      bfm.read(addr(SafLogBase + reg_off_t'(16 * entry + 4 * w)), value);
      if (((value ^ want[w]) & care[w]) != '0) begin
        fail($sformatf(
             "%s: entry %0d word %0d reads 0x%08h, expected 0x%08h under mask 0x%08h",
             what,
             entry,
             w,
             value,
             want[w],
             care[w]
             ));
      end
    end
  endtask

  // One event of a log-class source, with the flip applied while it is held (stage 0) or in the
  // write stage (stage 1). Its entry must read as raised, or with the flag of a double error.
  int unsigned secded_logged;

  task automatic log_event_flipped(int unsigned target, logic [63:0] mask, bit is_double);
    err_src_e     sources[4] = '{ERR_TCM_CE, ERR_SCRUB_UE, ERR_AHB_STORE, ERR_ACT_CHECK};
    err_src_e     src;
    bit           parity_ok;
    expected_t    event_seen;
    entry_words_t want;
    entry_words_t care;

    src       = sources[secded_logged%4];
    parity_ok = (secded_logged % 7) != 3;
    raise(src, $urandom(), parity_ok);
    if (target >= 5) begin
      @(negedge clk);
      if (!(dut.u_collect.log_event_o.valid && dut.u_collect.log_event_o.src == src)) begin
        fail($sformatf("event of source %0d not in the write stage", src));
      end
    end else if (!dut.u_collect.held_q[src]) begin
      fail($sformatf("event of source %0d not held", src));
    end
    flip_log_word(target, src, mask);
    cycles(3);
    event_seen = expected.pop_front();
    expect_entry_words(event_seen, secded_logged, is_double ? log_word_kind(target) : -1, want,
                       care);
    check_entry_words(secded_logged % FaultLogDepth, want, care,
                      $sformatf("target %0d mask 0x%011h", target, mask));
    secded_logged++;
  endtask

  // Single flips of every third bit of each holding and write-stage codeword, and of every bit
  // of one stored entry per array, read back as raised. Double flips, two of each holding and
  // write-stage word and one for every other bit of the stored words, set the flag of that word
  // and leave the others intact. Flipped words beyond the fill level still read as zero.
  task automatic test_log_secded();
    localparam int unsigned StoredEntries = 4;
    localparam int unsigned BeyondFill = 10;
    err_src_e     sources[StoredEntries] = '{ERR_TCM_CE, ERR_AHB_STORE, ERR_SCRUB_UE, ERR_ACT_CHECK};
    expected_t    stored[StoredEntries];
    entry_words_t want;
    entry_words_t care;
    int unsigned  width;
    int unsigned  entry;
    int unsigned  flips;

    // Holding and write-stage codewords, one event at a time
    secded_logged = 0;
    flips = 0;
    for (int target = 3; target < LogWordTargets; target++) begin
      width = log_word_width(target);
      for (int b = target % 3; b < width; b += 3) begin
        log_event_flipped(target, 64'(1) << b, 1'b0);
        flips++;
      end
      log_event_flipped(target, (64'(1) << (width - 1)) | 64'(1), 1'b1);
      log_event_flipped(target, (64'(1) << (width / 2)) | (64'(1) << (width / 3)), 1'b1);
    end

    // Stored words: a fresh log of four entries, the second with a bad detail
    bfm.write(addr(SafLogClearOff), 32'd1, REG_SRC_DRAIN);
    expected.delete();
    for (int i = 0; i < StoredEntries; i++) begin
      raise(sources[i], 32'hC300_0000 + 32'h0101 * i, i != 1);
    end
    cycles(3);
    for (int i = 0; i < StoredEntries; i++) stored[i] = expected.pop_front();

    for (int target = 0; target < 3; target++) begin
      width = log_word_width(target);
      entry = target + 1;
      for (int b = 0; b < width; b++) begin
        flip_log_word(target, entry, 64'(1) << b);
        expect_entry_words(stored[entry], entry, -1, want, care);
        check_entry_words(entry, want, care, $sformatf("stored word %0d bit %0d", target, b));
        flip_log_word(target, entry, 64'(1) << b);
        flips++;
      end
      for (int b = 0; b < width; b += 2) begin
        int c = (b + 1 + b / 2) % width;
        flip_log_word(target, entry, (64'(1) << b) | (64'(1) << c));
        expect_entry_words(stored[entry], entry, target, want, care);
        check_entry_words(entry, want, care,
                          $sformatf("stored word %0d bits %0d and %0d", target, b, c));
        flip_log_word(target, entry, (64'(1) << b) | (64'(1) << c));
        flips++;
      end
    end

    // Beyond the fill level
    for (int target = 0; target < 3; target++) begin
      flip_log_word(target, BeyondFill, 64'h3);
    end
    check_entry_words(BeyondFill, '{default: '0}, '{default: '1}, "entry beyond the fill");

    // The words were restored, so the log reads clean
    for (int i = 0; i < StoredEntries; i++) begin
      expect_entry_words(stored[i], i, -1, want, care);
      check_entry_words(i, want, care, "restored entry");
    end
    $display("log_secded: %0d flips", flips);
  endtask

  // Cycle watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "cycle limit of %0d reached", MaxCycles);
  end

  string test;

  initial begin
    err              = '0;
    now              = '0;
    tick_enable      = 1'b0;
    tick             = 1'b0;
    ckpt_valid       = 1'b1;
    commit           = '0;
    rollback_done    = 1'b0;
    released_pending = '0;
    errors           = 0;
    rollback_count   = 0;
    reset_count      = 0;
    inj_pulses       = 0;
    for (int s = 0; s < NumErrSrc; s++) model_class[s] = spec_min_class(s);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    cycles(2);

    if (!$value$plusargs("test=%s", test)) test = "ladder_retry";
    case (test)
      "ladder_retry":         test_ladder_retry();
      "ladder_rollback":      test_ladder_rollback();
      "ladder_budget":        test_ladder_budget();
      "ladder_no_ckpt":       test_ladder_no_ckpt();
      "ladder_timeout":       test_ladder_timeout();
      "ladder_drain":         test_ladder_drain();
      "ladder_reset_pending": test_ladder_reset_pending();
      "ladder_drop":          test_ladder_drop();
      "ladder_window":        test_ladder_window();
      "safe_release":         test_safe_release();
      "class_raise":          test_class_raise();
      "lock":                 test_lock();
      "log_wrap":             test_log_wrap();
      "log_upset":            test_log_upset();
      "log_secded":           test_log_secded();
      "burst":                test_burst();
      "wdog":                 test_wdog();
      "deadline":             test_deadline();
      "inject":               test_inject();
      "detail_parity":        test_detail_parity();
      "detail_upset":         test_detail_upset();
      "reset":                test_reset();
      "upset":                test_upset();
      "ctrl_upset":           test_ctrl_upset();
      "irq_retry_limit":      test_irq_retry_limit();
      default:                fail($sformatf("unknown test %s", test));
    endcase

    cycles(5);
    if (errors == 0 && bfm.errors == 0) begin
      $display("TEST PASSED: safety %s", test);
    end else begin
      $error("TEST FAILED: safety %s, %0d errors", test, errors + bfm.errors);
    end
    $finish;
  end

endmodule
