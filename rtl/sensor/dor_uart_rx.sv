// UART byte receiver, 8N1, with a programmable bit time in cycles.
//
// We look for a falling edge on a line that was seen idle, check the start bit
// at its middle, then sample eight data bits LSB first and the stop bit at
// their middles. A low stop bit is a framing error, and the receiver then waits
// for the line to go high before it looks for the next start bit.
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
  output byte_t                byte_o
);

  localparam int unsigned BitIdxW = 3;

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_START,
    RX_DATA,
    RX_STOP
  } rx_state_e;

  rx_state_e state_q, state_d;
  logic [BaudDivW-1:0] count_q, count_d;
  logic [BitIdxW-1:0] bit_q, bit_d;
  byte_t shift_q, shift_d;
  logic line_idle_q, line_idle_d;
  logic [BaudDivW-1:0] bit_time;
  logic [BaudDivW-1:0] half_time;
  logic byte_valid_d, byte_valid_q;
  logic framing_d, framing_q;
  logic start_d;

  assign bit_time  = (baud_div_i < BaudDivW'(BaudDivMin)) ? BaudDivW'(BaudDivMin) : baud_div_i;
  assign half_time = bit_time >> 1;

  always_comb begin
    state_d      = state_q;
    count_d      = count_q + 1'b1;
    bit_d        = bit_q;
    shift_d      = shift_q;
    line_idle_d  = line_idle_q;
    byte_valid_d = 1'b0;
    framing_d    = 1'b0;
    start_d      = 1'b0;

    unique case (state_q)
      RX_IDLE: begin
        count_d = '0;
        if (rx_i) begin
          line_idle_d = 1'b1;
        end else if (line_idle_q && enable_i) begin
          start_d = 1'b1;
          state_d = RX_START;
        end
      end

      // Middle of the start bit: a high line here was a glitch
      RX_START: begin
        if (count_q == half_time - 1'b1) begin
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
        if (count_q == bit_time - 1'b1) begin
          count_d = '0;
          shift_d = {rx_i, shift_q[ByteW-1:1]};
          bit_d   = bit_q + 1'b1;
          if (bit_q == BitIdxW'(ByteW - 1)) begin
            state_d = RX_STOP;
          end
        end
      end

      RX_STOP: begin
        if (count_q == bit_time - 1'b1) begin
          count_d = '0;
          state_d = RX_IDLE;
          if (rx_i) begin
            byte_valid_d = 1'b1;
          end else begin
            framing_d   = 1'b1;
            line_idle_d = 1'b0;
          end
        end
      end

      default: state_d = RX_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= RX_IDLE;
      count_q      <= '0;
      bit_q        <= '0;
      shift_q      <= '0;
      line_idle_q  <= 1'b0;
      byte_valid_q <= 1'b0;
      framing_q    <= 1'b0;
    end else begin
      state_q      <= state_d;
      count_q      <= count_d;
      bit_q        <= bit_d;
      shift_q      <= shift_d;
      line_idle_q  <= line_idle_d;
      byte_valid_q <= byte_valid_d;
      framing_q    <= framing_d;
    end
  end

  assign start_o       = start_d;
  assign busy_o        = (state_q != RX_IDLE);
  assign byte_valid_o  = byte_valid_q;
  assign framing_err_o = framing_q;
  assign byte_o        = shift_q;

  `DOR_ASSERT(OneOutcomePerByte_A, !(byte_valid_q && framing_q))
  `DOR_ASSERT(StartFromIdle_A, start_d |-> state_q == RX_IDLE)
  `DOR_ASSERT(CountBelowBitTime_A, state_q != RX_IDLE |-> count_q < bit_time)

endmodule
