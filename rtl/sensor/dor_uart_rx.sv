// UART byte receiver, 8N1, with a programmable bit time in cycles.
//
// We look for a falling edge on a line that was seen idle, check the start bit
// at its middle, then sample eight data bits LSB first and the stop bit at
// their middles. A low stop bit is a framing error, and the receiver then waits
// for the line to go high before it looks for the next start bit. Every register
// is triplicated, because a lost or extra byte drops a whole frame.
`include "dor_assert.svh"

module dor_uart_rx
  import dor_periph_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 enable_i,
  input  logic  [BaudDivW-1:0] baud_div_i,
  input  logic                 rx_i,
  output logic                 start_o,
  output logic                 busy_o,
  output logic                 byte_valid_o,
  output logic                 framing_err_o,
  output byte_t                byte_o,
  output logic                 tmr_mismatch_o
);

  localparam int unsigned BitIdxW = 3;

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_START,
    RX_DATA,
    RX_STOP
  } rx_state_e;

  typedef struct packed {
    logic line_idle;
    logic byte_valid;
    logic framing;
  } rx_flags_t;

  rx_state_e state_q, state_d;
  logic [$bits(rx_state_e)-1:0] state_bits;
  logic [BaudDivW-1:0] count_q, count_d;
  logic [BitIdxW-1:0] bit_q, bit_d;
  byte_t shift_q, shift_d;
  rx_flags_t flags_q, flags_d;
  logic [BaudDivW-1:0] bit_time;
  logic [BaudDivW-1:0] half_time;
  logic half_end;
  logic bit_end;
  logic start_d;

  assign bit_time  = (baud_div_i < BaudDivW'(BaudDivMin)) ? BaudDivW'(BaudDivMin) : baud_div_i;
  assign half_time = bit_time >> 1;

  // At or past the end, so that a count above the bit time (a shorter BAUD_DIV written in
  // the middle of a character) ends the bit at once instead of running round the counter
  assign half_end  = (count_q >= half_time - 1'b1);
  assign bit_end   = (count_q >= bit_time - 1'b1);

  always_comb begin
    state_d            = state_q;
    count_d            = count_q + 1'b1;
    bit_d              = bit_q;
    shift_d            = shift_q;
    flags_d            = flags_q;
    flags_d.byte_valid = 1'b0;
    flags_d.framing    = 1'b0;
    start_d            = 1'b0;

    unique case (state_q)
      RX_IDLE: begin
        count_d = '0;
        if (rx_i) begin
          flags_d.line_idle = 1'b1;
        end else if (flags_q.line_idle && enable_i) begin
          start_d = 1'b1;
          state_d = RX_START;
        end
      end

      // Middle of the start bit: a high line here was a glitch
      RX_START: begin
        if (half_end) begin
          count_d = '0;
          bit_d   = '0;
          if (rx_i) begin
            state_d = RX_IDLE;
          end else begin
            state_d = RX_DATA;
          end
        end
      end

      RX_DATA: begin
        if (bit_end) begin
          count_d = '0;
          shift_d = {rx_i, shift_q[ByteW-1:1]};
          bit_d   = bit_q + 1'b1;
          if (bit_q == BitIdxW'(ByteW - 1)) begin
            state_d = RX_STOP;
          end
        end
      end

      RX_STOP: begin
        if (bit_end) begin
          count_d = '0;
          state_d = RX_IDLE;
          if (rx_i) begin
            flags_d.byte_valid = 1'b1;
          end else begin
            flags_d.framing   = 1'b1;
            flags_d.line_idle = 1'b0;
          end
        end
      end

      default: state_d = RX_IDLE;
    endcase
  end

  // Copy mismatches of the triplicated registers
  logic state_mismatch;
  logic count_mismatch;
  logic bit_mismatch;
  logic shift_mismatch;
  logic flags_mismatch;

  assign tmr_mismatch_o = |{state_mismatch, count_mismatch, bit_mismatch, shift_mismatch,
                            flags_mismatch};

  // Triplicated state
  dor_tmr_reg #(
    .Width     ($bits(rx_state_e)),
    .ResetValue($bits(rx_state_e)'(RX_IDLE))
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (state_d),
    .q_o       (state_bits),
    .mismatch_o(state_mismatch)
  );

  assign state_q = rx_state_e'(state_bits);

  dor_tmr_reg #(
    .Width     (BaudDivW),
    .ResetValue('0)
  ) u_count (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (count_d),
    .q_o       (count_q),
    .mismatch_o(count_mismatch)
  );

  dor_tmr_reg #(
    .Width     (BitIdxW),
    .ResetValue('0)
  ) u_bit (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (bit_d),
    .q_o       (bit_q),
    .mismatch_o(bit_mismatch)
  );

  dor_tmr_reg #(
    .Width     (ByteW),
    .ResetValue('0)
  ) u_shift (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (shift_d),
    .q_o       (shift_q),
    .mismatch_o(shift_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(rx_flags_t)),
    .ResetValue('0)
  ) u_flags (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (flags_d),
    .q_o       (flags_q),
    .mismatch_o(flags_mismatch)
  );

  assign start_o       = start_d;
  assign busy_o        = (state_q != RX_IDLE);
  assign byte_valid_o  = flags_q.byte_valid;
  assign framing_err_o = flags_q.framing;
  assign byte_o        = shift_q;

  `DOR_ASSERT(OneOutcomePerByte_A, !(flags_q.byte_valid && flags_q.framing))
  `DOR_ASSERT(StartFromIdle_A, start_d |-> state_q == RX_IDLE)
  `DOR_ASSERT(CountBelowBitTime_A, state_q != RX_IDLE |-> count_q < bit_time)

endmodule
