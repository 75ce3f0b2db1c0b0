// Register block of the actuator unit: staged commands, limits, release and flags.
//
// Only released stores (REG_SRC_DRAIN) may write here. Any other write is
// refused with an error response and changes nothing, because a command must
// never reach the outputs from an unverified epoch or from the host. Staged
// values get their check bits at the write. A write to RELEASE hands every
// staged value to the limiters at once.
`include "dor_assert.svh"

module dor_actuator_regs
  import dor_pkg::*;
  import dor_periph_pkg::*;
#(
  parameter  int unsigned NumWheel = 4,
  parameter  int unsigned NumMtq   = 3,
  localparam int unsigned NumMtqW  = (NumMtq == 0) ? 1 : NumMtq
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  reg_req_t                              reg_req_i,
  output reg_rsp_t                              reg_rsp_o,
  output logic                                  release_o,
  output logic       [  NumWheel-1:0]           wheel_cmd_write_o,
  output logic       [   NumMtqW-1:0]           mtq_cmd_write_o,
  output logic       [  BaudDivW-1:0]           baud_div_o,
  output act_word_t  [  NumWheel-1:0]           wheel_staged_o,
  output act_limit_t [  NumWheel-1:0]           wheel_limit_o,
  output act_word_t  [   NumMtqW-1:0]           mtq_staged_o,
  output act_limit_t [   NumMtqW-1:0]           mtq_limit_o,
  output pwm_cfg_t   [   NumMtqW-1:0]           pwm_cfg_o,
  input  logic                                  safe_mode_i,
  input  logic       [  NumWheel-1:0]           wheel_busy_i,
  input  logic       [  NumWheel-1:0][SeqW-1:0] wheel_seq_i,
  input  act_word_t  [  NumWheel-1:0]           wheel_applied_i,
  input  act_word_t  [   NumMtqW-1:0]           mtq_applied_i,
  input  logic       [NumActChan-1:0]           clamp_magnitude_i,
  input  logic       [NumActChan-1:0]           clamp_slew_i,
  input  logic       [NumActChan-1:0]           check_err_i,
  output logic                                  tmr_mismatch_o
);

  localparam int unsigned ChanSelW = 4;
  localparam int unsigned PageLsb = 8;
  localparam int unsigned ReleaseCntW = 16;

  // Copy mismatches of the triplicated registers
  logic [NumWheel-1:0] wheel_staged_mismatch;
  logic [NumMtqW-1:0] mtq_staged_mismatch;
  logic baud_div_mismatch;
  logic [NumWheel-1:0] wheel_limit_mismatch;
  logic [NumMtqW-1:0] mtq_limit_mismatch;
  logic [NumMtqW-1:0] pwm_cfg_mismatch;
  logic clamp_mismatch;
  logic check_err_mismatch;
  logic rsp_mismatch;

  assign tmr_mismatch_o = |{wheel_staged_mismatch, mtq_staged_mismatch, baud_div_mismatch,
                            wheel_limit_mismatch, mtq_limit_mismatch, pwm_cfg_mismatch,
                            clamp_mismatch, check_err_mismatch, rsp_mismatch};

  // Request decode
  reg_off_t offset;
  logic is_write;
  logic write_allowed;
  logic in_wheel;
  logic in_mtq;
  logic [ChanSelW-1:0] chan;
  reg_off_t chan_reg;
  logic unused_addr;

  assign offset        = reg_req_i.addr[RegOffW-1:0];
  assign unused_addr   = ^reg_req_i.addr[RegAddrBits-1:RegOffW];
  assign is_write      = reg_req_i.valid && reg_req_i.write;
  assign write_allowed = is_write && (reg_req_i.src == REG_SRC_DRAIN);
  assign in_wheel      = (offset[RegOffW-1:PageLsb] == ActWheelBase[RegOffW-1:PageLsb]);
  assign in_mtq        = (offset[RegOffW-1:PageLsb] == ActMtqBase[RegOffW-1:PageLsb]);
  assign chan          = offset[ActStrideW+:ChanSelW];
  assign chan_reg      = offset & reg_off_t'((1 << ActStrideW) - 1);

  // Registers
  logic [BaudDivW-1:0] baud_div_q;
  act_word_t [NumWheel-1:0] wheel_staged_q;
  act_limit_t [NumWheel-1:0] wheel_limit_q;
  act_word_t [NumMtqW-1:0] mtq_staged_q;
  act_limit_t [NumMtqW-1:0] mtq_limit_q;
  pwm_cfg_t [NumMtqW-1:0] pwm_cfg_q;
  logic [NumActChan-1:0] clamp_magnitude_q;
  logic [NumActChan-1:0] clamp_slew_q;
  logic [NumActChan-1:0] check_err_q;
  logic [ReleaseCntW-1:0] release_count_q;
  logic release_write;
  logic baud_div_write;
  logic [NumWheel-1:0] wheel_write;
  logic [NumMtqW-1:0] mtq_write;

  assign release_write  = write_allowed && (offset == ActRelease);
  assign baud_div_write = write_allowed && (offset == ActBaudDiv);

  for (genvar w = 0; w < NumWheel; w++) begin : gen_wheel_select
    assign wheel_write[w] = write_allowed && in_wheel && (chan == ChanSelW'(w));
  end

  for (genvar m = 0; m < NumMtqW; m++) begin : gen_mtq_select
    assign mtq_write[m] = write_allowed && in_mtq && (chan == ChanSelW'(m)) && (NumMtq != 0);
  end

  // The release counter is only read back, so it stays single
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_count_q <= '0;
    end else if (release_write) begin
      release_count_q <= release_count_q + 1'b1;
    end
  end

  // Staged commands get their check bits at the write and are held in three copies with them.
  // A single upset between the write and the release is outvoted, so the command still reaches
  // the limiter.
  for (genvar w = 0; w < NumWheel; w++) begin : gen_wheel_staged
    act_word_t staged_d;

    assign staged_d = act_word(
        CmdW'(apply_strb(word_t'(wheel_staged_q[w].value), reg_req_i.wdata, reg_req_i.strb))
    );

    dor_tmr_reg #(
      .Width     ($bits(act_word_t)),
      .ResetValue(ActZero)
    ) u_staged (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (wheel_cmd_write_o[w]),
      .d_i       (staged_d),
      .q_o       (wheel_staged_q[w]),
      .mismatch_o(wheel_staged_mismatch[w])
    );
  end

  for (genvar m = 0; m < NumMtqW; m++) begin : gen_mtq_staged
    act_word_t staged_d;

    assign staged_d = act_word(
        CmdW'(apply_strb(word_t'(mtq_staged_q[m].value), reg_req_i.wdata, reg_req_i.strb))
    );

    dor_tmr_reg #(
      .Width     ($bits(act_word_t)),
      .ResetValue(ActZero)
    ) u_staged (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (mtq_cmd_write_o[m]),
      .d_i       (staged_d),
      .q_o       (mtq_staged_q[m]),
      .mismatch_o(mtq_staged_mismatch[m])
    );
  end

  // Settings are triplicated. They carry no check bit, and an upset of one would change every
  // later frame or period without any error.
  dor_tmr_reg #(
    .Width     (BaudDivW),
    .ResetValue(BaudDivW'(BaudDivReset))
  ) u_baud_div (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (baud_div_write),
    .d_i       (BaudDivW'(apply_strb(word_t'(baud_div_q), reg_req_i.wdata, reg_req_i.strb))),
    .q_o       (baud_div_q),
    .mismatch_o(baud_div_mismatch)
  );

  for (genvar w = 0; w < NumWheel; w++) begin : gen_wheel_limit
    dor_tmr_reg #(
      .Width     ($bits(act_limit_t)),
      .ResetValue(ActLimitReset)
    ) u_limit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (wheel_write[w] && chan_reg == ActChanLimit),
      .d_i       (apply_strb(wheel_limit_q[w], reg_req_i.wdata, reg_req_i.strb)),
      .q_o       (wheel_limit_q[w]),
      .mismatch_o(wheel_limit_mismatch[w])
    );
  end

  for (genvar m = 0; m < NumMtqW; m++) begin : gen_mtq_settings
    dor_tmr_reg #(
      .Width     ($bits(act_limit_t)),
      .ResetValue(ActLimitReset)
    ) u_limit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (mtq_write[m] && chan_reg == ActChanLimit),
      .d_i       (apply_strb(mtq_limit_q[m], reg_req_i.wdata, reg_req_i.strb)),
      .q_o       (mtq_limit_q[m]),
      .mismatch_o(mtq_limit_mismatch[m])
    );

    dor_tmr_reg #(
      .Width     ($bits(pwm_cfg_t)),
      .ResetValue(PwmCfgReset)
    ) u_pwm_cfg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (mtq_write[m] && chan_reg == ActChanPwm),
      .d_i       (pwm_cfg_t'(apply_strb(word_t'(pwm_cfg_q[m]), reg_req_i.wdata, reg_req_i.strb))),
      .q_o       (pwm_cfg_q[m]),
      .mismatch_o(pwm_cfg_mismatch[m])
    );
  end

  // Sticky flags, cleared by writing ones
  logic [NumActChan-1:0] clamp_magnitude_clear;
  logic [NumActChan-1:0] clamp_slew_clear;
  logic [NumActChan-1:0] check_err_clear;

  always_comb begin
    clamp_magnitude_clear = '0;
    clamp_slew_clear      = '0;
    check_err_clear       = '0;
    if (write_allowed && offset == ActClamp) begin
      clamp_magnitude_clear = reg_req_i.wdata[NumActChan-1:0] & {NumActChan{reg_req_i.strb[0]}};
      clamp_slew_clear = reg_req_i.wdata[ClampSlewLsb+:NumActChan]
                         & {NumActChan{reg_req_i.strb[ClampSlewLsb/ByteW]}};
    end
    if (write_allowed && offset == ActCheckErr) begin
      check_err_clear = reg_req_i.wdata[NumActChan-1:0] & {NumActChan{reg_req_i.strb[0]}};
    end
  end

  // Software may act on CLAMP as it does on CHECK_ERR, so both are triplicated
  typedef struct packed {
    logic [NumActChan-1:0] magnitude;
    logic [NumActChan-1:0] slew;
  } clamp_t;

  clamp_t clamp_q;
  clamp_t clamp_d;

  assign clamp_d.magnitude = (clamp_magnitude_q & ~clamp_magnitude_clear) | clamp_magnitude_i;
  assign clamp_d.slew      = (clamp_slew_q & ~clamp_slew_clear) | clamp_slew_i;

  dor_tmr_reg #(
    .Width     ($bits(clamp_t)),
    .ResetValue('0)
  ) u_clamp (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (clamp_d),
    .q_o       (clamp_q),
    .mismatch_o(clamp_mismatch)
  );

  assign clamp_magnitude_q = clamp_q.magnitude;
  assign clamp_slew_q      = clamp_q.slew;

  // Software decides on a new release from CHECK_ERR
  dor_tmr_reg #(
    .Width     (NumActChan),
    .ResetValue('0)
  ) u_check_err (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       ((check_err_q & ~check_err_clear) | check_err_i),
    .q_o       (check_err_q),
    .mismatch_o(check_err_mismatch)
  );

  // Read mux
  word_t rdata;
  logic  mapped;

  always_comb begin
    rdata  = '0;
    mapped = 1'b0;
    unique case (offset)
      ActRelease: begin
        mapped = 1'b1;
        rdata  = word_t'(release_count_q);
      end
      ActStatus: begin
        mapped               = 1'b1;
        rdata[NumWheel-1:0]  = wheel_busy_i;
        rdata[StatusSafeBit] = safe_mode_i;
      end
      ActClamp: begin
        mapped                          = 1'b1;
        rdata[NumActChan-1:0]           = clamp_magnitude_q;
        rdata[ClampSlewLsb+:NumActChan] = clamp_slew_q;
      end
      ActCheckErr: begin
        mapped                = 1'b1;
        rdata[NumActChan-1:0] = check_err_q;
      end
      ActBaudDiv: begin
        mapped = 1'b1;
        rdata  = word_t'(baud_div_q);
      end
      default: ;
    endcase

    for (int w = 0; w < NumWheel; w++) begin
      if (in_wheel && chan == ChanSelW'(w)) begin
        mapped = 1'b1;
        unique case (chan_reg)
          ActChanCmd:     rdata = word_t'(wheel_staged_q[w].value);
          ActChanLimit:   rdata = wheel_limit_q[w];
          ActChanApplied: rdata = {8'h00, wheel_seq_i[w], wheel_applied_i[w].value};
          default:        mapped = 1'b0;
        endcase
      end
    end

    for (int m = 0; m < int'(NumMtq); m++) begin
      if (in_mtq && chan == ChanSelW'(m)) begin
        mapped = 1'b1;
        unique case (chan_reg)
          ActChanCmd:     rdata = word_t'(mtq_staged_q[m].value);
          ActChanLimit:   rdata = mtq_limit_q[m];
          ActChanApplied: rdata = word_t'(mtq_applied_i[m].value);
          ActChanPwm:     rdata = word_t'(pwm_cfg_q[m]);
          default:        mapped = 1'b0;
        endcase
      end
    end
  end

  dor_reg_rsp u_reg_rsp (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (reg_req_i.valid),
    .write_i       (reg_req_i.write),
    .rdata_i       (rdata),
    .err_i         (!mapped || (is_write && !write_allowed)),
    .rsp_o         (reg_rsp_o),
    .tmr_mismatch_o(rsp_mismatch)
  );
  assign release_o = release_write;
  for (genvar w = 0; w < NumWheel; w++) begin : gen_wheel_cmd_write
    assign wheel_cmd_write_o[w] = wheel_write[w] && (chan_reg == ActChanCmd);
  end
  for (genvar m = 0; m < NumMtqW; m++) begin : gen_mtq_cmd_write
    assign mtq_cmd_write_o[m] = mtq_write[m] && (chan_reg == ActChanCmd);
  end
  assign baud_div_o     = baud_div_q;
  assign wheel_staged_o = wheel_staged_q;
  assign wheel_limit_o  = wheel_limit_q;
  assign mtq_staged_o   = mtq_staged_q;
  assign mtq_limit_o    = mtq_limit_q;
  assign pwm_cfg_o      = pwm_cfg_q;

  `DOR_ASSERT(ResponseOneCycleLater_A, reg_req_i.valid |=> reg_rsp_o.valid)
  `DOR_ASSERT(NoResponseWithoutRequest_A, !reg_req_i.valid |=> !reg_rsp_o.valid)
  `DOR_ASSERT(HostWriteRefused_A, is_write && reg_req_i.src != REG_SRC_DRAIN |=> reg_rsp_o.err)
  `DOR_ASSERT(ReleaseOnlyFromDrain_A, release_o |-> reg_req_i.src == REG_SRC_DRAIN)
  `DOR_ASSERT_KNOWN(RequestValidKnown_A, reg_req_i.valid)

endmodule
