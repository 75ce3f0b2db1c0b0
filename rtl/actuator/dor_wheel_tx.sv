// Wheel command frame transmitter, 8N1 at a programmable bit time.
//
// A frame is sync, wheel number, command high and low, sequence number and the
// CRC-16 over the four bytes between sync and CRC. The transmitter's registers
// are held in three copies, and the shifter, the CRC, the sequence numbers and
// the frame control state also carry parity bits checked every cycle on the
// voted value. A failed check cuts the frame, holds the line idle for a gap so
// that the wheel drops the stub, and raises check_err_o. After the gap we send
// the cut frame again from the applied command under its own sequence number,
// once; a second cut in a row gives up and raises abandon_o. A send request
// during a frame is kept for one more frame, which takes the command applied at
// its start and replaces a waiting resend. Safe mode cuts the frame in flight at
// once and, after the same gap, sends one frame with command zero.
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
  output logic                     abandon_o,
  output logic      [    SeqW-1:0] seq_o,
  output logic                     tmr_mismatch_o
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
  logic resend_q, resend_d;
  logic in_flight_q, in_flight_d;
  logic resent_q, resent_d;
  logic start_resend;
  logic abandon_d, abandon_q;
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
  logic cut;

  // Copy mismatches of the triplicated registers
  logic regs_mismatch;
  logic report_mismatch;
  logic queue_mismatch;

  assign tmr_mismatch_o = regs_mismatch || report_mismatch || queue_mismatch;

  // Check bits of the transmitter's own state
  logic shift_parity_q;
  logic crc_parity_q;
  logic seq_parity_q;
  logic frame_seq_parity_q, frame_seq_parity_d;
  logic control_parity_q, control_parity_d;
  logic shift_ok;
  logic crc_ok;
  logic crc_live;
  logic seq_ok;
  logic control_ok;
  logic frame_ok;

  assign bit_time = (baud_div_i < BaudDivW'(BaudDivMin)) ? BaudDivW'(BaudDivMin) : baud_div_i;
  assign bit_end = (baud_q == bit_time - 1'b1);
  assign safe_entry = safe_mode_i && !safe_frame_q && !safe_done_q;

  // State checks. The CRC matters until its low byte is in the shifter.
  assign shift_ok = (^shift_q) == shift_parity_q;
  assign crc_ok = (^crc_q) == crc_parity_q;
  assign crc_live = (state_q == TX_FRAME) && (byte_idx_q != BYTE_CRC_LOW);
  assign seq_ok = (^seq_q) == seq_parity_q;
  assign control_ok = (^{state_q, byte_idx_q, bit_idx_q, baud_q, gap_q, safe_frame_q})
      == control_parity_q;
  assign frame_ok = control_ok && (shift_ok || (state_q != TX_FRAME)) && (crc_ok || !crc_live);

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
      BYTE_SEQ: begin
        next_byte    = frame_seq_q;
        next_byte_ok = (^next_byte) == frame_seq_parity_q;
      end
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
    state_d            = state_q;
    byte_idx_d         = byte_idx_q;
    bit_idx_d          = bit_idx_q;
    baud_d             = baud_q;
    gap_d              = gap_q;
    shift_d            = shift_q;
    frame_cmd_d        = frame_cmd_q;
    seq_d              = seq_q;
    frame_seq_d        = frame_seq_q;
    frame_seq_parity_d = frame_seq_parity_q;
    crc_d              = crc_q;
    pending_d          = pending_q || (send_i && !safe_mode_i);
    resend_d           = resend_q;
    in_flight_d        = in_flight_q;
    resent_d           = resent_q;
    safe_frame_d       = safe_frame_q;
    safe_done_d        = safe_done_q && safe_mode_i;
    done_d             = 1'b0;
    check_err_d        = !seq_ok;
    abandon_d          = 1'b0;
    start_frame        = 1'b0;
    start_resend       = 1'b0;
    cut                = !frame_ok;
    start_cmd          = safe_frame_q ? ActZero : command_i;

    unique case (state_q)
      // A command that fails its check is set to zero by the limiter in the next cycle, which
      // also reports it, so the frame waits that cycle and goes out with zero. A new release
      // wins over a resend.
      TX_IDLE: begin
        if ((pending_d || resend_q) && !safe_mode_i && act_word_ok(command_i)) begin
          start_frame  = 1'b1;
          start_resend = !pending_d;
          pending_d    = 1'b0;
        end
      end

      TX_GAP: begin
        baud_d = baud_q + 1'b1;
        if (bit_end) begin
          baud_d = '0;
          gap_d  = gap_q - 1'b1;
          if (gap_q == GapIdxW'(1)) begin
            if (safe_frame_q) begin
              start_frame = 1'b1;
            end else begin
              state_d = TX_IDLE;
            end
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
              in_flight_d  = 1'b0;
              resent_d     = 1'b0;
              done_d       = 1'b1;
              safe_done_d  = safe_frame_q && safe_mode_i;
              safe_frame_d = 1'b0;
            end else if (!next_byte_ok) begin
              cut = 1'b1;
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

    // A resend takes the number of the cut frame from the counter, with fresh parity, because
    // the frame's own copy may be what failed
    if (start_frame) begin
      state_d            = TX_FRAME;
      byte_idx_d         = BYTE_SYNC;
      bit_idx_d          = '0;
      baud_d             = '0;
      shift_d            = {1'b1, WheelSync, 1'b0};
      frame_cmd_d        = start_cmd;
      frame_seq_d        = seq_q;
      frame_seq_parity_d = ^seq_q;
      seq_d              = seq_q + 1'b1;
      crc_d              = Crc16Init;
      resend_d           = 1'b0;
      in_flight_d        = 1'b1;
      resent_d           = start_resend;
      if (start_resend) begin
        frame_seq_d        = seq_q - 1'b1;
        frame_seq_parity_d = ^frame_seq_d;
        seq_d              = seq_q;
      end
    end

    // A failed check ends the frame like safe mode does: the line idles for the gap, so the
    // wheel drops what it has, and a frame still pending waits for the gap's end. Only a frame
    // in flight is sent again, and only once. A frame that was to start in this cycle stays
    // queued with its number.
    if (cut) begin
      pending_d    = pending_d || (start_frame && !start_resend && !safe_frame_q);
      seq_d        = start_frame ? seq_q : seq_d;
      state_d      = TX_GAP;
      gap_d        = GapIdxW'(SafeGapBits);
      baud_d       = '0;
      bit_idx_d    = '0;
      byte_idx_d   = BYTE_SYNC;
      shift_d      = '1;
      safe_frame_d = safe_mode_i;
      check_err_d  = 1'b1;
      done_d       = 1'b0;
      resend_d     = (resend_q || (in_flight_q && !resent_q)) && !safe_mode_i;
      abandon_d    = in_flight_q && resent_q && !safe_mode_i;
      in_flight_d  = 1'b0;
      resent_d     = 1'b0;
    end

    // Safe mode drops the frame in flight and queues the zero frame behind a gap
    if (safe_entry) begin
      state_d      = TX_GAP;
      gap_d        = GapIdxW'(SafeGapBits);
      baud_d       = '0;
      pending_d    = 1'b0;
      resend_d     = 1'b0;
      in_flight_d  = 1'b0;
      resent_d     = 1'b0;
      safe_frame_d = 1'b1;
      shift_d      = '1;
      check_err_d  = 1'b0;
      done_d       = 1'b0;
    end

    control_parity_d = ^{state_d, byte_idx_d, bit_idx_d, baud_d, gap_d, safe_frame_d};
  end

  // Frame state, command, sequence numbers and CRC in three copies, each with its check bits.
  // A single upset is outvoted before the line or a check sees it, so it neither cuts a frame
  // nor changes one. The checks above stay for a voted value that fails.
  typedef struct packed {
    tx_state_e           state;
    frame_byte_e         byte_idx;
    logic [CharIdxW-1:0] bit_idx;
    logic [BaudDivW-1:0] baud;
    logic [GapIdxW-1:0]  gap;
    logic                safe_frame;
    logic                control_parity;
    logic [CharBits-1:0] shift;
    logic                shift_parity;
    crc16_t              crc;
    logic                crc_parity;
    act_word_t           frame_cmd;
    logic [SeqW-1:0]     seq;
    logic                seq_parity;
    logic [SeqW-1:0]     frame_seq;
    logic                frame_seq_parity;
  } tx_regs_t;

  localparam tx_regs_t TxRegsReset = '{
      state: TX_IDLE,
      byte_idx: BYTE_SYNC,
      bit_idx: '0,
      baud: '0,
      gap: '0,
      safe_frame: 1'b0,
      control_parity: 1'b0,
      shift: '1,
      shift_parity: ^{CharBits{1'b1}},
      crc: Crc16Init,
      crc_parity: ^Crc16Init,
      frame_cmd: ActZero,
      seq: '0,
      seq_parity: 1'b0,
      frame_seq: '0,
      frame_seq_parity: 1'b0
  };

  tx_regs_t regs_d;
  tx_regs_t regs_q;

  always_comb begin
    regs_d.state            = state_d;
    regs_d.byte_idx         = byte_idx_d;
    regs_d.bit_idx          = bit_idx_d;
    regs_d.baud             = baud_d;
    regs_d.gap              = gap_d;
    regs_d.safe_frame       = safe_frame_d;
    regs_d.control_parity   = control_parity_d;
    regs_d.shift            = shift_d;
    regs_d.shift_parity     = ^shift_d;
    regs_d.crc              = crc_d;
    regs_d.crc_parity       = ^crc_d;
    regs_d.frame_cmd        = frame_cmd_d;
    regs_d.seq              = seq_d;
    regs_d.seq_parity       = ^seq_d;
    regs_d.frame_seq        = frame_seq_d;
    regs_d.frame_seq_parity = frame_seq_parity_d;
  end

  dor_tmr_reg #(
    .Width     ($bits(tx_regs_t)),
    .ResetValue(TxRegsReset)
  ) u_regs (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (regs_d),
    .q_o       (regs_q),
    .mismatch_o(regs_mismatch)
  );

  assign state_q            = regs_q.state;
  assign byte_idx_q         = regs_q.byte_idx;
  assign bit_idx_q          = regs_q.bit_idx;
  assign baud_q             = regs_q.baud;
  assign gap_q              = regs_q.gap;
  assign safe_frame_q       = regs_q.safe_frame;
  assign control_parity_q   = regs_q.control_parity;
  assign shift_q            = regs_q.shift;
  assign shift_parity_q     = regs_q.shift_parity;
  assign crc_q              = regs_q.crc;
  assign crc_parity_q       = regs_q.crc_parity;
  assign frame_cmd_q        = regs_q.frame_cmd;
  assign seq_q              = regs_q.seq;
  assign seq_parity_q       = regs_q.seq_parity;
  assign frame_seq_q        = regs_q.frame_seq;
  assign frame_seq_parity_q = regs_q.frame_seq_parity;

  // Report flags and the end of the safe frame, triplicated because an upset of one would raise
  // ERR_ACT_CHECK or the frame-done interrupt, or skip the safe frame when safe mode arrives
  typedef struct packed {
    logic safe_done;
    logic done;
    logic check_err;
    logic abandon;
  } report_t;

  report_t report_q;

  dor_tmr_reg #(
    .Width     ($bits(report_t)),
    .ResetValue('0)
  ) u_report (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       ({safe_done_d, done_d, check_err_d, abandon_d}),
    .q_o       (report_q),
    .mismatch_o(report_mismatch)
  );

  assign safe_done_q = report_q.safe_done;
  assign done_q      = report_q.done;
  assign check_err_q = report_q.check_err;
  assign abandon_q   = report_q.abandon;

  // Flags that decide whether a frame goes out. They are triplicated rather than checked,
  // because a failed check of a flag that starts a frame can only guess what the flag was.
  typedef struct packed {
    logic pending;
    logic resend;
    logic in_flight;
    logic resent;
  } queue_t;

  queue_t queue_q;

  dor_tmr_reg #(
    .Width     ($bits(queue_t)),
    .ResetValue('0)
  ) u_queue (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       ({pending_d, resend_d, in_flight_d, resent_d}),
    .q_o       (queue_q),
    .mismatch_o(queue_mismatch)
  );

  assign pending_q   = queue_q.pending;
  assign resend_q    = queue_q.resend;
  assign in_flight_q = queue_q.in_flight;
  assign resent_q    = queue_q.resent;

  // The line goes idle in the cycle safe mode arrives, ahead of the registers
  assign tx_o        = (safe_mode_i && !safe_frame_q) ? 1'b1 : (state_q != TX_FRAME) || shift_q[0];

  assign busy_o      = (state_q != TX_IDLE) || pending_q || resend_q;
  assign done_o      = done_q;
  assign check_err_o = check_err_q;
  assign abandon_o   = abandon_q;
  assign seq_o       = seq_q;

  `DOR_ASSERT(SafeLineIdleAtOnce_A, safe_mode_i && !safe_frame_q |-> tx_o)
  `DOR_ASSERT(SafeFrameIsZero_A, state_q == TX_FRAME && safe_frame_q |-> frame_cmd_q == ActZero)
  `DOR_ASSERT(IdleLineHigh_A, state_q != TX_FRAME |-> tx_o)
  `DOR_ASSERT(FailedCheckCuts_A, !frame_ok && !safe_entry |=> state_q == TX_GAP && check_err_o)
  `DOR_ASSERT(CutGapEndsIdle_A,
              state_q == TX_GAP && !safe_frame_q && !safe_mode_i |=> state_q != TX_FRAME)
  `DOR_ASSERT(ResendOnlyAfterCut_A, resend_q && !$past(resend_q) |-> $past(cut))
  `DOR_ASSERT(AbandonIsError_A, abandon_q |-> check_err_q)
  `DOR_ASSERT(NoSendInSafeMode_A, safe_mode_i && state_q == TX_FRAME |-> safe_frame_q || !$past
                                  (safe_mode_i))

endmodule
