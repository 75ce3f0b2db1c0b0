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
      3: begin
        votes.sort();
        value = shortint'(votes[1]);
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
      uc4_rx[u] = '{default: '0};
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
    uc4_time_offset = longint'(dut.timestamp) - longint'(cycle);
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

    // Last frames and their verdicts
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
    $display("MEASURE uc4_random: %0d sample sets, max vote error %0d LSB (limit 1), %0d bad frames sent, %0d counted, stale after at most %0d tick periods over %0d runs, tracker data flagged not fresh within %0d frame period (limit 2), frame stamps %0d to %0d cycles after the edge",
             uc4_ticks, uc4_max_vote_error, sent_bad, counted_bad, uc4_worst_stale_delay,
             uc4_stale_runs, uc4_worst_frame_delay, uc4_stamp_min, uc4_stamp_max);
    if (sent_bad != counted_bad) fail("bad frames sent and counted differ");
    if (uc4_stale_runs == 0) fail("no run of bad samples reached the stale flag");
    if (uc4_worst_stale_delay > 2) fail("stale flag later than two periods");
    if (NumGyro > 1 && uc4_multi_fault_ticks == 0) fail("no tick with two faulty gyros");
    check_fault_log(entries);
  endtask

  task automatic sensors_configure();
    case (test_name)
      "uc4_random": ends_by_testbench = 1'b1;
      default: ;
    endcase
  endtask

  task automatic sensors_run(output bit handled);
    handled = 1'b1;
    case (test_name)
      "uc4_random": scenario_uc4_random();
      default: handled = 1'b0;
    endcase
  endtask

  task automatic sensors_finish();
    case (test_name)
      "uc4_random": finish_uc4_random();
      default: ;
    endcase
  endtask
