// Unit testbench of the control-cycle timer; the test is chosen with +test=NAME
`timescale 1ns / 1ps
`include "dor_tb_flip.svh"

module tb_timer;
  import dor_pkg::*;

  localparam realtime ClkPeriod = 15.625ns;
  localparam int unsigned MaxCycles = 100000;
  localparam logic [15:0] TimerBase = 16'h3000;
  localparam logic [15:0] CycleLo = TimerBase + 16'h00;
  localparam logic [15:0] CycleHi = TimerBase + 16'h04;
  localparam logic [15:0] TimeLo = TimerBase + 16'h08;
  localparam logic [15:0] TimeHi = TimerBase + 16'h0C;
  localparam logic [15:0] Ctrl = TimerBase + 16'h10;
  localparam logic [15:0] Period = TimerBase + 16'h14;
  localparam logic [15:0] PeriodCount = TimerBase + 16'h18;
  localparam logic [15:0] Phase = TimerBase + 16'h1C;

  logic clk;
  logic rst_n;
  longint unsigned edges;

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  // Edges since reset release: the value the counter holds after each edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges <= 0;
    else edges <= edges + 1;
  end

  dor_reg_bfm bfm (.clk_i(clk));

  logic  tick;
  word_t time_stamp;

  dor_cycle_timer dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .reg_req_i(bfm.req),
      .reg_rsp_o(bfm.rsp),
      .tick_o   (tick),
      .time_o   (time_stamp)
  );

  int errors;
  int tick_count;
  longint unsigned tick_edges[$];

  always @(posedge clk) begin
    if (rst_n && tick) tick_edges.push_back(edges);
  end

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // The response carries the counter as it was at the sampling edge
  task automatic read_at(logic [15:0] addr, output word_t value, output longint unsigned at);
    fork
      bfm.read(addr, value);
      begin
        @(negedge clk);
        at = edges;
      end
    join
  endtask

  task automatic test_count();
    word_t           lo;
    word_t           hi;
    word_t           us;
    longint unsigned at;
    for (int i = 0; i < 5; i++) begin
      cycles($urandom_range(1, 300));
      read_at(CycleLo, lo, at);
      if (lo != word_t'(at)) fail($sformatf("CYCLE_LO %0d, expected %0d", lo, at));
      read_at(TimeLo, us, at);
      if (us != word_t'(at >> 6)) fail($sformatf("TIME_LO %0d, expected %0d", us, at >> 6));
      if (time_stamp != word_t'(edges)) fail("timestamp output differs from the counter");
    end

    // Carry into the upper half
    @(negedge clk);
    dut.u_cycle_lo.copy_a_q = 32'hFFFF_FFF0;
    dut.u_cycle_lo.copy_b_q = 32'hFFFF_FFF0;
    dut.u_cycle_lo.copy_c_q = 32'hFFFF_FFF0;
    cycles(8);
    bfm.expect_read(CycleHi, 32'h0);
    cycles(10);
    bfm.expect_read(CycleHi, 32'h1);
    read_at(CycleLo, lo, at);
    if (lo > 32'd40) fail($sformatf("CYCLE_LO %0d after the carry", lo));
    bfm.expect_read(TimeHi, 32'h0);
    read_at(TimeLo, us, at);
    if (us != 32'h0400_0000) fail($sformatf("TIME_LO 0x%08h after the carry", us));

    // Reads have no side effect
    read_at(CycleLo, lo, at);
    bfm.expect_read(CycleHi, 32'h1);
    bfm.expect_read(CycleHi, 32'h1);
    bfm.expect_error(1'b0, TimerBase + 16'h20);
  endtask

  task automatic test_tick();
    word_t value;
    bfm.write(Period, 32'd50, REG_SRC_DRAIN);
    cycles(200);
    if (tick_edges.size() != 0) fail("tick while disabled");
    bfm.write(Ctrl, 32'd1, REG_SRC_DRAIN);
    cycles(520);
    bfm.expect_read(PeriodCount, 32'd10);
    if (tick_edges.size() != 10) fail($sformatf("%0d ticks, expected 10", tick_edges.size()));
    for (int i = 1; i < tick_edges.size(); i++) begin
      if (tick_edges[i] - tick_edges[i-1] != 50) begin
        fail($sformatf("ticks %0d cycles apart", tick_edges[i] - tick_edges[i-1]));
      end
    end
    bfm.read(Phase, value);
    if (value >= 50) fail($sformatf("PHASE %0d beyond the period", value));

    // A new period restarts the phase
    tick_edges.delete();
    bfm.write(Period, 32'd7, REG_SRC_DRAIN);
    cycles(71);
    if (tick_edges.size() != 10) fail($sformatf("%0d ticks at period 7", tick_edges.size()));
    bfm.write(Ctrl, 32'd0, REG_SRC_DRAIN);
    tick_edges.delete();
    cycles(30);
    if (tick_edges.size() != 0) fail("tick after disable");
    bfm.expect_read(Ctrl, 32'd0);
    bfm.expect_read(Period, 32'd7);
  endtask

  localparam int unsigned UpsetW = 64;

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
    @(posedge clk);
    #1ps;
    if (dut.u_cfg.copy_a_q !== dut.u_cfg.copy_b_q || dut.u_cfg.copy_b_q !== dut.u_cfg.copy_c_q) begin
      fail($sformatf("%s: copy %0d not rewritten", what, copy));
    end
  endtask

  // Ticks stay 50 cycles apart while each copy of the enable and period is upset in turn
  task automatic test_upset();
    bfm.write(Period, 32'd50, REG_SRC_DRAIN);
    bfm.write(Ctrl, 32'd1, REG_SRC_DRAIN);
    cycles(60);
    tick_edges.delete();
    for (int pass = 0; pass < 3; pass++) begin
      for (int copy = 0; copy < 3; copy++) begin
        cycles(17 + 11 * copy);
        upset_copy(copy, "timer settings");
      end
    end
    cycles(60);
    if (tick_edges.size() < 5) fail($sformatf("%0d ticks during the upsets", tick_edges.size()));
    for (int i = 1; i < tick_edges.size(); i++) begin
      if (tick_edges[i] - tick_edges[i-1] != 50) begin
        fail($sformatf("ticks %0d cycles apart", tick_edges[i] - tick_edges[i-1]));
      end
    end
    bfm.expect_read(Ctrl, 32'd1);
    bfm.expect_read(Period, 32'd50);
  endtask

  // One random bit of one copy of every triplicated register of the counter, the phase, the
  // tick and the response, in turn, while the timer ticks every 50 cycles and is read. Nothing
  // that leaves the timer may move: the tick spacing, PERIOD_COUNT and CYCLE_LO.
  logic [255:0] flip_word;
  int unsigned  state_flips;

`define TIMER_FLIP(INST, COPY) \
      begin \
        voted = 256'(INST.q_o); \
        `DOR_TB_FLIP_COPY(INST.COPY, flip_word) \
        if (256'(INST.q_o) !== voted) fail($sformatf("register %0d: voted value moved", target)); \
        state_flips++; \
      end

  task automatic state_flip(int unsigned target, int unsigned copy);
    logic [255:0] voted;
    @(negedge clk);
    case ({target[2:0], copy[1:0]})
      {3'd0, 2'd0}: `TIMER_FLIP(dut.u_phase, copy_a_q)
      {3'd0, 2'd1}: `TIMER_FLIP(dut.u_phase, copy_b_q)
      {3'd0, 2'd2}: `TIMER_FLIP(dut.u_phase, copy_c_q)
      {3'd1, 2'd0}: `TIMER_FLIP(dut.u_period_count, copy_a_q)
      {3'd1, 2'd1}: `TIMER_FLIP(dut.u_period_count, copy_b_q)
      {3'd1, 2'd2}: `TIMER_FLIP(dut.u_period_count, copy_c_q)
      {3'd2, 2'd0}: `TIMER_FLIP(dut.u_tick, copy_a_q)
      {3'd2, 2'd1}: `TIMER_FLIP(dut.u_tick, copy_b_q)
      {3'd2, 2'd2}: `TIMER_FLIP(dut.u_tick, copy_c_q)
      {3'd3, 2'd0}: `TIMER_FLIP(dut.u_cycle_lo, copy_a_q)
      {3'd3, 2'd1}: `TIMER_FLIP(dut.u_cycle_lo, copy_b_q)
      {3'd3, 2'd2}: `TIMER_FLIP(dut.u_cycle_lo, copy_c_q)
      {3'd4, 2'd0}: `TIMER_FLIP(dut.u_cycle_hi, copy_a_q)
      {3'd4, 2'd1}: `TIMER_FLIP(dut.u_cycle_hi, copy_b_q)
      {3'd4, 2'd2}: `TIMER_FLIP(dut.u_cycle_hi, copy_c_q)
      {3'd5, 2'd0}: `TIMER_FLIP(dut.u_reg_rsp.u_rsp, copy_a_q)
      {3'd5, 2'd1}: `TIMER_FLIP(dut.u_reg_rsp.u_rsp, copy_b_q)
      default: `TIMER_FLIP(dut.u_reg_rsp.u_rsp, copy_c_q)
    endcase
    @(posedge clk);
    #1ps;
    if (dut.u_phase.copy_a_q !== dut.u_phase.copy_b_q
        || dut.u_phase.copy_b_q !== dut.u_phase.copy_c_q
        || dut.u_period_count.copy_a_q !== dut.u_period_count.copy_c_q
        || dut.u_period_count.copy_b_q !== dut.u_period_count.copy_c_q
        || dut.u_tick.copy_a_q !== dut.u_tick.copy_b_q || dut.u_tick.copy_b_q !== dut.u_tick.copy_c_q
        || dut.u_cycle_lo.copy_a_q !== dut.u_cycle_lo.copy_b_q
        || dut.u_cycle_lo.copy_b_q !== dut.u_cycle_lo.copy_c_q
        || dut.u_cycle_hi.copy_a_q !== dut.u_cycle_hi.copy_c_q
        || dut.u_cycle_hi.copy_b_q !== dut.u_cycle_hi.copy_c_q) begin
      fail($sformatf("copy %0d of register %0d not rewritten", copy, target));
    end
  endtask

`undef TIMER_FLIP

  localparam int unsigned StateTargets = 6;

  task automatic test_state_upset();
    word_t           lo;
    longint unsigned at;
    longint unsigned enabled;
    bfm.write(Period, 32'd50, REG_SRC_DRAIN);
    bfm.write(Ctrl, 32'd1, REG_SRC_DRAIN);
    enabled = edges;
    for (int pass = 0; pass < 4; pass++) begin
      for (int target = 0; target < StateTargets; target++) begin
        // A read in flight while the response copies are upset
        fork
          read_at(CycleLo, lo, at);
          begin
            @(negedge clk);
            state_flip(target, (pass + target) % 3);
          end
        join
        if (lo != word_t'(at)) fail($sformatf("CYCLE_LO %0d, expected %0d", lo, at));
        cycles($urandom_range(3, 40));
      end
    end
    cycles(60);
    if (tick_edges.size() < 10) fail($sformatf("%0d ticks during the upsets", tick_edges.size()));
    for (int i = 1; i < tick_edges.size(); i++) begin
      if (tick_edges[i] - tick_edges[i-1] != 50) begin
        fail($sformatf("ticks %0d cycles apart", tick_edges[i] - tick_edges[i-1]));
      end
    end
    bfm.expect_read(PeriodCount, word_t'(tick_edges.size()));
    read_at(CycleLo, lo, at);
    if (lo != word_t'(at)) fail($sformatf("CYCLE_LO %0d after the upsets, expected %0d", lo, at));
    bfm.expect_read(CycleHi, 32'h0);
    if (state_flips != 4 * StateTargets) fail($sformatf("%0d flips planted", state_flips));
    $display("timer: %0d upsets, %0d ticks since enable at edge %0d", state_flips,
             tick_edges.size(), enabled);
  endtask

  task automatic test_reset();
    word_t value;
    logic  err;
    bfm.write(Period, 32'd9);
    bfm.write(Ctrl, 32'd1);
    cycles(40);
    @(negedge clk);
    bfm.req = '{
        valid: 1'b1,
        write: 1'b1,
        addr: Period,
        wdata: 32'd3,
        strb: 4'hF,
        src: REG_SRC_APB
    };
    @(posedge clk);
    #2ns;
    rst_n = 1'b0;
    #1ns;
    if (tick !== 1'b0 || bfm.rsp.valid !== 1'b0 || time_stamp !== '0) begin
      fail("outputs not at reset values during reset");
    end
    bfm.req = '0;
    cycles(3);
    @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    bfm.access(1'b0, CycleLo, '0, REG_SRC_CORE, 4'hF, value, err);
    if (err || value != 0) fail($sformatf("CYCLE_LO in the first cycle reads %0d", value));
    bfm.expect_read(Period, 32'd64000);
    bfm.expect_read(Ctrl, 32'd0);
    bfm.expect_read(PeriodCount, 32'd0);
  endtask

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "cycle limit of %0d reached", MaxCycles);
  end

  string test;

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    cycles(2);

    if (!$value$plusargs("test=%s", test)) test = "count";
    case (test)
      "count": test_count();
      "tick":  test_tick();
      "reset": test_reset();
      "upset": test_upset();
      "state_upset": test_state_upset();
      default: fail($sformatf("unknown test %s", test));
    endcase

    cycles(5);
    if (errors == 0 && bfm.errors == 0) begin
      $display("TEST PASSED: timer %s", test);
    end else begin
      $error("TEST FAILED: timer %s, %0d errors", test, errors + bfm.errors);
    end
    $finish;
  end

endmodule
