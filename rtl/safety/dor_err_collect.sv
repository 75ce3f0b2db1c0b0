// Error collection: every event of every source is classified, counted and kept
// sticky in the cycle it arrives. We hand the highest class of the cycle to the
// ladder at once and queue each event in its own per-source holding register,
// from which one event a cycle goes to the fault log, lowest source first. The
// holding register keeps the event as two SECDED codewords formed on arrival, which
// travel unchanged into the log and are decoded only when software reads the entry.
// An event that finds its holding register still full is counted as lost to the log.
`include "dor_assert.svh"

module dor_err_collect
  import dor_pkg::*;
  import dor_safety_pkg::*;
(
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  err_event_t   [NumErrSrc-1:0]                err_i,
  input  logic         [    TimeW-1:0]                time_i,
  input  err_class_e   [NumErrSrc-1:0]                class_i,
  input  logic         [NumErrSrc-1:0]                sticky_clear_i,
  output class_event_t                                class_event_o,
  output log_event_t                                  log_event_o,
  output logic         [SrcCountW-1:0]                lost_o,
  output logic         [NumErrSrc-1:0]                sticky_o,
  output logic         [NumErrSrc-1:0]                pending_o,
  output logic         [NumErrSrc-1:0][ErrCountW-1:0] count_o,
  output logic                                        tmr_mismatch_o
);

  localparam int unsigned NumClasses = 5;
  localparam int unsigned SrcIdW = $bits(err_src_e);

  typedef logic [NumErrSrc-1:0] src_vec_t;

  // Copy mismatches of the triplicated registers
  logic class_event_mismatch;
  logic held_mismatch;
  logic log_valid_mismatch;
  logic log_src_mismatch;
  logic lost_mismatch;
  logic sticky_mismatch;

  assign tmr_mismatch_o = |{class_event_mismatch, held_mismatch, log_valid_mismatch,
                            log_src_mismatch, lost_mismatch, sticky_mismatch};

  src_vec_t arrive;

  always_comb begin
    for (int s = 0; s < NumErrSrc; s++) begin
      arrive[s] = err_i[s].valid;
    end
  end

  // Highest class of the cycle
  logic       [NumClasses-1:0] class_hits;
  err_class_e                  top_class;

  always_comb begin
    class_hits = '0;
    for (int s = 0; s < NumErrSrc; s++) begin
      if (arrive[s]) begin
        class_hits[class_i[s]] = 1'b1;
      end
    end
  end

  always_comb begin
    top_class = ECLS_LOG;
    for (int c = 0; c < NumClasses; c++) begin
      if (class_hits[c]) begin
        top_class = err_class_e'(c);
      end
    end
  end

  // Triplicated, because an upset of the valid bit or the class would start a rollback or a
  // core reset that no error asked for
  class_event_t class_event_q;
  class_event_t class_event_d;

  assign class_event_d.valid = |arrive;
  assign class_event_d.cls   = top_class;

  dor_tmr_reg #(
    .Width     ($bits(class_event_t)),
    .ResetValue('0)
  ) u_class_event (
    .mismatch_o(class_event_mismatch),
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (class_event_d),
    .q_o   (class_event_q)
  );

  assign class_event_o = class_event_q;

  // Drain order: lowest held source first
  src_vec_t                         held_q;
  log_detail_word_t [NumErrSrc-1:0] held_detail_word_q;
  log_class_word_t  [NumErrSrc-1:0] held_class_word_q;
  src_vec_t                         drain_sel;
  logic             [   SrcIdW-1:0] drain_id;

  always_comb begin
    drain_sel = '0;
    drain_id  = '0;
    for (int s = NumErrSrc - 1; s >= 0; s--) begin
      if (held_q[s]) begin
        drain_sel = src_vec_t'(1) << s;
        drain_id  = SrcIdW'(s);
      end
    end
  end

  // Holding registers
  src_vec_t lost;

  always_comb begin
    for (int s = 0; s < NumErrSrc; s++) begin
      lost[s] = arrive[s] && held_q[s] && !drain_sel[s];
    end
  end

  // The valid bits are triplicated, because an upset would drop an event or log a stale one
  src_vec_t load;
  src_vec_t held_d;

  always_comb begin
    for (int s = 0; s < NumErrSrc; s++) begin
      load[s]   = arrive[s] && (!held_q[s] || drain_sel[s]);
      held_d[s] = load[s] || (held_q[s] && !drain_sel[s]);
    end
  end

  dor_tmr_reg #(
    .Width     (NumErrSrc),
    .ResetValue('0)
  ) u_held (
    .mismatch_o(held_mismatch),
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (held_d),
    .q_o   (held_q)
  );

  // Codewords of the arriving events. The detail and the class go into separate words, so that
  // a detail register upset late in this cycle, which can leave a double error, marks only the
  // detail untrusted. The timestamp is the same for every source, so its share of the class
  // word's check bits is computed once, and each source adds the share of its class.
  localparam int unsigned ClassW = $bits(err_class_e);

  logic             [LogClassCheckW-1:0]                     stamp_check;
  logic             [     NumErrSrc-1:0][LogClassCheckW-1:0] class_check;
  log_detail_word_t [     NumErrSrc-1:0]                     arrive_detail_word;
  log_class_word_t  [     NumErrSrc-1:0]                     arrive_class_word;

  dor_hamming_enc #(
    .DataW (LogClassDataW),
    .CheckW(LogClassCheckW)
  ) u_stamp_enc (
    .data_i ({ClassW'(0), time_i}),
    .check_o(stamp_check)
  );

  for (genvar s = 0; s < NumErrSrc; s++) begin : g_encode
    logic [LogDetailCheckW-1:0] detail_check;

    dor_hamming_enc #(
      .DataW (LogDetailDataW),
      .CheckW(LogDetailCheckW)
    ) u_detail_enc (
      .data_i ({err_i[s].detail, err_i[s].parity}),
      .check_o(detail_check)
    );

    dor_hamming_enc #(
      .DataW (LogClassDataW),
      .CheckW(LogClassCheckW)
    ) u_class_enc (
      .data_i ({class_i[s], TimeW'(0)}),
      .check_o(class_check[s])
    );

    assign arrive_detail_word[s] = '{
            check: detail_check,
            detail: err_i[s].detail,
            parity: err_i[s].parity
        };
    assign arrive_class_word[s] = '{
            check: class_check[s] ^ stamp_check,
            cls: class_i[s],
            stamp: time_i
        };
  end

  // Holding codewords, single: an upset is corrected when the entry is read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_detail_word_q <= '0;
      held_class_word_q  <= '0;
    end else begin
      for (int s = 0; s < NumErrSrc; s++) begin
        if (load[s]) begin
          held_detail_word_q[s] <= arrive_detail_word[s];
          held_class_word_q[s]  <= arrive_class_word[s];
        end
      end
    end
  end

  // Log write stage
  logic                             log_valid_q;
  logic             [   SrcIdW-1:0] log_src_q;
  log_detail_word_t                 log_detail_word_q;
  log_class_word_t                  log_class_word_q;
  logic             [SrcCountW-1:0] lost_q;
  logic             [SrcCountW-1:0] lost_sum;

  always_comb begin
    lost_sum = '0;
    for (int s = 0; s < NumErrSrc; s++) begin
      lost_sum = lost_sum + SrcCountW'(lost[s]);
    end
  end

  // One-hot select of the drained holding register
  log_detail_word_t drain_detail_word;
  log_class_word_t  drain_class_word;

  always_comb begin
    drain_detail_word = '0;
    drain_class_word  = '0;
    for (int s = 0; s < NumErrSrc; s++) begin
      if (drain_sel[s]) begin
        drain_detail_word = held_detail_word_q[s];
        drain_class_word  = held_class_word_q[s];
      end
    end
  end

  // Valid bit, source and lost count triplicated. The codewords pass unchanged and stay single.
  dor_tmr_reg #(
    .Width     (1),
    .ResetValue('0)
  ) u_log_valid (
    .mismatch_o(log_valid_mismatch),
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (|held_q),
    .q_o   (log_valid_q)
  );

  dor_tmr_reg #(
    .Width     (SrcCountW),
    .ResetValue('0)
  ) u_lost (
    .mismatch_o(lost_mismatch),
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (lost_sum),
    .q_o   (lost_q)
  );

  dor_tmr_reg #(
    .Width     (SrcIdW),
    .ResetValue('0)
  ) u_log_src (
    .mismatch_o(log_src_mismatch),
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (drain_id),
    .q_o       (log_src_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_detail_word_q <= '0;
      log_class_word_q  <= '0;
    end else begin
      log_detail_word_q <= drain_detail_word;
      log_class_word_q  <= drain_class_word;
    end
  end

  assign log_event_o.valid       = log_valid_q;
  assign log_event_o.src         = err_src_e'(log_src_q);
  assign log_event_o.detail_word = log_detail_word_q;
  assign log_event_o.class_word  = log_class_word_q;
  assign lost_o                  = lost_q;
  assign pending_o               = held_q;

  // Sticky bits, triplicated because they raise the interrupt
  src_vec_t sticky_q;

  dor_tmr_reg #(
    .Width     (NumErrSrc),
    .ResetValue('0)
  ) u_sticky (
    .mismatch_o(sticky_mismatch),
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   ((sticky_q & ~sticky_clear_i) | arrive),
    .q_o   (sticky_q)
  );

  // Saturating counters, read back only
  logic [NumErrSrc-1:0][ErrCountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int s = 0; s < NumErrSrc; s++) begin
        if (arrive[s] && !(&count_q[s])) begin
          count_q[s] <= count_q[s] + 1'b1;
        end
      end
    end
  end

  assign sticky_o = sticky_q;
  assign count_o  = count_q;

  `DOR_ASSERT(ClassFollowsEvent, |arrive |=> class_event_o.valid)
  for (genvar s = 0; s < NumErrSrc; s++) begin : g_class_floor
    `DOR_ASSERT(ClassAtLeastMinimum, class_i[s] >= err_min_class(err_src_e'(s)))
  end
  `DOR_ASSERT(DrainedOneAtATime, $onehot0(drain_sel))
  `DOR_ASSERT(HeldIsLogged, |held_q |=> log_event_o.valid)
  `DOR_ASSERT(LoggedSourceDrained, |held_q |=> log_src_q == $past(drain_id))
  `DOR_ASSERT(WriteWordsKnown, log_event_o.valid |-> !$isunknown({log_event_o.detail_word,
                                                                  log_event_o.class_word}))
  `DOR_ASSERT_KNOWN(ArriveKnown, arrive)

endmodule
