// System register block: identification, build, configuration and statistics.
// It also takes the copy mismatch reports of the units' triplicated registers. One-cycle reports
// of transient upsets are counted, and a unit whose reports show a copy that does not follow
// the vote is marked in TMR_STUCK and raises ERR_TMR_STUCK.
`include "dor_assert.svh"

module dor_sys_regs
  import dor_pkg::*;
  import dor_build_pkg::*;
  import dor_safety_pkg::*;
#(
  parameter build_e Build = DefaultBuild
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  input  reg_req_t reg_req_i,
  output reg_rsp_t reg_rsp_o,
  input  logic     retry_i,
  input  logic     rollback_i,
  input  logic     core_reset_i,
  input  logic     epoch_commit_i,
  input  logic     safe_mode_i,
  input  logic     core_in_reset_i,
  input  logic     fault_i,
  input  logic     recovering_i,
  output sys_cfg_t sys_cfg_o,

  // Copy mismatch reports by unit, registered once in the parent
  input  logic       [NumTmrUnits-1:0] tmr_unit_i,
  output err_event_t                   err_tmr_stuck_o,
  output logic                         tmr_mismatch_o
);

  localparam reg_off_t IdOff = 12'h000;
  localparam reg_off_t BuildOff = 12'h004;
  localparam reg_off_t ChannelsOff = 12'h008;
  localparam reg_off_t StatusOff = 12'h00C;
  localparam reg_off_t CkptCtrlOff = 12'h010;
  localparam reg_off_t SbWatermarkOff = 12'h014;
  localparam reg_off_t ItcmScrubOff = 12'h018;
  localparam reg_off_t DtcmScrubOff = 12'h01C;
  localparam reg_off_t AhbTimeoutOff = 12'h020;
  localparam reg_off_t RunOff = 12'h024;
  localparam reg_off_t RetriesOff = 12'h030;
  localparam reg_off_t RollbacksOff = 12'h034;
  localparam reg_off_t CoreResetsOff = 12'h038;
  localparam reg_off_t CommitsOff = 12'h03C;
  localparam reg_off_t TmrCorrectionsOff = 12'h040;
  localparam reg_off_t TmrStuckOff = 12'h044;

  // "DOR" and the register map revision
  localparam word_t IdValue = 32'h444F_5201;

  localparam int unsigned KibShift = 10;
  localparam int unsigned ScrubW = 16;
  localparam int unsigned WmarkW = 5;

  localparam logic [WmarkW-1:0] WatermarkReset = 5'd4;
  localparam logic [ScrubW-1:0] ScrubPeriodReset = 16'd256;
  localparam logic [ScrubW-1:0] AhbTimeoutReset = 16'd256;

  // Build word: build, cores, TCM sizes in KiB
  localparam word_t BuildValue = {
    8'b0,
    8'(dtcm_bytes(Build) >> KibShift),
    8'(itcm_bytes(Build) >> KibShift),
    4'(num_cores(Build)),
    3'b0,
    1'(Build)
  };

  localparam word_t ChannelsValue = {
    16'b0, 4'(num_mtq(Build)), 4'(num_wheels(Build)), 4'(num_uart(Build)), 4'(num_spi(Build))
  };

  // Register access
  reg_off_t offset;
  logic     wr_en;

  assign offset = reg_req_i.addr[RegOffW-1:0];
  assign wr_en  = reg_req_i.valid && reg_req_i.write;

  function automatic logic wr_hit(reg_off_t target, reg_off_t off, logic en);
    return en && (off == target);
  endfunction

  // Configuration
  //
  // Every setting lives in one triplicated register, so an upset copy is outvoted at once and
  // rewritten at the next edge. Each copy loads cfg_d every cycle, which is the voted value
  // unless a write changes it.
  localparam sys_cfg_t CfgReset = '{
      core_run: 1'b0,
      ckpt_enable: 1'b1,
      sb_watermark: WatermarkReset,
      itcm_scrub_period: ScrubPeriodReset,
      dtcm_scrub_period: ScrubPeriodReset,
      ahb_timeout: AhbTimeoutReset
  };

  sys_cfg_t cfg_q;
  sys_cfg_t cfg_d;
  logic     cfg_mismatch;
  logic     rsp_mismatch;
  word_t    ckpt_wdata;
  word_t    watermark_wdata;
  word_t    itcm_wdata;
  word_t    dtcm_wdata;
  word_t    timeout_wdata;

  assign ckpt_wdata = strb_merge(word_t'(cfg_q.ckpt_enable), reg_req_i.wdata, reg_req_i.strb);
  assign watermark_wdata = strb_merge(word_t'(cfg_q.sb_watermark), reg_req_i.wdata, reg_req_i.strb);
  assign itcm_wdata = strb_merge(word_t'(cfg_q.itcm_scrub_period), reg_req_i.wdata, reg_req_i.strb);
  assign dtcm_wdata = strb_merge(word_t'(cfg_q.dtcm_scrub_period), reg_req_i.wdata, reg_req_i.strb);
  assign timeout_wdata = strb_merge(word_t'(cfg_q.ahb_timeout), reg_req_i.wdata, reg_req_i.strb);

  always_comb begin
    cfg_d = cfg_q;

    // Only the host starts the cores, after loading the image
    if (wr_hit(RunOff, offset, wr_en) && (reg_req_i.src == REG_SRC_APB) && reg_req_i.strb[0]) begin
      cfg_d.core_run = reg_req_i.wdata[0];
    end
    if (wr_hit(CkptCtrlOff, offset, wr_en)) begin
      cfg_d.ckpt_enable = ckpt_wdata[0];
    end
    if (wr_hit(SbWatermarkOff, offset, wr_en)) begin
      cfg_d.sb_watermark = watermark_wdata[WmarkW-1:0];
    end
    if (wr_hit(ItcmScrubOff, offset, wr_en)) begin
      cfg_d.itcm_scrub_period = itcm_wdata[ScrubW-1:0];
    end
    if (wr_hit(DtcmScrubOff, offset, wr_en)) begin
      cfg_d.dtcm_scrub_period = dtcm_wdata[ScrubW-1:0];
    end
    if (wr_hit(AhbTimeoutOff, offset, wr_en)) begin
      cfg_d.ahb_timeout = timeout_wdata[ScrubW-1:0];
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(sys_cfg_t)),
    .ResetValue(CfgReset)
  ) u_cfg (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (cfg_d),
    .q_o       (cfg_q),
    .mismatch_o(cfg_mismatch)
  );

  assign sys_cfg_o = cfg_q;

  // Statistics, wrapping
  word_t retries_q;
  word_t rollbacks_q;
  word_t core_resets_q;
  word_t commits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retries_q     <= '0;
      rollbacks_q   <= '0;
      core_resets_q <= '0;
      commits_q     <= '0;
    end else begin
      if (retry_i) begin
        retries_q <= retries_q + 1'b1;
      end
      if (rollback_i) begin
        rollbacks_q <= rollbacks_q + 1'b1;
      end
      if (core_reset_i) begin
        core_resets_q <= core_resets_q + 1'b1;
      end
      if (epoch_commit_i) begin
        commits_q <= commits_q + 1'b1;
      end
    end
  end

  // Copy mismatch reports
  //
  // A transient upset makes the copies of its register differ until the next edge, when every
  // copy loads the majority again, so its unit reports for exactly one cycle. A copy that does
  // not follow the majority or a write keeps the report up, or brings it back every other cycle
  // for a bit that toggles every cycle. We keep two older samples of each unit and call a unit
  // stuck when it reported in two of the last three cycles.
  typedef logic [NumTmrUnits-1:0] unit_vec_t;

  unit_vec_t sample_q;
  unit_vec_t sample_prev_q;
  unit_vec_t sample_prev2_q;
  unit_vec_t stuck_seen;
  unit_vec_t stuck_new;
  unit_vec_t stuck_clear;
  unit_vec_t stuck_kept;
  unit_vec_t rise;
  word_t     stuck_wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q       <= '0;
      sample_prev_q  <= '0;
      sample_prev2_q <= '0;
    end else begin
      sample_q       <= tmr_unit_i;
      sample_prev_q  <= sample_q;
      sample_prev2_q <= sample_prev_q;
    end
  end

  assign stuck_seen = (sample_q & sample_prev_q) | (sample_q & sample_prev2_q) |
                      (sample_prev_q & sample_prev2_q);

  // TMR_STUCK and the valid bit of its event, triplicated because the event reaches the ladder.
  // A unit already marked raises nothing until software clears its bit. A detection in the
  // cycle of the clear counts as new, so a copy that is still stuck keeps its bit and raises
  // the event again.
  typedef struct packed {
    unit_vec_t stuck;
    logic      event_valid;
  } stuck_state_t;

  stuck_state_t stuck_q;
  stuck_state_t stuck_d;
  logic         stuck_mismatch;

  assign stuck_wdata = strb_merge('0, reg_req_i.wdata, reg_req_i.strb);
  assign stuck_clear = wr_hit(TmrStuckOff, offset, wr_en) ? stuck_wdata[NumTmrUnits-1:0] : '0;
  assign stuck_kept = stuck_q.stuck & ~stuck_clear;
  assign stuck_new = stuck_seen & ~stuck_kept;

  assign stuck_d.stuck = stuck_kept | stuck_seen;
  assign stuck_d.event_valid = |stuck_new;

  dor_tmr_reg #(
    .Width     ($bits(stuck_state_t)),
    .ResetValue('0)
  ) u_stuck (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (stuck_d),
    .q_o       (stuck_q),
    .mismatch_o(stuck_mismatch)
  );

  // Event detail: the units marked in that cycle, covered by its parity
  word_t stuck_detail_q;
  logic  stuck_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_detail_q <= '0;
      stuck_parity_q <= 1'b0;
    end else begin
      stuck_detail_q <= word_t'(stuck_new);
      stuck_parity_q <= err_parity(word_t'(stuck_new));
    end
  end

  assign err_tmr_stuck_o.valid  = stuck_q.event_valid;
  assign err_tmr_stuck_o.detail = stuck_detail_q;
  assign err_tmr_stuck_o.parity = stuck_parity_q;

  // Corrections: units whose report rises, leaving out the stuck ones and a rise that is part of
  // the pattern that marks its unit now. Like the other statistics the count is single and wraps.
  localparam int unsigned RiseCountW = $clog2(NumTmrUnits + 1);

  logic  [RiseCountW-1:0] rise_count;
  word_t                  corrections_q;

  assign rise = sample_q & ~sample_prev_q & ~stuck_q.stuck & ~stuck_seen;

  always_comb begin
    rise_count = '0;
    for (int u = 0; u < NumTmrUnits; u++) begin
      rise_count = rise_count + RiseCountW'(rise[u]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrections_q <= '0;
    end else begin
      corrections_q <= corrections_q + XLEN'(rise_count);
    end
  end

  assign tmr_mismatch_o = cfg_mismatch || stuck_mismatch || rsp_mismatch;

  // Read mux
  word_t rd_data;
  logic  rd_err;

  always_comb begin
    rd_data = '0;
    rd_err  = 1'b0;
    unique case (offset)
      IdOff:             rd_data = IdValue;
      BuildOff:          rd_data = BuildValue;
      ChannelsOff:       rd_data = ChannelsValue;
      StatusOff:         rd_data = {28'b0, recovering_i, fault_i, core_in_reset_i, safe_mode_i};
      CkptCtrlOff:       rd_data = word_t'(cfg_q.ckpt_enable);
      SbWatermarkOff:    rd_data = word_t'(cfg_q.sb_watermark);
      ItcmScrubOff:      rd_data = word_t'(cfg_q.itcm_scrub_period);
      DtcmScrubOff:      rd_data = word_t'(cfg_q.dtcm_scrub_period);
      AhbTimeoutOff:     rd_data = word_t'(cfg_q.ahb_timeout);
      RunOff:            rd_data = word_t'(cfg_q.core_run);
      RetriesOff:        rd_data = retries_q;
      RollbacksOff:      rd_data = rollbacks_q;
      CoreResetsOff:     rd_data = core_resets_q;
      CommitsOff:        rd_data = commits_q;
      TmrCorrectionsOff: rd_data = corrections_q;
      TmrStuckOff:       rd_data = word_t'(stuck_q.stuck);
      default:           rd_err = 1'b1;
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
                         reg_req_i.src, ckpt_wdata[XLEN-1:1], watermark_wdata[XLEN-1:WmarkW],
                         itcm_wdata[XLEN-1:ScrubW], dtcm_wdata[XLEN-1:ScrubW],
                         timeout_wdata[XLEN-1:ScrubW], stuck_wdata[XLEN-1:NumTmrUnits]};

  `DOR_ASSERT(RspFollowsReq, reg_req_i.valid |=> reg_rsp_o.valid)
  `DOR_ASSERT(RspOnlyAfterReq, !reg_req_i.valid |=> !reg_rsp_o.valid)
  `DOR_ASSERT_KNOWN(CfgKnown, sys_cfg_o)
  `DOR_ASSERT_KNOWN(TmrUnitKnown, tmr_unit_i)
  `DOR_ASSERT(StuckEventOnce,
              err_tmr_stuck_o.valid |-> (stuck_detail_q[NumTmrUnits-1:0] & ~stuck_q.stuck) == '0)

endmodule
