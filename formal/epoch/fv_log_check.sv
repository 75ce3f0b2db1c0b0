// Replay log properties against a reference list of logged device reads
`include "fv_epoch_prop.svh"

module fv_log_check
  import dor_pkg::*;
  import dor_epoch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input log_entry_t                append_i,
  input log_take_t                 take_i,
  input log_replay_t               replay_o,
  input logic                      replay_active_o,
  input logic        [LogPtrW-1:0] free_o,
  // verilator lint_off UNUSEDSIGNAL
  input release_t                  release_i,
  // verilator lint_on UNUSEDSIGNAL
  input rewind_t                   rewind_i,
  input tag_event_t                verified_i
);

  typedef logic [LogIdxW-1:0] idx_t;

  logic  [LogDepth-1:0] ref_verified_q;
  word_t [LogDepth-1:0] ref_addr_q;
  word_t [LogDepth-1:0] ref_data_q;
  logic  [LogDepth-1:0] ref_err_q;
  tag_t  [LogDepth-1:0] ref_tag_q;
  logic [LogPtrW-1:0] ref_head_q, ref_head_d;
  logic [LogPtrW-1:0] ref_replay_q, ref_replay_d;
  logic [LogPtrW-1:0] ref_tail_q;
  logic [LogPtrW-1:0] ref_count;
  logic [LogPtrW-1:0] dut_count;
  logic               ref_active;

  assign ref_count  = ref_tail_q - ref_head_q;
  assign dut_count  = LogPtrW'(LogDepth) - free_o;
  assign ref_active = (ref_replay_q != ref_tail_q);

  // Entry at the replay pointer
  idx_t replay_idx;
  logic take_hit;

  assign replay_idx = ref_replay_q[LogIdxW-1:0];
  assign take_hit = take_i.valid && ref_active && (take_i.addr == ref_addr_q[replay_idx]);

  // Release frees the leading entries up to the release tag
  logic [LogDepth-1:0] freeing;
  logic [LogDepth-1:0] verified_now;
  logic                free_unverified;

  always_comb begin
    logic [LogPtrW-1:0] ptr;
    logic               stop;
    ref_head_d = ref_head_q;
    freeing = '0;
    stop = !release_i.valid;
    for (int i = 0; i < LogDepth; i++) begin
      ptr = ref_head_q + LogPtrW'(i);
      if (!stop && (ptr != ref_tail_q) && tag_ge(release_i.tag, ref_tag_q[idx_t'(ptr)])) begin
        freeing[idx_t'(ptr)] = 1'b1;
        ref_head_d = ptr + LogPtrW'(1);
      end else begin
        stop = 1'b1;
      end
    end
    for (int i = 0; i < LogDepth; i++) begin
      verified_now[i] = ref_verified_q[i] ||
          (verified_i.valid && tag_ge(verified_i.tag, ref_tag_q[i]));
    end
    free_unverified = |(freeing & ~verified_now);
  end

  // Retry replays from the first entry at or after the rewind tag, rollback from the head
  always_comb begin
    logic [LogPtrW-1:0] ptr;
    logic               found;
    ptr = '0;
    found = 1'b0;
    ref_replay_d = ref_replay_q + LogPtrW'(take_hit);
    if (append_i.valid) begin
      ref_replay_d = ref_tail_q + LogPtrW'(1);
    end
    if (rewind_i.valid) begin
      ref_replay_d = ref_tail_q;
      found = 1'b0;
      for (int i = 0; i < LogDepth; i++) begin
        ptr = ref_head_q + LogPtrW'(i);
        if (ptr == ref_tail_q) begin
          found = 1'b1;
        end
        if (!found && (rewind_i.rollback || tag_ge(ref_tag_q[idx_t'(ptr)], rewind_i.tag))) begin
          found = 1'b1;
          ref_replay_d = ptr;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_verified_q <= '0;
      ref_addr_q <= '0;
      ref_data_q <= '0;
      ref_err_q <= '0;
      ref_tag_q <= '0;
      ref_head_q <= '0;
      ref_replay_q <= '0;
      ref_tail_q <= '0;
    end else begin
      ref_verified_q <= verified_now;
      if (rewind_i.valid) begin
        for (int i = 0; i < LogDepth; i++) begin
          if (tag_ge(ref_tag_q[i], rewind_i.tag)) begin
            ref_verified_q[i] <= 1'b0;
          end
        end
      end
      if (append_i.valid) begin
        ref_verified_q[idx_t'(ref_tail_q)] <= 1'b0;
        ref_addr_q[idx_t'(ref_tail_q)] <= append_i.addr;
        ref_data_q[idx_t'(ref_tail_q)] <= append_i.data;
        ref_err_q[idx_t'(ref_tail_q)] <= append_i.err;
        ref_tag_q[idx_t'(ref_tail_q)] <= append_i.tag;
        ref_tail_q <= ref_tail_q + LogPtrW'(1);
      end
      ref_head_q   <= ref_head_d;
      ref_replay_q <= ref_replay_d;
    end
  end

  // Appends only at the tail, outside a replay
  `FV_CHECK(LogAppendRoom_P, !append_i.valid || (!ref_active && (ref_count != LogPtrW'(LogDepth))))

  // Replay hands out the logged values in order, from the right entry
  `FV_CHECK(LogReplayActive_P, replay_active_o == ref_active)
  `FV_CHECK(LogReplayTaken_P, !take_hit || replay_o.ok)
  `FV_CHECK(LogReplayValue_P, !(take_i.valid && replay_o.ok) || (take_hit &&
            (replay_o.data == ref_data_q[replay_idx]) && (replay_o.err == ref_err_q[replay_idx])))

  // Only verified entries are freed, and never more than the release covers
  `FV_CHECK(LogFreeVerified_P, !free_unverified)
  `FV_CHECK(LogKeepsUnreleased_P, dut_count >= ref_count)

endmodule
