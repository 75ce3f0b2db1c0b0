// Fault log: the last 64 events with source, class, sequence number, detail and
// timestamp. We write one entry a cycle at the write index and count the wraps;
// entries beyond the fill level read as zero. A clear in the same cycle as a
// write keeps that event as the first entry of the fresh log. The index, fill,
// wraps, lost count and sequence number are triplicated, the entries are not.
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

  // Entry storage, in two arrays to stay below the synthesis memory limit
  localparam int unsigned InfoW = $bits(log_entry_t) - XLEN;

  log_entry_t write_entry;
  log_entry_t read_entry;

  assign write_entry.src    = event_i.src;
  assign write_entry.cls    = event_i.cls;
  assign write_entry.seq    = base_seq;
  assign write_entry.detail_bad = event_i.detail_bad;
  assign write_entry.detail = event_i.detail;
  assign write_entry.stamp  = event_i.stamp;

  dor_log_ram #(
    .Depth(FaultLogDepth),
    .Width(InfoW)
  ) u_info_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (event_i.valid),
    .waddr_i(base_index),
    .wdata_i(write_entry[$bits(log_entry_t)-1:XLEN]),
    .raddr_i(rd_index_i),
    .rdata_o(read_entry[$bits(log_entry_t)-1:XLEN])
  );

  dor_log_ram #(
    .Depth(FaultLogDepth),
    .Width(XLEN)
  ) u_stamp_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (event_i.valid),
    .waddr_i(base_index),
    .wdata_i(write_entry.stamp),
    .raddr_i(rd_index_i),
    .rdata_o(read_entry.stamp)
  );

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

endmodule
