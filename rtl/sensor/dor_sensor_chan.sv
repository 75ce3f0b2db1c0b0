// Checks of one SPI sensor channel: range, rate of change, stuck value, staleness.
//
// The axes of each finished read are checked in the cycle the read ends and the
// checked sample is registered one cycle later. The rate check compares with the
// last good value of the same axis and is skipped while there is none or while
// the channel is stale, so that a channel can recover after a long outage.
// Every kind of bad sample has its own saturating counter. The words of the
// checked sample carry SECDED check bits from the cycle the read ends, and the
// state that decides the flags, the flags themselves and the counters are
// triplicated.
`include "dor_assert.svh"

module dor_sensor_chan
  import dor_pkg::*;
  import dor_periph_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              tick_i,
  input  logic                              start_i,
  input  word_t                             time_i,
  input  logic                              done_i,
  input  logic              [ SpiDataW-1:0] data_i,
  input  logic              [SpiCountW-1:0] num_bytes_i,
  input  sensor_check_cfg_t                 cfg_i,
  input  logic                              inj_valid_i,
  input  logic              [          5:0] inj_bit_i,
  input  logic                              latch_i,
  input  logic                              health_clear_i,
  output sensor_sample_t                    sample_o,
  output logic                              sample_valid_o,
  output spi_health_t                       health_o,
  output logic                              tmr_mismatch_o
);

  localparam int unsigned DiffW = AxisW + 2;

  typedef logic signed [DiffW-1:0] diff_t;

  // Copy mismatches of the triplicated registers
  logic inj_pending_mismatch;
  logic inj_bit_mismatch;
  logic check_mismatch;
  logic stale_mismatch;
  logic flags_mismatch;
  logic sample_valid_mismatch;
  logic health_mismatch;

  assign tmr_mismatch_o = |{inj_pending_mismatch, inj_bit_mismatch, check_mismatch, stale_mismatch,
                            flags_mismatch, sample_valid_mismatch, health_mismatch};

  // Start stamp and injection
  //
  // A pending injection flips a bit of a read that then passes as good, so its flag and bit
  // index are triplicated. The stamp takes its check bits from the timer value.
  word_t start_stamp_q;
  word_check_t start_check_q;
  word_check_t time_check;
  logic inj_pending_q;
  logic inj_pending_d;
  logic [5:0] inj_bit_q;
  logic [5:0] inj_bit_d;
  logic [SpiDataW-1:0] data;

  dor_secded_enc u_stamp_enc (
    .data_i (time_i),
    .check_o(time_check)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_stamp_q <= '0;
      start_check_q <= '0;
    end else if (start_i) begin
      start_stamp_q <= time_i;
      start_check_q <= time_check;
    end
  end

  assign inj_pending_d = inj_valid_i || (inj_pending_q && !done_i);
  assign inj_bit_d     = inj_valid_i ? inj_bit_i : inj_bit_q;

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_inj_pending (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (inj_pending_d),
    .q_o       (inj_pending_q),
    .mismatch_o(inj_pending_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(inj_bit_q)),
    .ResetValue('0)
  ) u_inj_bit (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (inj_bit_d),
    .q_o       (inj_bit_q),
    .mismatch_o(inj_bit_mismatch)
  );

  assign data = data_i ^ ({{(SpiDataW - 1) {1'b0}}, inj_pending_q} << inj_bit_q);

  // Per-axis checks
  typedef struct packed {
    logic [NumAxes-1:0][AxisW-1:0] prev_raw;
    logic [NumAxes-1:0][AxisW-1:0] good_value;
    logic [NumAxes-1:0]            good_valid;
    logic                          have_prev;
    health_cnt_t [NumAxes-1:0]     repeats;
  } check_state_t;

  check_state_t check_q;
  check_state_t check_d;
  logic [NumAxes-1:0][AxisW-1:0] axis;
  logic [NumAxes-1:0][AxisW-1:0] prev_raw_q;
  logic [NumAxes-1:0][AxisW-1:0] reference_q;
  logic [NumAxes-1:0] reference_valid_q;
  logic have_prev_q;
  health_cnt_t [NumAxes-1:0] repeat_q;
  health_cnt_t [NumAxes-1:0] repeat_d;
  logic [NumAxes-1:0] range_fail;
  logic [NumAxes-1:0] rate_fail;
  logic [NumAxes-1:0] stuck_fail;
  logic [NumAxes-1:0] axis_good;
  logic stale_q;
  diff_t rate_limit;

  assign rate_limit = diff_t'(cfg_i.limits.rate);

  // A read of all ones is what an absent device gives with MISO pulled high,
  // so we fail the stuck check of every axis on it.
  logic [SpiDataW-1:0] unused_lanes;
  logic dead_line;

  assign unused_lanes = {SpiDataW{1'b1}} >> (ByteW * 32'(num_bytes_i));
  assign dead_line    = (num_bytes_i != '0) && ((data | unused_lanes) == '1);

  for (genvar a = 0; a < NumAxes; a++) begin : gen_axis
    diff_t step;

    assign axis[a] = data[SpiDataW-1-a*AxisW-:AxisW];
    assign step = diff_t'($signed(axis[a])) - diff_t'($signed(reference_q[a]));
    assign range_fail[a] = ($signed(
        axis[a]
    ) < cfg_i.range.minimum) || ($signed(
        axis[a]
    ) > cfg_i.range.maximum);
    assign rate_fail[a] = reference_valid_q[a] && !stale_q
                          && ((step > rate_limit) || (step < -rate_limit));
    assign repeat_d[a] = (have_prev_q && axis[a] == prev_raw_q[a]) ? sat_inc(
        repeat_q[a], 1'b1
    ) : health_cnt_t'(1);
    assign stuck_fail[a] = dead_line
                           || ((cfg_i.limits.stuck_count != '0) && (repeat_d[a] >= cfg_i.limits.stuck_count));
    assign axis_good[a] = !(range_fail[a] || rate_fail[a] || stuck_fail[a]);
  end

  assign prev_raw_q        = check_q.prev_raw;
  assign reference_q       = check_q.good_value;
  assign reference_valid_q = check_q.good_valid;
  assign have_prev_q       = check_q.have_prev;
  assign repeat_q          = check_q.repeats;

  always_comb begin
    check_d           = check_q;
    check_d.have_prev = 1'b1;
    check_d.prev_raw  = axis;
    check_d.repeats   = repeat_d;
    for (int a = 0; a < NumAxes; a++) begin
      if (axis_good[a]) begin
        check_d.good_value[a] = axis[a];
        check_d.good_valid[a] = 1'b1;
      end
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(check_state_t)),
    .ResetValue('0)
  ) u_check (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (done_i),
    .d_i       (check_d),
    .q_o       (check_q),
    .mismatch_o(check_mismatch)
  );

  // Stale timeout in ticks
  logic sample_good;
  health_cnt_t since_good_q, since_good_d;
  logic stale_d;

  assign sample_good = done_i && (&axis_good);

  always_comb begin
    since_good_d = sample_good ? '0 : since_good_q;
    since_good_d = sat_inc(since_good_d, tick_i);
  end

  assign stale_d = (since_good_d > cfg_i.limits.stale_ticks);

  dor_tmr_reg #(
    .Width     ($bits(health_cnt_t) + 1),
    .ResetValue('0)
  ) u_stale (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       ({since_good_d, stale_d}),
    .q_o       ({since_good_q, stale_q}),
    .mismatch_o(stale_mismatch)
  );

  // Checked sample
  //
  // The words are encoded from the values that were just checked and are corrected where they
  // are used, by the vote and at the register read.
  sample_words_t words_q;
  sample_flags_t flags_q;
  sample_flags_t flags_d;
  logic [AxisW-1:0] extra;
  word_check_t xy_check;
  word_check_t z_check;
  logic sample_valid_q;

  assign extra = data[SpiDataW-1-NumAxes*AxisW-:AxisW];

  dor_secded_enc u_xy_enc (
    .data_i ({axis[1], axis[0]}),
    .check_o(xy_check)
  );

  dor_secded_enc u_z_enc (
    .data_i ({extra, axis[2]}),
    .check_o(z_check)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
    end else if (done_i) begin
      words_q.axis        <= axis;
      words_q.extra       <= extra;
      words_q.stamp       <= start_stamp_q;
      words_q.check.xy    <= xy_check;
      words_q.check.z     <= z_check;
      words_q.check.stamp <= start_check_q;
    end
  end

  always_comb begin
    flags_d = flags_q;
    if (done_i) begin
      flags_d.valid      = 1'b1;
      flags_d.fresh      = 1'b1;
      flags_d.range_fail = range_fail;
      flags_d.rate_fail  = rate_fail;
      flags_d.stuck_fail = stuck_fail;
      flags_d.axis_good  = axis_good;
    end else if (latch_i) begin
      flags_d.fresh = 1'b0;
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(sample_flags_t)),
    .ResetValue('0)
  ) u_flags (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (flags_d),
    .q_o       (flags_q),
    .mismatch_o(flags_mismatch)
  );

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_sample_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (done_i),
    .q_o       (sample_valid_q),
    .mismatch_o(sample_valid_mismatch)
  );

  always_comb begin
    sample_o.flags       = flags_q;
    sample_o.flags.stale = stale_q;
    sample_o.words       = words_q;
  end

  assign sample_valid_o = sample_valid_q;

  // Health counters, triplicated
  spi_health_t health_q;
  spi_health_t health_d;

  always_comb begin
    health_d = health_q;
    if (health_clear_i) begin
      health_d = '0;
    end else begin
      health_d.range = sat_inc(health_q.range, done_i && (|range_fail));
      health_d.rate  = sat_inc(health_q.rate, done_i && (|rate_fail));
      health_d.stuck = sat_inc(health_q.stuck, done_i && (|stuck_fail));
      health_d.stale = sat_inc(health_q.stale, stale_d && !stale_q);
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(spi_health_t)),
    .ResetValue('0)
  ) u_health (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (health_d),
    .q_o       (health_q),
    .mismatch_o(health_mismatch)
  );

  assign health_o = health_q;

  `DOR_ASSERT(GoodSampleClearsStale_A, sample_good |=> !stale_q || cfg_i.limits.stale_ticks == '0)
  `DOR_ASSERT(
      AxisGoodMatchesFails_A,
      sample_valid_q |-> flags_q.axis_good == ~(flags_q.range_fail | flags_q.rate_fail | flags_q.stuck_fail))
  `DOR_ASSERT_KNOWN(SampleValidKnown_A, sample_valid_q)

endmodule
