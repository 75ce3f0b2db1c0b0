// Unit testbench of the sensor input unit
`timescale 1ns / 1ps
`include "dor_tb_flip.svh"

module tb_sensor;

  import dor_pkg::*;
  import dor_build_pkg::*;
  import dor_periph_pkg::*;

  localparam int unsigned NumSpi = num_spi(DefaultBuild);
  localparam int unsigned NumGyro = num_gyros(DefaultBuild);
  localparam int unsigned NumUart = num_uart(DefaultBuild);
  localparam int unsigned Watchdog = 3000000;

  logic clk;
  logic rst_n;
  logic tick;
  word_t time_now;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic [NumSpi-1:0] spi_sclk;
  logic [NumSpi-1:0] spi_cs_n;
  logic [NumSpi-1:0] spi_mosi;
  logic [NumSpi-1:0] spi_miso;
  logic [NumUart-1:0] uart_rx;
  sensor_inj_t inj;
  logic irq_sample;
  logic irq_frame;

  int unsigned errors;
  int unsigned cycle;
  string test_name;

  dor_sensor_unit #(
      .NumSpi (NumSpi),
      .NumGyro(NumGyro),
      .NumUart(NumUart)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .tick_i      (tick),
      .time_i      (time_now),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (reg_rsp),
      .spi_sclk_o  (spi_sclk),
      .spi_cs_no   (spi_cs_n),
      .spi_mosi_o  (spi_mosi),
      .spi_miso_i  (spi_miso),
      .uart_rx_i   (uart_rx),
      .inj_i       (inj),
      .irq_sample_o(irq_sample),
      .irq_frame_o (irq_frame)
  );

  initial begin
    clk = 1'b0;
    forever #8 clk = !clk;
  end

  // Free-running time base; its value at a cycle is what the unit stamps
  always @(posedge clk) begin
    cycle    <= cycle + 1;
    time_now <= time_now + 32'd3;
    if (cycle > Watchdog) begin
      $error("watchdog: test %s did not finish", test_name);
      $finish;
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------

  task automatic reg_access(input logic write, input logic [11:0] addr, input word_t wdata,
                            output word_t rdata, output logic rsp_err);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = {4'h4, addr};
    reg_req.wdata = wdata;
    reg_req.strb  = 4'hF;
    reg_req.src   = write ? REG_SRC_DRAIN : REG_SRC_CORE;
    @(negedge clk);
    reg_req.valid = 1'b0;
    if (!reg_rsp.valid) fail($sformatf("no response one cycle after request to %h", addr));
    rdata   = reg_rsp.rdata;
    rsp_err = reg_rsp.err;
  endtask

  task automatic wr(input logic [11:0] addr, input word_t wdata);
    word_t rdata;
    logic  rsp_err;
    reg_access(1'b1, addr, wdata, rdata, rsp_err);
    if (rsp_err) fail($sformatf("write to %h refused", addr));
  endtask

  task automatic rd(input logic [11:0] addr, output word_t rdata);
    logic rsp_err;
    reg_access(1'b0, addr, '0, rdata, rsp_err);
    if (rsp_err) fail($sformatf("read of %h refused", addr));
  endtask

  function automatic logic [11:0] spi_reg(int c, logic [11:0] r);
    return SensSpiBase + 12'(c * 32) + r;
  endfunction

  function automatic logic [11:0] uart_reg(int u, logic [11:0] r);
    return SensUartBase + 12'(u * 128) + r;
  endfunction

  // ---------------------------------------------------------------------------
  // SPI devices
  // ---------------------------------------------------------------------------

  // Next reply of each device: eight data bytes, byte 0 first
  logic [63:0] reply[NumSpi];
  logic [7:0] command_seen[NumSpi];
  bit dev_cpol[NumSpi];
  bit dev_cpha[NumSpi];
  int dev_bytes[NumSpi];

  for (genvar c = 0; c < NumSpi; c++) begin : gen_device
    logic [71:0] out_bits;
    logic [7:0] in_bits;
    int bit_count;

    always @(negedge spi_cs_n[c]) begin
      out_bits  = {8'hFF, reply[c]};
      bit_count = 0;
      in_bits   = '0;
      if (!dev_cpha[c]) begin
        spi_miso[c] = out_bits[71];
        out_bits    = out_bits << 1;
      end
    end

    always @(spi_sclk[c]) begin
      if (spi_cs_n[c] === 1'b0) begin
        // Leading edge leaves the idle level
        if ((spi_sclk[c] != dev_cpol[c]) ^ dev_cpha[c]) begin
          if (bit_count < 8) in_bits = {in_bits[6:0], spi_mosi[c]};
          bit_count++;
          if (bit_count == 8) command_seen[c] = in_bits;
        end else begin
          spi_miso[c] = out_bits[71];
          out_bits    = out_bits << 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Check and vote models
  // ---------------------------------------------------------------------------

  typedef struct {
    int range_min;
    int range_max;
    int rate_limit;
    int stuck_count;
    int stale_ticks;
  } check_cfg_t;

  typedef struct {
    int axis[3];
    int extra;
    bit range_fail[3];
    bit rate_fail[3];
    bit stuck_fail[3];
    bit axis_good[3];
    bit stale;
    bit valid;
    int reference[3];
    bit reference_valid[3];
    int prev_raw[3];
    bit have_prev;
    int repeats[3];
    int since_good;
    int health[4];
    word_t stamp;
  } chan_model_t;

  check_cfg_t  cfg  [NumSpi];
  chan_model_t model[NumSpi];

  function automatic int sat8(int value);
    return (value > 255) ? 255 : value;
  endfunction

  function automatic void model_reset(int c);
    model[c] = '{default: 0};
  endfunction

  function automatic void model_tick(int c);
    bit was_stale;
    was_stale = model[c].stale;
    model[c].since_good = sat8(model[c].since_good + 1);
    model[c].stale = model[c].since_good > cfg[c].stale_ticks;
    if (model[c].stale && !was_stale) model[c].health[3] = sat8(model[c].health[3] + 1);
  endfunction

  function automatic void model_sample(int c, logic [63:0] data, word_t stamp);
    bit any_range;
    bit any_rate;
    bit any_stuck;
    bit all_good;
    bit was_stale;
    bit dead;
    // Bytes past the programmed count read as zero
    data &= ~(64'hFFFF_FFFF_FFFF_FFFF >> (8 * dev_bytes[c]));
    // A dead line (all ones) fails the stuck check of every axis
    dead = (dev_bytes[c] != 0) && ((data | (64'hFFFF_FFFF_FFFF_FFFF >> (8 * dev_bytes[c]))) == '1);
    any_range = 0;
    any_rate = 0;
    any_stuck = 0;
    all_good = 1;
    for (int a = 0; a < 3; a++) begin
      int value;
      int repeats;
      value = $signed(data[63-16*a-:16]);
      model[c].axis[a] = value;
      model[c].range_fail[a] = (value < cfg[c].range_min) || (value > cfg[c].range_max);
      model[c].rate_fail[a] = model[c].reference_valid[a] && !model[c].stale
                              && ((value - model[c].reference[a] > cfg[c].rate_limit)
                                  || (model[c].reference[a] - value > cfg[c].rate_limit));
      repeats = (model[c].have_prev && value == model[c].prev_raw[a]) ?
          sat8(model[c].repeats[a] + 1) : 1;
      model[c].repeats[a] = repeats;
      model[c].stuck_fail[a] = dead || ((cfg[c].stuck_count != 0) && (repeats >= cfg[c].stuck_count));
      model[c].axis_good[a] = !(model[c].range_fail[a] || model[c].rate_fail[a]
                                || model[c].stuck_fail[a]);
      model[c].prev_raw[a] = value;
      any_range |= model[c].range_fail[a];
      any_rate |= model[c].rate_fail[a];
      any_stuck |= model[c].stuck_fail[a];
      all_good &= model[c].axis_good[a];
    end
    for (int a = 0; a < 3; a++) begin
      if (model[c].axis_good[a]) begin
        model[c].reference[a] = model[c].axis[a];
        model[c].reference_valid[a] = 1;
      end
    end
    model[c].have_prev = 1;
    model[c].extra = data[15:0];
    model[c].valid = 1;
    model[c].stamp = stamp;
    if (any_range) model[c].health[0] = sat8(model[c].health[0] + 1);
    if (any_rate) model[c].health[1] = sat8(model[c].health[1] + 1);
    if (any_stuck) model[c].health[2] = sat8(model[c].health[2] + 1);
    if (all_good) model[c].since_good = 0;
    was_stale = model[c].stale;
    model[c].stale = model[c].since_good > cfg[c].stale_ticks;
    if (model[c].stale && !was_stale) model[c].health[3] = sat8(model[c].health[3] + 1);
  endfunction

  // Vote rule: median of three, floor of the mean of two, one alone is degraded
  function automatic void model_vote(input int a, output int value, output int kind);
    int good[$];
    for (int g = 0; g < NumGyro; g++) begin
      if (model[g].axis_good[a] && !model[g].stale) good.push_back(model[g].axis[a]);
    end
    kind = good.size();
    case (good.size())
      // Sum less the extremes, without sort(), which orders as unsigned in Verilator
      3: begin
        int low;
        int high;
        low  = good[0];
        high = good[0];
        foreach (good[i]) begin
          if (good[i] < low) low = good[i];
          if (good[i] > high) high = good[i];
        end
        value = good[0] + good[1] + good[2] - low - high;
      end
      2: value = $floor(real'(good[0] + good[1]) / 2.0);
      1: value = good[0];
      default: value = 0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Snapshot comparison
  // ---------------------------------------------------------------------------

  int unsigned sets_seen;

  always @(posedge clk) begin
    if (rst_n && irq_sample) sets_seen++;
  end

  task automatic run_tick();
    int unsigned sets_before;
    int unsigned waited;
    word_t stamp;
    sets_before = sets_seen;
    @(negedge clk);
    tick  = 1'b1;
    stamp = time_now;
    @(negedge clk);
    tick = 1'b0;
    for (int c = 0; c < NumSpi; c++) model_tick(c);
    waited = 0;
    while (sets_seen == sets_before && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (sets_seen == sets_before) fail("no sample set after a tick");
    for (int c = 0; c < NumSpi; c++) model_sample(c, reply[c], stamp);
  endtask

  task automatic compare_snapshot();
    word_t value;
    word_t flags;
    rd(SensSnapLatch, value);
    for (int c = 0; c < NumSpi; c++) begin
      rd(spi_reg(c, SensSpiSnapXy), value);
      if ($signed(
              value[15:0]
          ) != model[c].axis[0] || $signed(
              value[31:16]
          ) != model[c].axis[1]) begin
        fail($sformatf(
             "channel %0d: x/y %0d/%0d, expected %0d/%0d",
             c,
             $signed(
                 value[15:0]
             ),
             $signed(
                 value[31:16]
             ),
             model[c].axis[0],
             model[c].axis[1]
             ));
      end
      rd(spi_reg(c, SensSpiSnapZ), value);
      if ($signed(value[15:0]) != model[c].axis[2] || value[31:16] != 16'(model[c].extra)) begin
        fail($sformatf(
             "channel %0d: z/extra %h, expected %0d/%h", c, value, model[c].axis[2], model[c].extra
             ));
      end
      rd(spi_reg(c, SensSpiFlags), flags);
      for (int a = 0; a < 3; a++) begin
        if (flags[a] != model[c].axis_good[a] || flags[8+a] != model[c].range_fail[a]
            || flags[12+a] != model[c].rate_fail[a] || flags[16+a] != model[c].stuck_fail[a]) begin
          fail($sformatf(
               "channel %0d axis %0d: flags %h, expected good %0d range %0d rate %0d stuck %0d",
               c,
               a,
               flags,
               model[c].axis_good[a],
               model[c].range_fail[a],
               model[c].rate_fail[a],
               model[c].stuck_fail[a]
               ));
        end
      end
      if (flags[4] != model[c].stale) begin
        fail($sformatf("channel %0d: stale %0d, expected %0d", c, flags[4], model[c].stale));
      end
      if (!flags[6]) fail($sformatf("channel %0d: snapshot not valid", c));
      rd(spi_reg(c, SensSpiTime), value);
      if (value != model[c].stamp) begin
        fail($sformatf("channel %0d: stamp %h, expected %h", c, value, model[c].stamp));
      end
      rd(spi_reg(c, SensSpiHealth), value);
      for (int k = 0; k < 4; k++) begin
        if (value[8*k+:8] != 8'(model[c].health[k])) begin
          fail($sformatf(
               "channel %0d: health %h, expected counter %0d = %0d", c, value, k, model[c].health[k]
               ));
        end
      end
    end
    rd(SensVoteStatus, flags);
    for (int a = 0; a < 3; a++) begin
      int expect_value;
      int expect_kind;
      int seen;
      model_vote(a, expect_value, expect_kind);
      if (a < 2) rd(SensVoteXy, value);
      else rd(SensVoteZ, value);
      seen = $signed(value[16*(a%2)+:16]);
      if (flags[2*a+:2] != 2'(expect_kind)) begin
        fail($sformatf("vote axis %0d: %0d good, expected %0d", a, flags[2*a+:2], expect_kind));
      end
      if (seen > expect_value + 1 || seen < expect_value - 1) begin
        fail($sformatf(
             "vote axis %0d: %0d, expected %0d (kind %0d) from %0d %0d %0d",
             a,
             seen,
             expect_value,
             expect_kind,
             model[0].axis[a],
             model[1%NumSpi].axis[a],
             model[2%NumSpi].axis[a]
             ));
      end
      if (flags[8+a] != (expect_kind == 1) || flags[12+a] != (expect_kind == 0)) begin
        fail($sformatf("vote axis %0d: status %h", a, flags));
      end
    end
  endtask

  function automatic logic [63:0] pack_axes(int x, int y, int z, int extra);
    return {16'(x), 16'(y), 16'(z), 16'(extra)};
  endfunction

  task automatic set_check(int c, check_cfg_t value);
    cfg[c] = value;
    wr(spi_reg(c, SensSpiRange), {16'(value.range_max), 16'(value.range_min)});
    wr(spi_reg(c, SensSpiCheck), {
       8'(value.stale_ticks), 8'(value.stuck_count), 16'(value.rate_limit)});
  endtask

  task automatic set_mode(int c, int command, int num_bytes, bit cpol, bit cpha, int half);
    dev_cpol[c]  = cpol;
    dev_cpha[c]  = cpha;
    dev_bytes[c] = num_bytes;
    wr(spi_reg(c, SensSpiCfg), {8'h00, 8'(half), 2'b00, cpha, cpol, 4'(num_bytes), 8'(command)});
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_modes();
    check_cfg_t open_cfg;
    open_cfg = '{
        range_min: -32768,
        range_max: 32767,
        rate_limit: 65535,
        stuck_count: 0,
        stale_ticks: 2
    };
    for (int c = 0; c < NumSpi; c++) set_check(c, open_cfg);
    wr(SensCtrl, word_t'((1 << NumSpi) - 1));
    for (int mode = 0; mode < 4; mode++) begin
      for (int c = 0; c < NumSpi; c++) begin
        set_mode(c, 8'h80 + 16 * mode + c, 8, mode[1], mode[0], 2 + c + mode);
        reply[c] = {$urandom(), $urandom()};
      end
      run_tick();
      compare_snapshot();
      for (int c = 0; c < NumSpi; c++) begin
        if (command_seen[c] != 8'(8'h80 + 16 * mode + c)) begin
          fail($sformatf("mode %0d channel %0d: device saw command %h", mode, c, command_seen[c]));
        end
      end
    end
    // Six data bytes, as the gyros use
    for (int c = 0; c < NumSpi; c++) begin
      set_mode(c, 8'h28, 6, 1'b1, 1'b1, 4);
      reply[c] = {$urandom(), $urandom()};
    end
    run_tick();
    compare_snapshot();
  endtask

  // Noisy gyros: spikes, stuck values, dropouts, out-of-range samples
  task automatic test_checks(int rounds);
    check_cfg_t gyro_cfg;
    int truth[3];
    int stuck_left[NumSpi];
    int drop_left[NumSpi];
    gyro_cfg = '{
        range_min: -20000,
        range_max: 20000,
        rate_limit: 600,
        stuck_count: 3,
        stale_ticks: 2
    };
    for (int c = 0; c < NumSpi; c++) begin
      set_check(c, gyro_cfg);
      set_mode(c, 8'hA8, 6, 1'b1, 1'b1, 3);
      stuck_left[c] = 0;
      drop_left[c]  = 0;
    end
    wr(SensCtrl, word_t'((1 << NumSpi) - 1));
    truth = '{1000, -2000, 300};
    for (int r = 0; r < rounds; r++) begin
      for (int a = 0; a < 3; a++) truth[a] += $urandom_range(0, 200) - 100;
      for (int c = 0; c < NumSpi; c++) begin
        int pick;
        int value[3];
        for (int a = 0; a < 3; a++) value[a] = truth[a] + $urandom_range(0, 40) - 20;
        pick = $urandom_range(0, 99);
        if (drop_left[c] > 0) begin
          drop_left[c]--;
          reply[c] = '1;
          continue;
        end
        if (stuck_left[c] > 0) begin
          stuck_left[c]--;
          continue;
        end
        if (pick < 8) value[$urandom_range(0, 2)] += ($urandom_range(0, 1) ? 5000 : -5000);
        else if (pick < 12) value[$urandom_range(0, 2)] = 25000;
        else if (pick < 15) begin
          stuck_left[c] = $urandom_range(2, 5);
        end else if (pick < 18) begin
          drop_left[c] = $urandom_range(1, 5);
        end
        reply[c] = {pack_axes(value[0], value[1], value[2], 0)};
      end
      run_tick();
      compare_snapshot();
    end
  endtask

  // Stale flagged within two tick periods of a dropout
  task automatic test_stale();
    check_cfg_t gyro_cfg;
    word_t flags;
    int flagged_after;
    gyro_cfg = '{
        range_min: -20000,
        range_max: 20000,
        rate_limit: 600,
        stuck_count: 3,
        stale_ticks: 1
    };
    for (int c = 0; c < NumSpi; c++) begin
      set_check(c, gyro_cfg);
      set_mode(c, 8'hA8, 6, 1'b0, 1'b0, 2);
      reply[c] = pack_axes(5000 + 100 * c, 6000, 7000, 0);
    end
    wr(SensCtrl, word_t'((1 << NumSpi) - 1));
    for (int r = 0; r < 3; r++) begin
      for (int c = 0; c < NumSpi; c++)
      reply[c] = pack_axes(5000 + 100 * c + r, 6000 + r, 7000 - r, 0);
      run_tick();
      compare_snapshot();
    end
    flagged_after = -1;
    for (int r = 1; r <= 4; r++) begin
      reply[0] = '1;
      for (int c = 1; c < NumSpi; c++)
      reply[c] = pack_axes(5000 + 100 * c + r, 6000 + r, 7000 - r, 0);
      run_tick();
      compare_snapshot();
      rd(spi_reg(0, SensSpiFlags), flags);
      if (flags[4] && flagged_after < 0) flagged_after = r;
    end
    if (flagged_after < 0 || flagged_after > 2) begin
      fail($sformatf("dropout flagged stale after %0d ticks", flagged_after));
    end
    // A channel that is switched off goes stale as well
    wr(SensCtrl, word_t'(((1 << NumSpi) - 1) & ~2));
    for (int r = 0; r < 3; r++) begin
      run_tick_partial(2);
    end
    rd(SensStatus, flags);
    if (!flags[9]) fail("disabled channel 1 not stale");
  endtask

  task automatic run_tick_partial(int skip_mask);
    int unsigned sets_before;
    int unsigned waited;
    word_t stamp;
    sets_before = sets_seen;
    @(negedge clk);
    tick  = 1'b1;
    stamp = time_now;
    @(negedge clk);
    tick = 1'b0;
    for (int c = 0; c < NumSpi; c++) model_tick(c);
    waited = 0;
    while (sets_seen == sets_before && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    for (int c = 0; c < NumSpi; c++) begin
      if (!skip_mask[c]) model_sample(c, reply[c], stamp);
    end
  endtask

  // Snapshot stays frozen until the next latch
  task automatic test_snapshot();
    word_t first_value;
    word_t after_value;
    word_t seq;
    check_cfg_t open_cfg;
    open_cfg = '{
        range_min: -32768,
        range_max: 32767,
        rate_limit: 65535,
        stuck_count: 0,
        stale_ticks: 2
    };
    for (int c = 0; c < NumSpi; c++) begin
      set_check(c, open_cfg);
      set_mode(c, 8'h01, 6, 1'b0, 1'b0, 2);
      reply[c] = pack_axes(11, 22, 33, 0);
    end
    wr(SensCtrl, word_t'((1 << NumSpi) - 1));
    run_tick();
    rd(SensSnapLatch, seq);
    rd(spi_reg(0, SensSpiSnapXy), first_value);
    for (int c = 0; c < NumSpi; c++) reply[c] = pack_axes(44, 55, 66, 0);
    run_tick();
    rd(spi_reg(0, SensSpiSnapXy), after_value);
    if (after_value != first_value) fail("snapshot changed without a latch");
    rd(SensSnapSeq, after_value);
    if (after_value != seq) fail("snapshot sequence changed without a latch");
    rd(spi_reg(0, SensSpiFlags), after_value);
    if (!after_value[5]) fail("first snapshot not marked fresh");
    wr(SensCtrl, (1 << CtrlLatchBit) | ((1 << NumSpi) - 1));
    rd(spi_reg(0, SensSpiSnapXy), after_value);
    if (after_value != {16'd55, 16'd44}) fail($sformatf("latch by CTRL gave %h", after_value));
    rd(SensSnapSeq, after_value);
    if (after_value != seq + 1) fail("sequence did not advance by one set");
    rd(SensSnapLatch, after_value);
    rd(spi_reg(0, SensSpiFlags), after_value);
    if (after_value[5]) fail("snapshot marked fresh without a new sample");
    rd(SensCtrl, after_value);
    if (after_value[CtrlLatchBit]) fail("CTRL.LATCH reads as one");
    begin
      logic rsp_err;
      reg_access(1'b0, 12'h0F0, '0, after_value, rsp_err);
      if (!rsp_err) fail("unmapped offset gave no error");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Star-tracker UART
  // ---------------------------------------------------------------------------

  int unsigned uart_bit[NumUart];
  int unsigned frames_seen;

  always @(posedge clk) begin
    if (rst_n && irq_frame) frames_seen++;
  end

  task automatic uart_byte(int u, logic [7:0] value, bit bad_stop);
    uart_rx[u] = 1'b0;
    repeat (uart_bit[u]) @(posedge clk);
    for (int b = 0; b < 8; b++) begin
      uart_rx[u] = value[b];
      repeat (uart_bit[u]) @(posedge clk);
    end
    uart_rx[u] = !bad_stop;
    repeat (uart_bit[u]) @(posedge clk);
    uart_rx[u] = 1'b1;
    if (bad_stop) repeat (uart_bit[u]) @(posedge clk);
  endtask

  function automatic logic [15:0] model_crc(logic [7:0] bytes[$]);
    logic [15:0] crc;
    crc = 16'hFFFF;
    foreach (bytes[i]) begin
      crc = crc ^ {bytes[i], 8'h00};
      for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
    end
    return crc;
  endfunction

  typedef enum {
    FRAME_GOOD,
    FRAME_CRC,
    FRAME_FRAMING,
    FRAME_GAP,
    FRAME_OVERRUN
  } frame_kind_e;

  // Sends one frame and returns the time seen at its first start bit
  task automatic uart_frame(int u, logic [7:0] payload[$], frame_kind_e kind, output word_t stamp);
    logic [7:0] body[$];
    logic [15:0] crc;
    int bad_at;
    body.push_back(8'(payload.size()));
    if (kind == FRAME_OVERRUN) body[0] = 8'(FrameMaxLen + 1 + $urandom_range(0, 20));
    foreach (payload[i]) body.push_back(payload[i]);
    crc = model_crc(body);
    if (kind == FRAME_CRC) crc ^= 16'(1 << $urandom_range(0, 15));
    body.push_back(crc[15:8]);
    body.push_back(crc[7:0]);
    bad_at = $urandom_range(0, body.size() - 1);
    @(posedge clk);
    stamp = time_now;
    uart_byte(u, TrackerSync, 1'b0);
    foreach (body[i]) begin
      if (kind == FRAME_GAP && i == bad_at) repeat (GapReset + 10 * uart_bit[u]) @(posedge clk);
      uart_byte(u, body[i], kind == FRAME_FRAMING && i == bad_at);
      if (kind == FRAME_OVERRUN) break;
    end
    repeat (3 * uart_bit[u]) @(posedge clk);
  endtask

  task automatic test_uart(int div);
    int expect_health[NumUart][4];
    int expect_good[NumUart];
    logic [7:0] last_payload[NumUart][$];
    word_t last_stamp[NumUart];
    word_t value;
    int unsigned frames_before;
    for (int u = 0; u < NumUart; u++) begin
      uart_bit[u] = div;
      wr(uart_reg(u, SensUartCfg), {16'(GapReset), 16'(div)});
      expect_health[u] = '{0, 0, 0, 0};
      expect_good[u]   = 0;
    end
    wr(SensCtrl, word_t'(((1 << NumUart) - 1) << CtrlUartEnLsb));
    frames_before = frames_seen;
    for (int n = 0; n < 14; n++) begin
      for (int u = 0; u < NumUart; u++) begin
        logic [7:0] payload[$];
        frame_kind_e kind;
        word_t stamp;
        int length;
        length = (n == 0) ? 32 : (n == 1) ? 0 : $urandom_range(1, 32);
        for (int i = 0; i < length; i++) payload.push_back(8'($urandom()));
        kind = (n < 3) ? FRAME_GOOD : frame_kind_e'($urandom_range(0, 4));
        // Junk between frames is skipped
        if (n == 2) uart_byte(u, 8'h55, 1'b0);
        uart_frame(u, payload, kind, stamp);
        case (kind)
          FRAME_GOOD: begin
            expect_good[u]++;
            last_payload[u] = payload;
            last_stamp[u]   = stamp;
          end
          FRAME_CRC:     expect_health[u][0]++;
          FRAME_FRAMING: expect_health[u][1]++;
          FRAME_OVERRUN: expect_health[u][2]++;
          FRAME_GAP:     expect_health[u][3]++;
          default:       ;
        endcase
        // Compare after every frame
        rd(SensSnapLatch, value);
        rd(uart_reg(u, SensUartHealth), value);
        for (int k = 0; k < 4; k++) begin
          if (value[8*k+:8] != 8'(expect_health[u][k])) begin
            fail($sformatf(
                 "uart %0d frame %0d (%s): health %h, counter %0d expected %0d",
                 u,
                 n,
                 kind.name(),
                 value,
                 k,
                 expect_health[u][k]
                 ));
          end
        end
        rd(uart_reg(u, SensUartCount), value);
        if (value[15:0] != 16'(expect_good[u])) begin
          fail($sformatf("uart %0d: %0d good frames, expected %0d", u, value[15:0], expect_good[u]
               ));
        end
        rd(uart_reg(u, SensUartInfo), value);
        if (value[5:0] != 6'(last_payload[u].size()) || !value[8]) begin
          fail($sformatf(
               "uart %0d: frame info %h, expected length %0d", u, value, last_payload[u].size()));
        end
        rd(uart_reg(u, SensUartTime), value);
        if (value < last_stamp[u] || value > last_stamp[u] + 3 * 4) begin
          fail($sformatf("uart %0d: stamp %h, start bit at %h", u, value, last_stamp[u]));
        end
        for (int w = 0; w < FrameWords; w++) begin
          logic [31:0] expect_word;
          expect_word = '0;
          for (int b = 0; b < 4; b++) begin
            if (4 * w + b < last_payload[u].size()) expect_word[8*b+:8] = last_payload[u][4*w+b];
          end
          rd(uart_reg(u, SensUartData + 12'(4 * w)), value);
          if (value != expect_word) begin
            fail($sformatf("uart %0d: payload word %0d %h, expected %h", u, w, value, expect_word));
          end
        end
      end
    end
    if (frames_seen - frames_before != expect_good.sum()) begin
      fail($sformatf(
           "%0d frame interrupts, expected %0d", frames_seen - frames_before, expect_good.sum()));
    end
  endtask

  // Star-tracker path upsets
  //
  // Good frames on UART 0, each with one upset of a register of the frame path: a random bit of
  // a coded register, or of one copy of a triplicated one. Every read must still give the
  // model's value, with no CRC error counted, because each upset is corrected or outvoted.
  typedef enum {
    FLIP_WORK,
    FLIP_WORK_CHECK,
    FLIP_STAMP,
    FLIP_STAMP_CHECK,
    FLIP_LENGTH,
    FLIP_COUNT,
    FLIP_HEALTH,
    FLIP_DONE,
    FLIP_BUFFER,
    FLIP_INFO,
    FLIP_SNAP,
    FLIP_SNAP_INFO,
    FLIP_IRQ
  } frame_flip_e;

  localparam int unsigned FrameFlipKinds = 13;

  logic [255:0] flip_scratch;
  logic [511:0] flip_wide;
  int unsigned frame_flips;

  // The frame buffer and its snapshot are wider than the shared macro's scratch word
`define FRAME_FLIP_WIDE(COPY) \
        begin \
          flip_wide = 512'(COPY) ^ (512'(1) << ($urandom() % $bits(COPY))); \
          force COPY = flip_wide[$bits(COPY)-1:0]; \
          #0.1; \
          release COPY; \
        end

`define FRAME_FLIP_TMR(INST, COPY) \
        case (COPY) \
          0: `DOR_TB_FLIP_COPY(INST.copy_a_q, flip_scratch) \
          1: `DOR_TB_FLIP_COPY(INST.copy_b_q, flip_scratch) \
          default: `DOR_TB_FLIP_COPY(INST.copy_c_q, flip_scratch) \
        endcase

  task automatic frame_flip(frame_flip_e kind, int copy);
    @(negedge clk);
    case (kind)
      FLIP_WORK: `DOR_TB_FLIP_COPY(dut.gen_uart[0].u_frame.work_q, flip_scratch)
      FLIP_WORK_CHECK: `DOR_TB_FLIP_COPY(dut.gen_uart[0].u_frame.work_check_q, flip_scratch)
      FLIP_STAMP: `DOR_TB_FLIP_COPY(dut.gen_uart[0].u_frame.stamp_q, flip_scratch)
      FLIP_STAMP_CHECK: `DOR_TB_FLIP_COPY(dut.gen_uart[0].u_frame.stamp_check_q, flip_scratch)
      FLIP_LENGTH: `FRAME_FLIP_TMR(dut.gen_uart[0].u_frame.u_length, copy)
      FLIP_COUNT: `FRAME_FLIP_TMR(dut.gen_uart[0].u_frame.u_count, copy)
      FLIP_HEALTH: `FRAME_FLIP_TMR(dut.gen_uart[0].u_frame.u_health, copy)
      FLIP_DONE: `FRAME_FLIP_TMR(dut.gen_uart[0].u_frame.u_done, copy)
      FLIP_BUFFER: `FRAME_FLIP_WIDE(dut.gen_uart[0].u_frame.frame_q)
      FLIP_INFO: `FRAME_FLIP_TMR(dut.gen_uart[0].u_frame.u_info, copy)
      FLIP_SNAP: `FRAME_FLIP_WIDE(dut.u_regs.snap_frame_q[0])
      FLIP_SNAP_INFO: `FRAME_FLIP_TMR(dut.u_regs.gen_snap_info[0].u_info, copy)
      default: `FRAME_FLIP_TMR(dut.u_irq_frame, copy)
    endcase
    frame_flips++;
  endtask

`undef FRAME_FLIP_TMR
`undef FRAME_FLIP_WIDE

  // The snapshot of UART 0 against the last good frame
  task automatic compare_frame(int n, logic [7:0] payload[$], word_t stamp, int good);
    word_t value;
    rd(uart_reg(0, SensUartHealth), value);
    if (value != '0) fail($sformatf("frame %0d: health %h after good frames only", n, value));
    rd(uart_reg(0, SensUartCount), value);
    if (value != word_t'(good)) fail($sformatf("frame %0d: count %h, expected %0d", n, value, good));
    rd(uart_reg(0, SensUartInfo), value);
    if (value != {22'b0, 2'b11, 2'b0, 6'(payload.size())}) begin
      fail($sformatf("frame %0d: info %h, expected length %0d", n, value, payload.size()));
    end
    rd(uart_reg(0, SensUartTime), value);
    if (value < stamp || value > stamp + 3 * 4) begin
      fail($sformatf("frame %0d: stamp %h, start bit at %h", n, value, stamp));
    end
    for (int w = 0; w < FrameWords; w++) begin
      word_t expect_word = '0;
      for (int b = 0; b < 4; b++) begin
        if (4 * w + b < payload.size()) expect_word[8*b+:8] = payload[4*w+b];
      end
      rd(uart_reg(0, SensUartData + 12'(4 * w)), value);
      if (value != expect_word) begin
        fail($sformatf("frame %0d: payload word %0d %h, expected %h", n, w, value, expect_word));
      end
    end
  endtask

  task automatic test_frame_upset();
    int unsigned frames_before;
    int good = 0;
    word_t value;
    logic rsp_err;
    uart_bit[0] = BaudDivMin;
    wr(uart_reg(0, SensUartCfg), {16'(GapReset), 16'(BaudDivMin)});
    wr(SensCtrl, word_t'(1 << CtrlUartEnLsb));
    frames_before = frames_seen;
    for (int n = 0; n < 3 * FrameFlipKinds; n++) begin
      logic [7:0] payload[$];
      frame_flip_e kind = frame_flip_e'(n % FrameFlipKinds);
      int copy = n % 3;
      word_t stamp;
      int length = $urandom_range(1, 32);
      for (int i = 0; i < length; i++) payload.push_back(8'($urandom()));
      // Upsets inside the frame land while the payload or the CRC bytes arrive
      if (kind inside {FLIP_WORK, FLIP_WORK_CHECK, FLIP_STAMP, FLIP_STAMP_CHECK, FLIP_LENGTH,
                       FLIP_COUNT, FLIP_HEALTH}) begin
        fork
          uart_frame(0, payload, FRAME_GOOD, stamp);
          begin
            repeat ($urandom_range(3, length + 3) * 10 * BaudDivMin) @(posedge clk);
            frame_flip(kind, copy);
          end
        join
      end else if (kind inside {FLIP_DONE, FLIP_IRQ}) begin
        fork
          uart_frame(0, payload, FRAME_GOOD, stamp);
          begin
            @(posedge clk iff dut.gen_uart[0].u_frame.good_frame);
            if (kind == FLIP_IRQ) @(posedge clk);
            frame_flip(kind, copy);
          end
        join
      end else begin
        uart_frame(0, payload, FRAME_GOOD, stamp);
      end
      good++;
      if (kind inside {FLIP_BUFFER, FLIP_INFO}) frame_flip(kind, copy);
      rd(SensSnapLatch, value);
      if (kind inside {FLIP_SNAP, FLIP_SNAP_INFO}) frame_flip(kind, copy);
      compare_frame(n, payload, stamp, good);
    end
    if (frame_flips != 3 * FrameFlipKinds) fail($sformatf("%0d upsets planted", frame_flips));
    if (frames_seen - frames_before != good) begin
      fail($sformatf("%0d frame interrupts, expected %0d", frames_seen - frames_before, good));
    end

    // Two upsets in one snapshot word are refused rather than read as good
    @(negedge clk);
    flip_wide = 512'(dut.u_regs.snap_frame_q[0]) ^ 512'h3;
    force dut.u_regs.snap_frame_q[0] = flip_wide[$bits(frame_words_t)-1:0];
    #0.1;
    release dut.u_regs.snap_frame_q[0];
    reg_access(1'b0, uart_reg(0, SensUartData), '0, value, rsp_err);
    if (!rsp_err) fail($sformatf("double error in payload word 0 read as %h", value));
  endtask

  // Receiver and parser upsets
  //
  // Good frames on UART 0 while one copy of a register of the receiver or the parser, or one
  // flop of one line synchronizer chain, is upset at random moments of each frame. The voted
  // value and the line seen by the receiver never move, and every frame is taken as sent with
  // no error counted.
  localparam int unsigned RxTargets = 14;
  localparam int unsigned RxFlipsPerFrame = 6;

  logic [255:0] rx_scratch;
  logic [255:0] rx_voted;
  int unsigned rx_flips;
  logic rx_line;

`define RX_FLIP_CHAIN(FLOP) \
        begin \
          rx_line = dut.gen_uart[0].rx; \
          case (copy) \
            0: `DOR_TB_FLIP_COPY(dut.gen_uart[0].u_rx_sync.g_chain[0].u_sync.FLOP, rx_scratch) \
            1: `DOR_TB_FLIP_COPY(dut.gen_uart[0].u_rx_sync.g_chain[1].u_sync.FLOP, rx_scratch) \
            default: `DOR_TB_FLIP_COPY(dut.gen_uart[0].u_rx_sync.g_chain[2].u_sync.FLOP, rx_scratch) \
          endcase \
          if (dut.gen_uart[0].rx !== rx_line) fail("line synchronizer: voted line moved"); \
        end

  task automatic rx_flip(int target, int copy);
    @(negedge clk);
    case (target)
      0: `DOR_TB_UPSET_VOTED(dut.gen_uart[0].u_rx.u_state, copy, rx_scratch, rx_voted, "rx state")
      1: `DOR_TB_UPSET_VOTED(dut.gen_uart[0].u_rx.u_count, copy, rx_scratch, rx_voted, "rx count")
      2: `DOR_TB_UPSET_VOTED(dut.gen_uart[0].u_rx.u_bit, copy, rx_scratch, rx_voted, "rx bit")
      3: `DOR_TB_UPSET_VOTED(dut.gen_uart[0].u_rx.u_shift, copy, rx_scratch, rx_voted, "rx shift")
      4: `DOR_TB_UPSET_VOTED(dut.gen_uart[0].u_rx.u_flags, copy, rx_scratch, rx_voted, "rx flags")
      5: `DOR_TB_UPSET_VOTED(dut.gen_uart[0].u_frame.u_state, copy, rx_scratch, rx_voted, "frame state")
      6: `DOR_TB_UPSET_VOTED(dut.gen_uart[0].u_frame.u_pos, copy, rx_scratch, rx_voted, "frame position")
      7: `DOR_TB_UPSET_VOTED(dut.gen_uart[0].u_frame.u_crc, copy, rx_scratch, rx_voted, "frame CRC")
      8: `DOR_TB_UPSET_VOTED(dut.gen_uart[0].u_frame.u_crc_high, copy, rx_scratch, rx_voted, "CRC high byte")
      9: `DOR_TB_UPSET_VOTED(dut.gen_uart[0].u_frame.u_gap, copy, rx_scratch, rx_voted, "gap count")
      10: `DOR_TB_UPSET_VOTED(dut.gen_uart[0].u_frame.u_work_bad, copy, rx_scratch, rx_voted, "frame bad")
      11: `DOR_TB_UPSET_VOTED(dut.gen_uart[0].u_frame.u_inj, copy, rx_scratch, rx_voted, "frame injection")
      12: `RX_FLIP_CHAIN(meta_q)
      default: `RX_FLIP_CHAIN(sync_q)
    endcase
    rx_flips++;
  endtask

`undef RX_FLIP_CHAIN

  task automatic test_uart_upset();
    int unsigned frames_before;
    int good = 0;
    word_t value;
    uart_bit[0] = BaudDivMin;
    wr(uart_reg(0, SensUartCfg), {16'(GapReset), 16'(BaudDivMin)});
    wr(SensCtrl, word_t'(1 << CtrlUartEnLsb));
    frames_before = frames_seen;
    rx_flips = 0;
    for (int n = 0; n < 3 * RxTargets; n++) begin
      logic [7:0] payload[$];
      word_t stamp;
      int length = $urandom_range(1, 32);
      int target = n % RxTargets;
      int copy = (n / RxTargets) % 3;
      int spacing = (length + 4) * 10 * BaudDivMin / RxFlipsPerFrame;
      for (int i = 0; i < length; i++) payload.push_back(8'($urandom()));
      fork
        uart_frame(0, payload, FRAME_GOOD, stamp);
        for (int k = 0; k < RxFlipsPerFrame; k++) begin
          repeat ($urandom_range(1, spacing)) @(posedge clk);
          rx_flip(target, copy);
        end
      join
      good++;
      rd(SensSnapLatch, value);
      compare_frame(n, payload, stamp, good);
    end
    if (rx_flips != 3 * RxTargets * RxFlipsPerFrame) fail($sformatf("%0d upsets planted", rx_flips));
    if (frames_seen - frames_before != good) begin
      fail($sformatf("%0d frame interrupts, expected %0d", frames_seen - frames_before, good));
    end
  endtask

  // Injection: a flipped bit reaches the sample, and a flipped frame fails its CRC
  task automatic test_inject();
    check_cfg_t open_cfg;
    word_t value;
    word_t stamp;
    logic [7:0] payload[$];
    open_cfg = '{
        range_min: -32768,
        range_max: 32767,
        rate_limit: 65535,
        stuck_count: 0,
        stale_ticks: 2
    };
    for (int c = 0; c < NumSpi; c++) begin
      set_check(c, open_cfg);
      set_mode(c, 8'h01, 6, 1'b0, 1'b0, 2);
      reply[c] = pack_axes(1000, 2000, 3000, 0);
    end
    wr(SensCtrl, word_t'(((1 << NumSpi) - 1) | (((1 << NumUart) - 1) << CtrlUartEnLsb)));
    @(negedge clk);
    inj = '{valid: 1'b1, channel: 3'(NumSpi - 1), bit_index: 6'd50};
    @(negedge clk);
    inj = '0;
    run_tick();
    reply[NumSpi-1] ^= 64'(1) << 50;
    model_sample(NumSpi - 1, reply[NumSpi-1], model[NumSpi-1].stamp);
    reply[NumSpi-1] ^= 64'(1) << 50;
    compare_snapshot();
    // Only the next transfer is hit
    run_tick();
    compare_snapshot();

    uart_bit[0] = 16;
    wr(uart_reg(0, SensUartCfg), {16'(GapReset), 16'd16});
    @(negedge clk);
    inj = '{valid: 1'b1, channel: 3'(NumSpi), bit_index: 6'd13};
    @(negedge clk);
    inj = '0;
    for (int i = 0; i < 8; i++) payload.push_back(8'(i));
    uart_frame(0, payload, FRAME_GOOD, stamp);
    rd(uart_reg(0, SensUartHealth), value);
    if (value[7:0] != 8'd1)
      fail($sformatf("injected frame: health %h, expected one CRC error", value));
    uart_frame(0, payload, FRAME_GOOD, stamp);
    rd(uart_reg(0, SensUartCount), value);
    if (value[15:0] != 16'd1) fail("frame after the injected one was not good");
  endtask

  // Power-on reset in the middle of a transfer and a frame, and an access in its first cycle
  task automatic test_reset();
    word_t value;
    word_t stamp;
    logic [7:0] payload[$];
    for (int c = 0; c < NumSpi; c++) set_mode(c, 8'h01, 8, 1'b0, 1'b0, 20);
    wr(SensCtrl, word_t'(((1 << NumSpi) - 1) | (((1 << NumUart) - 1) << CtrlUartEnLsb)));
    @(negedge clk);
    tick = 1'b1;
    @(negedge clk);
    tick = 1'b0;
    repeat (300) @(posedge clk);
    fork
      begin
        uart_bit[0] = BaudDivReset;
        for (int i = 0; i < 4; i++) payload.push_back(8'(i));
        uart_frame(0, payload, FRAME_GOOD, stamp);
      end
      begin
        repeat (1500) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        #1;
        if (spi_cs_n != '1) fail("chip select held during reset");
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        reg_req.valid = 1'b1;
        reg_req.write = 1'b0;
        reg_req.addr = {4'h4, spi_reg(0, SensSpiCfg)};
        reg_req.strb = 4'hF;
        reg_req.src = REG_SRC_APB;
        @(negedge clk);
        reg_req.valid = 1'b0;
        if (!reg_rsp.valid || reg_rsp.err || reg_rsp.rdata != 32'h0004_0600) begin
          fail($sformatf(
               "first access after reset: valid %0d err %0d data %h",
               reg_rsp.valid,
               reg_rsp.err,
               reg_rsp.rdata
               ));
        end
      end
    join
    rd(uart_reg(0, SensUartCount), value);
    if (value != 0) fail("frame cut by reset counted as good");
    rd(SensCtrl, value);
    if (value != 0) fail("CTRL not at its reset value");
    // Traffic resumes
    for (int c = 0; c < NumSpi; c++) model_reset(c);
    test_snapshot();
  endtask

  // ---------------------------------------------------------------------------
  // Upsets of the triplicated settings
  // ---------------------------------------------------------------------------

  // Slots: CTRL enables, then SPI_CFG and RANGE/CHECK of each SPI channel, then UART_CFG of
  // each UART channel
  localparam int unsigned UpsetW = 128;
  localparam int unsigned UpsetSlots = 1 + 2 * NumSpi + NumUart;

  int upset_slot = -1;
  int upset_copy;
  int unsigned upsets_done;
  logic [UpsetW-1:0] upset_word;
  logic [UpsetW-1:0] upset_voted;

  // Every bit of one copy is inverted at a falling edge. The voted value must not move, and
  // after the next rising edge the three copies must agree again.
`define TB_UPSET_COPY(INST, COPY, WHAT) \
      begin \
        upset_voted = UpsetW'(INST.q_o); \
        upset_word = ~UpsetW'(INST.COPY); \
        force INST.COPY = upset_word; \
        #1ps; \
        release INST.COPY; \
        if (UpsetW'(INST.q_o) !== upset_voted) fail($sformatf("%s: voted value moved", WHAT)); \
        @(posedge clk); \
        #1ps; \
        if (INST.copy_a_q !== INST.copy_b_q || INST.copy_b_q !== INST.copy_c_q) begin \
          fail($sformatf("%s: copy %0d not rewritten", WHAT, upset_copy)); \
        end \
        upsets_done++; \
      end

`define TB_UPSET(INST, WHAT) \
      case (upset_copy) \
        0: `TB_UPSET_COPY(INST, copy_a_q, WHAT) \
        1: `TB_UPSET_COPY(INST, copy_b_q, WHAT) \
        default: `TB_UPSET_COPY(INST, copy_c_q, WHAT) \
      endcase

  always @(negedge clk) begin
    if (upset_slot == 0) `TB_UPSET(dut.u_regs.u_enables, "CTRL")
  end

  for (genvar c = 0; c < NumSpi; c++) begin : gen_spi_upset
    always @(negedge clk) begin
      if (upset_slot == 1 + 2 * c) begin
        `TB_UPSET(dut.u_regs.gen_spi_cfg[c].u_spi_cfg, $sformatf("SPI_CFG %0d", c))
      end else if (upset_slot == 2 + 2 * c) begin
        `TB_UPSET(dut.u_regs.gen_spi_cfg[c].u_check_cfg, $sformatf("RANGE and CHECK %0d", c))
      end
    end
  end

  for (genvar u = 0; u < NumUart; u++) begin : gen_uart_upset
    always @(negedge clk) begin
      if (upset_slot == 1 + 2 * NumSpi + u) begin
        `TB_UPSET(dut.u_regs.gen_uart_cfg[u].u_uart_cfg, $sformatf("UART_CFG %0d", u))
      end
    end
  end

`undef TB_UPSET
`undef TB_UPSET_COPY

  // Noisy gyros against the models while every copy of every setting is upset in turn, then
  // the settings read back as written
  task automatic test_upset();
    word_t value;
    upsets_done = 0;
    fork
      test_checks(40);
      for (int s = 0; s < UpsetSlots; s++) begin
        for (int k = 0; k < 3; k++) begin
          repeat (150) @(posedge clk);
          upset_copy = k;
          upset_slot = s;
          wait (upsets_done == 3 * s + k + 1);
          upset_slot = -1;
        end
      end
    join
    if (upsets_done != 3 * UpsetSlots) fail($sformatf("%0d of %0d upsets", upsets_done, 3 * UpsetSlots));
    rd(SensCtrl, value);
    if (value != word_t'((1 << NumSpi) - 1)) fail($sformatf("CTRL reads %h", value));
    for (int c = 0; c < NumSpi; c++) begin
      rd(spi_reg(c, SensSpiCfg), value);
      if (value != 32'h0003_36A8) fail($sformatf("SPI_CFG %0d reads %h", c, value));
      rd(spi_reg(c, SensSpiRange), value);
      if (value != {16'(cfg[c].range_max), 16'(cfg[c].range_min)}) begin
        fail($sformatf("RANGE %0d reads %h", c, value));
      end
      rd(spi_reg(c, SensSpiCheck), value);
      if (value != {8'(cfg[c].stale_ticks), 8'(cfg[c].stuck_count), 16'(cfg[c].rate_limit)}) begin
        fail($sformatf("CHECK %0d reads %h", c, value));
      end
    end
    for (int u = 0; u < NumUart; u++) begin
      rd(uart_reg(u, SensUartCfg), value);
      if (value != {16'(GapReset), 16'(BaudDivReset)}) fail($sformatf("UART_CFG %0d reads %h", u, value));
    end
  endtask

  // Sample path upsets
  //
  // One random bit of a coded register, or of one copy of a triplicated one, in turn for every
  // register from the SPI transfer settings to the snapshot and the vote, while noisy gyros run
  // against the models. Every snapshot register and the vote must still match the models.
  localparam int ChanTargets = 13;
  localparam int UnitTargets = 5;
  localparam int SampleSlots = ChanTargets * int'(NumSpi) + UnitTargets;
  localparam int UnitSlot = ChanTargets * int'(NumSpi);

  int sample_slot = -1;
  int sample_copy;
  int unsigned sample_flips;
  logic [255:0] sample_scratch;

`define SAMPLE_FLIP_TMR(INST) \
        case (sample_copy) \
          0: `DOR_TB_FLIP_COPY(INST.copy_a_q, sample_scratch) \
          1: `DOR_TB_FLIP_COPY(INST.copy_b_q, sample_scratch) \
          default: `DOR_TB_FLIP_COPY(INST.copy_c_q, sample_scratch) \
        endcase

  for (genvar c = 0; c < NumSpi; c++) begin : gen_sample_upset
    always @(negedge clk) begin
      if (sample_slot >= ChanTargets * c && sample_slot < ChanTargets * (c + 1)) begin
        case (sample_slot - ChanTargets * c)
          0: `SAMPLE_FLIP_TMR(dut.gen_spi[c].u_spi.u_cfg)
          1: `SAMPLE_FLIP_TMR(dut.gen_spi[c].u_chan.u_check)
          2: `SAMPLE_FLIP_TMR(dut.gen_spi[c].u_chan.u_stale)
          3: `SAMPLE_FLIP_TMR(dut.gen_spi[c].u_chan.u_flags)
          4: `SAMPLE_FLIP_TMR(dut.gen_spi[c].u_chan.u_sample_valid)
          5: `SAMPLE_FLIP_TMR(dut.gen_spi[c].u_chan.u_health)
          6: `SAMPLE_FLIP_TMR(dut.gen_spi[c].u_chan.u_inj_pending)
          7: `DOR_TB_FLIP_COPY(dut.gen_spi[c].u_chan.words_q, sample_scratch)
          8: begin
            if (sample_copy == 0) `DOR_TB_FLIP_COPY(dut.gen_spi[c].u_chan.start_stamp_q, sample_scratch)
            else `DOR_TB_FLIP_COPY(dut.gen_spi[c].u_chan.start_check_q, sample_scratch)
          end
          9: `SAMPLE_FLIP_TMR(dut.u_regs.gen_snap_flags[c].u_flags)
          10: `DOR_TB_FLIP_COPY(dut.u_regs.snap_sample_q[c], sample_scratch)
          11: `SAMPLE_FLIP_TMR(dut.gen_spi[c].u_chan.u_inj_bit)
          default: `SAMPLE_FLIP_TMR(dut.gen_spi[c].u_spi.u_xfer)
        endcase
        sample_flips++;
        sample_slot = -1;
      end
    end
  end

  always @(negedge clk) begin
    if (sample_slot >= UnitSlot) begin
      case (sample_slot - UnitSlot)
        0: `SAMPLE_FLIP_TMR(dut.u_set)
        1: `SAMPLE_FLIP_TMR(dut.u_vote.u_result)
        2: `SAMPLE_FLIP_TMR(dut.u_vote.u_valid)
        3: `SAMPLE_FLIP_TMR(dut.u_regs.u_snap_vote)
        default: `SAMPLE_FLIP_TMR(dut.u_regs.u_snap_seq)
      endcase
      sample_flips++;
      sample_slot = -1;
    end
  end

`undef SAMPLE_FLIP_TMR

  // Two ticks pass between upsets, so that every copy of the last one has been written again
  // and no word ever holds two
  task automatic test_sample_upset();
    sample_flips = 0;
    fork
      test_checks(2 * SampleSlots + 4);
      for (int slot = 0; slot < SampleSlots; slot++) begin
        repeat (2) @(posedge tick);
        repeat ($urandom_range(10, 300)) @(posedge clk);
        sample_copy = slot % 3;
        sample_slot = slot;
        wait (sample_slot == -1);
      end
    join
    if (sample_flips != SampleSlots) begin
      fail($sformatf("%0d of %0d upsets planted", sample_flips, SampleSlots));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    errors      = 0;
    cycle       = 0;
    time_now    = 32'h1000_0000;
    tick        = 1'b0;
    reg_req     = '0;
    inj         = '0;
    uart_rx     = '1;
    spi_miso    = '1;
    sets_seen   = 0;
    frames_seen = 0;
    for (int c = 0; c < NumSpi; c++) begin
      model_reset(c);
      cfg[c] = '{
          range_min: -32768,
          range_max: 32767,
          rate_limit: 65535,
          stuck_count: 0,
          stale_ticks: 2
      };
      dev_cpol[c] = 1'b0;
      dev_cpha[c] = 1'b0;
      dev_bytes[c] = GyroBytes;
      reply[c] = '0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "modes";
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "modes":     test_modes();
      "checks":    test_checks(150);
      "stale":     test_stale();
      "snapshot":  test_snapshot();
      "uart":      test_uart(BaudDivReset);
      "uart_fast": test_uart(BaudDivMin);
      "inject":    test_inject();
      "reset":     test_reset();
      "upset":     test_upset();
      "frame_upset": test_frame_upset();
      "sample_upset": test_sample_upset();
      "uart_upset": test_uart_upset();
      default:     fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
