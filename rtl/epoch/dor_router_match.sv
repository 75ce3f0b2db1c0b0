// Requests of the data router waiting for their compare. The match stream follows request
// order, so we pair each match with the oldest waiting request. A tag alone is not enough,
// because a killed request and its reissue share a tag and the stale match can arrive after
// the reissue. A request whose compare failed never gets a match, so one entry may be skipped.
`include "dor_assert.svh"

module dor_router_match
  import dor_pkg::*;
  import dor_epoch_pkg::*;
#(
  parameter  int unsigned MatchDepth = 8,
  localparam int unsigned SlotIdxW   = $clog2(NumLoadSlots)
) (
  input logic clk_i,
  input logic rst_ni,

  // Accepted request with a good address
  input logic                push_i,
  input tag_t                push_tag_i,
  input logic [SlotIdxW-1:0] push_slot_i,
  input logic                push_device_i,
  input logic                push_dead_i,

  input kill_t      kill_i,
  input logic       rewind_i,
  input tag_event_t match_i,

  output logic                full_o,
  output logic                hit_o,
  output logic [SlotIdxW-1:0] slot_o,
  output logic                tmr_mismatch_o
);

  localparam int unsigned MatchPtrW = $clog2(MatchDepth) + 1;

  typedef logic [SlotIdxW-1:0] slot_idx_t;

  typedef struct packed {
    tag_t      tag;
    slot_idx_t slot;
    logic      device;
    logic      dead;
  } match_wait_t;

  logic [MatchPtrW-1:0] match_rd_q, match_rd_d;
  logic [MatchPtrW-2:0] match_next_idx;
  logic [MatchPtrW-1:0] match_wr_q, match_wr_d;
  match_wait_t [MatchDepth-1:0] match_fifo_q, match_fifo_d;
  logic        [MatchPtrW-1:0] match_count;
  logic                        match_first;
  logic                        match_second;
  match_wait_t                 match_head;
  match_wait_t                 match_next;

  assign match_count = match_wr_q - match_rd_q;
  assign full_o = (match_count == MatchPtrW'(MatchDepth));
  assign match_head = match_fifo_q[match_rd_q[MatchPtrW-2:0]];
  assign match_next_idx = match_rd_q[MatchPtrW-2:0] + 1'b1;
  assign match_next = match_fifo_q[match_next_idx];

  // Copy mismatches of the triplicated registers
  logic match_stale_mismatch;
  logic [MatchDepth-1:0] entry_mismatch;
  logic match_rd_mismatch;
  logic match_wr_mismatch;

  assign tmr_mismatch_o = |{match_stale_mismatch, entry_mismatch, match_rd_mismatch,
                            match_wr_mismatch};

  // After a rewind every match is stale until the first new request is queued: the
  // checker's last request before its flush is compared before the restarted core can
  // issue again, so matches of the new requests always come after that push.
  logic match_stale_q;
  logic match_live;

  dor_tmr_reg #(
    .Width     ($bits(match_stale_q)),
    .ResetValue(1'b0)
  ) u_match_stale (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (rewind_i || push_i),
    .d_i       (rewind_i),
    .q_o       (match_stale_q),
    .mismatch_o(match_stale_mismatch)
  );

  assign match_live = match_i.valid && !match_stale_q && !rewind_i;

  assign match_first = match_live && (match_count != '0) && (match_head.tag == match_i.tag);
  assign match_second = match_live && !match_first && (match_count > MatchPtrW'(1)) &&
      (match_next.tag == match_i.tag);
  assign hit_o = (match_first && match_head.device && !match_head.dead) ||
      (match_second && match_next.device && !match_next.dead);
  assign slot_o = match_first ? match_head.slot : match_next.slot;

  always_comb begin
    match_fifo_d = match_fifo_q;
    match_rd_d   = match_rd_q;
    match_wr_d   = match_wr_q;
    if (match_first) begin
      match_rd_d = match_rd_q + MatchPtrW'(1);
    end else if (match_second) begin
      match_rd_d = match_rd_q + MatchPtrW'(2);
    end

    // Killed requests keep their place until their match drains. A rewind empties the
    // queue, because the lockstep stops matching from the flagged tag.
    for (int i = 0; i < MatchDepth; i++) begin
      if (kill_i.valid && tag_ge(match_fifo_q[i].tag, kill_i.tag)) begin
        match_fifo_d[i].dead = 1'b1;
      end
    end
    if (rewind_i) begin
      match_rd_d = match_wr_q;
    end

    if (push_i) begin
      match_fifo_d[match_wr_q[MatchPtrW-2:0]].tag = push_tag_i;
      match_fifo_d[match_wr_q[MatchPtrW-2:0]].slot = push_slot_i;
      match_fifo_d[match_wr_q[MatchPtrW-2:0]].device = push_device_i;
      match_fifo_d[match_wr_q[MatchPtrW-2:0]].dead = push_dead_i;
      match_wr_d = match_wr_q + MatchPtrW'(1);
    end
  end

  // Queue registers, triplicated
  // A flipped tag, slot or pointer pairs a match with the wrong load, which then reads a device
  // at the wrong time or never, so every bit is voted.
  for (genvar i = 0; i < MatchDepth; i++) begin : g_match_fifo
    dor_tmr_reg #(
      .Width     ($bits(match_wait_t)),
      .ResetValue('0)
    ) u_entry (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (match_fifo_d[i]),
      .q_o       (match_fifo_q[i]),
      .mismatch_o(entry_mismatch[i])
    );
  end

  dor_tmr_reg #(
    .Width     ($bits(match_rd_q)),
    .ResetValue('0)
  ) u_match_rd (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (match_rd_d),
    .q_o       (match_rd_q),
    .mismatch_o(match_rd_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(match_wr_q)),
    .ResetValue('0)
  ) u_match_wr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (match_wr_d),
    .q_o       (match_wr_q),
    .mismatch_o(match_wr_mismatch)
  );

  `DOR_COVER(StaleMatch_C, match_first && match_head.dead)
  `DOR_ASSERT(MatchPushNotFull_A, push_i |-> !full_o)
  `DOR_ASSERT(MatchFifoBounded_A, match_count <= MatchPtrW'(MatchDepth))
  `DOR_ASSERT(MatchExpected_A, match_live |-> (match_count != '0))

endmodule
