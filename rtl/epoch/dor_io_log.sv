// I/O replay log. Every device read that reaches a device is appended with its address, data
// and response, and stays until its epoch commits. A rewind moves the replay pointer back, and
// the re-executed device loads then take the logged values in order instead of reading the
// device again.
`include "dor_assert.svh"

module dor_io_log
  import dor_pkg::*;
  import dor_mem_pkg::*;
  import dor_epoch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  log_entry_t                append_i,
  input  log_take_t                 take_i,
  output log_replay_t               replay_o,
  output logic                      replay_active_o,
  output logic                      full_o,
  output logic        [LogPtrW-1:0] free_o,
  input  tag_t                      close_tag_i,
  output logic        [LogPtrW-1:0] mark_o,

  // A release frees log entries by pointer, and a rewind picks its pointer by kind
  // verilator lint_off UNUSEDSIGNAL
  input release_t   release_i,
  input rewind_t    rewind_i,
  // verilator lint_on UNUSEDSIGNAL
  input tag_event_t verified_i,

  output err_event_t err_replay_o,
  output err_event_t err_parity_o,
  output logic       tmr_mismatch_o
);

  typedef logic [LogIdxW-1:0] idx_t;

  typedef struct packed {
    word_t addr;
    word_t data;
    logic  err;
    tag_t  tag;
  } entry_t;

  // Check bits of the address, the data and the error flag with the tag
  typedef struct packed {
    check_t addr;
    check_t data;
    check_t meta;
  } entry_check_t;

  entry_t       [LogDepth-1:0] entry_q;
  entry_check_t [LogDepth-1:0] check_q;
  logic [LogPtrW-1:0] head_q, head_d;
  logic [LogPtrW-1:0] verify_q, verify_d;
  logic [LogPtrW-1:0] replay_q, replay_d;
  logic [LogPtrW-1:0] tail_q, tail_d;
  logic [LogPtrW-1:0] count;

  assign count = tail_q - head_q;
  assign full_o = (count == LogPtrW'(LogDepth));
  assign free_o = LogPtrW'(LogDepth) - count;
  assign replay_active_o = (replay_q != tail_q);

  // Append
  logic   append;
  entry_t append_entry;
  idx_t   tail_idx;

  assign append = append_i.valid && !full_o && !replay_active_o;
  assign tail_idx = tail_q[LogIdxW-1:0];
  assign append_entry.addr = append_i.addr;
  assign append_entry.data = append_i.data;
  assign append_entry.err = append_i.err;
  assign append_entry.tag = append_i.tag;

  // A logged read cannot be read from its device again, so every field carries SECDED check
  // bits and a single upset is corrected wherever the entry is read
  entry_check_t append_check;

  dor_secded_enc u_addr_enc (
    .data_i (append_entry.addr),
    .check_o(append_check.addr)
  );

  dor_secded_enc u_data_enc (
    .data_i (append_entry.data),
    .check_o(append_check.data)
  );

  dor_secded_enc u_meta_enc (
    .data_i (word_t'({append_entry.err, append_entry.tag})),
    .check_o(append_check.meta)
  );

  always_ff @(posedge clk_i) begin
    if (append) begin
      entry_q[tail_idx] <= append_entry;
      check_q[tail_idx] <= append_check;
    end
  end

  // Replay read
  idx_t               replay_idx;
  entry_t             replay_raw;
  entry_check_t       replay_check;
  // The tag is read by the proofs only
  // verilator lint_off UNUSEDSIGNAL
  entry_t             replay_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic         [2:0] replay_single;
  logic         [2:0] replay_double;
  logic               replay_parity_ok;
  logic               replay_addr_ok;
  logic               take;

  assign replay_idx   = replay_q[LogIdxW-1:0];
  assign replay_raw   = entry_q[replay_idx];
  assign replay_check = check_q[replay_idx];

  dor_secded_dec u_replay_addr_dec (
    .data_i  (replay_raw.addr),
    .check_i (replay_check.addr),
    .data_o  (replay_entry.addr),
    .single_o(replay_single[0]),
    .double_o(replay_double[0])
  );

  dor_secded_dec u_replay_data_dec (
    .data_i  (replay_raw.data),
    .check_i (replay_check.data),
    .data_o  (replay_entry.data),
    .single_o(replay_single[1]),
    .double_o(replay_double[1])
  );

  // verilator lint_off UNUSEDSIGNAL
  word_t replay_meta;
  // verilator lint_on UNUSEDSIGNAL

  dor_secded_dec u_replay_meta_dec (
    .data_i  (word_t'({replay_raw.err, replay_raw.tag})),
    .check_i (replay_check.meta),
    .data_o  (replay_meta),
    .single_o(replay_single[2]),
    .double_o(replay_double[2])
  );

  assign {replay_entry.err, replay_entry.tag} = replay_meta[TagW:0];

  // Only an uncorrectable entry is reported, under the parity event it has always used
  assign replay_parity_ok = (replay_double == '0);
  assign replay_addr_ok = (replay_entry.addr == take_i.addr);
  assign take = take_i.valid && replay_active_o && replay_parity_ok && replay_addr_ok;

  assign replay_o.data = replay_entry.data;
  assign replay_o.err = replay_entry.err;
  assign replay_o.ok = replay_active_o && replay_parity_ok && replay_addr_ok;

  // Verify pointer follows the verified stream, one entry a cycle
  idx_t  verify_idx;
  logic  verify_step;

  // verilator lint_off UNUSEDSIGNAL
  word_t verify_meta;
  logic  verify_single;
  logic  verify_double;
  // verilator lint_on UNUSEDSIGNAL

  assign verify_idx = verify_q[LogIdxW-1:0];

  dor_secded_dec u_verify_dec (
    .data_i  (word_t'({entry_q[verify_idx].err, entry_q[verify_idx].tag})),
    .check_i (check_q[verify_idx].meta),
    .data_o  (verify_meta),
    .single_o(verify_single),
    .double_o(verify_double)
  );

  assign verify_step = (verify_q != replay_q) && verified_i.valid && tag_ge(
      verified_i.tag, verify_meta[TagW-1:0]
  );

  // Pointers
  always_comb begin
    head_d   = head_q;
    verify_d = verify_q + LogPtrW'(verify_step);
    replay_d = replay_q + LogPtrW'(take);
    tail_d   = tail_q + LogPtrW'(append);
    if (append) begin
      replay_d = tail_d;
    end

    if (release_i.valid) begin
      head_d = release_i.epoch ? release_i.log_ptr : verify_d;
    end

    // Retry starts replay at the first unverified instruction, rollback at the
    // oldest unverified epoch
    if (rewind_i.valid) begin
      replay_d = rewind_i.rollback ? head_q : verify_q;
      verify_d = replay_d;
    end
  end

  // Copy mismatches of the triplicated registers
  logic head_mismatch;
  logic verify_mismatch;
  logic replay_mismatch;
  logic tail_mismatch;
  logic err_replay_valid_mismatch;
  logic err_parity_valid_mismatch;

  assign tmr_mismatch_o = |{head_mismatch, verify_mismatch, replay_mismatch, tail_mismatch,
                            err_replay_valid_mismatch, err_parity_valid_mismatch};

  // Pointers are triplicated, because a flipped pointer replays the wrong entry or drops one
  dor_tmr_reg #(
    .Width     (LogPtrW),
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
    .Width     (LogPtrW),
    .ResetValue('0)
  ) u_verify (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (verify_d),
    .q_o       (verify_q),
    .mismatch_o(verify_mismatch)
  );

  dor_tmr_reg #(
    .Width     (LogPtrW),
    .ResetValue('0)
  ) u_replay (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (replay_d),
    .q_o       (replay_q),
    .mismatch_o(replay_mismatch)
  );

  dor_tmr_reg #(
    .Width     (LogPtrW),
    .ResetValue('0)
  ) u_tail (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (tail_d),
    .q_o       (tail_q),
    .mismatch_o(tail_mismatch)
  );

  // End of an epoch that closes now. A device load younger than the closing
  // tag can already have its entry (it needs only the older instructions
  // verified), so we leave that one entry out.
  idx_t  last_idx;
  tag_t  last_tag;
  logic  last_younger;

  // verilator lint_off UNUSEDSIGNAL
  word_t last_meta;
  logic  last_single;
  logic  last_double;
  // verilator lint_on UNUSEDSIGNAL

  assign last_idx = replay_d[LogIdxW-1:0] - 1'b1;

  dor_secded_dec u_last_dec (
    .data_i  (word_t'({entry_q[last_idx].err, entry_q[last_idx].tag})),
    .check_i (check_q[last_idx].meta),
    .data_o  (last_meta),
    .single_o(last_single),
    .double_o(last_double)
  );

  assign last_tag = append ? append_i.tag : last_meta[TagW-1:0];
  assign last_younger = (replay_d != head_q) && tag_ge(last_tag, close_tag_i + tag_t'(1));
  assign mark_o = replay_d - LogPtrW'(last_younger);

  // Errors
  err_event_t err_replay_d;
  err_event_t err_parity_d;

  always_comb begin
    err_replay_d = '0;
    err_parity_d = '0;
    if (take_i.valid && replay_active_o) begin
      if (!replay_parity_ok) begin
        err_parity_d.valid  = 1'b1;
        err_parity_d.detail = take_i.addr;
        err_parity_d.parity = err_parity(take_i.addr);
      end else if (!replay_addr_ok) begin
        err_replay_d.valid  = 1'b1;
        err_replay_d.detail = take_i.addr;
        err_replay_d.parity = err_parity(take_i.addr);
      end
    end
  end

  // Both events are reset class, so a flipped valid bit alone would reset the core complex.
  // The valid bits are triplicated, and the details keep their parity bits.
  logic  err_replay_valid;
  logic  err_parity_valid;
  word_t err_replay_detail_q;
  word_t err_parity_detail_q;
  logic  err_replay_parity_q;
  logic  err_parity_parity_q;

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_err_replay_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (err_replay_d.valid),
    .q_o       (err_replay_valid),
    .mismatch_o(err_replay_valid_mismatch)
  );

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_err_parity_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (err_parity_d.valid),
    .q_o       (err_parity_valid),
    .mismatch_o(err_parity_valid_mismatch)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_replay_detail_q <= '0;
      err_parity_detail_q <= '0;
      err_replay_parity_q <= 1'b0;
      err_parity_parity_q <= 1'b0;
    end else begin
      err_replay_detail_q <= err_replay_d.detail;
      err_parity_detail_q <= err_parity_d.detail;
      err_replay_parity_q <= err_replay_d.parity;
      err_parity_parity_q <= err_parity_d.parity;
    end
  end

  assign err_replay_o = '{
          valid: err_replay_valid,
          detail: err_replay_detail_q,
          parity: err_replay_parity_q
      };
  assign err_parity_o = '{
          valid: err_parity_valid,
          detail: err_parity_detail_q,
          parity: err_parity_parity_q
      };

  // Pointer order: head <= verify <= replay <= tail
  logic [LogPtrW-1:0] verify_span;
  logic [LogPtrW-1:0] replay_span;
  assign verify_span = verify_q - head_q;
  assign replay_span = replay_q - head_q;

  // Assertions
`ifndef SYNTHESIS
  // Corrected tags of every entry, for the assertions only
  tag_t [LogDepth-1:0] tag_view;

  for (genvar i = 0; i < LogDepth; i++) begin : g_tag_view
    // verilator lint_off UNUSEDSIGNAL
    word_t view_meta;
    logic  view_single;
    logic  view_double;
    // verilator lint_on UNUSEDSIGNAL

    dor_secded_dec u_view_dec (
      .data_i  (word_t'({entry_q[i].err, entry_q[i].tag})),
      .check_i (check_q[i].meta),
      .data_o  (view_meta),
      .single_o(view_single),
      .double_o(view_double)
    );

    assign tag_view[i] = view_meta[TagW-1:0];
  end
`endif

  `DOR_COVER(LogEntryCorrected_C, take && (replay_single != '0))
  `DOR_COVER(MarkLeavesYounger_C, last_younger)
  `DOR_COVER(LogFull_C, full_o)
  `DOR_ASSERT(MarkOneYounger_A, last_younger |-> (mark_o == head_q) || !tag_ge(
                                tag_view[mark_o[LogIdxW-1:0]-1'b1], close_tag_i + tag_t'(1)))
  `DOR_ASSERT(CountBounded_A, count <= LogPtrW'(LogDepth))
  `DOR_ASSERT(VerifyInLog_A, verify_span <= replay_span)
  `DOR_ASSERT(ReplayInLog_A, replay_span <= count)
  `DOR_ASSERT(NoAppendInReplay_A, append_i.valid |-> !replay_active_o && !full_o)
  `DOR_ASSERT(NoTakeWithoutReplay_A, take_i.valid |-> replay_active_o)
  `DOR_ASSERT(
      ReleaseInsideVerified_A,
      (release_i.valid && release_i.epoch) |-> ((release_i.log_ptr - head_q) <= (verify_d - head_q)))
  // A release without a mark frees every verified entry and no other
  `DOR_ASSERT(ReleaseAtVerify_A,
              (release_i.valid && !release_i.epoch && (verify_d != replay_q)) |-> !tag_ge(
              release_i.tag, tag_view[verify_d[LogIdxW-1:0]]))
  `DOR_ASSERT_KNOWN(ReplayActiveKnown_A, replay_active_o)

endmodule
