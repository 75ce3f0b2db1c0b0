// Wheel command frame transmitter, 8N1 at a programmable bit time.
//
// A frame is sync, wheel number, command high and low, sequence number and the
// CRC-16 over the four bytes between sync and CRC. We check the parity of the
// command when the frame starts and of each command byte when it is loaded into
// the shifter, and abort the frame on a mismatch. A send request during a frame
// is kept for one more frame, which takes the command applied at its start.
// Safe mode cuts the frame in flight at once and, after an idle gap, sends one
// frame with command zero.
`include "dor_assert.svh"

module dor_wheel_tx
  import dor_periph_pkg::*;
#(
  parameter int unsigned WheelIndex = 0
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     send_i,
  input  act_word_t                command_i,
  input  logic      [BaudDivW-1:0] baud_div_i,
  input  logic                     safe_mode_i,
  output logic                     tx_o,
  output logic                     busy_o,
  output logic                     done_o,
  output logic                     check_err_o,
  output logic      [    SeqW-1:0] seq_o
);

  localparam int unsigned ByteIdxW = $clog2(WheelFrameBytes);
  localparam int unsigned CharBits = ByteW + 2;
  localparam int unsigned CharIdxW = $clog2(CharBits);
  localparam int unsigned GapIdxW = $clog2(SafeGapBits + 1);

  typedef enum logic [1:0] {
    TX_IDLE,
    TX_GAP,
    TX_FRAME
  } tx_state_e;

  typedef enum logic [ByteIdxW-1:0] {
    BYTE_SYNC,
    BYTE_WHEEL,
    BYTE_CMD_HIGH,
    BYTE_CMD_LOW,
    BYTE_SEQ,
    BYTE_CRC_HIGH,
    BYTE_CRC_LOW
  } frame_byte_e;

  tx_state_e state_q, state_d;
  frame_byte_e byte_idx_q, byte_idx_d;
  logic [CharIdxW-1:0] bit_idx_q, bit_idx_d;
  logic [BaudDivW-1:0] baud_q, baud_d;
  logic [GapIdxW-1:0] gap_q, gap_d;
  logic [CharBits-1:0] shift_q, shift_d;
  act_word_t frame_cmd_q, frame_cmd_d;
  logic [SeqW-1:0] seq_q, seq_d;
  logic [SeqW-1:0] frame_seq_q, frame_seq_d;
  crc16_t crc_q, crc_d;
  crc16_t crc_next;
  logic pending_q, pending_d;
  logic safe_frame_q, safe_frame_d;
  logic safe_done_q, safe_done_d;
  logic safe_entry;
  logic done_d, done_q;
  logic check_err_d, check_err_q;
  logic [BaudDivW-1:0] bit_time;
  logic bit_end;
  byte_t next_byte;
  logic next_byte_ok;
  logic start_frame;
  act_word_t start_cmd;

  assign bit_time   = (baud_div_i < BaudDivW'(BaudDivMin)) ? BaudDivW'(BaudDivMin) : baud_div_i;
  assign bit_end    = (baud_q == bit_time - 1'b1);
  assign safe_entry = safe_mode_i && !safe_frame_q && !safe_done_q;

  // Byte to load after the current one
  always_comb begin
    next_byte    = '0;
    next_byte_ok = 1'b1;
    unique case (frame_byte_e'(byte_idx_q + 1'b1))
      BYTE_WHEEL:    next_byte = byte_t'(WheelIndex);
      BYTE_CMD_HIGH: begin
        next_byte    = frame_cmd_q.value[CmdW-1:ByteW];
        next_byte_ok = (^next_byte) == frame_cmd_q.check[1];
      end
      BYTE_CMD_LOW: begin
        next_byte    = frame_cmd_q.value[ByteW-1:0];
        next_byte_ok = (^next_byte) == frame_cmd_q.check[0];
      end
      BYTE_SEQ:      next_byte = frame_seq_q;
      BYTE_CRC_HIGH: next_byte = crc_q[Crc16W-1:ByteW];
      BYTE_CRC_LOW:  next_byte = crc_q[ByteW-1:0];
      default:       next_byte = WheelSync;
    endcase
  end

  dor_crc16 u_crc (
    .crc_i (crc_q),
    .data_i(next_byte),
    .crc_o (crc_next)
  );

  always_comb begin
    state_d      = state_q;
    byte_idx_d   = byte_idx_q;
    bit_idx_d    = bit_idx_q;
    baud_d       = baud_q;
    gap_d        = gap_q;
    shift_d      = shift_q;
    frame_cmd_d  = frame_cmd_q;
    seq_d        = seq_q;
    frame_seq_d  = frame_seq_q;
    crc_d        = crc_q;
    pending_d    = pending_q || (send_i && !safe_mode_i);
    safe_frame_d = safe_frame_q;
    safe_done_d  = safe_done_q && safe_mode_i;
    done_d       = 1'b0;
    check_err_d  = 1'b0;
    start_frame  = 1'b0;
    start_cmd    = safe_frame_q ? ActZero : command_i;

    unique case (state_q)
      TX_IDLE: begin
        if (pending_d && !safe_mode_i) begin
          pending_d = 1'b0;
          if (act_word_ok(command_i)) begin
            start_frame = 1'b1;
          end else begin
            check_err_d = 1'b1;
          end
        end
      end

      TX_GAP: begin
        baud_d = baud_q + 1'b1;
        if (bit_end) begin
          baud_d = '0;
          gap_d  = gap_q - 1'b1;
          if (gap_q == GapIdxW'(1)) begin
            start_frame = 1'b1;
          end
        end
      end

      TX_FRAME: begin
        baud_d = baud_q + 1'b1;
        if (bit_end) begin
          baud_d    = '0;
          shift_d   = {1'b1, shift_q[CharBits-1:1]};
          bit_idx_d = bit_idx_q + 1'b1;
          if (bit_idx_q == CharIdxW'(CharBits - 1)) begin
            bit_idx_d = '0;
            if (byte_idx_q == BYTE_CRC_LOW) begin
              state_d      = TX_IDLE;
              done_d       = 1'b1;
              safe_done_d  = safe_frame_q && safe_mode_i;
              safe_frame_d = 1'b0;
            end else if (!next_byte_ok) begin
              state_d      = TX_IDLE;
              check_err_d  = 1'b1;
              safe_frame_d = 1'b0;
            end else begin
              byte_idx_d = frame_byte_e'(byte_idx_q + 1'b1);
              shift_d    = {1'b1, next_byte, 1'b0};
              if (byte_idx_q < BYTE_SEQ) begin
                crc_d = crc_next;
              end
            end
          end
        end
      end

      default: state_d = TX_IDLE;
    endcase

    if (start_frame) begin
      state_d     = TX_FRAME;
      byte_idx_d  = BYTE_SYNC;
      bit_idx_d   = '0;
      baud_d      = '0;
      shift_d     = {1'b1, WheelSync, 1'b0};
      frame_cmd_d = start_cmd;
      frame_seq_d = seq_q;
      seq_d       = seq_q + 1'b1;
      crc_d       = Crc16Init;
    end

    // Safe mode drops the frame in flight and queues the zero frame behind a gap
    if (safe_entry) begin
      state_d      = TX_GAP;
      gap_d        = GapIdxW'(SafeGapBits);
      baud_d       = '0;
      pending_d    = 1'b0;
      safe_frame_d = 1'b1;
      shift_d      = '1;
      check_err_d  = 1'b0;
      done_d       = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= TX_IDLE;
      byte_idx_q   <= BYTE_SYNC;
      bit_idx_q    <= '0;
      baud_q       <= '0;
      gap_q        <= '0;
      shift_q      <= '1;
      frame_cmd_q  <= ActZero;
      seq_q        <= '0;
      frame_seq_q  <= '0;
      crc_q        <= Crc16Init;
      pending_q    <= 1'b0;
      safe_frame_q <= 1'b0;
      safe_done_q  <= 1'b0;
      done_q       <= 1'b0;
      check_err_q  <= 1'b0;
    end else begin
      state_q      <= state_d;
      byte_idx_q   <= byte_idx_d;
      bit_idx_q    <= bit_idx_d;
      baud_q       <= baud_d;
      gap_q        <= gap_d;
      shift_q      <= shift_d;
      frame_cmd_q  <= frame_cmd_d;
      seq_q        <= seq_d;
      frame_seq_q  <= frame_seq_d;
      crc_q        <= crc_d;
      pending_q    <= pending_d;
      safe_frame_q <= safe_frame_d;
      safe_done_q  <= safe_done_d;
      done_q       <= done_d;
      check_err_q  <= check_err_d;
    end
  end

  // The line goes idle in the cycle safe mode arrives, ahead of the registers
  assign tx_o        = (safe_mode_i && !safe_frame_q) ? 1'b1 : (state_q != TX_FRAME) || shift_q[0];

  assign busy_o      = (state_q != TX_IDLE) || pending_q;
  assign done_o      = done_q;
  assign check_err_o = check_err_q;
  assign seq_o       = seq_q;

  `DOR_ASSERT(SafeLineIdleAtOnce_A, safe_mode_i && !safe_frame_q |-> tx_o)
  `DOR_ASSERT(SafeFrameIsZero_A, state_q == TX_FRAME && safe_frame_q |-> frame_cmd_q == ActZero)
  `DOR_ASSERT(IdleLineHigh_A, state_q != TX_FRAME |-> tx_o)
  `DOR_ASSERT(NoSendInSafeMode_A, safe_mode_i && state_q == TX_FRAME |-> safe_frame_q || !$past
                                  (safe_mode_i))

endmodule
