// Epoch store buffer. Stores wait here in program order until they are released, and then
// drain in order through a one-entry output stage. Loads compare every entry by word and byte
// lane in their request cycle, and a load that finds any gets the youngest matching bytes,
// corrected, two cycles later.
// Every entry's address, strobes and tag are voted from three copies, so one upset changes no
// decision. An entry with an uncorrectable word is blocked and reported.
`include "dor_assert.svh"

module dor_store_buffer
  import dor_pkg::*;
  import dor_epoch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  sb_push_t              push_i,
  output logic                  full_o,
  output logic     [SbPtrW-1:0] free_o,

  // Only the tag and store flag of the retire bundle, and the tag of a release, are used. The
  // retire tag is the epoch controller's own count, not the core's.
  // verilator lint_off UNUSEDSIGNAL
  input retire_t  retire_i,
  input release_t release_i,
  // verilator lint_on UNUSEDSIGNAL
  input kill_t    kill_i,
  input rewind_t  rewind_i,

  input  logic                    lookup_valid_i,
  input  logic    [WordAddrW-1:0] lookup_waddr_i,
  output logic                    fwd_wait_o,
  output sb_fwd_t                 fwd_o,

  output sb_drain_t drain_o,
  input  logic      drain_accept_i,

  output logic [SbDepth-1:0] device_o,
  output logic [SbDepth-1:0] device_unreleased_o,
  output logic [SbDepth-1:0] leave_o,
  output logic [ SbPtrW-1:0] released_pending_o,
  output logic               empty_o,

  output err_event_t err_commit_o,
  output err_event_t err_uncommit_o,
  output logic       tmr_mismatch_o
);

  typedef logic [SbIdxW-1:0] idx_t;

  typedef struct packed {
    word_t              data;
    logic [TcmEccW-1:0] check;
  } code_t;

  // Entries
  logic [SbDepth-1:0] valid_q, valid_d;
  logic [SbDepth-1:0] retired_q, retired_d;
  logic [SbDepth-1:0] released_q, released_d;
  logic [SbDepth-1:0] bad_q, bad_d;
  sb_meta_t [SbDepth-1:0]              meta_q;
  word_t    [SbDepth-1:0]              data_q;
  logic     [SbDepth-1:0][TcmEccW-1:0] check_q;
  logic [SbPtrW-1:0] head_q, head_d;
  logic [SbPtrW-1:0] tail_q, tail_d;
  logic [SbPtrW-1:0] count;

  assign count   = tail_q - head_q;
  assign full_o  = (count == SbPtrW'(SbDepth));
  assign free_o  = SbPtrW'(SbDepth) - count;
  assign empty_o = (count == '0);

  // Push
  logic               push;
  idx_t               tail_idx;
  logic [TcmEccW-1:0] push_check;

  assign push = push_i.valid && !full_o;
  assign tail_idx = tail_q[SbIdxW-1:0];

  dor_secded_enc u_push_enc (
    .data_i (push_i.wdata),
    .check_o(push_check)
  );

  always_ff @(posedge clk_i) begin
    if (push) begin
      data_q[tail_idx]  <= push_i.wdata;
      check_q[tail_idx] <= push_check;
    end
  end

  // Copy mismatches of the triplicated registers
  logic [SbDepth-1:0] meta_mismatch;
  logic commit_tag_mismatch;
  logic ostage_valid_mismatch;
  logic ostage_mismatch;
  logic lk_valid_mismatch;
  logic lk_hit_mismatch;
  logic lk_idx_mismatch;
  logic fwd_valid_mismatch;
  logic fwd_mask_mismatch;
  logic fwd_code_mismatch;
  logic valid_mismatch;
  logic retired_mismatch;
  logic released_mismatch;
  logic bad_mismatch;
  logic committed_mismatch;
  logic head_mismatch;
  logic tail_mismatch;
  logic err_commit_valid_mismatch;
  logic err_uncommit_valid_mismatch;

  // Entry meta, triplicated
  // Every decision reads the tag, address or strobes of every entry in every cycle, and a
  // check bit would settle later than the bit it guards. A vote of two stable copies does not
  // glitch, so a late upset of one copy is harmless even in its own cycle.
  for (genvar i = 0; i < SbDepth; i++) begin : g_entry
    dor_tmr_reg #(
      .Width     ($bits(sb_meta_t)),
      .ResetValue('0)
    ) u_meta (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (push && (tail_idx == idx_t'(i))),
      .d_i       (push_i.meta),
      .q_o       (meta_q[i]),
      .mismatch_o(meta_mismatch[i])
    );
  end

  // Retire, squash and release
  logic [SbDepth-1:0] retiring;
  logic [SbDepth-1:0] squash;
  logic [SbDepth-1:0] releasing;
  logic [ SbPtrW-1:0] squash_count;

  // Stores retire in order, so a retiring store takes the oldest unretired entry, and only
  // when that entry's tag is the retire tag. The entry tag is the core's, and no compare has
  // seen it yet. An entry whose tag an upset in the core moved never retires this way, so no
  // release reaches it before the lockstep mismatch rolls it back.
  logic [SbDepth-1:0] older_live;
  logic [SbDepth-1:0] retire_next;

  always_comb begin
    for (int i = 0; i < SbDepth; i++) begin
      idx_t older;
      older = idx_t'(i - 1);
      older_live[i] = (idx_t'(i) != head_q[SbIdxW-1:0]) && valid_q[older];
      retire_next[i] = valid_q[i] && !retired_q[i] && (!older_live[i] || retired_q[older]);
    end
  end

  always_comb begin
    for (int i = 0; i < SbDepth; i++) begin
      retiring[i] = retire_next[i] && retire_i.valid && retire_i.store &&
          (meta_q[i].tag == retire_i.tag);
      squash[i] = valid_q[i] && !released_q[i] &&
          ((kill_i.valid && !retired_q[i] && !retiring[i] &&
            tag_ge(meta_q[i].tag, kill_i.tag)) ||
          (rewind_i.valid && (rewind_i.rollback || tag_ge(meta_q[i].tag, rewind_i.tag))));
      releasing[i] = valid_q[i] && retired_q[i] && !released_q[i] && release_i.valid &&
          tag_ge(release_i.tag, meta_q[i].tag);
    end
  end

  always_comb begin
    squash_count = '0;
    for (int i = 0; i < SbDepth; i++) begin
      squash_count = squash_count + SbPtrW'(squash[i]);
    end
  end

  // Last committed tag, kept apart from the released flags. Reset leaves it just before tag 0.
  tag_t commit_tag_q;

  dor_tmr_reg #(
    .Width     ($bits(commit_tag_q)),
    .ResetValue('1)
  ) u_commit_tag (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (release_i.valid),
    .d_i       (release_i.tag),
    .q_o       (commit_tag_q),
    .mismatch_o(commit_tag_mismatch)
  );

  // An entry keeps the result once its tag is at or before the last committed tag. The
  // compare is modulo the tag space, so a released store that waits behind a slow target while
  // later releases move the committed tag half the tag space on would otherwise look early.
  logic [SbDepth-1:0] committed_q;
  logic [SbDepth-1:0] committed_d;
  logic [SbDepth-1:0] covered;

  always_comb begin
    for (int i = 0; i < SbDepth; i++) begin
      covered[i] = valid_q[i] && tag_ge(commit_tag_q, meta_q[i].tag);
    end
  end

  // Drain candidate: the head, or the entry behind the one in the output stage
  logic ostage_valid_q, ostage_valid_d;
  sb_stage_t ostage_q, ostage_d;
  logic [SbPtrW-1:0] cand_ptr;
  idx_t              cand_idx;
  logic              cand_ready;
  logic              cand_bad;
  logic              ostage_load;
  logic              cand_early;
  idx_t              head_idx;

  assign head_idx = head_q[SbIdxW-1:0];
  assign cand_ptr = ostage_valid_q ? head_q + SbPtrW'(1) : head_q;
  assign cand_idx = cand_ptr[SbIdxW-1:0];
  assign cand_ready = (cand_ptr != tail_q) && valid_q[cand_idx] && released_q[cand_idx] &&
      !bad_q[cand_idx];

  assign cand_early = !committed_q[cand_idx] && !tag_ge(commit_tag_q, meta_q[cand_idx].tag);
  assign cand_bad = cand_ready && cand_early;
  assign ostage_load = cand_ready && !cand_bad && (!ostage_valid_q || drain_accept_i);

  always_comb begin
    ostage_valid_d = ostage_valid_q;
    ostage_d = ostage_q;
    if (drain_accept_i) begin
      ostage_valid_d = 1'b0;
    end
    if (ostage_load) begin
      ostage_valid_d  = 1'b1;
      ostage_d.target = meta_q[cand_idx].target;
      ostage_d.addr   = {meta_q[cand_idx].waddr, meta_q[cand_idx].offset};
      ostage_d.size   = meta_q[cand_idx].size;
      ostage_d.strb   = meta_q[cand_idx].strb;
      ostage_d.wdata  = data_q[cand_idx];
      ostage_d.check  = check_q[cand_idx];
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(ostage_valid_q)),
    .ResetValue(1'b0)
  ) u_ostage_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ostage_valid_d),
    .q_o       (ostage_valid_q),
    .mismatch_o(ostage_valid_mismatch)
  );

  // The released store waits here until a port takes it. The word is taken raw and decoded
  // after the vote, because a data bit that flips late in the load cycle can pass a decoder in
  // front of the stage uncorrected. Each copy then catches the old or the new bit, and the
  // voted word is off by one bit at most.
  dor_tmr_reg #(
    .Width     ($bits(sb_stage_t)),
    .ResetValue('0)
  ) u_ostage (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ostage_d),
    .q_o       (ostage_q),
    .mismatch_o(ostage_mismatch)
  );

  word_t drain_wdata;
  logic  drain_single;
  logic  drain_double;

  dor_secded_dec u_drain_dec (
    .data_i  (ostage_q.wdata),
    .check_i (ostage_q.check),
    .data_o  (drain_wdata),
    .single_o(drain_single),
    .double_o(drain_double)
  );

  // An uncorrectable word stays in the stage and blocks the drain
  always_comb begin
    drain_o = '0;
    drain_o.valid = ostage_valid_q && !drain_double;
    drain_o.target = ostage_q.target;
    drain_o.addr = ostage_q.addr;
    drain_o.size = ostage_q.size;
    drain_o.strb = ostage_q.strb;
    drain_o.wdata = drain_wdata;
  end

  // Lookup, first cycle: youngest hit per byte lane
  logic [NumLanes-1:0] lane_hit;
  idx_t [NumLanes-1:0] lane_idx;
  logic                lk_valid_q;
  logic [NumLanes-1:0] lk_hit_q;
  idx_t [NumLanes-1:0] lk_idx_q;
  logic [ SbDepth-1:0] younger_half;

  // Entries below the tail index are younger than those at or above it
  always_comb begin
    for (int i = 0; i < SbDepth; i++) begin
      younger_half[i] = (idx_t'(i) < tail_idx);
    end
  end

  always_comb begin
    logic [SbDepth-1:0] hits;
    logic [SbDepth-1:0] young_hits;
    for (int l = 0; l < NumLanes; l++) begin
      for (int i = 0; i < SbDepth; i++) begin
        hits[i] = valid_q[i] && meta_q[i].strb[l] && (meta_q[i].waddr == lookup_waddr_i);
      end
      young_hits  = hits & younger_half;
      lane_hit[l] = |hits;
      lane_idx[l] = '0;
      for (int i = 0; i < SbDepth; i++) begin
        if ((young_hits == '0) ? hits[i] : young_hits[i]) begin
          lane_idx[l] = idx_t'(i);
        end
      end
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(lk_valid_q)),
    .ResetValue(1'b0)
  ) u_lk_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (lookup_valid_i),
    .q_o       (lk_valid_q),
    .mismatch_o(lk_valid_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(lk_hit_q)),
    .ResetValue('0)
  ) u_lk_hit (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (lookup_valid_i),
    .d_i       (lane_hit),
    .q_o       (lk_hit_q),
    .mismatch_o(lk_hit_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(lk_idx_q)),
    .ResetValue('0)
  ) u_lk_idx (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (lookup_valid_i),
    .d_i       (lane_idx),
    .q_o       (lk_idx_q),
    .mismatch_o(lk_idx_mismatch)
  );

  // Lookup, second cycle: take the selected words raw
  // The words are voted before they are decoded, for the reason given at the output stage.
  code_t [NumLanes-1:0] fwd_code_d;
  code_t [NumLanes-1:0] fwd_code_q;
  logic                 fwd_valid_q;
  logic  [NumLanes-1:0] fwd_mask_q;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      fwd_code_d[l].data  = data_q[lk_idx_q[l]];
      fwd_code_d[l].check = check_q[lk_idx_q[l]];
    end
  end

  assign fwd_wait_o = lk_valid_q && (lk_hit_q != '0);

  dor_tmr_reg #(
    .Width     ($bits(fwd_valid_q)),
    .ResetValue(1'b0)
  ) u_fwd_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (fwd_wait_o),
    .q_o       (fwd_valid_q),
    .mismatch_o(fwd_valid_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(fwd_mask_q)),
    .ResetValue('0)
  ) u_fwd_mask (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (fwd_wait_o),
    .d_i       (lk_hit_q),
    .q_o       (fwd_mask_q),
    .mismatch_o(fwd_mask_mismatch)
  );

  // Lanes without a hit take whatever word their index names, which may never have been written
  dor_tmr_reg #(
    .Width     ($bits(fwd_code_q)),
    .ResetValue('0),
    .CheckKnown(1'b0)
  ) u_fwd_code (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (fwd_wait_o),
    .d_i       (fwd_code_d),
    .q_o       (fwd_code_q),
    .mismatch_o(fwd_code_mismatch)
  );

  // Word address of the load, for the error detail only
  logic [WordAddrW-1:0] lk_waddr_q;
  logic [WordAddrW-1:0] fwd_waddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_waddr_q  <= '0;
      fwd_waddr_q <= '0;
    end else begin
      lk_waddr_q  <= lookup_waddr_i;
      fwd_waddr_q <= lk_waddr_q;
    end
  end

  // Lookup, third cycle: correct the voted words
  word_t [NumLanes-1:0] fwd_word;
  logic  [NumLanes-1:0] fwd_single;
  logic  [NumLanes-1:0] fwd_double;

  for (genvar l = 0; l < NumLanes; l++) begin : g_fwd_dec
    dor_secded_dec u_fwd_dec (
      .data_i  (fwd_code_q[l].data),
      .check_i (fwd_code_q[l].check),
      .data_o  (fwd_word[l]),
      .single_o(fwd_single[l]),
      .double_o(fwd_double[l])
    );
  end

  // An uncorrectable word marks no entry. The load waits for the flush of the rollback that the
  // unreleased-entry error starts, and a released entry is stopped at the output stage.
  always_comb begin
    fwd_o = '0;
    fwd_o.valid = fwd_valid_q;
    fwd_o.mask = fwd_mask_q;
    fwd_o.err = fwd_valid_q && ((fwd_mask_q & fwd_double) != '0);
    for (int l = 0; l < NumLanes; l++) begin
      fwd_o.data[8*l+:8] = fwd_word[l][8*l+:8];
    end
  end

  // Entry state
  logic [SbDepth-1:0] drained;

  // Entries found bad at the drain, always released ones
  logic [SbDepth-1:0] bad_mark;

  always_comb begin
    bad_mark = '0;
    if (cand_bad) begin
      bad_mark[cand_idx] = 1'b1;
    end
    if (ostage_valid_q && drain_double) begin
      bad_mark[head_idx] = 1'b1;
    end
  end

  always_comb begin
    drained = '0;
    if (drain_accept_i) begin
      drained[head_idx] = 1'b1;
    end
    leave_o = squash | drained;

    valid_d = valid_q & ~leave_o;
    retired_d = retired_q | retiring;
    released_d = released_q | releasing;
    bad_d = (bad_q | bad_mark) & valid_d;
    committed_d = (committed_q | covered) & valid_d;

    if (push) begin
      valid_d[tail_idx] = 1'b1;
      retired_d[tail_idx] = 1'b0;
      released_d[tail_idx] = 1'b0;
      bad_d[tail_idx] = 1'b0;
      committed_d[tail_idx] = 1'b0;
    end

    head_d = head_q + SbPtrW'(drain_accept_i);
    tail_d = tail_q - squash_count + SbPtrW'(push);
  end

  // The flags and pointers decide what drains and when, and no check covers them
  dor_tmr_reg #(
    .Width     ($bits(valid_q)),
    .ResetValue('0)
  ) u_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (valid_d),
    .q_o       (valid_q),
    .mismatch_o(valid_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(retired_q)),
    .ResetValue('0)
  ) u_retired (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (retired_d),
    .q_o       (retired_q),
    .mismatch_o(retired_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(released_q)),
    .ResetValue('0)
  ) u_released (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (released_d),
    .q_o       (released_q),
    .mismatch_o(released_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(bad_q)),
    .ResetValue('0)
  ) u_bad (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (bad_d),
    .q_o       (bad_q),
    .mismatch_o(bad_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(committed_q)),
    .ResetValue('0)
  ) u_committed (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (committed_d),
    .q_o       (committed_q),
    .mismatch_o(committed_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(head_q)),
    .ResetValue('0)
  ) u_head (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (head_d),
    .q_o       (head_q),
    .mismatch_o(head_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(tail_q)),
    .ResetValue('0)
  ) u_tail (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (tail_d),
    .q_o       (tail_q),
    .mismatch_o(tail_mismatch)
  );

  // Status
  always_comb begin
    released_pending_o = '0;
    for (int i = 0; i < SbDepth; i++) begin
      device_o[i] = valid_q[i] && meta_q[i].device;
      released_pending_o = released_pending_o + SbPtrW'(valid_q[i] && released_q[i]);
    end
    device_unreleased_o = device_o & ~released_q;
  end

  // Check errors
  // Only released entries are marked bad, and a released store cannot be undone, so a newly bad
  // entry is reset class. An uncorrectable forward may come from an unreleased entry, which the
  // rollback removes.
  logic       [SbDepth-1:0] new_bad;
  err_event_t               err_commit_d;
  err_event_t               err_uncommit_d;

  // Taken from the marks ahead of the valid mask, which keeps the kill out of the event's path. A
  // marked entry is released, so no squash clears it, and it is not on a port in that cycle.
  assign new_bad = bad_mark & ~bad_q;

  always_comb begin
    err_commit_d = '0;
    for (int i = SbDepth - 1; i >= 0; i--) begin
      if (new_bad[i]) begin
        err_commit_d.valid  = 1'b1;
        err_commit_d.detail = {meta_q[i].waddr, 2'b00};
        err_commit_d.parity = err_parity({meta_q[i].waddr, 2'b00});
      end
    end
    err_uncommit_d = '0;
    if (fwd_o.err) begin
      err_uncommit_d.valid  = 1'b1;
      err_uncommit_d.detail = {fwd_waddr_q, 2'b00};
      err_uncommit_d.parity = err_parity({fwd_waddr_q, 2'b00});
    end
  end

  // A flipped valid bit would report an error that never happened, so only the valid bits
  // are triplicated. The detail is read only with a valid event.
  logic  err_commit_valid;
  logic  err_uncommit_valid;
  word_t err_commit_detail_q;
  word_t err_uncommit_detail_q;
  logic  err_commit_parity_q;
  logic  err_uncommit_parity_q;

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_err_commit_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (err_commit_d.valid),
    .q_o       (err_commit_valid),
    .mismatch_o(err_commit_valid_mismatch)
  );

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_err_uncommit_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (err_uncommit_d.valid),
    .q_o       (err_uncommit_valid),
    .mismatch_o(err_uncommit_valid_mismatch)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_commit_detail_q   <= '0;
      err_uncommit_detail_q <= '0;
      err_commit_parity_q   <= 1'b0;
      err_uncommit_parity_q <= 1'b0;
    end else begin
      err_commit_detail_q   <= err_commit_d.detail;
      err_uncommit_detail_q <= err_uncommit_d.detail;
      err_commit_parity_q   <= err_commit_d.parity;
      err_uncommit_parity_q <= err_uncommit_d.parity;
    end
  end

  assign err_commit_o = '{
          valid: err_commit_valid,
          detail: err_commit_detail_q,
          parity: err_commit_parity_q
      };
  assign err_uncommit_o = '{
          valid: err_uncommit_valid,
          detail: err_uncommit_detail_q,
          parity: err_uncommit_parity_q
      };

  assign tmr_mismatch_o = |{meta_mismatch, commit_tag_mismatch, ostage_valid_mismatch,
                            ostage_mismatch, lk_valid_mismatch, lk_hit_mismatch, lk_idx_mismatch,
                            fwd_valid_mismatch, fwd_mask_mismatch, fwd_code_mismatch,
                            valid_mismatch, retired_mismatch, released_mismatch, bad_mismatch,
                            committed_mismatch, head_mismatch, tail_mismatch,
                            err_commit_valid_mismatch, err_uncommit_valid_mismatch};

  // Squashed entries must be the youngest ones
  logic [SbDepth-1:0] squash_expected;
  always_comb begin
    idx_t distance;
    for (int i = 0; i < SbDepth; i++) begin
      distance = idx_t'(i) - tail_idx;
      squash_expected[i] = ({1'b0, distance} >= SbPtrW'(SbDepth) - squash_count) &&
          (squash_count != '0);
    end
  end


  // Assertions
  `DOR_COVER(DrainCorrected_C, ostage_valid_q && drain_single)
  `DOR_COVER(DrainUncorrectable_C, ostage_valid_q && drain_double)
  `DOR_COVER(ForwardCorrected_C, fwd_valid_q && |(fwd_mask_q & fwd_single))
  `DOR_COVER(ForwardUncorrectable_C, fwd_o.err)
  `DOR_ASSERT(CountBounded_A, count <= SbPtrW'(SbDepth))
  `DOR_ASSERT(PushNotFull_A, push_i.valid |-> !full_o)
  `DOR_ASSERT(ReleasedRetired_A, (valid_q & released_q & ~retired_q) == '0)
  `DOR_ASSERT(BadOnlyReleased_A, (valid_q & bad_q & ~released_q) == '0)
  `DOR_ASSERT(MarkStaysValid_A, (bad_mark & ~valid_d) == '0)
  `DOR_ASSERT(DrainReleased_A, drain_o.valid |-> valid_q[head_idx] && released_q[head_idx])
  `DOR_ASSERT(DrainCommitted_A, drain_o.valid |-> committed_q[head_idx])
  `DOR_ASSERT(DrainOnlyOffered_A, drain_accept_i |-> drain_o.valid)
  `DOR_ASSERT(DrainIsHead_A, drain_o.valid |-> (drain_o.addr[XLEN-1:2] == meta_q[head_idx].waddr))
  `DOR_ASSERT(SquashUnreleased_A, (squash & released_q) == '0)
  `DOR_ASSERT(SquashYoungest_A, (squash & valid_q) == (squash_expected & valid_q))
  `DOR_ASSERT(ValidMatchesPointers_A, $countones(valid_q) == int'(count))
  `DOR_ASSERT_KNOWN(DrainValidKnown_A, drain_o.valid)

endmodule
