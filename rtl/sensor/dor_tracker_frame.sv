// Star-tracker frame parser: sync, length, payload and CRC-16 over length and payload.
//
// We hunt for the sync byte, collect the payload into a working buffer and copy
// it to the good-frame buffer in the cycle the CRC matches. A CRC mismatch, a
// framing error, a length over the buffer (overrun) or a gap between bytes over
// the limit drops the frame and counts it. The stamp is the time seen at the
// start bit of the sync byte. Payload and stamp words carry SECDED check bits from
// the cycle a byte arrives to the register read. The parser's own state, CRC,
// gap count and injection registers are triplicated, and so are the length,
// flags and counters that software reads.
`include "dor_assert.svh"

module dor_tracker_frame
  import dor_pkg::*;
  import dor_periph_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  word_t                     time_i,
  input  logic                      start_i,
  input  logic                      rx_busy_i,
  input  logic                      byte_valid_i,
  input  logic                      framing_err_i,
  input  byte_t                     byte_i,
  input  logic           [GapW-1:0] gap_limit_i,
  input  logic                      inj_valid_i,
  input  logic           [     5:0] inj_bit_i,
  input  logic                      latch_i,
  input  logic                      health_clear_i,
  input  logic                      count_clear_i,
  output tracker_frame_t            frame_o,
  output logic                      frame_done_o,
  output uart_health_t              health_o,
  output uart_count_t               count_o,
  output logic                      tmr_mismatch_o
);

  localparam int unsigned PosW = FrameLenW;

  typedef enum logic [2:0] {
    FR_HUNT,
    FR_LENGTH,
    FR_PAYLOAD,
    FR_CRC_HIGH,
    FR_CRC_LOW
  } frame_state_e;

  frame_state_e state_q, state_d;
  logic [$bits(frame_state_e)-1:0] state_bits;
  logic [PosW-1:0] pos_q, pos_d;
  logic [FrameLenW-1:0] length_q, length_d;
  crc16_t crc_q, crc_d;
  crc16_t crc_next;
  byte_t crc_high_q, crc_high_d;
  word_t candidate_stamp_q;
  word_check_t candidate_check_q;
  word_check_t time_check;
  word_t stamp_q, stamp_d;
  word_check_t stamp_check_q, stamp_check_d;
  logic [FrameMaxLen-1:0][ByteW-1:0] work_q;
  word_check_t [FrameWords-1:0] work_check_q;
  logic work_bad_q, work_bad_d;
  logic [GapW-1:0] gap_q, gap_d;
  logic inj_pending_q, inj_pending_d;
  logic [5:0] inj_bit_q, inj_bit_d;
  byte_t data;
  logic  in_frame;
  logic  gap_expired;
  logic  good_frame;
  logic  crc_bad;
  logic  overrun;
  logic  frame_end;

  // Copy mismatches of the triplicated registers
  logic  length_mismatch;
  logic  state_mismatch;
  logic  pos_mismatch;
  logic  crc_mismatch;
  logic  crc_high_mismatch;
  logic  gap_mismatch;
  logic  inj_mismatch;
  logic  work_bad_mismatch;
  logic  info_mismatch;
  logic  done_mismatch;
  logic  health_mismatch;
  logic  count_mismatch;

  assign tmr_mismatch_o = |{length_mismatch, state_mismatch, pos_mismatch, crc_mismatch,
                            crc_high_mismatch, gap_mismatch, inj_mismatch, work_bad_mismatch,
                            info_mismatch, done_mismatch, health_mismatch, count_mismatch};

  assign in_frame = (state_q != FR_HUNT);

  // Injection flips one bit of the frame, counting from the length byte
  always_comb begin
    data = byte_i;
    if (inj_pending_q && in_frame && pos_q == PosW'(inj_bit_q[5:3])) begin
      data[inj_bit_q[2:0]] = !byte_i[inj_bit_q[2:0]];
    end
  end

  dor_crc16 u_crc_update (
    .crc_i (crc_q),
    .data_i(data),
    .crc_o (crc_next)
  );

  assign gap_expired = in_frame && (gap_q >= gap_limit_i);

  always_comb begin
    state_d       = state_q;
    pos_d         = pos_q;
    length_d      = length_q;
    crc_d         = crc_q;
    crc_high_d    = crc_high_q;
    stamp_d       = stamp_q;
    stamp_check_d = stamp_check_q;
    good_frame    = 1'b0;
    crc_bad       = 1'b0;
    overrun       = 1'b0;

    if (byte_valid_i) begin
      unique case (state_q)
        FR_HUNT: begin
          if (byte_i == TrackerSync) begin
            state_d       = FR_LENGTH;
            pos_d         = '0;
            crc_d         = Crc16Init;
            stamp_d       = candidate_stamp_q;
            stamp_check_d = candidate_check_q;
          end
        end

        FR_LENGTH: begin
          crc_d    = crc_next;
          pos_d    = pos_q + 1'b1;
          length_d = FrameLenW'(data);
          if (data > byte_t'(FrameMaxLen)) begin
            overrun = 1'b1;
            state_d = FR_HUNT;
          end else if (data == '0) begin
            state_d = FR_CRC_HIGH;
          end else begin
            state_d = FR_PAYLOAD;
          end
        end

        FR_PAYLOAD: begin
          crc_d = crc_next;
          pos_d = pos_q + 1'b1;
          if (pos_q == PosW'(length_q)) begin
            state_d = FR_CRC_HIGH;
          end
        end

        FR_CRC_HIGH: begin
          crc_high_d = data;
          pos_d      = pos_q + 1'b1;
          state_d    = FR_CRC_LOW;
        end

        // A double error in the working buffer drops the frame as a CRC failure would
        FR_CRC_LOW: begin
          state_d = FR_HUNT;
          if ({crc_high_q, data} == crc_q && !work_bad_q) begin
            good_frame = 1'b1;
          end else begin
            crc_bad = 1'b1;
          end
        end

        default: state_d = FR_HUNT;
      endcase
    end

    // Framing errors and gaps drop the frame in progress
    if (framing_err_i || gap_expired) begin
      state_d = FR_HUNT;
    end
  end

  assign frame_end = (byte_valid_i && (state_q == FR_CRC_LOW || (state_q == FR_LENGTH && overrun)))
                     || (in_frame && (framing_err_i || gap_expired));

  // The length decides where the CRC sits and what software reads, so it is triplicated
  dor_tmr_reg #(
    .Width     (FrameLenW),
    .ResetValue('0)
  ) u_length (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (length_d),
    .q_o       (length_q),
    .mismatch_o(length_mismatch)
  );

  // Stamp check bits from the timer value itself
  dor_secded_enc u_stamp_enc (
    .data_i (time_i),
    .check_o(time_check)
  );

  // Stamps carry check bits, so they stay single
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_stamp_q <= '0;
      candidate_check_q <= '0;
      stamp_q           <= '0;
      stamp_check_q     <= '0;
    end else begin
      stamp_q       <= stamp_d;
      stamp_check_q <= stamp_check_d;
      if (start_i && !in_frame) begin
        candidate_stamp_q <= time_i;
        candidate_check_q <= time_check;
      end
    end
  end

  // Gap count and injection
  always_comb begin
    gap_d = gap_q;
    if (!in_frame || start_i || byte_valid_i || rx_busy_i) begin
      gap_d = '0;
    end else if (!gap_expired) begin
      gap_d = gap_q + 1'b1;
    end
  end

  always_comb begin
    inj_pending_d = inj_pending_q;
    inj_bit_d     = inj_bit_q;
    if (inj_valid_i) begin
      inj_pending_d = 1'b1;
      inj_bit_d     = inj_bit_i;
    end else if (frame_end) begin
      inj_pending_d = 1'b0;
    end
  end

  // Parser state, triplicated
  //
  // A single upset of any of these would drop the frame in progress or, through the CRC, pass
  // one with a wrong byte, so none of them is left to the CRC.
  dor_tmr_reg #(
    .Width     ($bits(frame_state_e)),
    .ResetValue($bits(frame_state_e)'(FR_HUNT))
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (state_d),
    .q_o       (state_bits),
    .mismatch_o(state_mismatch)
  );

  assign state_q = frame_state_e'(state_bits);

  dor_tmr_reg #(
    .Width     (PosW),
    .ResetValue('0)
  ) u_pos (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (pos_d),
    .q_o       (pos_q),
    .mismatch_o(pos_mismatch)
  );

  dor_tmr_reg #(
    .Width     (Crc16W),
    .ResetValue(Crc16Init)
  ) u_crc (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (crc_d),
    .q_o       (crc_q),
    .mismatch_o(crc_mismatch)
  );

  dor_tmr_reg #(
    .Width     (ByteW),
    .ResetValue('0)
  ) u_crc_high (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (crc_high_d),
    .q_o       (crc_high_q),
    .mismatch_o(crc_high_mismatch)
  );

  dor_tmr_reg #(
    .Width     (GapW),
    .ResetValue('0)
  ) u_gap (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (gap_d),
    .q_o       (gap_q),
    .mismatch_o(gap_mismatch)
  );

  dor_tmr_reg #(
    .Width     (1 + $bits(inj_bit_i)),
    .ResetValue('0)
  ) u_inj (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       ({inj_pending_d, inj_bit_d}),
    .q_o       ({inj_pending_q, inj_bit_q}),
    .mismatch_o(inj_mismatch)
  );

  // Working buffer, cleared at each sync byte
  //
  // Each byte is merged into its corrected word and the word is encoded again in the cycle the
  // byte arrives, from the same value that enters the CRC. An upset that lands after the CRC
  // has taken a byte is therefore still covered by the check bits, and a single upset of an
  // older byte of the word is written back corrected.
  localparam int unsigned IndexW = $clog2(FrameMaxLen);
  localparam int unsigned WordIndexW = $clog2(FrameWords);
  localparam int unsigned LaneW = IndexW - WordIndexW;

  logic [IndexW-1:0] payload_index;
  logic [WordIndexW-1:0] word_index;
  logic [LaneW-1:0] byte_lane;
  logic payload_write;
  logic frame_sync;
  word_t work_word;
  word_t work_fixed;
  word_t merge_word;
  word_check_t merge_check;
  logic work_single;
  logic work_double;
  logic unused_work_single;

  assign payload_index = IndexW'(pos_q - 1'b1);
  assign word_index    = payload_index[IndexW-1:LaneW];
  assign byte_lane     = payload_index[LaneW-1:0];
  assign payload_write = byte_valid_i && state_q == FR_PAYLOAD;
  assign frame_sync    = byte_valid_i && state_q == FR_HUNT && byte_i == TrackerSync;
  assign work_word     = work_q[word_index*4+:4];

  dor_secded_dec u_work_dec (
    .data_i  (work_word),
    .check_i (work_check_q[word_index]),
    .data_o  (work_fixed),
    .single_o(work_single),
    .double_o(work_double)
  );

  assign unused_work_single = work_single;

  always_comb begin
    merge_word                         = work_fixed;
    merge_word[byte_lane*ByteW+:ByteW] = data;
  end

  dor_secded_enc u_work_enc (
    .data_i (merge_word),
    .check_o(merge_check)
  );

  // Zero data has zero check bits, so the cleared buffer is a valid code
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q       <= '0;
      work_check_q <= '0;
    end else if (frame_sync) begin
      work_q       <= '0;
      work_check_q <= '0;
    end else if (payload_write) begin
      work_q[word_index*4+:4]  <= merge_word;
      work_check_q[word_index] <= merge_check;
    end
  end

  assign work_bad_d = !frame_sync && (work_bad_q || (payload_write && work_double));

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_work_bad (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (work_bad_d),
    .q_o       (work_bad_q),
    .mismatch_o(work_bad_mismatch)
  );

  // Good frame buffer
  //
  // The words move with their check bits and are corrected only at the read. Length and flags
  // are triplicated, and so is the done pulse that raises the frame interrupt.
  frame_words_t frame_q;
  frame_info_t  info_q;
  frame_info_t  info_d;
  logic         frame_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
    end else if (good_frame) begin
      frame_q.payload       <= work_q;
      frame_q.payload_check <= work_check_q;
      frame_q.stamp         <= stamp_q;
      frame_q.stamp_check   <= stamp_check_q;
    end
  end

  always_comb begin
    info_d = info_q;
    if (good_frame) begin
      info_d = '{valid: 1'b1, fresh: 1'b1, length: length_q};
    end else if (latch_i) begin
      info_d.fresh = 1'b0;
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(frame_info_t)),
    .ResetValue('0)
  ) u_info (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (info_d),
    .q_o       (info_q),
    .mismatch_o(info_mismatch)
  );

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_done (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (good_frame),
    .q_o       (frame_done_q),
    .mismatch_o(done_mismatch)
  );

  assign frame_o.info  = info_q;
  assign frame_o.words = frame_q;
  assign frame_done_o  = frame_done_q;

  // Health and frame counters, triplicated
  uart_health_t health_q;
  uart_health_t health_d;
  uart_count_t  count_q;
  uart_count_t  count_d;

  always_comb begin
    health_d = health_q;
    count_d  = count_q;
    if (health_clear_i) begin
      health_d = '0;
    end else begin
      health_d.crc     = sat_inc(health_q.crc, crc_bad);
      health_d.framing = sat_inc(health_q.framing, framing_err_i);
      health_d.overrun = sat_inc(health_q.overrun, overrun);
      health_d.timeout = sat_inc(health_q.timeout, gap_expired);
    end
    if (count_clear_i) begin
      count_d = '0;
    end else begin
      if (good_frame && count_q.good != '1) begin
        count_d.good = count_q.good + 1'b1;
      end
      if (byte_valid_i && state_q == FR_HUNT && byte_i != TrackerSync && count_q.junk != '1) begin
        count_d.junk = count_q.junk + 1'b1;
      end
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(uart_health_t)),
    .ResetValue('0)
  ) u_health (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (health_d),
    .q_o       (health_q),
    .mismatch_o(health_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(uart_count_t)),
    .ResetValue('0)
  ) u_count (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (count_d),
    .q_o       (count_q),
    .mismatch_o(count_mismatch)
  );

  assign health_o = health_q;
  assign count_o  = count_q;

  `DOR_ASSERT(LengthWithinBuffer_A, state_q == FR_PAYLOAD |-> length_q <= FrameLenW'(FrameMaxLen))
  `DOR_ASSERT(OneFrameOutcome_A, !(good_frame && crc_bad))
  `DOR_ASSERT(PayloadPosInRange_A, state_q == FR_PAYLOAD |-> pos_q <= PosW'(length_q))
  `DOR_ASSERT(GoodFrameTakesBuffer_A, good_frame |=> info_q.valid && info_q.fresh)
  `DOR_ASSERT_INIT(CheckMatchesTcm_A, WordCheckW == dor_mem_pkg::CheckW)

endmodule
