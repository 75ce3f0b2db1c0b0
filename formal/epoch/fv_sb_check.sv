// Store buffer properties against a reference FIFO of accepted stores
`include "fv_epoch_prop.svh"

module fv_sb_check
  import dor_pkg::*;
  import dor_epoch_pkg::*;
#(
  // Entry codes stay intact only without fault injection, which the unit tests use
  parameter bit CheckIntact = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,

  input sb_push_t                 push_i,
  input logic                     full_o,
  input logic      [SbPtrW-1:0]   free_o,
  input logic                     empty_o,
  // verilator lint_off UNUSEDSIGNAL
  input retire_t                  retire_i,
  input release_t                 release_i,
  // verilator lint_on UNUSEDSIGNAL
  input kill_t                    kill_i,
  input rewind_t                  rewind_i,
  input sb_drain_t                drain_o,
  input logic                     drain_accept_i,

  // Buffer state
  input logic     [ SbPtrW-1:0]              head_q,
  input logic     [ SbPtrW-1:0]              tail_q,
  input logic     [SbDepth-1:0]              valid_q,
  input logic     [SbDepth-1:0]              retired_q,
  input logic     [SbDepth-1:0]              released_q,
  input logic     [SbDepth-1:0]              bad_q,
  input sb_meta_t [SbDepth-1:0]              meta_q,
  input word_t    [SbDepth-1:0]              data_q,
  input logic     [SbDepth-1:0][TcmEccW-1:0] check_q,
  input tag_t                                commit_tag_q,
  input logic     [SbDepth-1:0]              committed_q,
  input logic                                ostage_valid_q,
  input sb_stage_t                           ostage_q
);

  typedef logic [SbIdxW-1:0] idx_t;

  // Reference entries in program order
  logic     [SbDepth-1:0] ref_valid_q;
  logic     [SbDepth-1:0] ref_retired_q;
  logic     [SbDepth-1:0] ref_released_q;
  sb_meta_t [SbDepth-1:0] ref_meta_q;
  word_t    [SbDepth-1:0] ref_data_q;
  logic [SbPtrW-1:0] ref_head_q;
  logic [SbPtrW-1:0] ref_tail_q;
  logic [SbPtrW-1:0] ref_count;

  assign ref_count = ref_tail_q - ref_head_q;

  // Accepted, retired, released and squashed this cycle
  logic               accept;
  logic [SbDepth-1:0] retiring;
  logic [SbDepth-1:0] releasing;
  logic [SbDepth-1:0] squash;
  logic [ SbPtrW-1:0] squash_count;
  logic [SbDepth-1:0] young_end;

  assign accept = push_i.valid && (ref_count != SbPtrW'(SbDepth));

  always_comb begin
    idx_t age;
    squash_count = '0;
    for (int i = 0; i < SbDepth; i++) begin
      retiring[i] = ref_valid_q[i] && retire_i.valid && retire_i.store &&
          (ref_meta_q[i].tag == retire_i.tag);
      releasing[i] = ref_valid_q[i] && release_i.valid && tag_ge(release_i.tag, ref_meta_q[i].tag);
      squash[i] = ref_valid_q[i] && !ref_released_q[i] &&
          ((kill_i.valid && !ref_retired_q[i] && !retiring[i] &&
            tag_ge(ref_meta_q[i].tag, kill_i.tag)) ||
           (rewind_i.valid && (rewind_i.rollback || tag_ge(ref_meta_q[i].tag, rewind_i.tag))));
      squash_count = squash_count + SbPtrW'(squash[i]);
    end
    for (int i = 0; i < SbDepth; i++) begin
      age = idx_t'(i) - ref_head_q[SbIdxW-1:0];
      young_end[i] = ref_valid_q[i] && ({1'b0, age} >= ref_count - squash_count);
    end
  end

  // Drain at the head
  idx_t  head_idx;
  word_t head_addr;
  logic  drain_match;

  assign head_idx = ref_head_q[SbIdxW-1:0];
  assign head_addr = {ref_meta_q[head_idx].waddr, ref_meta_q[head_idx].offset};
  assign drain_match = (drain_o.addr == head_addr) &&
      (drain_o.strb == ref_meta_q[head_idx].strb) &&
      (drain_o.size == ref_meta_q[head_idx].size) &&
      (drain_o.target == ref_meta_q[head_idx].target) &&
      (drain_o.wdata == ref_data_q[head_idx]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= '0;
      ref_retired_q <= '0;
      ref_released_q <= '0;
      ref_meta_q <= '0;
      ref_data_q <= '0;
      ref_head_q <= '0;
      ref_tail_q <= '0;
    end else begin
      ref_retired_q  <= ref_retired_q | retiring;
      ref_released_q <= ref_released_q | releasing;
      ref_valid_q    <= ref_valid_q & ~squash;
      ref_tail_q     <= ref_tail_q - squash_count + SbPtrW'(accept);
      if (drain_accept_i) begin
        ref_valid_q[head_idx] <= 1'b0;
        ref_head_q <= ref_head_q + SbPtrW'(1);
      end
      if (accept) begin
        ref_valid_q[idx_t'(ref_tail_q - squash_count)] <= 1'b1;
        ref_retired_q[idx_t'(ref_tail_q - squash_count)] <= 1'b0;
        ref_released_q[idx_t'(ref_tail_q - squash_count)] <= 1'b0;
        ref_meta_q[idx_t'(ref_tail_q - squash_count)] <= push_i.meta;
        ref_data_q[idx_t'(ref_tail_q - squash_count)] <= push_i.wdata;
      end
    end
  end

  // Only released stores drain, each exactly once, in order and unchanged
  `FV_CHECK(SbDrainReleased_P, !drain_accept_i || (ref_valid_q[head_idx] && ref_released_q[head_idx]))
  `FV_CHECK(SbStageReleased_P, !drain_o.valid ||
            (ref_valid_q[head_idx] && ref_released_q[head_idx]))
  `FV_CHECK(SbDrainInOrder_P, !drain_o.valid || (ref_valid_q[head_idx] && drain_match))

  // Squash takes exactly the youngest unreleased entries
  `FV_CHECK(SbSquashYoungest_P, squash == young_end)

  // Occupancy agrees with the reference
  `FV_CHECK(SbFree_P, free_o == SbPtrW'(SbDepth) - ref_count)
  `FV_CHECK(SbFull_P, full_o == (ref_count == SbPtrW'(SbDepth)))
  `FV_CHECK(SbEmpty_P, empty_o == (ref_count == '0))

  // Buffer state against the reference, for the induction
  logic [SbDepth-1:0] in_window;
  logic [SbDepth-1:0] entry_intact;
  logic [SbDepth-1:0] entry_same;
  logic [SbDepth-1:0] entry_ordered;
  logic [SbDepth-1:0] entry_committed;
  logic [SbDepth-1:0] entry_marked;
  logic [SbDepth-1:0][TcmEccW-1:0] entry_check;

  for (genvar i = 0; i < SbDepth; i++) begin : g_entry
    dor_secded_enc u_entry_enc (
      .data_i (data_q[i]),
      .check_o(entry_check[i])
    );
  end

  always_comb begin
    idx_t age;
    idx_t older;
    for (int i = 0; i < SbDepth; i++) begin
      age = idx_t'(i) - ref_head_q[SbIdxW-1:0];
      older = idx_t'(i) - idx_t'(1);
      in_window[i] = ({1'b0, age} < ref_count);
      entry_intact[i] = !bad_q[i] && (check_q[i] == entry_check[i]);
      entry_same[i] = (meta_q[i] == ref_meta_q[i]) && (data_q[i] == ref_data_q[i]);
      entry_committed[i] = !ref_valid_q[i] || !ref_released_q[i] || committed_q[i] ||
          tag_ge(commit_tag_q, ref_meta_q[i].tag);
      entry_marked[i] = !ref_valid_q[i] || !entry_intact[i] || !committed_q[i] ||
          ref_released_q[i];
      // Released entries are retired, and neither is younger than an entry that is not
      entry_ordered[i] = !ref_valid_q[i] || (
          (ref_retired_q[i] || !ref_released_q[i]) &&
          ((age == '0) ||
           ((ref_released_q[older] || !ref_released_q[i]) &&
            (ref_retired_q[older] || !ref_retired_q[i]) &&
            (ref_released_q[older] || ((ref_meta_q[i].tag != ref_meta_q[older].tag) &&
                                       tag_ge(ref_meta_q[i].tag, ref_meta_q[older].tag))))));
    end
  end

  `FV_CHECK(SbCountBounded_P, ref_count <= SbPtrW'(SbDepth))
  `FV_CHECK(SbPointers_P, (head_q == ref_head_q) && (tail_q == ref_tail_q))
  `FV_CHECK(SbValidWindow_P, (valid_q == ref_valid_q) && (ref_valid_q == in_window))
  `FV_CHECK(SbFlags_P, ((released_q & valid_q) == (ref_released_q & ref_valid_q)) &&
            ((retired_q & valid_q) == (ref_retired_q & ref_valid_q)))
  `FV_CHECK(SbEntrySame_P, (valid_q & entry_intact & ~entry_same) == '0)

  // The output stage holds the head entry as it is stored
  idx_t stage_idx;

  assign stage_idx = head_q[SbIdxW-1:0];

  `FV_CHECK(SbStageSame_P, !ostage_valid_q || (valid_q[stage_idx] &&
            (ostage_q.addr == {meta_q[stage_idx].waddr, meta_q[stage_idx].offset}) &&
            (ostage_q.strb == meta_q[stage_idx].strb) && (ostage_q.size == meta_q[stage_idx].size) &&
            (ostage_q.target == meta_q[stage_idx].target) &&
            (ostage_q.wdata == data_q[stage_idx]) && (ostage_q.check == check_q[stage_idx])))
  `FV_CHECK(SbEntryOrder_P, &entry_ordered)

  // The drain never finds a released entry early, however far later releases have moved the
  // committed tag, and only released entries are marked as committed
  `FV_CHECK(SbEntryCommitted_P, &entry_committed)
  `FV_CHECK(SbMarkReleased_P, &entry_marked)

  if (CheckIntact) begin : g_intact
    `FV_CHECK(SbEntryIntact_P, (valid_q & ~entry_intact) == '0)
  end

endmodule
