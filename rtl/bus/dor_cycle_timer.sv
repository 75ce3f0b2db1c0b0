// Control-cycle timer: a free-running 64-bit cycle counter for timestamps and
// the counter CSRs, and a programmable period that raises the control tick.
// We split the cycle counter into two 32-bit halves so the carry into the upper
// half is one wide AND rather than a 64-bit chain. Every register is triplicated:
// an upset of the phase would move the tick, and one of the counter every stamp
// after it.
`include "dor_assert.svh"

module dor_cycle_timer
  import dor_pkg::*;
  import dor_safety_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  reg_req_t             reg_req_i,
  output reg_rsp_t             reg_rsp_o,
  output logic                 tick_o,
  output logic     [TimeW-1:0] time_o,
  output logic                 tmr_mismatch_o
);

  localparam reg_off_t CycleLoOff = 12'h000;
  localparam reg_off_t CycleHiOff = 12'h004;
  localparam reg_off_t TimeLoOff = 12'h008;
  localparam reg_off_t TimeHiOff = 12'h00C;
  localparam reg_off_t CtrlOff = 12'h010;
  localparam reg_off_t PeriodOff = 12'h014;
  localparam reg_off_t PeriodCountOff = 12'h018;
  localparam reg_off_t PhaseOff = 12'h01C;

  // 64 cycles make one microsecond at 64 MHz
  localparam int unsigned TimeShift = 6;
  localparam word_t PeriodReset = 32'd64000;

  // Copy mismatches of the triplicated registers
  logic cycle_lo_mismatch;
  logic cycle_hi_mismatch;
  logic cfg_mismatch;
  logic phase_mismatch;
  logic period_count_mismatch;
  logic tick_mismatch;
  logic rsp_mismatch;

  assign tmr_mismatch_o = |{cycle_lo_mismatch, cycle_hi_mismatch, cfg_mismatch, phase_mismatch,
                            period_count_mismatch, tick_mismatch, rsp_mismatch};

  // Register access
  reg_off_t offset;
  logic     wr_en;

  assign offset = reg_req_i.addr[RegOffW-1:0];
  assign wr_en  = reg_req_i.valid && reg_req_i.write;

  // Cycle counter
  word_t cycle_lo_q;
  word_t cycle_hi_q;
  word_t cycle_lo_d;
  word_t cycle_hi_d;

  assign cycle_lo_d = cycle_lo_q + 1'b1;
  assign cycle_hi_d = cycle_hi_q + 1'b1;

  dor_tmr_reg #(
    .Width     (XLEN),
    .ResetValue('0)
  ) u_cycle_lo (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (cycle_lo_d),
    .q_o       (cycle_lo_q),
    .mismatch_o(cycle_lo_mismatch)
  );

  dor_tmr_reg #(
    .Width     (XLEN),
    .ResetValue('0)
  ) u_cycle_hi (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (&cycle_lo_q),
    .d_i       (cycle_hi_d),
    .q_o       (cycle_hi_q),
    .mismatch_o(cycle_hi_mismatch)
  );

  // Control registers, triplicated
  typedef struct packed {
    logic  enable;
    word_t period;
  } timer_cfg_t;

  localparam timer_cfg_t CfgReset = '{enable: 1'b0, period: PeriodReset};

  timer_cfg_t cfg_q;
  timer_cfg_t cfg_d;
  logic       enable_q;
  word_t      period_q;
  word_t      ctrl_wdata;

  assign ctrl_wdata = strb_merge({31'b0, enable_q}, reg_req_i.wdata, reg_req_i.strb);

  always_comb begin
    cfg_d = cfg_q;
    if (wr_en && (offset == CtrlOff)) begin
      cfg_d.enable = ctrl_wdata[0];
    end
    if (wr_en && (offset == PeriodOff)) begin
      cfg_d.period = strb_merge(period_q, reg_req_i.wdata, reg_req_i.strb);
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(timer_cfg_t)),
    .ResetValue(CfgReset)
  ) u_cfg (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (cfg_d),
    .q_o       (cfg_q),
    .mismatch_o(cfg_mismatch)
  );

  assign enable_q = cfg_q.enable;
  assign period_q = cfg_q.period;

  // Period phase and tick
  word_t          phase_q;
  word_t          phase_d;
  word_t          period_count_q;
  word_t          period_count_d;
  logic           tick_q;
  logic           tick_d;
  logic  [XLEN:0] phase_next;
  logic           period_end;
  logic           restart;

  assign phase_next     = {1'b0, phase_q} + 1'b1;
  assign period_end     = enable_q && (phase_next >= {1'b0, period_q});
  assign restart        = wr_en && (offset == PeriodOff);
  assign tick_d         = period_end && !restart;
  assign phase_d        = (!enable_q || restart || period_end) ? '0 : phase_next[XLEN-1:0];
  assign period_count_d = period_count_q + 1'b1;

  dor_tmr_reg #(
    .Width     (XLEN),
    .ResetValue('0)
  ) u_phase (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (phase_d),
    .q_o       (phase_q),
    .mismatch_o(phase_mismatch)
  );

  dor_tmr_reg #(
    .Width     (XLEN),
    .ResetValue('0)
  ) u_period_count (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (tick_d),
    .d_i       (period_count_d),
    .q_o       (period_count_q),
    .mismatch_o(period_count_mismatch)
  );

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_tick (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (tick_d),
    .q_o       (tick_q),
    .mismatch_o(tick_mismatch)
  );

  assign tick_o = tick_q;
  assign time_o = cycle_lo_q[TimeW-1:0];

  // Read mux
  logic  [2*XLEN-1:0] time_us;
  word_t              rd_data;
  logic               rd_err;

  assign time_us = {cycle_hi_q, cycle_lo_q} >> TimeShift;

  always_comb begin
    rd_data = '0;
    rd_err  = 1'b0;
    unique case (offset)
      CycleLoOff:     rd_data = cycle_lo_q;
      CycleHiOff:     rd_data = cycle_hi_q;
      TimeLoOff:      rd_data = time_us[XLEN-1:0];
      TimeHiOff:      rd_data = time_us[2*XLEN-1:XLEN];
      CtrlOff:        rd_data = {31'b0, enable_q};
      PeriodOff:      rd_data = period_q;
      PeriodCountOff: rd_data = period_count_q;
      PhaseOff:       rd_data = phase_q;
      default:        rd_err = 1'b1;
    endcase
  end

  // Response one cycle after the request
  dor_reg_rsp u_reg_rsp (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (reg_req_i.valid),
    .write_i       (reg_req_i.write),
    .rdata_i       (rd_data),
    .err_i         (rd_err),
    .rsp_o         (reg_rsp_o),
    .tmr_mismatch_o(rsp_mismatch)
  );

  logic unused_bits;
  assign unused_bits = ^{reg_req_i.addr[RegAddrBits-1:RegOffW], reg_req_i.addr[1:0],
                         reg_req_i.src, ctrl_wdata[XLEN-1:1]};

  `DOR_ASSERT(RspFollowsReq, reg_req_i.valid |=> reg_rsp_o.valid)
  `DOR_ASSERT(RspOnlyAfterReq, !reg_req_i.valid |=> !reg_rsp_o.valid)
  `DOR_ASSERT(TickIsPulse, tick_o |=> !tick_o || period_q <= 32'd1)
  `DOR_ASSERT(PhaseBelowPeriod, enable_q && period_q > 0 |-> phase_q < period_q)
  `DOR_ASSERT_KNOWN(ReqValidKnown, reg_req_i.valid)

endmodule
