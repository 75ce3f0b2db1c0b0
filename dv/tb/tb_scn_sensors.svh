// Sensor and memory upset scenarios

  // Use case 4, random: every SPI channel and every tracker receiver against a model of the
  // checks, the stale count, the vote and the frame receiver written from the sensor unit's
  // description. The host latches a snapshot after every sample set while the cores sleep.
  localparam int unsigned Uc4MaxTicks = 200;
  localparam int unsigned Uc4Period = 10000;
  localparam int unsigned Uc4FirstFault = 3;
  localparam shortint Uc4GyroLimit = 20000;
  localparam shortint Uc4MagLimit = 28000;
  localparam int unsigned Uc4GyroRate = 3000;
  localparam int unsigned Uc4MagRate = 4000;
  localparam int unsigned Uc4StuckReads = 4;
  localparam int unsigned Uc4StaleTicks = 1;
  localparam int unsigned Uc4PayloadMax = 8;

  typedef enum int {
    UC4_NONE,
    UC4_SPIKE,
    UC4_STUCK,
    UC4_DROPOUT,
    UC4_DROP_AXES
  } uc4_fault_e;

  typedef enum int {
    UC4_FRAME_GOOD,
    UC4_FRAME_CRC,
    UC4_FRAME_CUT,
    UC4_FRAME_MISSING
  } uc4_frame_e;

  typedef struct {
    uc4_fault_e kind;
    bit [2:0]   axes;
    shortint    spike_value;
  } uc4_fault_t;

  // Checker state of one SPI channel
  typedef struct {
    shortint     min_value;
    shortint     max_value;
    int unsigned rate_limit;
    bit          seen_any;
    bit          has_ref[3];
    shortint     ref_value[3];
    shortint     last_raw[3];
    int unsigned repeats[3];
    int unsigned since_good;
    bit          stale;
    int unsigned range_bad;
    int unsigned rate_bad;
    int unsigned stuck_bad;
    int unsigned stale_entries;
    shortint     raw[3];
    bit          axis_good[3];
    bit [2:0]    range_fail;
    bit [2:0]    rate_fail;
    bit [2:0]    stuck_fail;
    bit          good;
  } uc4_channel_t;

  // Receiver state of one tracker channel
  typedef struct {
    int unsigned good_frames;
    int unsigned crc_errors;
    int unsigned timeouts;
    int unsigned sent_crc;
    int unsigned sent_cut;
    int unsigned missing;
    bit          valid;
    bit          fresh;
    byte unsigned payload[$];
    longint      start_cycle;
  } uc4_tracker_t;

  int unsigned uc4_ticks = 48;
  uc4_fault_t uc4_plan[Uc4MaxTicks][NumSpi];
  uc4_frame_e uc4_frames[Uc4MaxTicks][NumUart];
  uc4_channel_t uc4_chan[NumSpi];
  uc4_tracker_t uc4_rx[NumUart];

  // Figures
  int unsigned uc4_max_vote_error;
  int unsigned uc4_vote_mismatches;
  int unsigned uc4_multi_fault_ticks;
  int unsigned uc4_worst_stale_delay;
  int unsigned uc4_stale_runs;
  int unsigned uc4_worst_frame_delay;
  int unsigned uc4_fault_count[NumSpi][5];
  longint uc4_time_offset;
  int uc4_stamp_min = 1000;
  int uc4_stamp_max = -1000;

  // Generate blocks are indexed by constants only
  function automatic void uc4_set_channel(int c, real value[3], uc4_fault_t fault);
    case (c)
      0: begin
        g_spi[0].sensor.value = value;
        g_spi[0].sensor.noise_lsb = 3.0;
        g_spi[0].sensor.stuck_axes = (fault.kind == UC4_STUCK) ? fault.axes : 3'b000;
        g_spi[0].sensor.dropout = fault.kind == UC4_DROPOUT;
        g_spi[0].sensor.dropout_axes = (fault.kind == UC4_DROP_AXES) ? fault.axes : 3'b000;
        g_spi[0].sensor.spike_axis = (fault.kind == UC4_SPIKE) ? uc4_first_axis(fault.axes) : -1;
        g_spi[0].sensor.spike_value = fault.spike_value;
      end
      1: begin
        g_spi[1].sensor.value = value;
        g_spi[1].sensor.noise_lsb = 3.0;
        g_spi[1].sensor.stuck_axes = (fault.kind == UC4_STUCK) ? fault.axes : 3'b000;
        g_spi[1].sensor.dropout = fault.kind == UC4_DROPOUT;
        g_spi[1].sensor.dropout_axes = (fault.kind == UC4_DROP_AXES) ? fault.axes : 3'b000;
        g_spi[1].sensor.spike_axis = (fault.kind == UC4_SPIKE) ? uc4_first_axis(fault.axes) : -1;
        g_spi[1].sensor.spike_value = fault.spike_value;
      end
`ifndef DOR_BUILD_SMALL
      2: begin
        g_spi[2].sensor.value = value;
        g_spi[2].sensor.noise_lsb = 3.0;
        g_spi[2].sensor.stuck_axes = (fault.kind == UC4_STUCK) ? fault.axes : 3'b000;
        g_spi[2].sensor.dropout = fault.kind == UC4_DROPOUT;
        g_spi[2].sensor.dropout_axes = (fault.kind == UC4_DROP_AXES) ? fault.axes : 3'b000;
        g_spi[2].sensor.spike_axis = (fault.kind == UC4_SPIKE) ? uc4_first_axis(fault.axes) : -1;
        g_spi[2].sensor.spike_value = fault.spike_value;
      end
      3: begin
        g_spi[3].sensor.value = value;
        g_spi[3].sensor.noise_lsb = 3.0;
        g_spi[3].sensor.stuck_axes = (fault.kind == UC4_STUCK) ? fault.axes : 3'b000;
        g_spi[3].sensor.dropout = fault.kind == UC4_DROPOUT;
        g_spi[3].sensor.dropout_axes = (fault.kind == UC4_DROP_AXES) ? fault.axes : 3'b000;
        g_spi[3].sensor.spike_axis = (fault.kind == UC4_SPIKE) ? uc4_first_axis(fault.axes) : -1;
        g_spi[3].sensor.spike_value = fault.spike_value;
      end
`endif
      default: ;
    endcase
  endfunction

  // What the data bytes of the last read carried on MISO
  function automatic void uc4_received(int c, output shortint raw[3]);
    case (c)
      0: raw = g_spi[0].sensor.received;
      1: raw = g_spi[1].sensor.received;
`ifndef DOR_BUILD_SMALL
      2: raw = g_spi[2].sensor.received;
      3: raw = g_spi[3].sensor.received;
`endif
      default: raw = '{0, 0, 0};
    endcase
  endfunction

  task automatic uc4_send_frame(int u, byte unsigned payload[$], logic [15:0] crc_flip,
                                int unsigned cut_after);
    case (u)
      0: g_tracker[0].tracker.send_frame(payload, crc_flip, cut_after);
`ifndef DOR_BUILD_SMALL
      1: g_tracker[1].tracker.send_frame(payload, crc_flip, cut_after);
`endif
      default: ;
    endcase
  endtask

  function automatic int unsigned uc4_frame_start(int u);
    case (u)
      0: return g_tracker[0].tracker.frame_start;
`ifndef DOR_BUILD_SMALL
      1: return g_tracker[1].tracker.frame_start;
`endif
      default: return 0;
    endcase
  endfunction

  function automatic int uc4_first_axis(bit [2:0] axes);
    for (int a = 0; a < 3; a++) if (axes[a]) return a;
    return 0;
  endfunction

  function automatic bit uc4_is_gyro(int c);
    return c < NumGyro;
  endfunction

  // Fault plan: a run of one kind on one channel, kept one tick clear of its neighbours
  function automatic bit uc4_place(int c, uc4_fault_e kind, int start, int length, bit [2:0] axes,
                                   shortint spike_value);
    if (start < int'(Uc4FirstFault) || start + length + 2 > int'(uc4_ticks)) return 1'b0;
    for (int t = start - 1; t <= start + length; t++) begin
      if (uc4_plan[t][c].kind != UC4_NONE) return 1'b0;
    end
    for (int t = start; t < start + length; t++) begin
      uc4_plan[t][c].kind = kind;
      uc4_plan[t][c].axes = axes;
      uc4_plan[t][c].spike_value = spike_value;
    end
    uc4_fault_count[c][kind]++;
    return 1'b1;
  endfunction

  function automatic bit uc4_place_random(int c, uc4_fault_e kind, int start);
    int length;
    bit [2:0] axes;
    shortint spike_value = 0;
    shortint limit = uc4_is_gyro(c) ? Uc4GyroLimit : Uc4MagLimit;
    case (kind)
      UC4_SPIKE: begin
        length = 1;
        axes = 3'b001 << $urandom_range(2);
        // Out of range, or in range and far from every value the axis takes
        if ($urandom_range(1)) spike_value = shortint'($urandom_range(32767, int'(limit) + 1));
        else spike_value = shortint'($urandom_range(int'(limit), int'(limit) - 2000));
        if ($urandom_range(1)) spike_value = -spike_value;
      end
      UC4_STUCK: begin
        length = $urandom_range(7, 3);
        axes = 3'($urandom_range(7, 1));
      end
      UC4_DROPOUT: begin
        length = $urandom_range(4, 1);
        axes = 3'b111;
      end
      default: begin
        length = $urandom_range(4, 1);
        axes = 3'($urandom_range(6, 1));
      end
    endcase
    return uc4_place(c, kind, start, length, axes, spike_value);
  endfunction

  function automatic void uc4_make_plan();
    foreach (uc4_plan[t, c]) uc4_plan[t][c].kind = UC4_NONE;

    // Every kind on every channel at least once
    for (int c = 0; c < NumSpi; c++) begin
      for (int kind = UC4_SPIKE; kind <= UC4_DROP_AXES; kind++) begin
        int tries = 0;
        while (!uc4_place_random(c, uc4_fault_e'(kind), $urandom_range(uc4_ticks - 1)) && tries < 500) tries++;
        if (tries >= 500) fail($sformatf("no room for fault %0d on channel %0d", kind, c));
      end
    end

    // Two gyros faulty from the same tick on
    if (NumGyro > 1) begin
      for (int pair = 0; pair < 4; pair++) begin
        for (int tries = 0; tries < 500; tries++) begin
          int start = $urandom_range(uc4_ticks - 1);
          int first = $urandom_range(NumGyro - 1);
          int second = (first + $urandom_range(NumGyro - 1, 1)) % NumGyro;
          uc4_fault_e kind = uc4_fault_e'($urandom_range(UC4_DROP_AXES, UC4_SPIKE));
          if (uc4_plan[start][first].kind != UC4_NONE || uc4_plan[start][second].kind != UC4_NONE) continue;
          if (!uc4_place_random(first, kind, start)) continue;
          kind = uc4_fault_e'($urandom_range(UC4_DROP_AXES, UC4_SPIKE));
          if (uc4_place_random(second, kind, start)) break;
        end
      end
    end

    // Random fill
    for (int t = 0; t < uc4_ticks; t++) begin
      for (int c = 0; c < NumSpi; c++) begin
        if ($urandom_range(99) < 5) begin
          void'(uc4_place_random(c, uc4_fault_e'($urandom_range(UC4_DROP_AXES, UC4_SPIKE)), t));
        end
      end
    end

    // Frames: every kind on every receiver at least twice, the rest mostly good
    for (int u = 0; u < NumUart; u++) begin
      for (int t = 0; t < uc4_ticks; t++) begin
        int draw = $urandom_range(99);
        uc4_frames[t][u] = (draw < 55) ? UC4_FRAME_GOOD : (draw < 70) ? UC4_FRAME_CRC :
                           (draw < 85) ? UC4_FRAME_CUT : UC4_FRAME_MISSING;
      end
      for (int kind = UC4_FRAME_CRC; kind <= UC4_FRAME_MISSING; kind++) begin
        for (int n = 0; n < 2; n++) begin
          uc4_frames[1 + 3 * (2 * (kind - 1) + n) + u][u] = uc4_frame_e'(kind);
        end
      end
    end
  endfunction

  // One checked sample, as the unit must judge it
  function automatic void uc4_model_sample(int c, shortint raw[3]);
    bit all_ones = raw[0] == -1 && raw[1] == -1 && raw[2] == -1;
    bit stale_now;

    // The tick counts first, then the sample is judged against the stale state of that moment
    uc4_chan[c].since_good++;
    stale_now = uc4_chan[c].since_good > Uc4StaleTicks;
    if (stale_now && !uc4_chan[c].stale) uc4_chan[c].stale_entries++;

    uc4_chan[c].raw = raw;
    uc4_chan[c].good = 1'b1;
    for (int a = 0; a < 3; a++) begin
      int step = int'(raw[a]) - int'(uc4_chan[c].ref_value[a]);
      uc4_chan[c].range_fail[a] = raw[a] < uc4_chan[c].min_value || raw[a] > uc4_chan[c].max_value;
      uc4_chan[c].rate_fail[a] = uc4_chan[c].has_ref[a] && !stale_now &&
                                 (step > int'(uc4_chan[c].rate_limit) || -step > int'(uc4_chan[c].rate_limit));
      if (uc4_chan[c].seen_any && raw[a] == uc4_chan[c].last_raw[a]) uc4_chan[c].repeats[a]++;
      else uc4_chan[c].repeats[a] = 1;
      uc4_chan[c].last_raw[a] = raw[a];
      uc4_chan[c].stuck_fail[a] = all_ones || uc4_chan[c].repeats[a] >= Uc4StuckReads;
      uc4_chan[c].axis_good[a] = !uc4_chan[c].range_fail[a] && !uc4_chan[c].rate_fail[a] &&
                                 !uc4_chan[c].stuck_fail[a];
      if (uc4_chan[c].axis_good[a]) begin
        uc4_chan[c].has_ref[a] = 1'b1;
        uc4_chan[c].ref_value[a] = raw[a];
      end
      uc4_chan[c].good &= uc4_chan[c].axis_good[a];
    end
    uc4_chan[c].seen_any = 1'b1;
    if (uc4_chan[c].range_fail != 0) uc4_chan[c].range_bad++;
    if (uc4_chan[c].rate_fail != 0) uc4_chan[c].rate_bad++;
    if (uc4_chan[c].stuck_fail != 0) uc4_chan[c].stuck_bad++;
    if (uc4_chan[c].good) uc4_chan[c].since_good = 0;
    uc4_chan[c].stale = uc4_chan[c].since_good > Uc4StaleTicks;
  endfunction

  // Median of three, floor mean of two, the single value, or zero
  function automatic void uc4_model_vote(int axis, output shortint value, output int unsigned kind);
    int votes[$];
    for (int g = 0; g < NumGyro; g++) begin
      if (uc4_chan[g].axis_good[axis] && !uc4_chan[g].stale) votes.push_back(uc4_chan[g].raw[axis]);
    end
    kind = votes.size();
    case (votes.size())
      // Median by compares, because Verilator's queue sort puts negative ints after positive ones
      3: begin
        int low = (votes[0] < votes[1]) ? votes[0] : votes[1];
        int high = (votes[0] < votes[1]) ? votes[1] : votes[0];
        value = shortint'((votes[2] < low) ? low : (votes[2] > high) ? high : votes[2]);
      end
      2: value = shortint'((votes[0] + votes[1]) >>> 1);
      1: value = shortint'(votes[0]);
      default: value = 0;
    endcase
  endfunction

  task automatic uc4_configure_channels();
    logic [31:0] enable = 32'h0;
    for (int c = 0; c < NumSpi; c++) begin
      logic [31:0] channel = SensorBase + 32'h100 + 32'h20 * c;
      shortint limit = uc4_is_gyro(c) ? Uc4GyroLimit : Uc4MagLimit;
      int unsigned rate = uc4_is_gyro(c) ? Uc4GyroRate : Uc4MagRate;
      uc4_chan[c] = '{default: '0};
      uc4_chan[c].min_value = -limit;
      uc4_chan[c].max_value = limit;
      uc4_chan[c].rate_limit = rate;
      host_write(channel + 32'h04, {16'(limit), 16'(-limit)});
      host_write(channel + 32'h08, {8'(Uc4StaleTicks), 8'(Uc4StuckReads), 16'(rate)});
      enable |= 32'h1 << c;
    end
    for (int u = 0; u < NumUart; u++) begin
      // Field by field: Verilator cannot assign a default pattern to the payload queue
      uc4_rx[u].good_frames = 0;
      uc4_rx[u].crc_errors = 0;
      uc4_rx[u].timeouts = 0;
      uc4_rx[u].sent_crc = 0;
      uc4_rx[u].sent_cut = 0;
      uc4_rx[u].missing = 0;
      uc4_rx[u].valid = 1'b0;
      uc4_rx[u].fresh = 1'b0;
      uc4_rx[u].payload.delete();
      uc4_rx[u].start_cycle = 0;
      enable |= 32'h100 << u;
    end
    host_write(SensorBase, enable);
    host_write(TimerBase + 32'h014, Uc4Period);
    host_write(TimerBase + 32'h010, 32'h1);
  endtask

  // Snapshot of the SPI channels and the vote against the model
  task automatic uc4_check_spi(int k, ref logic [31:0] last_stamp);
    logic [31:0] vote_xy;
    logic [31:0] vote_z;
    logic [31:0] vote_status;
    logic [31:0] vote_time;
    logic [31:0] status;
    host_read(SensorBase + 32'h004, status);
    host_read(SensorBase + 32'h010, vote_xy);
    host_read(SensorBase + 32'h014, vote_z);
    host_read(SensorBase + 32'h018, vote_status);
    host_read(SensorBase + 32'h01C, vote_time);

    for (int a = 0; a < 3; a++) begin
      shortint want;
      int unsigned kind;
      int error;
      shortint seen = (a == 0) ? vote_xy[15:0] : (a == 1) ? vote_xy[31:16] : vote_z[15:0];
      uc4_model_vote(a, want, kind);
      error = int'(seen) - int'(want);
      if (error < 0) error = -error;
      if (error > uc4_max_vote_error) uc4_max_vote_error = error;
      if (error > 1 || vote_status[2*a+:2] != 2'(kind) || vote_status[8+a] != (kind == 1) ||
          vote_status[12+a] != (kind == 0)) begin
        uc4_vote_mismatches++;
        fail($sformatf("tick %0d axis %0d: vote %0d status %08h, model %0d kind %0d", k, a, seen,
                       vote_status, want, kind));
      end
    end
    if (k > 0 && vote_time - last_stamp != Uc4Period) begin
      fail($sformatf("tick %0d: vote stamp %0d cycles after the previous one, period %0d", k,
                     vote_time - last_stamp, Uc4Period));
    end
    last_stamp = vote_time;

    for (int c = 0; c < NumSpi; c++) begin
      logic [31:0] base = SensorBase + 32'h100 + 32'h20 * c;
      logic [31:0] xy;
      logic [31:0] z;
      logic [31:0] flags;
      logic [31:0] stamp;
      logic [31:0] health;
      logic [31:0] want_flags;
      host_read(base + 32'h10, xy);
      host_read(base + 32'h14, z);
      host_read(base + 32'h18, flags);
      host_read(base + 32'h1C, stamp);
      host_read(base + 32'h0C, health);
      want_flags = 32'(uc4_chan[c].stuck_fail) << 16 | 32'(uc4_chan[c].rate_fail) << 12 |
                   32'(uc4_chan[c].range_fail) << 8 | 32'h60 | 32'(uc4_chan[c].stale) << 4 |
                   32'(uc4_chan[c].good) << 3 |
                   {29'h0, uc4_chan[c].axis_good[2], uc4_chan[c].axis_good[1], uc4_chan[c].axis_good[0]};
      if (flags != want_flags) begin
        fail($sformatf("tick %0d channel %0d: flags %08h, model %08h", k, c, flags, want_flags));
      end
      if (xy != {uc4_chan[c].raw[1], uc4_chan[c].raw[0]} || z != {16'h0, uc4_chan[c].raw[2]}) begin
        fail($sformatf("tick %0d channel %0d: sample %08h %08h, sent %04h %04h %04h", k, c, xy, z,
                       uc4_chan[c].raw[0], uc4_chan[c].raw[1], uc4_chan[c].raw[2]));
      end
      if (stamp != vote_time) fail($sformatf("tick %0d channel %0d: stamp %0d, set %0d", k, c, stamp, vote_time));
      if (status[8+c] != uc4_chan[c].stale) fail($sformatf("tick %0d channel %0d: live stale %0b", k, c, status[8+c]));
      if (health != {8'(uc4_chan[c].stale_entries), 8'(uc4_chan[c].stuck_bad), 8'(uc4_chan[c].rate_bad),
                     8'(uc4_chan[c].range_bad)}) begin
        fail($sformatf("tick %0d channel %0d: health %08h, model range %0d rate %0d stuck %0d stale %0d",
                       k, c, health, uc4_chan[c].range_bad, uc4_chan[c].rate_bad,
                       uc4_chan[c].stuck_bad, uc4_chan[c].stale_entries));
      end
    end
  endtask

  // Snapshot and counters of every tracker receiver against the model
  task automatic uc4_check_trackers(int k);
    for (int u = 0; u < NumUart; u++) begin
      logic [31:0] base = SensorBase + 32'h400 + 32'h80 * u;
      logic [31:0] health;
      logic [31:0] count;
      logic [31:0] info;
      logic [31:0] stamp;
      host_read(base + 32'h04, health);
      host_read(base + 32'h08, count);
      host_read(base + 32'h0C, info);
      host_read(base + 32'h10, stamp);
      if (health != {8'(uc4_rx[u].timeouts), 16'h0, 8'(uc4_rx[u].crc_errors)}) begin
        fail($sformatf("tick %0d tracker %0d: health %08h, model %0d CRC errors %0d timeouts", k, u,
                       health, uc4_rx[u].crc_errors, uc4_rx[u].timeouts));
      end
      if (count != 32'(uc4_rx[u].good_frames)) begin
        fail($sformatf("tick %0d tracker %0d: count %08h, model %0d good frames and no junk", k, u,
                       count, uc4_rx[u].good_frames));
      end
      if (info[5:0] != (uc4_rx[u].valid ? 6'(uc4_rx[u].payload.size()) : 6'h0) ||
          info[8] != uc4_rx[u].valid || info[9] != uc4_rx[u].fresh) begin
        fail($sformatf("tick %0d tracker %0d: info %08h, model length %0d valid %0b fresh %0b", k, u,
                       info, uc4_rx[u].payload.size(), uc4_rx[u].valid, uc4_rx[u].fresh));
      end
      if (uc4_rx[u].valid) begin
        int delay = int'(longint'(stamp) - uc4_time_offset - uc4_rx[u].start_cycle);
        if (delay < uc4_stamp_min) uc4_stamp_min = delay;
        if (delay > uc4_stamp_max) uc4_stamp_max = delay;
        if (delay < 2 || delay > 3) begin
          fail($sformatf("tick %0d tracker %0d: stamp %0d cycles after the falling edge", k, u, delay));
        end
        for (int w = 0; w < 8; w++) begin
          logic [31:0] word;
          logic [31:0] want = '0;
          host_read(base + 32'h40 + 4 * w, word);
          for (int b = 0; b < 4; b++) begin
            if (4 * w + b < uc4_rx[u].payload.size()) want[8*b+:8] = uc4_rx[u].payload[4*w+b];
          end
          if (word != want) fail($sformatf("tick %0d tracker %0d: data word %0d %08h, model %08h", k, u, w, word, want));
        end
      end
      if (!uc4_rx[u].fresh && k > 0) begin
        if (uc4_worst_frame_delay < 1) uc4_worst_frame_delay = 1;
      end
      uc4_rx[u].fresh = 1'b0;
    end
  endtask

  // Frames of one slot, sent right after the latch so that each ends before the next one
  task automatic uc4_send_slot(int k);
    for (int u = 0; u < NumUart; u++) begin
      byte unsigned payload[$];
      int unsigned length = $urandom_range(1) ? Uc4PayloadMax : $urandom_range(Uc4PayloadMax);
      uc4_frame_e kind = uc4_frames[k][u];
      logic [15:0] crc_flip = (kind == UC4_FRAME_CRC) ? 16'h1 << $urandom_range(15) : 16'h0;
      int unsigned cut_after = (kind == UC4_FRAME_CUT) ? $urandom_range(length + 3, 1) : 0;
      for (int i = 0; i < length; i++) payload.push_back(8'($urandom()));
      case (kind)
        UC4_FRAME_MISSING: uc4_rx[u].missing++;
        UC4_FRAME_CRC: uc4_rx[u].sent_crc++;
        UC4_FRAME_CUT: uc4_rx[u].sent_cut++;
        default: ;
      endcase
      if (kind != UC4_FRAME_MISSING) begin
        automatic int unit = u;
        automatic byte unsigned frame[$] = payload;
        automatic uc4_frame_e frame_kind = kind;
        automatic logic [15:0] flip = crc_flip;
        automatic int unsigned cut = cut_after;
        fork
          begin
            uc4_send_frame(unit, frame, flip, cut);
            uc4_frame_done(unit, frame, frame_kind, uc4_frame_start(unit));
          end
        join_none
      end
    end
  endtask

  // The receiver's verdict on a frame, once the line has been idle for the gap
  task automatic uc4_frame_done(int u, byte unsigned payload[$], uc4_frame_e kind,
                                int unsigned start);
    if (kind == UC4_FRAME_CUT) begin
      repeat (1400) @(posedge clk);
      uc4_rx[u].timeouts++;
      return;
    end
    repeat (100) @(posedge clk);
    if (kind == UC4_FRAME_CRC) begin
      uc4_rx[u].crc_errors++;
      return;
    end
    uc4_rx[u].good_frames++;
    uc4_rx[u].valid = 1'b1;
    uc4_rx[u].fresh = 1'b1;
    uc4_rx[u].payload = payload;
    uc4_rx[u].start_cycle = start;
  endtask

  task automatic scenario_uc4_random();
    logic [31:0] last_stamp = '0;
    logic [31:0] seq;
    logic [31:0] last_seq = '0;
    int run_start[NumSpi];
    bit run_flagged[NumSpi];
    void'($value$plusargs("ticks=%d", uc4_ticks));
    if (uc4_ticks > Uc4MaxTicks) uc4_ticks = Uc4MaxTicks;
    uc4_make_plan();
    uc4_configure_channels();

    // The timer's count against the testbench's, read between edges
    @(negedge clk);
    uc4_time_offset = longint'(dut.u_periph.timestamp) - longint'(cycle);
    foreach (run_start[c]) run_start[c] = -1;

    for (int k = 0; k < uc4_ticks; k++) begin
      int faulty_gyros = 0;
      logic [31:0] status;

      // Stimulus of this tick: smooth rates and field, noise, and the planned faults
      for (int c = 0; c < NumSpi; c++) begin
        real value[3];
        for (int a = 0; a < 3; a++) begin
          if (uc4_is_gyro(c)) value[a] = 0.5 * $sin(0.05 * k + 1.7 * a + 0.3 * c);
          else value[a] = 20.0e-6 * $sin(0.07 * k + 2.1 * a);
        end
        uc4_set_channel(c, value, uc4_plan[k][c]);
        if (uc4_is_gyro(c) && uc4_plan[k][c].kind != UC4_NONE) faulty_gyros++;
      end
      if (faulty_gyros >= 2) uc4_multi_fault_ticks++;

      // One sample set: every read ends, then the vote
      @(negedge spi_cs_n[0]);
      for (int c = 0; c < NumSpi; c++) wait (spi_cs_n[c] === 1'b1);
      repeat (20) @(posedge clk);
      for (int c = 0; c < NumSpi; c++) begin
        shortint raw[3];
        uc4_received(c, raw);
        uc4_model_sample(c, raw);
      end

      host_read(SensorBase + 32'h008, seq);
      if (k > 0 && seq[15:0] != last_seq[15:0] + 16'd1) begin
        fail($sformatf("tick %0d: SET_SEQ %0d after %0d", k, seq[15:0], last_seq[15:0]));
      end
      last_seq = seq;
      uc4_check_spi(k, last_stamp);
      uc4_check_trackers(k);

      // Stale delay of every run of bad samples, from the snapshot's flag
      for (int c = 0; c < NumSpi; c++) begin
        logic [31:0] flags;
        host_read(SensorBase + 32'h100 + 32'h20 * c + 32'h18, flags);
        if (!uc4_chan[c].good && run_start[c] < 0) begin
          run_start[c] = k;
          run_flagged[c] = 1'b0;
        end
        if (run_start[c] >= 0 && flags[4] && !run_flagged[c]) begin
          int unsigned delay = k - run_start[c] + 1;
          run_flagged[c] = 1'b1;
          uc4_stale_runs++;
          if (delay > uc4_worst_stale_delay) uc4_worst_stale_delay = delay;
        end
        if (run_start[c] >= 0 && !uc4_chan[c].good && !flags[4] && !run_flagged[c] &&
            k - run_start[c] + 1 >= 2) begin
          fail($sformatf("tick %0d channel %0d: bad since tick %0d and not flagged stale", k, c, run_start[c]));
        end
        if (uc4_chan[c].good) run_start[c] = -1;
      end

      uc4_send_slot(k);
    end

    // Latch once more for the last slot's frames
    repeat (Uc4Period) @(posedge clk);
    host_read(SensorBase + 32'h008, seq);
    uc4_check_trackers(uc4_ticks);
    run_done = 1'b1;
  endtask

  task automatic finish_uc4_random();
    log_entry_t entries[$];
    int unsigned sent_bad = 0;
    int unsigned counted_bad = 0;
    int unsigned missing = 0;
    string faults = "";
    for (int u = 0; u < NumUart; u++) begin
      sent_bad += uc4_rx[u].sent_crc + uc4_rx[u].sent_cut;
      counted_bad += uc4_rx[u].crc_errors + uc4_rx[u].timeouts;
      missing += uc4_rx[u].missing;
      $display("MEASURE uc4_random tracker %0d: %0d good, %0d CRC and %0d cut frames sent, %0d missing",
               u, uc4_rx[u].good_frames, uc4_rx[u].sent_crc, uc4_rx[u].sent_cut, uc4_rx[u].missing);
    end
    for (int c = 0; c < NumSpi; c++) begin
      faults = {faults, $sformatf(" ch%0d %0d/%0d/%0d/%0d", c, uc4_fault_count[c][UC4_SPIKE],
                                  uc4_fault_count[c][UC4_STUCK], uc4_fault_count[c][UC4_DROPOUT],
                                  uc4_fault_count[c][UC4_DROP_AXES])};
      if (uc4_fault_count[c][UC4_SPIKE] == 0 || uc4_fault_count[c][UC4_STUCK] == 0 ||
          uc4_fault_count[c][UC4_DROPOUT] == 0 || uc4_fault_count[c][UC4_DROP_AXES] == 0) begin
        fail($sformatf("channel %0d misses a fault kind", c));
      end
    end
    $display("MEASURE uc4_random faults (spike/stuck/dropout/axis dropout):%s, %0d ticks with two or more faulty gyros",
             faults, uc4_multi_fault_ticks);
    $display("MEASURE uc4_random: %0d sample sets, max vote error %0d LSB (limit 1), %0d bad frames sent, %0d counted, %0d missing, stale after at most %0d tick periods over %0d runs, tracker data flagged not fresh within %0d frame period (limit 2), frame stamps %0d to %0d cycles after the edge",
             uc4_ticks, uc4_max_vote_error, sent_bad, counted_bad, missing, uc4_worst_stale_delay,
             uc4_stale_runs, uc4_worst_frame_delay, uc4_stamp_min, uc4_stamp_max);
    if (sent_bad != counted_bad) fail("bad frames sent and counted differ");
    if (uc4_stale_runs == 0) fail("no run of bad samples reached the stale flag");
    if (uc4_worst_stale_delay > 2) fail("stale flag later than two periods");
    if (NumGyro > 1 && uc4_multi_fault_ticks == 0) fail("no tick with two faulty gyros");
    check_fault_log(entries);
  endtask

  // Use case 5: upsets in the TCM arrays, planted through the SRAM models' test access. Single
  // flips must be corrected and rewritten within one scrub pass; uncorrectable words go up the
  // ladder as the safety manager's description gives it.
  localparam int unsigned Uc5ScrubPeriod = 2;
  localparam int unsigned Uc5HoldOff = 40;
  localparam int unsigned DataDepth = 8192;
  localparam int unsigned CheckDepth = 4096;

  typedef struct {
    bit          dtcm;
    int unsigned word;
    int unsigned bit_index;
    longint      planted;
    longint      rewritten;
  } uc5_flip_t;

  logic [31:0] uc5_symbols[string];
  uc5_flip_t uc5_flips[$];
  longint uc5_pass[2];
  longint uc5_time_offset;
  int unsigned uc5_ue_events;
  int unsigned uc5_ue_word;
  bit uc5_ue_dtcm;
  logic [38:0] uc5_ue_original;
  int unsigned uc5_rollbacks_before_reset;
  logic [31:0] uc5_reboot_pc = '1;
  bit uc5_done;

  function automatic bit uc5_test();
    return test_name inside {"uc5_scrub", "uc5_scrub_pair", "uc5_itcm_ue", "uc5_dtcm_ue"};
  endfunction

  // Symbol table of the program, as nm prints it
  task automatic uc5_read_symbols();
    string path;
    int fd;
    logic [31:0] value;
    string kind;
    string name;
    if (!$value$plusargs("syms=%s", path)) begin
      fail("no +syms=FILE given");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s", path));
      return;
    end
    while ($fscanf(fd, "%h %s %s", value, kind, name) == 3) uc5_symbols[name] = value;
    $fclose(fd);
  endtask

  function automatic logic [31:0] uc5_symbol(string name);
    if (!uc5_symbols.exists(name)) begin
      fail($sformatf("symbol %s not in the program", name));
      return '0;
    end
    return uc5_symbols[name];
  endfunction

  // Stored word w of a TCM: check bits above data bits. Macros are reached by constant indices.
  function automatic logic [38:0] uc5_peek(bit dtcm, int unsigned w);
    logic [31:0] data = 'x;
    logic [7:0] check = 'x;
    logic [12:0] row = 13'(w % DataDepth);
    logic [11:0] check_row = 12'(w % CheckDepth);
    case ({dtcm, 2'(w / DataDepth)})
      3'b000: data = dut.u_itcm.g_data[0].u_sram.u_model.peek(row);
      3'b100: data = dut.u_dtcm.g_data[0].u_sram.u_model.peek(row);
`ifndef DOR_BUILD_SMALL
      3'b001: data = dut.u_itcm.g_data[1].u_sram.u_model.peek(row);
      3'b101: data = dut.u_dtcm.g_data[1].u_sram.u_model.peek(row);
`endif
      default: ;
    endcase
    case ({dtcm, 2'(w / CheckDepth)})
      3'b000: check = dut.u_itcm.g_check[0].u_sram.u_model.peek(check_row);
      3'b001: check = dut.u_itcm.g_check[1].u_sram.u_model.peek(check_row);
      3'b100: check = dut.u_dtcm.g_check[0].u_sram.u_model.peek(check_row);
      3'b101: check = dut.u_dtcm.g_check[1].u_sram.u_model.peek(check_row);
`ifndef DOR_BUILD_SMALL
      3'b010: check = dut.u_itcm.g_check[2].u_sram.u_model.peek(check_row);
      3'b011: check = dut.u_itcm.g_check[3].u_sram.u_model.peek(check_row);
      3'b110: check = dut.u_dtcm.g_check[2].u_sram.u_model.peek(check_row);
      3'b111: check = dut.u_dtcm.g_check[3].u_sram.u_model.peek(check_row);
`endif
      default: ;
    endcase
    return {check[6:0], data};
  endfunction

  // Stored bit 0 to 31 is a data bit, 32 to 38 a check bit
  task automatic uc5_flip_bit(bit dtcm, int unsigned w, int unsigned bit_index);
    logic [12:0] row = 13'(w % DataDepth);
    logic [11:0] check_row = 12'(w % CheckDepth);
    logic [4:0] data_bit = 5'(bit_index);
    logic [2:0] check_bit = 3'(bit_index - 32);
    if (bit_index < 32) begin
      case ({dtcm, 2'(w / DataDepth)})
        3'b000: dut.u_itcm.g_data[0].u_sram.u_model.flip_bit(row, data_bit);
        3'b100: dut.u_dtcm.g_data[0].u_sram.u_model.flip_bit(row, data_bit);
`ifndef DOR_BUILD_SMALL
        3'b001: dut.u_itcm.g_data[1].u_sram.u_model.flip_bit(row, data_bit);
        3'b101: dut.u_dtcm.g_data[1].u_sram.u_model.flip_bit(row, data_bit);
`endif
        default: fail($sformatf("no data macro for word %0d", w));
      endcase
    end else begin
      case ({dtcm, 2'(w / CheckDepth)})
        3'b000: dut.u_itcm.g_check[0].u_sram.u_model.flip_bit(check_row, check_bit);
        3'b001: dut.u_itcm.g_check[1].u_sram.u_model.flip_bit(check_row, check_bit);
        3'b100: dut.u_dtcm.g_check[0].u_sram.u_model.flip_bit(check_row, check_bit);
        3'b101: dut.u_dtcm.g_check[1].u_sram.u_model.flip_bit(check_row, check_bit);
`ifndef DOR_BUILD_SMALL
        3'b010: dut.u_itcm.g_check[2].u_sram.u_model.flip_bit(check_row, check_bit);
        3'b011: dut.u_itcm.g_check[3].u_sram.u_model.flip_bit(check_row, check_bit);
        3'b110: dut.u_dtcm.g_check[2].u_sram.u_model.flip_bit(check_row, check_bit);
        3'b111: dut.u_dtcm.g_check[3].u_sram.u_model.flip_bit(check_row, check_bit);
`endif
        default: fail($sformatf("no check macro for word %0d", w));
      endcase
    end
  endtask

  function automatic int unsigned uc5_words(bit dtcm);
    return dtcm ? DtcmWords : ItcmWords;
  endfunction

  function automatic logic [31:0] uc5_address(bit dtcm, int unsigned w);
    return (dtcm ? DtcmBase : ItcmBase) | (32'(w) << 2);
  endfunction

  // Longest pass by the scrubber's rate rule, and the write-back two cycles after the last read
  function automatic longint uc5_pass_bound(bit dtcm);
    return longint'(uc5_words(dtcm)) * (Uc5ScrubPeriod + Uc5HoldOff);
  endfunction

  // One single flip, planted between clock edges, and the cycle its word holds the original code
  // again. The model expects one corrected-error event for it.
  task automatic uc5_single_flip(bit dtcm, int unsigned w, int unsigned bit_index);
    uc5_flip_t flip;
    logic [38:0] original;
    longint limit = 2 * uc5_pass_bound(dtcm);
    @(negedge clk);
    original = uc5_peek(dtcm, w);
    flip.dtcm = dtcm;
    flip.word = w;
    flip.bit_index = bit_index;
    flip.planted = cycle;
    uc5_flip_bit(dtcm, w, bit_index);
    if (uc5_peek(dtcm, w) != (original ^ (39'h1 << bit_index))) begin
      fail($sformatf("flip of bit %0d at %08h did not land", bit_index, uc5_address(dtcm, w)));
    end
    do @(negedge clk); while (uc5_peek(dtcm, w) != original && cycle - flip.planted < limit);
    if (uc5_peek(dtcm, w) != original) begin
      fail($sformatf("bit %0d at %08h not rewritten within %0d cycles", bit_index,
                     uc5_address(dtcm, w), limit));
      flip.rewritten = -1;
    end else begin
      // The rewrite landed at the last rising edge, which the testbench counted as this cycle
      flip.rewritten = cycle;
      model.raise(ERR_TCM_CE, uc5_address(dtcm, w), '1, cycle);
    end
    $display("uc5 flip: bit %0d of %08h at cycle %0d, rewritten %0d cycles later", bit_index,
             uc5_address(dtcm, w), flip.planted, flip.rewritten - flip.planted);
    uc5_flips.push_back(flip);
  endtask

  // Words that only the scrubber reads: past the image in the ITCM, and in the DTCM past the bss
  // and clear of the stack
  function automatic int unsigned uc5_unused_word(bit dtcm);
    if (!dtcm) begin
      int unsigned image_words = (uc5_symbol("__data_load") + 32'h100) >> 2;
      return $urandom_range(ItcmWords - 1, image_words);
    end else begin
      int unsigned low = ((uc5_symbol("__bss_end") - DtcmBase) >> 2) + 64;
      int unsigned high = ((uc5_symbol("__stack_top") - DtcmBase) >> 2) - 1024;
      if (DtcmWords > 8192 && $urandom_range(1)) return $urandom_range(DtcmWords - 1, 8192);
      return $urandom_range(high, low);
    end
  endfunction

  // Words that the control law reads in every step: its code, and its initialised data, which
  // it never writes after start-up
  function automatic int unsigned uc5_read_word(bit dtcm);
    if (!dtcm) return $urandom_range((uc5_symbol("__data_load") >> 2) - 1, uc5_symbol("main") >> 2);
    return $urandom_range((uc5_symbol("__data_end") - DtcmBase) / 4 - 1,
                          (uc5_symbol("__data_start") - DtcmBase) / 4);
  endfunction

  task automatic scenario_uc5_scrub();
    int unsigned kinds[$];
    wait_irq_entry();
    @(negedge clk);
    uc5_time_offset = longint'(dut.u_periph.timestamp) - longint'(cycle);

    // Pass length: the same unused word flipped again just after its rewrite
    for (int dtcm = 0; dtcm < 2; dtcm++) begin
      int unsigned w = uc5_unused_word(dtcm);
      uc5_single_flip(dtcm, w, $urandom_range(38));
      uc5_single_flip(dtcm, w, $urandom_range(38));
      uc5_pass[dtcm] = uc5_flips[$].rewritten - uc5_flips[$-1].rewritten;
    end

    // Code and data read by the law and unused words, data and check bits, in both memories
    for (int dtcm = 0; dtcm < 2; dtcm++) begin
      for (int kind = 0; kind < 4; kind++) kinds.push_back(4 * dtcm + kind);
      for (int extra = 0; extra < 3; extra++) kinds.push_back(4 * dtcm + $urandom_range(3));
    end
    kinds.shuffle();
    foreach (kinds[i]) begin
      bit dtcm = kinds[i] >= 4;
      bit read_word = kinds[i][0];
      bit check_bit = kinds[i][1];
      int unsigned w = read_word ? uc5_read_word(dtcm) : uc5_unused_word(dtcm);
      repeat ($urandom_range(3000)) @(posedge clk);
      if (ahb.mailbox_written) break;
      uc5_single_flip(dtcm, w, check_bit ? $urandom_range(38, 32) : $urandom_range(31));
    end
    uc5_done = !ahb.mailbox_written;
  endtask

  // Single flips in both memories that their scrubbers reach in the same cycle. With the core
  // asleep both walk unhindered; the distance ahead of the DTCM scrubber is corrected after each
  // try by the difference of the two rewrites.
  int unsigned uc5_pairs_together;

  task automatic scenario_uc5_scrub_pair();
    int itcm_lead = 300;
    int dtcm_lead = 300;
    repeat (20000) @(posedge clk);
    @(negedge clk);
    uc5_time_offset = longint'(dut.u_periph.timestamp) - longint'(cycle);
    for (int attempt = 0; attempt < 24 && uc5_pairs_together < 3; attempt++) begin
      int unsigned word[2];
      logic [38:0] original[2];
      longint planted;
      longint rewritten[2] = '{-1, -1};
      @(negedge clk);
      word[0] = (int'(dut.u_itcm.u_scrubber.word_o) + itcm_lead) % ItcmWords;
      word[1] = (int'(dut.u_dtcm.u_scrubber.word_o) + dtcm_lead) % DtcmWords;
      if (word[0] < 128) begin
        word[0] += 128;
        itcm_lead += 128;
      end
      for (int dtcm = 0; dtcm < 2; dtcm++) begin
        original[dtcm] = uc5_peek(dtcm, word[dtcm]);
        uc5_flip_bit(dtcm, word[dtcm], $urandom_range(38));
      end
      planted = cycle;
      while ((rewritten[0] < 0 || rewritten[1] < 0) && cycle - planted < 4 * uc5_pass_bound(0)) begin
        @(negedge clk);
        for (int dtcm = 0; dtcm < 2; dtcm++) begin
          if (rewritten[dtcm] < 0 && uc5_peek(dtcm, word[dtcm]) == original[dtcm]) rewritten[dtcm] = cycle;
        end
      end
      for (int dtcm = 0; dtcm < 2; dtcm++) begin
        uc5_flip_t flip;
        flip.dtcm = dtcm;
        flip.word = word[dtcm];
        flip.planted = planted;
        flip.rewritten = rewritten[dtcm];
        uc5_flips.push_back(flip);
        if (rewritten[dtcm] < 0) fail($sformatf("%08h not rewritten", uc5_address(dtcm, word[dtcm])));
      end
      $display("uc5 pair: ITCM %08h rewritten %0d cycles after the flip, DTCM %08h after %0d",
               uc5_address(0, word[0]), rewritten[0] - planted, uc5_address(1, word[1]),
               rewritten[1] - planted);
      if (rewritten[0] < 0 || rewritten[1] < 0) break;
      if (rewritten[0] == rewritten[1]) uc5_pairs_together++;
      else begin
        real per_word = real'(rewritten[1] - planted) / real'(dtcm_lead);
        dtcm_lead += $rtoi(real'(rewritten[0] - rewritten[1]) / per_word);
        if (rewritten[0] - rewritten[1] > 0 && $rtoi(real'(rewritten[0] - rewritten[1]) / per_word) == 0) dtcm_lead++;
        if (rewritten[0] - rewritten[1] < 0 && $rtoi(real'(rewritten[0] - rewritten[1]) / per_word) == 0) dtcm_lead--;
      end
      repeat (100) @(posedge clk);
    end
    uc5_done = 1'b1;
    run_done = 1'b1;
  endtask

  // Error events into the recovery model, which predicts the ladder and the log from them. Only
  // the planted word may raise an event, and only of its own kind.
  always @(posedge clk) begin
    if (test_name inside {"uc5_itcm_ue", "uc5_dtcm_ue"} && rst_n && por_done && scoreboard.enable &&
        !core_reset) begin
      forward_error_events();
      for (int s = 0; s < NumErrSrc; s++) begin
        if (dut.err_events[s].valid && err_src_e'(s) != ERR_RESIDUE) begin
          if (err_src_e'(s) == (uc5_ue_dtcm ? ERR_DTCM_UE_LOAD : ERR_ITCM_UE_FETCH) &&
              dut.err_events[s].detail == uc5_address(uc5_ue_dtcm, uc5_ue_word)) begin
            uc5_ue_events++;
          end
          else fail($sformatf("unexpected %s, detail %08h", err_src_e'(s), dut.err_events[s].detail));
        end
      end
    end
  end

  always @(posedge core_reset) begin
    if (uc5_test() && por_done && rst_n && core_reset_fall.size() == 0) begin
      uc5_rollbacks_before_reset = rollbacks_seen;
    end
  end

  // First verified retire after a reboot
  always @(posedge clk) begin
    if (uc5_test() && core_reset_fall.size() > 0 && uc5_reboot_pc === '1 && dut.vret.valid) begin
      uc5_reboot_pc = dut.vret.pc;
    end
  end

  // An uncorrectable word planted while the core sleeps between two steps, so its next fetch or
  // load is in the step after
  task automatic uc5_plant_double(bit dtcm, int unsigned w);
    int unsigned first = $urandom_range(38);
    int unsigned second = (first + $urandom_range(38, 1)) % 39;
    @(negedge clk);
    uc5_ue_dtcm = dtcm;
    uc5_ue_word = w;
    uc5_ue_original = uc5_peek(dtcm, w);
    uc5_flip_bit(dtcm, w, first);
    uc5_flip_bit(dtcm, w, second);
    $display("uc5: bits %0d and %0d of %08h flipped at cycle %0d", first, second, uc5_address(dtcm, w), cycle);
  endtask

  task automatic scenario_uc5_itcm_ue();
    logic [31:0] pc = '0;
    int unsigned count = 0;
    fork
      run_fixed_sensors();
    join_none

    // A word of the control step, thirty instructions into it
    wait_irq_entry();
    wait_irq_entry();
    while (count < 30) begin
      @(posedge clk);
      if (dut.vret.valid && dut.vret.pc >= uc5_symbol("main")) begin
        count++;
        pc = dut.vret.pc;
      end
    end
    repeat (2500) @(posedge clk);
    uc5_plant_double(0, pc >> 2);
    wait (safe_mode);
    repeat (20) @(posedge clk);
    uc5_done = 1'b1;
    run_done = 1'b1;
  endtask

  task automatic scenario_uc5_dtcm_ue();
    fork
      run_fixed_sensors();
    join_none
    wait_irq_entry();
    wait_irq_entry();
    repeat (2500) @(posedge clk);
    uc5_plant_double(1, (uc5_symbol("rate_gain_den") - DtcmBase) >> 2);
    uc5_done = 1'b1;
  endtask

  task automatic finish_uc5_scrub();
    log_entry_t entries[$];
    logic [31:0] value;
    longint worst[2] = '{0, 0};
    int unsigned count[2] = '{0, 0};
    int unsigned index = 0;
    if (!uc5_done) fail("the program ended before every flip was planted and rewritten");
    foreach (uc5_flips[i]) begin
      longint took = uc5_flips[i].rewritten - uc5_flips[i].planted;
      if (uc5_flips[i].rewritten < 0) continue;
      count[uc5_flips[i].dtcm]++;
      if (took > worst[uc5_flips[i].dtcm]) worst[uc5_flips[i].dtcm] = took;
    end
    for (int dtcm = 0; dtcm < 2; dtcm++) begin
      string name = dtcm ? "DTCM" : "ITCM";
      longint fastest = longint'(uc5_words(dtcm)) * Uc5ScrubPeriod;
      $display("MEASURE uc5_scrub %s: %0d flips, pass %0d cycles (%0d unhindered, at most %0d), worst flip to rewrite %0d cycles (bound %0d)",
               name, count[dtcm], uc5_pass[dtcm], fastest, uc5_pass_bound(dtcm), worst[dtcm],
               uc5_pass_bound(dtcm) + TcmLatency);
      if (uc5_pass[dtcm] < fastest || uc5_pass[dtcm] > uc5_pass_bound(dtcm)) begin
        fail($sformatf("%s pass of %0d cycles off the rate rule", name, uc5_pass[dtcm]));
      end
      if (worst[dtcm] > uc5_pass_bound(dtcm) + TcmLatency) fail($sformatf("%s flip rewritten later than one pass", name));
    end
    check_fault_log(entries);
    host_read(SafCountBase + 4 * int'(ERR_TCM_CE), value);
    if (value != uc5_flips.size()) fail($sformatf("COUNT[ERR_TCM_CE] is %0d, %0d flips planted", value, uc5_flips.size()));
    host_read(SafLogLost, value);
    if (value != 0) fail($sformatf("LOG_LOST is %0d", value));
    host_read(SafetyBase + 32'h008, value);
    if (value != 32'h1 << ERR_TCM_CE) fail($sformatf("STICKY is %08h, only ERR_TCM_CE expected", value));
    check_counter(SysRollbacks, 0, "SYS.ROLLBACKS");
    check_counter(SysCoreResets, 0, "SYS.CORE_RESETS");
    // Each entry is stamped in the cycle its rewrite landed
    foreach (entries[i]) begin
      if (entries[i].src == ERR_TCM_CE && index < uc5_flips.size()) begin
        longint stamp = longint'(entries[i].stamp) - uc5_time_offset;
        if (stamp < uc5_flips[index].rewritten - 2 || stamp > uc5_flips[index].rewritten + 1) begin
          fail($sformatf("log entry %0d stamped at cycle %0d, the word was rewritten at %0d", i, stamp,
                         uc5_flips[index].rewritten));
        end
        index++;
      end
    end
  endtask

  task automatic finish_uc5_pair();
    log_entry_t entries[$];
    int unsigned lost;
    logic [31:0] value;
    int unsigned together = uc5_pairs_together;
    read_fault_log(entries, lost);
    foreach (entries[i]) $display("log %2d: %s detail %08h", i, entries[i].src.name(), entries[i].detail);
    host_read(SafCountBase + 4 * int'(ERR_TCM_CE), value);
    $display("MEASURE uc5_scrub_pair: %0d flips, %0d pairs rewritten in one cycle, COUNT[ERR_TCM_CE] %0d, %0d log entries, %0d lost",
             uc5_flips.size(), together, value, entries.size(), lost);
    if (together == 0) fail("no pair of rewrites fell in one cycle");
    if (value != uc5_flips.size()) fail($sformatf("COUNT[ERR_TCM_CE] is %0d, %0d words corrected", value, uc5_flips.size()));
    if (entries.size() + lost != uc5_flips.size()) fail("corrected words neither logged nor counted as lost");
    foreach (uc5_flips[i]) begin
      bit found = 1'b0;
      foreach (entries[e]) if (entries[e].src == ERR_TCM_CE && entries[e].detail == uc5_address(uc5_flips[i].dtcm, uc5_flips[i].word)) found = 1'b1;
      if (!found && lost == 0) fail($sformatf("no log entry for %08h", uc5_address(uc5_flips[i].dtcm, uc5_flips[i].word)));
    end
  endtask

  task automatic finish_uc5_ue();
    log_entry_t entries[$];
    check_fault_log(entries);
    $display("MEASURE %s: %0d events of the planted word, %0d rollbacks before the core reset, %0d rollbacks, %0d reboots, safe mode %s, reboot at %08h",
             test_name, uc5_ue_events, uc5_rollbacks_before_reset, rollbacks_seen, core_reset_fall.size(),
             safe_rise >= 0 ? "entered" : "not entered", uc5_reboot_pc);
    if (uc5_ue_events == 0) fail("the planted word raised no event");
    if (uc5_rollbacks_before_reset == 0) fail("no rollback before the core reset");
    if (core_reset_fall.size() != 1) fail($sformatf("%0d reboots, one expected", core_reset_fall.size()));
    if (uc5_reboot_pc !== ItcmBase) fail($sformatf("reboot retired %08h first, not the reset vector", uc5_reboot_pc));
    check_counter(SysRollbacks, model.rollbacks, "SYS.ROLLBACKS");
    check_counter(SysCoreResets, model.core_resets, "SYS.CORE_RESETS");
    check_counter(SafCountBase + 4 * int'(uc5_ue_dtcm ? ERR_DTCM_UE_LOAD : ERR_ITCM_UE_FETCH), uc5_ue_events,
                  "COUNT of the planted word's source");
    if (test_name == "uc5_itcm_ue") begin
      // The word is still bad after the reboot: its first fetch rolls back, the second is a
      // rollback failure, and that reset-class error inside the reboot window is safe mode
      if (model.safe_entries != 1 || safe_rise < 0) fail("safe mode not entered after the reboot");
      if (entries.size() > 0 && safe_rise >= 0) begin
        longint latency = safe_rise - (longint'(entries[$].stamp) - time_offset);
        $display("MEASURE uc5_itcm_ue: safe mode %0d cycles after %s", latency, entries[$].src.name());
      end
      if (!fault) fail("fault summary low in safe mode");
    end else begin
      // The start-up code copies the data section again, which rewrites the word whole
      if (safe_rise >= 0) fail("safe mode entered");
      if (!uc5_done) fail("the program ended before the word was planted");
      if (uc5_peek(1, uc5_ue_word) !== uc5_ue_original) begin
        fail($sformatf("DTCM word holds %010h after the reboot, %010h before the flips",
                       uc5_peek(1, uc5_ue_word), uc5_ue_original));
      end
    end
  endtask

  task automatic sensors_configure();
    case (test_name)
      "uc4_random": ends_by_testbench = 1'b1;
      "uc5_scrub": begin
        uc5_read_symbols();
        host_write(SysBase + 32'h018, Uc5ScrubPeriod);
        host_write(SysBase + 32'h01C, Uc5ScrubPeriod);
      end
      // Period 1, so that both scrubbers read in every cycle and never differ in phase
      "uc5_scrub_pair": begin
        ends_by_testbench = 1'b1;
        host_write(SysBase + 32'h018, 32'h1);
        host_write(SysBase + 32'h01C, 32'h1);
      end
      // The scrubbers are stopped, so an uncorrectable word is reported only by the core port
      // that reads it and the log stays predictable
      "uc5_itcm_ue", "uc5_dtcm_ue": begin
        uc5_read_symbols();
        if (test_name == "uc5_itcm_ue") ends_by_testbench = 1'b1;
        host_write(SysBase + 32'h018, 32'h0);
        host_write(SysBase + 32'h01C, 32'h0);
      end
      default: ;
    endcase
  endtask

  task automatic sensors_run(output bit handled);
    handled = 1'b1;
    case (test_name)
      "uc4_random": scenario_uc4_random();
      "uc5_scrub": scenario_uc5_scrub();
      "uc5_scrub_pair": scenario_uc5_scrub_pair();
      "uc5_itcm_ue": scenario_uc5_itcm_ue();
      "uc5_dtcm_ue": scenario_uc5_dtcm_ue();
      default: handled = 1'b0;
    endcase
  endtask

  task automatic sensors_finish();
    case (test_name)
      "uc4_random": finish_uc4_random();
      "uc5_scrub": finish_uc5_scrub();
      "uc5_scrub_pair": finish_uc5_pair();
      "uc5_itcm_ue", "uc5_dtcm_ue": finish_uc5_ue();
      default: ;
    endcase
  endtask
