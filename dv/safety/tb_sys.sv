// Unit testbench of the system registers, the reset generator and the synchronizers
`timescale 1ns / 1ps

module tb_sys;
  import dor_pkg::*;
  import dor_build_pkg::*;

  localparam realtime ClkPeriod = 15.625ns;
  localparam int unsigned MaxCycles = 50000;
  localparam logic [15:0] SysBase = 16'h0000;
  localparam int unsigned SyncW = 4;
  localparam logic [SyncW-1:0] SyncReset = 4'b1010;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  dor_reg_bfm bfm (.clk_i(clk));

  // Reset generator
  logic core_reset_req;
  logic por_rst_n;
  logic core_rst_n;

  dor_rst_gen u_rst_gen (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .core_reset_req_i(core_reset_req),
      .por_rst_no      (por_rst_n),
      .core_rst_no     (core_rst_n)
  );

  // System registers on the synchronized reset, as in the top
  logic     retry;
  logic     rollback;
  logic     core_reset;
  logic     commit;
  logic     safe_mode;
  logic     core_in_reset;
  logic     fault;
  sys_cfg_t cfg;

  logic       [NumTmrUnits-1:0] tmr_unit;
  err_event_t                   tmr_stuck;
  logic                         tmr_mismatch;

  dor_sys_regs #(
      .Build(DefaultBuild)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (por_rst_n),
      .reg_req_i      (bfm.req),
      .reg_rsp_o      (bfm.rsp),
      .retry_i        (retry),
      .rollback_i     (rollback),
      .core_reset_i   (core_reset),
      .epoch_commit_i (commit),
      .safe_mode_i    (safe_mode),
      .core_in_reset_i(core_in_reset),
      .fault_i        (fault),
      .recovering_i   (1'b0),
      .sys_cfg_o      (cfg),
      .tmr_unit_i     (tmr_unit),
      .err_tmr_stuck_o(tmr_stuck),
      .tmr_mismatch_o (tmr_mismatch)
  );

  // Synchronizer
  logic [SyncW-1:0] sync_d;
  logic [SyncW-1:0] sync_q;

  dor_sync #(
      .Width     (SyncW),
      .ResetValue(SyncReset)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(por_rst_n),
      .d_i   (sync_d),
      .q_o   (sync_q)
  );

  // Voted synchronizer
  logic [SyncW-1:0] vote_q;

  dor_sync_tmr #(
      .Width     (SyncW),
      .ResetValue(SyncReset)
  ) u_sync_tmr (
      .clk_i (clk),
      .rst_ni(por_rst_n),
      .d_i   (sync_d),
      .q_o   (vote_q)
  );

  int errors;

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic logic [15:0] addr(int offset);
    return SysBase | 16'(offset);
  endfunction

  task automatic test_regs();
    word_t build_word;
    word_t channels;
    logic  is_small;
    is_small = (DefaultBuild == BUILD_SMALL);

    // Identification and build, from the build table
    bfm.expect_read(addr('h00), 32'h444F_5201);
    build_word = {
      8'b0,
      is_small ? 8'd32 : 8'd64,
      is_small ? 8'd32 : 8'd64,
      is_small ? 4'd1 : 4'd2,
      3'b0,
      is_small
    };
    channels = {
      16'b0,
      is_small ? 4'd0 : 4'd3,
      is_small ? 4'd2 : 4'd4,
      is_small ? 4'd1 : 4'd2,
      is_small ? 4'd2 : 4'd4
    };
    bfm.expect_read(addr('h04), build_word);
    bfm.expect_read(addr('h08), channels);

    // Configuration reset values and outputs
    bfm.expect_read(addr('h10), 32'd1);
    bfm.expect_read(addr('h14), 32'd4);
    bfm.expect_read(addr('h18), 32'd256);
    bfm.expect_read(addr('h1C), 32'd256);
    bfm.expect_read(addr('h20), 32'd256);
    if (cfg.ckpt_enable !== 1'b1 || cfg.sb_watermark !== 5'd4) fail("configuration reset values");

    bfm.write(addr('h10), 32'd0, REG_SRC_DRAIN);
    bfm.write(addr('h14), 32'd6, REG_SRC_DRAIN);
    bfm.write(addr('h18), 32'h0001_1234);
    bfm.write(addr('h1C), 32'h0000_00AB, REG_SRC_APB, 4'h1);
    bfm.write(addr('h20), 32'h0000_4000);
    bfm.write(addr('h00), 32'hFFFF_FFFF);
    cycles(1);
    if (cfg.ckpt_enable !== 1'b0 || cfg.sb_watermark !== 5'd6 ||
        cfg.itcm_scrub_period !== 16'h1234 || cfg.dtcm_scrub_period !== 16'h01AB ||
        cfg.ahb_timeout !== 16'h4000) begin
      fail($sformatf("configuration output %p", cfg));
    end
    bfm.expect_read(addr('h18), 32'h1234);
    bfm.expect_read(addr('h1C), 32'h01AB);
    bfm.expect_read(addr('h00), 32'h444F_5201);

    // Statistics count pulses
    for (int i = 0; i < 7; i++) begin
      @(negedge clk);
      retry      = 1'b1;
      rollback   = (i % 2 == 0);
      core_reset = (i == 3);
      commit     = 1'b1;
      @(negedge clk);
      retry      = 1'b0;
      rollback   = 1'b0;
      core_reset = 1'b0;
      commit     = 1'b0;
    end
    bfm.expect_read(addr('h30), 32'd7);
    bfm.expect_read(addr('h34), 32'd4);
    bfm.expect_read(addr('h38), 32'd1);
    bfm.expect_read(addr('h3C), 32'd7);

    safe_mode     = 1'b1;
    fault         = 1'b1;
    core_in_reset = 1'b0;
    bfm.expect_read(addr('h0C), 32'h5);
    bfm.expect_error(1'b0, addr('h48));
    bfm.expect_error(1'b1, addr('hFFC));
  endtask

  localparam int unsigned UpsetW = 128;

  // Every bit of one copy of the triplicated settings is inverted at a falling edge. The voted
  // value must not move, and after the next rising edge the three copies must agree again.
  task automatic upset_copy(int copy, string what);
    logic [UpsetW-1:0] voted;
    logic [UpsetW-1:0] word;
    @(negedge clk);
    voted = UpsetW'(dut.u_cfg.q_o);
    case (copy)
      0: begin
        word = ~UpsetW'(dut.u_cfg.copy_a_q);
        force dut.u_cfg.copy_a_q = word;
        #1ps release dut.u_cfg.copy_a_q;
      end
      1: begin
        word = ~UpsetW'(dut.u_cfg.copy_b_q);
        force dut.u_cfg.copy_b_q = word;
        #1ps release dut.u_cfg.copy_b_q;
      end
      default: begin
        word = ~UpsetW'(dut.u_cfg.copy_c_q);
        force dut.u_cfg.copy_c_q = word;
        #1ps release dut.u_cfg.copy_c_q;
      end
    endcase
    if (UpsetW'(dut.u_cfg.q_o) !== voted) fail($sformatf("%s: voted value moved", what));
    if (tmr_mismatch !== 1'b1) fail($sformatf("%s: copy %0d upset not reported", what, copy));
    @(posedge clk);
    #1ps;
    if (dut.u_cfg.copy_a_q !== dut.u_cfg.copy_b_q || dut.u_cfg.copy_b_q !== dut.u_cfg.copy_c_q) begin
      fail($sformatf("%s: copy %0d not rewritten", what, copy));
    end
    if (tmr_mismatch !== 1'b0) fail($sformatf("%s: report after the copies agree", what));
  endtask

  // The configuration output holds still while each copy is upset in turn, and reads back
  sys_cfg_t cfg_written;
  bit       cfg_watch;

  always @(posedge clk) begin
    if (cfg_watch && cfg !== cfg_written) fail($sformatf("configuration output %p moved", cfg));
  end

  task automatic test_upset();
    bfm.write(addr('h24), 32'd1, REG_SRC_APB);
    bfm.write(addr('h10), 32'd0, REG_SRC_DRAIN);
    bfm.write(addr('h14), 32'd9, REG_SRC_DRAIN);
    bfm.write(addr('h18), 32'd2);
    bfm.write(addr('h1C), 32'd3);
    bfm.write(addr('h20), 32'h0000_0123);
    cycles(1);
    cfg_written = '{
        core_run: 1'b1,
        ckpt_enable: 1'b0,
        sb_watermark: 5'd9,
        itcm_scrub_period: 16'd2,
        dtcm_scrub_period: 16'd3,
        ahb_timeout: 16'h0123
    };
    cfg_watch = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      for (int copy = 0; copy < 3; copy++) begin
        upset_copy(copy, "SYS settings");
        cycles(3);
      end
    end
    cfg_watch = 1'b0;
    bfm.expect_read(addr('h24), 32'd1);
    bfm.expect_read(addr('h10), 32'd0);
    bfm.expect_read(addr('h14), 32'd9);
    bfm.expect_read(addr('h18), 32'd2);
    bfm.expect_read(addr('h1C), 32'd3);
    bfm.expect_read(addr('h20), 32'h0000_0123);
  endtask

  // Copy mismatch reports. The testbench drives the stage-1 vector at falling edges and keeps
  // its own account of the rule sample by sample: a unit marked stuck when it reported in two of
  // the last three samples, an event for the units newly marked, and a count of the rises of
  // units that are neither marked nor being marked. A clear write takes effect with the samples
  // of its own cycle.
  typedef logic [NumTmrUnits-1:0] unit_vec_t;

  localparam logic [15:0] TmrCorrectionsOff = 16'h040;
  localparam logic [15:0] TmrStuckOff = 16'h044;

  unit_vec_t   model_sample;
  unit_vec_t   model_prev;
  unit_vec_t   model_prev2;
  unit_vec_t   model_stuck;
  int unsigned model_count;
  unit_vec_t   model_events[$];
  unit_vec_t   seen_events[$];

  function automatic unit_vec_t clear_of(reg_req_t req);
    word_t bits;
    if (!req.valid || !req.write || req.addr[11:0] != TmrStuckOff[11:0]) return '0;
    for (int b = 0; b < 4; b++) bits[8*b+:8] = req.strb[b] ? req.wdata[8*b+:8] : 8'h00;
    return bits[NumTmrUnits-1:0];
  endfunction

  function automatic void model_step(unit_vec_t clear);
    unit_vec_t two_of_three;
    unit_vec_t kept;
    unit_vec_t fresh;
    two_of_three = (model_sample & model_prev) | (model_sample & model_prev2) |
                   (model_prev & model_prev2);
    for (int u = 0; u < NumTmrUnits; u++) begin
      if (model_sample[u] && !model_prev[u] && !model_stuck[u] && !two_of_three[u]) model_count++;
    end
    kept  = model_stuck & ~clear;
    fresh = two_of_three & ~kept;
    if (fresh != '0) model_events.push_back(fresh);
    model_stuck = kept | two_of_three;
  endfunction

  // The sample taken at an edge is judged in the cycle after it, together with the request
  // of that cycle, which the next edge shows
  always @(posedge clk) begin
    if (por_rst_n) begin
      model_step(clear_of(bfm.req));
      model_prev2  = model_prev;
      model_prev   = model_sample;
      model_sample = tmr_unit;
      if (tmr_stuck.valid) begin
        if (tmr_stuck.parity !== ^tmr_stuck.detail) fail("ERR_TMR_STUCK detail parity");
        if (tmr_stuck.detail[XLEN-1:NumTmrUnits] != '0) fail("ERR_TMR_STUCK detail above the units");
        seen_events.push_back(tmr_stuck.detail[NumTmrUnits-1:0]);
      end
    end else begin
      model_sample = '0;
      model_prev   = '0;
      model_prev2  = '0;
      model_stuck  = '0;
      model_count  = 0;
    end
  end

  // One vector per cycle, then quiet long enough for every decision to settle
  task automatic drive_units(unit_vec_t vectors[$]);
    foreach (vectors[i]) begin
      @(negedge clk);
      tmr_unit = vectors[i];
    end
    @(negedge clk);
    tmr_unit = '0;
    cycles(4);
  endtask

  // The design against the testbench's account and against the figures the step expects
  task automatic check_tmr(string what, int unsigned count, unit_vec_t stuck, unit_vec_t events[$]);
    if (model_count != count || model_stuck != stuck || model_events != events) begin
      fail($sformatf("%s: the testbench's account (%0d, %03h, %p) differs from the expected one",
                     what, model_count, model_stuck, model_events));
    end
    bfm.expect_read(TmrCorrectionsOff, count);
    bfm.expect_read(TmrStuckOff, word_t'(stuck));
    if (seen_events != events) begin
      fail($sformatf("%s: ERR_TMR_STUCK details %p, expected %p", what, seen_events, events));
    end
  endtask

  task automatic test_tmr();
    unit_vec_t events[$];
    unit_vec_t held[$];
    unit_vec_t toggling[$];
    logic [UpsetW-1:0] word;

    check_tmr("after reset", 0, '0, events);

    // A one-cycle report counts once and sets nothing, also for two units at once and for
    // reports of one unit three cycles apart
    drive_units('{10'h008});
    check_tmr("one-cycle report", 1, '0, events);
    drive_units('{10'h024});
    check_tmr("two units in one cycle", 3, '0, events);
    drive_units('{10'h010, 10'h000, 10'h000, 10'h010});
    check_tmr("reports three cycles apart", 5, '0, events);

    // Held for five cycles: the first cycle counts, the second marks the unit with one event
    held = '{10'h040, 10'h040, 10'h040, 10'h040, 10'h040};
    drive_units(held);
    events.push_back(10'h040);
    check_tmr("held report", 6, 10'h040, events);

    // A stuck copy of a toggling bit differs every other cycle
    toggling = '{10'h100, 10'h000, 10'h100, 10'h000, 10'h100, 10'h000, 10'h100, 10'h000};
    drive_units(toggling);
    events.push_back(10'h100);
    check_tmr("every other cycle", 7, 10'h140, events);

    // Two units marked in one cycle give one event with both
    drive_units('{10'h201, 10'h201, 10'h201});
    events.push_back(10'h201);
    check_tmr("two units marked together", 9, 10'h341, events);

    // Marked units raise nothing and count nothing; an unmarked unit in the same cycle counts
    drive_units('{10'h343});
    drive_units('{10'h040, 10'h040, 10'h040});
    check_tmr("marked units", 10, 10'h341, events);

    // Clear with the unit quiet, then the fault again: a new event
    bfm.write(TmrStuckOff, 32'h0000_0040);
    check_tmr("cleared", 10, 10'h301, events);
    drive_units(held);
    events.push_back(10'h040);
    check_tmr("marked again", 11, 10'h341, events);

    // Byte strobes: bit 9 sits in byte 1, so a write of byte 0 alone clears only bit 0
    bfm.write(TmrStuckOff, 32'h0000_0201, REG_SRC_APB, 4'h1);
    check_tmr("clear of byte 0", 11, 10'h340, events);
    bfm.write(TmrStuckOff, 32'h0000_0200, REG_SRC_CORE, 4'h2);
    check_tmr("clear of byte 1", 11, 10'h140, events);

    // A clear while the unit still reports: the detection in that cycle counts as new, so the
    // bit stays and the event comes again
    fork
      drive_units('{10'h080, 10'h080, 10'h080, 10'h080, 10'h080, 10'h080, 10'h080, 10'h080});
      begin
        cycles(4);
        bfm.write(TmrStuckOff, 32'h0000_0080);
      end
    join
    events.push_back(10'h080);
    events.push_back(10'h080);
    check_tmr("clear while stuck", 12, 10'h1C0, events);

    // A clear between the reports of a toggling unit: marked again one cycle later
    fork
      drive_units('{10'h100, 10'h000, 10'h100, 10'h000, 10'h100, 10'h000, 10'h100, 10'h000});
      begin
        @(posedge clk);
        wait (model_prev == 10'h100);
        bfm.write(TmrStuckOff, 32'h0000_0100);
      end
    join
    events.push_back(10'h100);
    check_tmr("clear of a toggling unit", 12, 10'h1C0, events);

    // The block's own registers report their copies
    bfm.write(TmrStuckOff, 32'h0000_03FF);
    check_tmr("all cleared", 12, '0, events);
    @(negedge clk);
    word = UpsetW'(dut.u_stuck.copy_b_q) ^ UpsetW'(1);
    force dut.u_stuck.copy_b_q = word[$bits(dut.u_stuck.copy_b_q)-1:0];
    #1ps release dut.u_stuck.copy_b_q;
    if (tmr_mismatch !== 1'b1) fail("upset of a TMR_STUCK copy not reported");
    @(posedge clk);
    #1ps;
    if (tmr_mismatch !== 1'b0) fail("TMR_STUCK copies still differ after the edge");
    cycles(4);
    check_tmr("TMR_STUCK copy upset", 12, '0, events);
  endtask

  task automatic test_rst_gen();
    // Power-on reset asserts at once and releases on the second edge
    @(posedge clk);
    #3ns;
    rst_n = 1'b0;
    #1ns;
    if (por_rst_n !== 1'b0 || core_rst_n !== 1'b0) fail("resets not asserted at once");
    if (sync_q !== SyncReset) fail("synchronizer not at its reset value");
    cycles(3);
    @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    @(posedge clk);
    #1ns;
    if (por_rst_n !== 1'b0) fail("power-on reset released after one edge");
    @(posedge clk);
    #1ns;
    if (por_rst_n !== 1'b1) fail("power-on reset not released after two edges");
    if (core_rst_n !== 1'b0) fail("core reset released with the power-on reset");
    @(posedge clk);
    #1ns;
    if (core_rst_n !== 1'b1) fail("core reset not released one edge after power-on");

    // Core reset alone: the power-on reset and the registers stay
    bfm.write(addr('h14), 32'd9);
    @(negedge clk);
    core_reset_req = 1'b1;
    @(posedge clk);
    #1ns;
    if (core_rst_n !== 1'b0) fail("core reset not asserted on request");
    if (por_rst_n !== 1'b1) fail("core reset request touched the power-on reset");
    cycles(5);
    core_reset_req = 1'b0;
    @(posedge clk);
    #1ns;
    if (core_rst_n !== 1'b1) fail("core reset not released");
    bfm.expect_read(addr('h14), 32'd9);
  endtask

  task automatic test_sync();
    word_t value;
    logic  err;
    if (sync_q !== 4'b0000) fail("synchronizer output not settled to its input");
    @(negedge clk);
    sync_d = 4'b0110;
    @(posedge clk);
    #1ns;
    if (sync_q !== 4'b0000) fail("synchronizer passed data after one edge");
    @(posedge clk);
    #1ns;
    if (sync_q !== 4'b0110) fail("synchronizer output not there after two edges");

    // Reset in the middle of traffic, then an access in the first cycle after it
    @(negedge clk);
    bfm.req = '{
        valid: 1'b1,
        write: 1'b1,
        addr: addr('h14),
        wdata: 32'd3,
        strb: 4'hF,
        src: REG_SRC_APB
    };
    @(posedge clk);
    #2ns;
    rst_n = 1'b0;
    #1ns;
    if (bfm.rsp.valid !== 1'b0 || sync_q !== SyncReset) fail("outputs active during reset");
    bfm.req = '0;
    cycles(3);
    @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    wait (por_rst_n === 1'b1);
    bfm.access(1'b0, addr('h14), '0, REG_SRC_CORE, 4'hF, value, err);
    if (err || value != 32'd4) fail($sformatf("SB_WATERMARK in the first cycle reads %0d", value));
  endtask

  // Every value change of the two reset outputs, to check that an upset moves neither
  int por_changes;
  int core_changes;
  always @(por_rst_n) por_changes++;
  always @(core_rst_n) core_changes++;

  // One flop of one copy at a falling edge; it keeps the flipped value to the next rising edge
  logic [SyncW-1:0] flip_value;
`define TB_SYS_FLIP(PATH) \
      begin \
        @(negedge clk); \
        flip_value = SyncW'(~PATH); \
        force PATH = flip_value[$bits(PATH)-1:0]; \
        #1ps; \
        release PATH; \
      end

  // Each stage of each copy of the reset generator flipped in turn, while both resets are
  // released and again while the core reset is held by its request. Neither output may move,
  // and each copy must be back within two edges.
  task automatic test_rst_gen_upset();
    for (int held = 0; held < 2; held++) begin
      @(negedge clk);
      core_reset_req = held[0];
      cycles(3);
      por_changes  = 0;
      core_changes = 0;
      for (int flop = 0; flop < 9; flop++) begin
        case (flop)
          0: `TB_SYS_FLIP(u_rst_gen.g_por[0].u_sync.meta_q)
          1: `TB_SYS_FLIP(u_rst_gen.g_por[0].u_sync.sync_q)
          2: `TB_SYS_FLIP(u_rst_gen.g_por[1].u_sync.meta_q)
          3: `TB_SYS_FLIP(u_rst_gen.g_por[1].u_sync.sync_q)
          4: `TB_SYS_FLIP(u_rst_gen.g_por[2].u_sync.meta_q)
          5: `TB_SYS_FLIP(u_rst_gen.g_por[2].u_sync.sync_q)
          6: `TB_SYS_FLIP(u_rst_gen.core_rst_a_q)
          7: `TB_SYS_FLIP(u_rst_gen.core_rst_b_q)
          default: `TB_SYS_FLIP(u_rst_gen.core_rst_c_q)
        endcase
        cycles(3);
        if (u_rst_gen.por_copy_n !== 3'b111) fail($sformatf("power-on copy not back after flop %0d", flop));
        if ({u_rst_gen.core_rst_a_q, u_rst_gen.core_rst_b_q, u_rst_gen.core_rst_c_q} !== {3{!held[0]}}) begin
          fail($sformatf("core reset copy not back after flop %0d", flop));
        end
      end
      if (por_changes != 0) fail($sformatf("power-on reset moved %0d times", por_changes));
      if (core_changes != 0) fail($sformatf("core reset moved %0d times", core_changes));
      if (por_rst_n !== 1'b1 || core_rst_n !== !held[0]) fail("reset outputs wrong after the upsets");
    end
    @(negedge clk);
    core_reset_req = 1'b0;
    cycles(3);
    if (core_rst_n !== 1'b1) fail("core reset not released after the upsets");
  endtask

  // The voted synchronizer follows its input after two edges, and an upset of either stage of
  // one chain, with the input still or changing, does not reach its output
  logic [SyncW-1:0] vote_seen[$];
  always @(posedge clk) if (por_rst_n) vote_seen.push_back(vote_q);

  task automatic test_sync_upset();
    int changes;
    if (vote_q !== 4'b0000) fail("voted synchronizer output not settled to its input");
    @(negedge clk);
    sync_d = 4'b0110;
    @(posedge clk);
    #1ns;
    if (vote_q !== 4'b0000) fail("voted synchronizer passed data after one edge");
    @(posedge clk);
    #1ns;
    if (vote_q !== 4'b0110) fail("voted synchronizer output not there after two edges");
    cycles(2);
    vote_seen.delete();
    for (int round = 0; round < 12; round++) begin
      case (round % 6)
        0: `TB_SYS_FLIP(u_sync_tmr.g_chain[0].u_sync.meta_q)
        1: `TB_SYS_FLIP(u_sync_tmr.g_chain[1].u_sync.sync_q)
        2: `TB_SYS_FLIP(u_sync_tmr.g_chain[2].u_sync.meta_q)
        3: `TB_SYS_FLIP(u_sync_tmr.g_chain[0].u_sync.sync_q)
        4: `TB_SYS_FLIP(u_sync_tmr.g_chain[1].u_sync.meta_q)
        default: `TB_SYS_FLIP(u_sync_tmr.g_chain[2].u_sync.sync_q)
      endcase
      // The input changes in the cycle after the upset in every other round
      if (round % 2 == 1) sync_d = ~sync_d;
      cycles(4);
    end
    // Each of the six changes of the input reaches the output once, and nothing else does
    changes = 0;
    for (int i = 1; i < vote_seen.size(); i++) begin
      if (vote_seen[i] !== vote_seen[i-1]) changes++;
      if (vote_seen[i] !== vote_seen[i-1] && vote_seen[i] !== ~vote_seen[i-1]) begin
        fail($sformatf("voted synchronizer output %b after %b", vote_seen[i], vote_seen[i-1]));
      end
    end
    if (changes != 6) fail($sformatf("voted synchronizer output changed %0d times for 6 input changes", changes));
    if (vote_q !== sync_d) fail("voted synchronizer output not equal to its input at the end");
  endtask

`undef TB_SYS_FLIP

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "cycle limit of %0d reached", MaxCycles);
  end

  string test;

  initial begin
    errors         = 0;
    core_reset_req = 1'b0;
    retry          = 1'b0;
    rollback       = 1'b0;
    core_reset     = 1'b0;
    commit         = 1'b0;
    safe_mode      = 1'b0;
    core_in_reset  = 1'b0;
    fault          = 1'b0;
    tmr_unit       = '0;
    sync_d         = '0;
    cfg_watch      = 1'b0;
    rst_n          = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    cycles(4);

    if (!$value$plusargs("test=%s", test)) test = "regs";
    case (test)
      "regs":    test_regs();
      "rst_gen": test_rst_gen();
      "sync":    test_sync();
      "rst_gen_upset": test_rst_gen_upset();
      "sync_upset": test_sync_upset();
      "upset":   test_upset();
      "tmr":     test_tmr();
      default:   fail($sformatf("unknown test %s", test));
    endcase

    cycles(5);
    if (errors == 0 && bfm.errors == 0) begin
      $display("TEST PASSED: sys %s", test);
    end else begin
      $error("TEST FAILED: sys %s, %0d errors", test, errors + bfm.errors);
    end
    $finish;
  end

endmodule
