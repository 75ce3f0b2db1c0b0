// Checks of one SPI sensor channel: range, rate of change, stuck value, staleness.
//
// The axes of each finished read are checked in the cycle the read ends and the
// checked sample is registered one cycle later. The rate check compares with the
// last good value of the same axis and is skipped while there is none or while
// the channel is stale, so that a channel can recover after a long outage.
// Every kind of bad sample has its own saturating counter.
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
  output spi_health_t                       health_o
);

  localparam int unsigned DiffW = AxisW + 2;

  typedef logic signed [DiffW-1:0] diff_t;

  // Start stamp and injection
  word_t start_stamp_q;
  logic inj_pending_q;
  logic [5:0] inj_bit_q;
  logic [SpiDataW-1:0] data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_stamp_q <= '0;
      inj_pending_q <= 1'b0;
      inj_bit_q     <= '0;
    end else begin
      if (start_i) begin
        start_stamp_q <= time_i;
      end
      if (inj_valid_i) begin
        inj_pending_q <= 1'b1;
        inj_bit_q     <= inj_bit_i;
      end else if (done_i) begin
        inj_pending_q <= 1'b0;
      end
    end
  end

  assign data = data_i ^ ({{(SpiDataW - 1) {1'b0}}, inj_pending_q} << inj_bit_q);

  // Per-axis checks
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_raw_q        <= '0;
      reference_q       <= '0;
      reference_valid_q <= '0;
      have_prev_q       <= 1'b0;
      repeat_q          <= '0;
    end else if (done_i) begin
      have_prev_q <= 1'b1;
      prev_raw_q  <= axis;
      repeat_q    <= repeat_d;
      for (int a = 0; a < NumAxes; a++) begin
        if (axis_good[a]) begin
          reference_q[a]       <= axis[a];
          reference_valid_q[a] <= 1'b1;
        end
      end
    end
  end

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_good_q <= '0;
      stale_q      <= 1'b0;
    end else begin
      since_good_q <= since_good_d;
      stale_q      <= stale_d;
    end
  end

  // Checked sample
  sensor_sample_t sample_q;
  logic sample_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q       <= '0;
      sample_valid_q <= 1'b0;
    end else begin
      sample_valid_q <= done_i;
      if (done_i) begin
        sample_q.flags.valid      <= 1'b1;
        sample_q.flags.fresh      <= 1'b1;
        sample_q.flags.range_fail <= range_fail;
        sample_q.flags.rate_fail  <= rate_fail;
        sample_q.flags.stuck_fail <= stuck_fail;
        sample_q.flags.axis_good  <= axis_good;
        sample_q.axis             <= axis;
        sample_q.extra            <= data[SpiDataW-1-NumAxes*AxisW-:AxisW];
        sample_q.stamp            <= start_stamp_q;
      end else if (latch_i) begin
        sample_q.flags.fresh <= 1'b0;
      end
    end
  end

  always_comb begin
    sample_o             = sample_q;
    sample_o.flags.stale = stale_q;
  end

  assign sample_valid_o = sample_valid_q;

  // Health counters
  spi_health_t health_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      health_q <= '0;
    end else if (health_clear_i) begin
      health_q <= '0;
    end else begin
      health_q.range <= sat_inc(health_q.range, done_i && (|range_fail));
      health_q.rate  <= sat_inc(health_q.rate, done_i && (|rate_fail));
      health_q.stuck <= sat_inc(health_q.stuck, done_i && (|stuck_fail));
      health_q.stale <= sat_inc(health_q.stale, stale_d && !stale_q);
    end
  end

  assign health_o = health_q;

  `DOR_ASSERT(GoodSampleClearsStale_A, sample_good |=> !stale_q || cfg_i.limits.stale_ticks == '0)
  `DOR_ASSERT(
      AxisGoodMatchesFails_A,
      sample_valid_q |-> sample_q.flags.axis_good == ~(sample_q.flags.range_fail | sample_q.flags.rate_fail | sample_q.flags.stuck_fail))
  `DOR_ASSERT_KNOWN(SampleValidKnown_A, sample_valid_q)

endmodule
