// Fault log: the last 64 events with source, class, sequence number, detail and
// timestamp. We write one entry a cycle at the write index and count the wraps;
// entries beyond the fill level read as zero. A clear in the same cycle as a
// write keeps that event as the first entry of the fresh log. The index, fill,
// wraps, lost count and sequence number are triplicated. Each entry is kept as
// three SECDED codewords, which are corrected on the read path but never rewritten.
`include "dor_assert.svh"

module dor_fault_log
  import dor_pkg::*;
  import dor_safety_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  log_event_t                    event_i,
  input  logic       [   SrcCountW-1:0] lost_i,
  input  logic                          clear_i,
  input  logic       [FaultLogIdxW-1:0] rd_index_i,
  output log_entry_t                    rd_entry_o,
  output logic       [FaultLogIdxW-1:0] write_index_o,
  output logic       [  FaultLogIdxW:0] fill_o,
  output word_t                         wraps_o,
  output word_t                         lost_count_o,
  output logic                          tmr_mismatch_o
);

  localparam logic [FaultLogIdxW:0] FullFill = (FaultLogIdxW + 1)'(FaultLogDepth);

  // Copy mismatches of the triplicated registers
  logic write_index_mismatch;
  logic fill_mismatch;
  logic wraps_mismatch;
  logic lost_mismatch;
  logic seq_mismatch;

  assign tmr_mismatch_o = |{write_index_mismatch, fill_mismatch, wraps_mismatch, lost_mismatch,
                            seq_mismatch};

  logic  [FaultLogIdxW-1:0] write_index_q;
  logic  [  FaultLogIdxW:0] fill_q;
  word_t                    wraps_q;
  word_t                    lost_q;
  logic  [     LogSeqW-1:0] seq_q;
  logic  [FaultLogIdxW-1:0] write_index_d;
  logic  [  FaultLogIdxW:0] fill_d;
  word_t                    wraps_d;
  word_t                    lost_d;
  logic  [     LogSeqW-1:0] seq_d;

  // Write position after an optional clear
  logic  [FaultLogIdxW-1:0] base_index;
  logic  [  FaultLogIdxW:0] base_fill;
  word_t                    base_wraps;
  logic  [     LogSeqW-1:0] base_seq;

  assign base_index = clear_i ? '0 : write_index_q;
  assign base_fill  = clear_i ? '0 : fill_q;
  assign base_wraps = clear_i ? '0 : wraps_q;
  assign base_seq   = clear_i ? '0 : seq_q;

  // Next pointers and counts
  always_comb begin
    write_index_d = base_index;
    fill_d        = base_fill;
    wraps_d       = base_wraps;
    seq_d         = base_seq;
    if (event_i.valid) begin
      write_index_d = base_index + 1'b1;
      seq_d         = base_seq + 1'b1;
      if (base_fill != FullFill) begin
        fill_d = base_fill + 1'b1;
      end
      if (&base_index) begin
        wraps_d = base_wraps + 1'b1;
      end
    end
  end

  assign lost_d = (clear_i ? '0 : lost_q) + XLEN'(lost_i);

  // Every pointer and count is voted. A lone upset of the index or the fill would otherwise send
  // every later entry to the wrong place and leave entries below the fill unwritten.
  dor_tmr_reg #(
    .Width(FaultLogIdxW)
  ) u_write_index (
    .mismatch_o(write_index_mismatch),
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (write_index_d),
    .q_o   (write_index_q)
  );

  dor_tmr_reg #(
    .Width(FaultLogIdxW + 1)
  ) u_fill (
    .mismatch_o(fill_mismatch),
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (fill_d),
    .q_o   (fill_q)
  );

  dor_tmr_reg #(
    .Width(XLEN)
  ) u_wraps (
    .mismatch_o(wraps_mismatch),
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (wraps_d),
    .q_o   (wraps_q)
  );

  dor_tmr_reg #(
    .Width(XLEN)
  ) u_lost (
    .mismatch_o(lost_mismatch),
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (lost_d),
    .q_o   (lost_q)
  );

  dor_tmr_reg #(
    .Width(LogSeqW)
  ) u_seq (
    .mismatch_o(seq_mismatch),
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (seq_d),
    .q_o   (seq_q)
  );

  // Source word, coded from the voted source and sequence number
  log_source_word_t write_source_word;
  logic [LogSourceCheckW-1:0] source_check;

  dor_hamming_enc #(
    .DataW (LogSourceDataW),
    .CheckW(LogSourceCheckW)
  ) u_source_enc (
    .data_i ({event_i.src, base_seq}),
    .check_o(source_check)
  );

  assign write_source_word = '{check: source_check, src: event_i.src, seq: base_seq};

  // Entry storage. Each array holds under 4,096 bits, the memory limit of synthesis, so all
  // three stay in flops.
  log_source_word_t read_source_word;
  log_detail_word_t read_detail_word;
  log_class_word_t  read_class_word;

  dor_log_ram #(
    .Depth(FaultLogDepth),
    .Width($bits(log_source_word_t))
  ) u_source_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (event_i.valid),
    .waddr_i(base_index),
    .wdata_i(write_source_word),
    .raddr_i(rd_index_i),
    .rdata_o(read_source_word)
  );

  dor_log_ram #(
    .Depth(FaultLogDepth),
    .Width($bits(log_detail_word_t))
  ) u_detail_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (event_i.valid),
    .waddr_i(base_index),
    .wdata_i(event_i.detail_word),
    .raddr_i(rd_index_i),
    .rdata_o(read_detail_word)
  );

  dor_log_ram #(
    .Depth(FaultLogDepth),
    .Width($bits(log_class_word_t))
  ) u_class_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (event_i.valid),
    .waddr_i(base_index),
    .wdata_i(event_i.class_word),
    .raddr_i(rd_index_i),
    .rdata_o(read_class_word)
  );

  // Correction on the read path
  logic        [LogSourceDataW-1:0] source_data;
  logic        [LogDetailDataW-1:0] detail_data;
  logic        [ LogClassDataW-1:0] class_data;
  logic        [               2:0] single_err;
  log_double_t                      double_err;

  dor_hamming_dec #(
    .DataW (LogSourceDataW),
    .CheckW(LogSourceCheckW)
  ) u_source_dec (
    .data_i  ({read_source_word.src, read_source_word.seq}),
    .check_i (read_source_word.check),
    .data_o  (source_data),
    .single_o(single_err[0]),
    .double_o(double_err.source_word)
  );

  dor_hamming_dec #(
    .DataW (LogDetailDataW),
    .CheckW(LogDetailCheckW)
  ) u_detail_dec (
    .data_i  ({read_detail_word.detail, read_detail_word.parity}),
    .check_i (read_detail_word.check),
    .data_o  (detail_data),
    .single_o(single_err[1]),
    .double_o(double_err.detail_word)
  );

  dor_hamming_dec #(
    .DataW (LogClassDataW),
    .CheckW(LogClassCheckW)
  ) u_class_dec (
    .data_i  ({read_class_word.cls, read_class_word.stamp}),
    .check_i (read_class_word.check),
    .data_o  (class_data),
    .single_o(single_err[2]),
    .double_o(double_err.class_word)
  );

  // The detail is untrusted when it fails its parity or its word cannot be corrected
  log_entry_t read_entry;
  word_t      read_detail;
  logic       read_parity;

  assign {read_detail, read_parity} = detail_data;

  assign read_entry = '{
          src: err_src_e'(source_data[LogSourceDataW-1-:$bits(err_src_e)]),
          cls: err_class_e'(class_data[LogClassDataW-1-:$bits(err_class_e)]),
          seq: source_data[LogSeqW-1:0],
          detail_bad: (err_parity(read_detail) != read_parity) || double_err.detail_word,
          detail: read_detail,
          stamp: class_data[XLEN-1:0],
          double_err: double_err
      };

  // Corrected words are not written back, so a second upset of the same word gives the flag
  logic unused_single;
  assign unused_single = ^single_err;

  assign rd_entry_o    = ({1'b0, rd_index_i} < fill_q) ? read_entry : '0;
  assign write_index_o = write_index_q;
  assign fill_o        = fill_q;
  assign wraps_o       = wraps_q;
  assign lost_count_o  = lost_q;

  `DOR_ASSERT(FillBounded, fill_o <= FullFill)
  `DOR_ASSERT(FillTracksIndex, fill_o != FullFill |-> fill_o[FaultLogIdxW-1:0] == write_index_o)
  `DOR_ASSERT(WriteAdvances, event_i.valid && !clear_i |=> write_index_o == $past(write_index_o)
                             + 1'b1)
  `DOR_ASSERT_KNOWN(EventValidKnown, event_i.valid)
  `DOR_ASSERT(BeyondFillReadsZero, {1'b0, rd_index_i} >= fill_o |-> rd_entry_o == '0)
  `DOR_ASSERT(WriteWordsKnown, event_i.valid |-> !$isunknown
                               ({write_source_word, event_i.detail_word, event_i.class_word}))

endmodule
