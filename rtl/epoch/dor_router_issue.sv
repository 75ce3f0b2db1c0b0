// Data router ports toward the register fabric, the AHB manager and the TCM drain ports.
// A device or AHB load chosen by the router shares the register and AHB ports with the store
// buffer's drain, the load going first, and an offer stays on its port until it is taken. We
// keep the order of AHB transfers for their responses and note the slot of a register read,
// which the fabric answers one cycle later. A rewind marks every AHB memory read in the queue
// dead, and so is a voided read still offered, which keeps its offer from its own copy of the
// address until the manager takes it. A dead read's answer is dropped, and while one is owed no
// further AHB read is offered.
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
  input  logic                   issue_device_i,
  output logic                   issue_hold_o,
  output logic    [SlotIdxW-1:0] issue_hold_slot_o,
  output logic                   load_offer_o,
  output logic                   load_taken_o,
  input  logic                   rewind_i,
  output logic                   dead_pending_o,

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
    logic      device;
    logic      dead;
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
  logic dead_hold_q, dead_hold_d;
  logic dead_start;
  word_t dead_addr_q;
  size_e dead_size_q;
  logic dead_pending;

  logic [AhbPtrW-1:0] ahb_count_q;
  assign ahb_full = (ahb_count_q == AhbPtrW'(AhbDepth));

  // A read held on the port since before the dead reads came is still offered
  assign reg_load = issue_valid_i && (issue_target_i == TGT_REG) && !reg_hold_drain_q;
  assign ahb_load = issue_valid_i && (issue_target_i == TGT_AHB) && !ahb_full &&
      !ahb_hold_drain_q && !dead_hold_q && (issue_hold_q || !dead_pending);
  assign reg_drain = sb_drain_i.valid && (sb_drain_i.target == TGT_REG) && !reg_load;
  assign ahb_drain = sb_drain_i.valid && (sb_drain_i.target == TGT_AHB) && !ahb_load &&
      !ahb_full && !dead_hold_q;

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
    if (dead_hold_q) begin
      ahb_req_o.valid = 1'b1;
      ahb_req_o.addr  = dead_addr_q;
      ahb_req_o.size  = dead_size_q;
    end else if (ahb_load) begin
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
  assign issue_hold_d = (reg_load && !reg_ready_i) || (ahb_load && !ahb_ready_i && !dead_start);

  // A memory read voided while it is offered and not taken keeps its offer
  assign dead_start = rewind_i && ahb_load && !issue_device_i && !ahb_ready_i;
  assign dead_hold_d = dead_start || (dead_hold_q && !ahb_ready_i);

  // Copy mismatches of the triplicated registers
  logic reg_hold_drain_mismatch;
  logic ahb_hold_drain_mismatch;
  logic issue_hold_mismatch;
  logic issue_hold_slot_mismatch;
  logic dead_hold_mismatch;
  logic dead_offer_mismatch;
  logic [AhbDepth-1:0] entry_mismatch;
  logic ahb_wr_mismatch;
  logic ahb_rd_mismatch;
  logic reg_pend_mismatch;
  logic reg_pend_slot_mismatch;

  assign tmr_mismatch_o = |{reg_hold_drain_mismatch, ahb_hold_drain_mismatch, issue_hold_mismatch,
                            issue_hold_slot_mismatch, dead_hold_mismatch, dead_offer_mismatch,
                            entry_mismatch, ahb_wr_mismatch, ahb_rd_mismatch, reg_pend_mismatch,
                            reg_pend_slot_mismatch};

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

  dor_tmr_reg #(
    .Width     ($bits(dead_hold_q)),
    .ResetValue(1'b0)
  ) u_dead_hold (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (dead_hold_d),
    .q_o       (dead_hold_q),
    .mismatch_o(dead_hold_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(dead_addr_q) + $bits(dead_size_q)),
    .ResetValue('0)
  ) u_dead_offer (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (dead_start),
    .d_i       ({issue_addr_i, issue_size_i}),
    .q_o       ({dead_addr_q, dead_size_q}),
    .mismatch_o(dead_offer_mismatch)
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
  ahb_tag_t [AhbDepth-1:0] ahb_fifo_q, ahb_fifo_d;
  logic     [ AhbPtrW-1:0] ahb_rd_q;
  logic     [ AhbPtrW-1:0] ahb_wr_q;
  // The pop reads only some fields
  // verilator lint_off UNUSEDSIGNAL
  ahb_tag_t                ahb_first;
  // verilator lint_on UNUSEDSIGNAL

  assign ahb_count_q = ahb_wr_q - ahb_rd_q;

  // Responses to requests made before a reset of this unit are ignored
  logic ahb_rsp_valid;
  assign ahb_rsp_valid = ahb_rsp_valid_i && (ahb_count_q != '0);
  assign ahb_first = ahb_fifo_q[ahb_rd_q[AhbPtrW-2:0]];

  // A read taken in the rewind cycle is pushed dead. An entry popped in that cycle is answered
  // as usual, because the pop reads the entry before the rewind marks it.
  ahb_tag_t ahb_push;
  always_comb begin
    ahb_push = '0;
    if (dead_hold_q) begin
      ahb_push.load = 1'b1;
      ahb_push.dead = 1'b1;
    end else if (ahb_load) begin
      ahb_push.load = 1'b1;
      ahb_push.device = issue_device_i;
      ahb_push.dead = rewind_i && !issue_device_i;
      ahb_push.slot = issue_slot_i;
    end
  end

  // A second rewind marks again and never clears a flag
  always_comb begin
    for (int i = 0; i < AhbDepth; i++) begin
      ahb_fifo_d[i] = ahb_fifo_q[i];
      if (rewind_i && ahb_fifo_q[i].load && !ahb_fifo_q[i].device) begin
        ahb_fifo_d[i].dead = 1'b1;
      end
      if (ahb_accept && (ahb_wr_q[AhbPtrW-2:0] == (AhbPtrW - 1)'(i))) begin
        ahb_fifo_d[i] = ahb_push;
      end
    end
  end

  // Dead reads still owed
  logic [AhbDepth-1:0] entry_dead;
  logic [AhbDepth-1:0][AhbPtrW-2:0] entry_offset;
  always_comb begin
    for (int i = 0; i < AhbDepth; i++) begin
      entry_offset[i] = (AhbPtrW - 1)'(i) - ahb_rd_q[AhbPtrW-2:0];
      entry_dead[i] = ahb_fifo_q[i].dead && (AhbPtrW'(entry_offset[i]) < ahb_count_q);
    end
  end
  assign dead_pending = dead_hold_q || (entry_dead != '0);
  assign dead_pending_o = dead_pending;

  for (genvar i = 0; i < AhbDepth; i++) begin : g_ahb_fifo
    dor_tmr_reg #(
      .Width     ($bits(ahb_tag_t)),
      .ResetValue('0)
    ) u_entry (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (ahb_fifo_d[i]),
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

  assign ahb_done_o = ahb_rsp_valid && ahb_first.load && !ahb_first.dead;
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
  `DOR_COVER(DeadOfferHeld_C, dead_hold_q)
  `DOR_COVER(DeadTakenInRewind_C, rewind_i && ahb_load && ahb_ready_i && !issue_device_i)
  `DOR_COVER(DeadAnswerDropped_C, ahb_rsp_valid && ahb_first.load && ahb_first.dead)
  `DOR_ASSERT(NoReadBehindDead_A,
              (ahb_load && !issue_hold_q) |-> !dead_pending)
  `DOR_ASSERT(DeadOfferStays_A, dead_hold_q |-> ahb_req_o.valid && !ahb_req_o.write)
  `DOR_ASSERT(AhbFifoBounded_A, ahb_count_q <= AhbPtrW'(AhbDepth))
  `DOR_ASSERT(RegRspOnTime_A, reg_pend_q |-> reg_rsp_valid_i)
  `DOR_ASSERT(RegOfferHeld_A, (reg_req_o.valid && !reg_ready_i) |=> reg_req_o.valid)
  `DOR_ASSERT(AhbOfferHeld_A, (ahb_req_o.valid && !ahb_ready_i) |=> $stable(ahb_req_o))
  `DOR_ASSERT(OneDrainTarget_A, $onehot0({itcm_drain_req_o.valid, dtcm_drain_req_o.valid,
                                          reg_drain, ahb_drain}))

endmodule
