// Sensor input unit: SPI channels with checks, gyro vote, star-tracker UARTs.
//
// Each control tick starts every enabled, idle SPI channel. When all channels
// started by that tick have delivered their checked samples we vote the gyro
// axes, count the set and raise irq_sample_o. Good star-tracker frames raise
// irq_frame_o.
`include "dor_assert.svh"

module dor_sensor_unit
  import dor_pkg::*;
  import dor_periph_pkg::*;
#(
  parameter int unsigned NumSpi  = 4,
  parameter int unsigned NumGyro = 3,
  parameter int unsigned NumUart = 2
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      tick_i,
  input  word_t                     time_i,
  input  reg_req_t                  reg_req_i,
  output reg_rsp_t                  reg_rsp_o,
  output logic        [ NumSpi-1:0] spi_sclk_o,
  output logic        [ NumSpi-1:0] spi_cs_no,
  output logic        [ NumSpi-1:0] spi_mosi_o,
  input  logic        [ NumSpi-1:0] spi_miso_i,
  input  logic        [NumUart-1:0] uart_rx_i,
  input  sensor_inj_t               inj_i,
  output logic                      irq_sample_o,
  output logic                      irq_frame_o,
  output logic                      tmr_mismatch_o
);

  logic [NumSpi-1:0] spi_enable;
  logic [NumUart-1:0] uart_enable;
  spi_cfg_t [NumSpi-1:0] spi_cfg;
  sensor_check_cfg_t [NumSpi-1:0] check_cfg;
  uart_cfg_t [NumUart-1:0] uart_cfg;
  logic latch;
  logic [NumSpi-1:0] spi_health_clear;
  logic [NumUart-1:0] uart_health_clear;
  logic [NumUart-1:0] uart_count_clear;
  logic [NumSpi-1:0] spi_busy;
  logic [NumSpi-1:0] spi_start;
  logic [NumSpi-1:0] spi_done;
  logic [NumSpi-1:0][SpiDataW-1:0] spi_data;
  sensor_sample_t [NumSpi-1:0] sample;
  logic [NumSpi-1:0] sample_valid;
  spi_health_t [NumSpi-1:0] spi_health;
  tracker_frame_t [NumUart-1:0] frame;
  logic [NumUart-1:0] frame_done;
  uart_health_t [NumUart-1:0] uart_health;
  uart_count_t [NumUart-1:0] uart_count;
  vote_result_t vote;
  logic vote_valid;
  logic [FrameCntW-1:0] set_seq_q;

  // Copy mismatches of the triplicated registers
  logic [NumSpi-1:0] spi_mismatch;
  logic [NumSpi-1:0] chan_mismatch;
  logic set_mismatch;
  logic vote_mismatch;
  logic [NumUart-1:0] rx_mismatch;
  logic [NumUart-1:0] frame_mismatch;
  logic regs_mismatch;
  logic irq_frame_mismatch;

  assign tmr_mismatch_o = |{spi_mismatch, chan_mismatch, set_mismatch, vote_mismatch, rx_mismatch,
                            frame_mismatch, regs_mismatch, irq_frame_mismatch};

  // SPI channels
  for (genvar c = 0; c < NumSpi; c++) begin : gen_spi
    logic inj_hit;

    assign spi_start[c] = tick_i && spi_enable[c] && !spi_busy[c];
    assign inj_hit = inj_i.valid && (32'(inj_i.channel) == c);

    dor_spi_mgr u_spi (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (spi_start[c]),
      .cfg_i         (spi_cfg[c]),
      .busy_o        (spi_busy[c]),
      .done_o        (spi_done[c]),
      .data_o        (spi_data[c]),
      .sclk_o        (spi_sclk_o[c]),
      .cs_no         (spi_cs_no[c]),
      .mosi_o        (spi_mosi_o[c]),
      .miso_i        (spi_miso_i[c]),
      .tmr_mismatch_o(spi_mismatch[c])
    );

    dor_sensor_chan u_chan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tick_i        (tick_i),
      .start_i       (spi_start[c]),
      .time_i        (time_i),
      .done_i        (spi_done[c]),
      .data_i        (spi_data[c]),
      .num_bytes_i   (spi_cfg[c].num_bytes),
      .cfg_i         (check_cfg[c]),
      .inj_valid_i   (inj_hit),
      .inj_bit_i     (inj_i.bit_index),
      .latch_i       (latch),
      .health_clear_i(spi_health_clear[c]),
      .sample_o      (sample[c]),
      .sample_valid_o(sample_valid[c]),
      .health_o      (spi_health[c]),
      .tmr_mismatch_o(chan_mismatch[c])
    );
  end

  // Sample sets
  //
  // The set state decides when the vote runs and which gyros take part, and software reads the
  // stamp and the count, so all of it is triplicated.
  typedef struct packed {
    logic [NumSpi-1:0]    pending;
    logic [NumSpi-1:0]    in_set;
    logic                 active;
    word_t                stamp;
    logic [FrameCntW-1:0] seq;
  } set_state_t;

  set_state_t set_q;
  set_state_t set_d;
  logic [NumSpi-1:0] pending_q;
  logic [NumSpi-1:0] in_set_q;
  logic set_active_q;
  word_t set_stamp_q;
  logic vote_start;

  assign pending_q    = set_q.pending;
  assign in_set_q     = set_q.in_set;
  assign set_active_q = set_q.active;
  assign set_stamp_q  = set_q.stamp;
  assign set_seq_q    = set_q.seq;
  assign vote_start   = set_active_q && (pending_q == '0) && !tick_i;

  always_comb begin
    set_d = set_q;
    if (tick_i) begin
      set_d.pending = spi_start;
      set_d.in_set  = spi_start;
      set_d.active  = 1'b1;
      set_d.stamp   = time_i;
    end else begin
      set_d.pending = pending_q & ~sample_valid;
      if (vote_start) begin
        set_d.active = 1'b0;
      end
    end
    if (vote_valid) begin
      set_d.seq = set_seq_q + 1'b1;
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(set_state_t)),
    .ResetValue('0)
  ) u_set (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (set_d),
    .q_o       (set_q),
    .mismatch_o(set_mismatch)
  );

  // Gyro vote
  logic [NumGyro-1:0][NumAxes-1:0][AxisW-1:0] gyro_axis;
  logic [NumGyro-1:0][NumAxes-1:0] gyro_good;

  // Each gyro's words are corrected on the way into the vote. A double error keeps that gyro
  // out of the vote, as a failed check would.
  for (genvar g = 0; g < NumGyro; g++) begin : gen_gyro
    word_t xy_fixed;
    word_t z_fixed;
    logic  xy_single;
    logic  z_single;
    logic  xy_double;
    logic  z_double;
    logic  unused_fixed;

    dor_secded_dec u_xy_dec (
      .data_i  ({sample[g].words.axis[1], sample[g].words.axis[0]}),
      .check_i (sample[g].words.check.xy),
      .data_o  (xy_fixed),
      .single_o(xy_single),
      .double_o(xy_double)
    );

    dor_secded_dec u_z_dec (
      .data_i  ({sample[g].words.extra, sample[g].words.axis[2]}),
      .check_i (sample[g].words.check.z),
      .data_o  (z_fixed),
      .single_o(z_single),
      .double_o(z_double)
    );

    assign unused_fixed = ^{xy_single, z_single, z_fixed[XLEN-1:AxisW]};
    assign gyro_axis[g] = {z_fixed[AxisW-1:0], xy_fixed};
    assign gyro_good[g] = sample[g].flags.axis_good
                          & {NumAxes{in_set_q[g] && !sample[g].flags.stale && !xy_double && !z_double}};
  end

  dor_gyro_vote #(
    .NumGyro(NumGyro)
  ) u_vote (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (vote_start),
    .stamp_i       (set_stamp_q),
    .axis_i        (gyro_axis),
    .good_i        (gyro_good),
    .result_o      (vote),
    .valid_o       (vote_valid),
    .tmr_mismatch_o(vote_mismatch)
  );

  // Star-tracker receivers
  for (genvar u = 0; u < NumUart; u++) begin : gen_uart
    logic  rx;
    logic  rx_start;
    logic  rx_busy;
    logic  byte_valid;
    logic  framing_err;
    byte_t rx_byte;
    logic  inj_hit;

    assign inj_hit = inj_i.valid && (32'(inj_i.channel) == NumSpi + u);

    // Three voted chains, so that an upset of one chain never reaches the receiver as a glitch
    dor_sync_tmr #(
      .Width     (1),
      .ResetValue(1'b1)
    ) u_rx_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (uart_rx_i[u]),
      .q_o   (rx)
    );

    dor_uart_rx u_rx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (uart_enable[u]),
      .baud_div_i    (uart_cfg[u].baud_div),
      .rx_i          (rx),
      .start_o       (rx_start),
      .busy_o        (rx_busy),
      .byte_valid_o  (byte_valid),
      .framing_err_o (framing_err),
      .byte_o        (rx_byte),
      .tmr_mismatch_o(rx_mismatch[u])
    );

    dor_tracker_frame u_frame (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .start_i       (rx_start),
      .rx_busy_i     (rx_busy),
      .byte_valid_i  (byte_valid),
      .framing_err_i (framing_err),
      .byte_i        (rx_byte),
      .gap_limit_i   (uart_cfg[u].gap_limit),
      .inj_valid_i   (inj_hit),
      .inj_bit_i     (inj_i.bit_index),
      .latch_i       (latch),
      .health_clear_i(uart_health_clear[u]),
      .count_clear_i (uart_count_clear[u]),
      .frame_o       (frame[u]),
      .frame_done_o  (frame_done[u]),
      .health_o      (uart_health[u]),
      .count_o       (uart_count[u]),
      .tmr_mismatch_o(frame_mismatch[u])
    );
  end

  dor_sensor_regs #(
    .NumSpi (NumSpi),
    .NumUart(NumUart)
  ) u_regs (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .reg_req_i          (reg_req_i),
    .reg_rsp_o          (reg_rsp_o),
    .spi_enable_o       (spi_enable),
    .uart_enable_o      (uart_enable),
    .spi_cfg_o          (spi_cfg),
    .check_cfg_o        (check_cfg),
    .uart_cfg_o         (uart_cfg),
    .latch_o            (latch),
    .spi_health_clear_o (spi_health_clear),
    .uart_health_clear_o(uart_health_clear),
    .uart_count_clear_o (uart_count_clear),
    .spi_busy_i         (spi_busy),
    .sample_i           (sample),
    .spi_health_i       (spi_health),
    .vote_i             (vote),
    .set_seq_i          (set_seq_q),
    .frame_i            (frame),
    .uart_health_i      (uart_health),
    .uart_count_i       (uart_count),
    .tmr_mismatch_o     (regs_mismatch)
  );

  // Interrupt pulses
  logic irq_frame_q;

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_irq_frame (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (|frame_done),
    .q_o       (irq_frame_q),
    .mismatch_o(irq_frame_mismatch)
  );

  assign irq_sample_o = vote_valid;
  assign irq_frame_o  = irq_frame_q;

  `DOR_ASSERT_INIT(GyrosFitSpi_A, NumGyro < NumSpi && NumGyro <= 3)
  `DOR_ASSERT_INIT(ChannelsFitInjection_A, NumSpi + NumUart <= MaxPeriph)
  `DOR_ASSERT(PendingOnlyInSet_A, (pending_q & ~in_set_q) == '0)
  `DOR_ASSERT(IrqSamplePulse_A, irq_sample_o |=> !irq_sample_o)

endmodule
