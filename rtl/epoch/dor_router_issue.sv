// Data router ports toward the register fabric, the AHB manager and the TCM drain ports.
// A device or AHB load chosen by the router shares the register and AHB ports with the store
// buffer's drain, the load going first, and an offer stays on its port until it is taken. We
// keep the order of AHB transfers for their responses and note the slot of a register read,
// which the fabric answers one cycle later.
`include "dor_assert.svh"

module dor_router_issue
  import dor_pkg::*;
  import dor_epoch_pkg::*;
#(
  parameter  int unsigned AhbDepth = 4,
  localparam int unsigned SlotIdxW = $clog2(NumLoadSlots)
) (
  input logic clk_i,
  input logic rst_ni,

  // Load chosen for issue
  input  logic                   issue_valid_i,
  input  logic    [SlotIdxW-1:0] issue_slot_i,
  input  target_e                issue_target_i,
  input  word_t                  issue_addr_i,
  input  size_e                  issue_size_i,
  output logic                   issue_hold_o,
  output logic    [SlotIdxW-1:0] issue_hold_slot_o,
  output logic                   load_offer_o,
  output logic                   load_taken_o,

  // Released stores
  input  sb_drain_t sb_drain_i,
  output logic      sb_drain_accept_o,

  output tcm_req_t itcm_drain_req_o,
  input  logic     itcm_drain_ready_i,
  output tcm_req_t dtcm_drain_req_o,
  input  logic     dtcm_drain_ready_i,
  output reg_req_t reg_req_o,
  input  logic     reg_ready_i,
  input  logic     reg_rsp_valid_i,
  output ahb_req_t ahb_req_o,
  input  logic     ahb_ready_i,
  input  logic     ahb_rsp_valid_i,

  // Load completions
  output logic                reg_done_o,
  output logic [SlotIdxW-1:0] reg_done_slot_o,
  output logic                ahb_done_o,
  output logic [SlotIdxW-1:0] ahb_done_slot_o,
  output logic                tmr_mismatch_o
);

  localparam int unsigned AhbPtrW = $clog2(AhbDepth) + 1;
  localparam word_t TcmOffsetMask = 32'h0FFF_FFFF;

  typedef logic [SlotIdxW-1:0] slot_idx_t;

  typedef struct packed {
    logic      load;
    slot_idx_t slot;
  } ahb_tag_t;

  logic ahb_full;
  logic reg_load;
  logic ahb_load;
  logic reg_drain;
  logic ahb_drain;
  logic ahb_accept;
  logic ahb_hold_drain_q, ahb_hold_drain_d;
  logic reg_hold_drain_q, reg_hold_drain_d;
  logic issue_hold_q, issue_hold_d;
  slot_idx_t issue_hold_slot_q;

  logic [AhbPtrW-1:0] ahb_count_q;
  assign ahb_full = (ahb_count_q == AhbPtrW'(AhbDepth));

  assign reg_load = issue_valid_i && (issue_target_i == TGT_REG) && !reg_hold_drain_q;
  assign ahb_load = issue_valid_i && (issue_target_i == TGT_AHB) && !ahb_full && !ahb_hold_drain_q;
  assign reg_drain = sb_drain_i.valid && (sb_drain_i.target == TGT_REG) && !reg_load;
  assign ahb_drain = sb_drain_i.valid && (sb_drain_i.target == TGT_AHB) && !ahb_load && !ahb_full;

  assign load_offer_o = reg_load || ahb_load;
  assign load_taken_o = (reg_load && reg_ready_i) || (ahb_load && ahb_ready_i);
  assign issue_hold_o = issue_hold_q;
  assign issue_hold_slot_o = issue_hold_slot_q;

  always_comb begin
    reg_req_o = '0;
    if (reg_load) begin
      reg_req_o.valid = 1'b1;
      reg_req_o.addr  = issue_addr_i[RegAddrBits-1:0];
      reg_req_o.strb  = size_strb(issue_size_i, issue_addr_i[1:0]);
      reg_req_o.src   = REG_SRC_CORE;
    end else if (reg_drain) begin
      reg_req_o.valid = 1'b1;
      reg_req_o.write = 1'b1;
      reg_req_o.addr  = sb_drain_i.addr[RegAddrBits-1:0];
      reg_req_o.wdata = sb_drain_i.wdata;
      reg_req_o.strb  = sb_drain_i.strb;
      reg_req_o.src   = REG_SRC_DRAIN;
    end
  end

  always_comb begin
    ahb_req_o = '0;
    if (ahb_load) begin
      ahb_req_o.valid = 1'b1;
      ahb_req_o.addr  = issue_addr_i;
      ahb_req_o.size  = issue_size_i;
    end else if (ahb_drain) begin
      ahb_req_o.valid = 1'b1;
      ahb_req_o.write = 1'b1;
      ahb_req_o.addr  = sb_drain_i.addr;
      ahb_req_o.size  = sb_drain_i.size;
      ahb_req_o.wdata = sb_drain_i.wdata;
    end
  end

  assign ahb_accept = ahb_req_o.valid && ahb_ready_i;

  // An offer stays on its port until it is taken
  assign reg_hold_drain_d = reg_drain && !reg_ready_i;
  assign ahb_hold_drain_d = ahb_drain && !ahb_ready_i;
  assign issue_hold_d = (reg_load && !reg_ready_i) || (ahb_load && !ahb_ready_i);

  // Copy mismatches of the triplicated registers
  logic reg_hold_drain_mismatch;
  logic ahb_hold_drain_mismatch;
  logic issue_hold_mismatch;
  logic issue_hold_slot_mismatch;
  logic [AhbDepth-1:0] entry_mismatch;
  logic ahb_wr_mismatch;
  logic ahb_rd_mismatch;
  logic reg_pend_mismatch;
  logic reg_pend_slot_mismatch;

  assign tmr_mismatch_o = |{reg_hold_drain_mismatch, ahb_hold_drain_mismatch, issue_hold_mismatch,
                            issue_hold_slot_mismatch, entry_mismatch, ahb_wr_mismatch,
                            ahb_rd_mismatch, reg_pend_mismatch, reg_pend_slot_mismatch};

  // Every control register of the issue stage is triplicated, because a single upset here
  // loses or repeats a bus transfer with no check to see it
  dor_tmr_reg #(
    .Width     ($bits(reg_hold_drain_q)),
    .ResetValue(1'b0)
  ) u_reg_hold_drain (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (reg_hold_drain_d),
    .q_o       (reg_hold_drain_q),
    .mismatch_o(reg_hold_drain_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(ahb_hold_drain_q)),
    .ResetValue(1'b0)
  ) u_ahb_hold_drain (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ahb_hold_drain_d),
    .q_o       (ahb_hold_drain_q),
    .mismatch_o(ahb_hold_drain_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(issue_hold_q)),
    .ResetValue(1'b0)
  ) u_issue_hold (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (issue_hold_d),
    .q_o       (issue_hold_q),
    .mismatch_o(issue_hold_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(issue_hold_slot_q)),
    .ResetValue('0)
  ) u_issue_hold_slot (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (issue_slot_i),
    .q_o       (issue_hold_slot_q),
    .mismatch_o(issue_hold_slot_mismatch)
  );

  // Drains to the TCMs
  always_comb begin
    itcm_drain_req_o = '0;
    itcm_drain_req_o.valid = sb_drain_i.valid && (sb_drain_i.target == TGT_ITCM);
    itcm_drain_req_o.write = 1'b1;
    itcm_drain_req_o.addr = {sb_drain_i.addr[XLEN-1:2], 2'b00} & TcmOffsetMask;
    itcm_drain_req_o.strb = sb_drain_i.strb;
    itcm_drain_req_o.wdata = sb_drain_i.wdata;
    dtcm_drain_req_o = itcm_drain_req_o;
    dtcm_drain_req_o.valid = sb_drain_i.valid && (sb_drain_i.target == TGT_DTCM);
  end

  // A store to no region was faulted by the core, so it is dropped here
  assign sb_drain_accept_o = (itcm_drain_req_o.valid && itcm_drain_ready_i) ||
      (dtcm_drain_req_o.valid && dtcm_drain_ready_i) ||
      (reg_drain && reg_ready_i) || (ahb_drain && ahb_ready_i) ||
      (sb_drain_i.valid && (sb_drain_i.target == TGT_NONE));

  // Order of AHB transfers for the responses
  ahb_tag_t [AhbDepth-1:0] ahb_fifo_q;
  logic     [ AhbPtrW-1:0] ahb_rd_q;
  logic     [ AhbPtrW-1:0] ahb_wr_q;
  ahb_tag_t                ahb_first;

  assign ahb_count_q = ahb_wr_q - ahb_rd_q;

  // Responses to requests made before a reset of this unit are ignored
  logic ahb_rsp_valid;
  assign ahb_rsp_valid = ahb_rsp_valid_i && (ahb_count_q != '0);
  assign ahb_first = ahb_fifo_q[ahb_rd_q[AhbPtrW-2:0]];

  ahb_tag_t ahb_push;
  assign ahb_push = '{load: ahb_load, slot: issue_slot_i};

  for (genvar i = 0; i < AhbDepth; i++) begin : g_ahb_fifo
    dor_tmr_reg #(
      .Width     ($bits(ahb_tag_t)),
      .ResetValue('0)
    ) u_entry (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (ahb_accept && (ahb_wr_q[AhbPtrW-2:0] == (AhbPtrW - 1)'(i))),
      .d_i       (ahb_push),
      .q_o       (ahb_fifo_q[i]),
      .mismatch_o(entry_mismatch[i])
    );
  end

  dor_tmr_reg #(
    .Width     ($bits(ahb_wr_q)),
    .ResetValue('0)
  ) u_ahb_wr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (ahb_accept),
    .d_i       (ahb_wr_q + AhbPtrW'(1)),
    .q_o       (ahb_wr_q),
    .mismatch_o(ahb_wr_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(ahb_rd_q)),
    .ResetValue('0)
  ) u_ahb_rd (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (ahb_rsp_valid),
    .d_i       (ahb_rd_q + AhbPtrW'(1)),
    .q_o       (ahb_rd_q),
    .mismatch_o(ahb_rd_mismatch)
  );

  assign ahb_done_o = ahb_rsp_valid && ahb_first.load;
  assign ahb_done_slot_o = ahb_first.slot;

  // Register fabric answers one cycle after the request
  logic      reg_pend_q;
  slot_idx_t reg_pend_slot_q;

  dor_tmr_reg #(
    .Width     ($bits(reg_pend_q)),
    .ResetValue(1'b0)
  ) u_reg_pend (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (reg_load && reg_ready_i),
    .q_o       (reg_pend_q),
    .mismatch_o(reg_pend_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(reg_pend_slot_q)),
    .ResetValue('0)
  ) u_reg_pend_slot (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (issue_slot_i),
    .q_o       (reg_pend_slot_q),
    .mismatch_o(reg_pend_slot_mismatch)
  );

  assign reg_done_o = reg_pend_q && reg_rsp_valid_i;
  assign reg_done_slot_o = reg_pend_slot_q;

  `DOR_COVER(DrainHeldOnPort_C, reg_hold_drain_q || ahb_hold_drain_q)
  `DOR_ASSERT(AhbFifoBounded_A, ahb_count_q <= AhbPtrW'(AhbDepth))
  `DOR_ASSERT(RegRspOnTime_A, reg_pend_q |-> reg_rsp_valid_i)
  `DOR_ASSERT(RegOfferHeld_A, (reg_req_o.valid && !reg_ready_i) |=> reg_req_o.valid)
  `DOR_ASSERT(AhbOfferHeld_A, (ahb_req_o.valid && !ahb_ready_i) |=> $stable(ahb_req_o))
  `DOR_ASSERT(OneDrainTarget_A, $onehot0({itcm_drain_req_o.valid, dtcm_drain_req_o.valid,
                                          reg_drain, ahb_drain}))

endmodule
