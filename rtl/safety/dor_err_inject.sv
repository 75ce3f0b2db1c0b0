// Fault injection: one write to INJ_FIRE plants a single flip at the selected target
`include "dor_assert.svh"

module dor_err_inject
  import dor_pkg::*;
  import dor_safety_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       enable_i,
  input  inj_sel_t   sel_i,
  input  logic       fire_i,
  input  logic       event_i,
  input  word_t      event_detail_i,
  output inj_bus_t   inj_o,
  output err_event_t err_o,
  output logic       tmr_mismatch_o
);

  // Copy mismatches of the triplicated registers
  logic inj_mismatch;
  logic err_valid_mismatch;

  assign tmr_mismatch_o = inj_mismatch || err_valid_mismatch;

  logic      fire;
  core_inj_t core_flip;
  inj_bus_t  inj_d;
  inj_bus_t  inj_q;

  assign fire                = enable_i && fire_i;

  assign core_flip.valid     = 1'b1;
  assign core_flip.unit      = sel_i.unit;
  assign core_flip.bit_index = sel_i.bit_index;
  assign core_flip.reg_index = sel_i.index[RegAddrW-1:0];

  always_comb begin
    inj_d = '0;
    if (fire) begin
      unique case (sel_i.target)
        INJ_TGT_CORE_MAIN:    inj_d.core_main = core_flip;
        INJ_TGT_CORE_CHECKER: inj_d.core_checker = core_flip;
        INJ_TGT_COMPARATOR: begin
          inj_d.comparator.valid     = 1'b1;
          inj_d.comparator.bit_index = sel_i.bit_index;
        end
        INJ_TGT_ITCM: begin
          inj_d.itcm.valid     = 1'b1;
          inj_d.itcm.bit_index = sel_i.bit_index;
        end
        INJ_TGT_DTCM: begin
          inj_d.dtcm.valid     = 1'b1;
          inj_d.dtcm.bit_index = sel_i.bit_index;
        end
        INJ_TGT_CKPT: begin
          inj_d.ckpt.valid     = 1'b1;
          inj_d.ckpt.entry     = sel_i.index;
          inj_d.ckpt.bit_index = sel_i.bit_index;
        end
        INJ_TGT_SENSOR: begin
          inj_d.sensor.valid     = 1'b1;
          inj_d.sensor.channel   = sel_i.index[2:0];
          inj_d.sensor.bit_index = sel_i.bit_index;
        end
        default:              inj_d = '0;
      endcase
    end
  end

  // The request register and the event's valid bit are triplicated, because an upset of either
  // would plant a flip or raise ERR_INJECT while injection is on. The detail keeps its parity.
  logic  err_valid_q;
  word_t err_detail_q;
  logic  err_parity_q;

  dor_tmr_reg #(
    .Width     ($bits(inj_bus_t)),
    .ResetValue('0)
  ) u_inj (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (inj_d),
    .q_o       (inj_q),
    .mismatch_o(inj_mismatch)
  );

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_err_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (enable_i && event_i),
    .q_o       (err_valid_q),
    .mismatch_o(err_valid_mismatch)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_detail_q <= '0;
      err_parity_q <= 1'b0;
    end else begin
      err_detail_q <= event_detail_i;
      err_parity_q <= err_parity(event_detail_i);
    end
  end

  // Gate the outputs with the triplicated enable as well, so that nothing is planted or raised
  // after injection is switched off
  assign inj_o        = enable_i ? inj_q : '0;
  assign err_o.valid  = enable_i && err_valid_q;
  assign err_o.detail = err_detail_q;
  assign err_o.parity = err_parity_q;

  logic unused_bits;
  assign unused_bits = ^{sel_i.reserved_hi, sel_i.reserved_mid, sel_i.reserved_lo,
                         sel_i.reserved_tgt};

  `DOR_ASSERT(InjectOnlyOnFire, inj_o != '0 |-> $past(fire))
  `DOR_ASSERT(NoInjectDisabled, !enable_i |=> inj_o == '0)
  `DOR_ASSERT_KNOWN(FireKnown, fire_i)

endmodule
