// Magnetorquer PWM at the pins against a gate model fed with the program's committed stores

  // The program (mtq_pwm) writes PWM, LIMIT and CMD of every torquer and releases, reads them
  // back, then posts the step number to MarkerAddr and waits for the same number at MtqGoAddr.
  // Between the two we measure the gates. After the last step the program passes and we raise
  // safe mode with torquers 0 and 1 still driving.
  localparam logic [31:0] MtqGoAddr = 32'h8000_0080;
  localparam int unsigned MtqSteps = 4;
  localparam logic [31:0] MtqSafeEvent = 32'h00D0_7C00;

  // Periods skipped after a marker and periods measured
  localparam int unsigned MtqSettle = 2;
  localparam int unsigned MtqMeasure = 4;
  localparam longint MtqWaitLimit = 200000;
  // One wheel frame at 1 Mbaud and some margin, so the small build's release is seen whole
  localparam int unsigned MtqFrameCycles = 6000;

  // Periods and drive windows are exact. An off time may last one cycle over DEAD_TIME, since
  // only its lower bound is fixed and the on-time is given as about |d| - DEAD_TIME.
  localparam int unsigned MtqDeadSlack = 1;

  localparam logic [11:0] MtqReleaseOffset = 12'h000;
  localparam logic [11:0] MtqFirstOffset = 12'h200;
  localparam logic [3:0] MtqCmdOffset = 4'h0;
  localparam logic [3:0] MtqLimitOffset = 4'h4;
  localparam logic [3:0] MtqAppliedOffset = 4'h8;
  localparam logic [3:0] MtqPwmOffset = 4'hC;
  localparam logic [31:0] MtqPwmReset = {8'h00, 8'd16, 16'd6400};
  localparam logic [31:0] MtqLimitReset = {16'hFFFF, 16'h7FFF};
  localparam int unsigned MtqAHigh = 0;
  localparam int unsigned MtqBHigh = 2;

  typedef struct {
    longint rise;
    longint fall;
  } mtq_pulse_t;

  typedef struct {
    longint at;
    longint length;
  } mtq_gap_t;

  bit mtq_active;
  bit mtq_pass_seen;
  int unsigned mtq_steps_checked;
  int unsigned mtq_safe_cycles;
  logic [3:0] mtq_gate_before_safe;
  int unsigned mtq_report_budget = 20;

  // Register model
  logic [15:0] mtq_staged[NumMtqW];
  logic [31:0] mtq_limit[NumMtqW];
  logic [31:0] mtq_pwm[NumMtqW];
  int mtq_applied[NumMtqW];
  int unsigned mtq_dead_floor[NumMtqW];
  int unsigned mtq_last_period[NumMtqW];
  int unsigned mtq_act_seen;
  int unsigned mtq_releases;

  // Gate record, indexed 4 m + gate and 2 m + leg
  longint mtq_now;
  logic [3:0] mtq_prev[NumMtqW];
  longint mtq_rises[NumMtqW * 4][$];
  mtq_pulse_t mtq_pulses[NumMtqW * 4][$];
  longint mtq_off_since[NumMtqW * 2];
  mtq_gap_t mtq_gaps[NumMtqW * 2][$];
  int unsigned mtq_shoot_through;
  int unsigned mtq_dead_misses;
  int unsigned mtq_small_gate_cycles;

  function automatic bit mtq_owns(string name);
    return name == "mtq_pwm";
  endfunction

  function automatic void mtq_fail(string text);
    if (mtq_report_budget == 0) begin
      test_errors++;
      return;
    end
    mtq_report_budget--;
    fail(text);
  endfunction

  task automatic mtq_configure();
    if (!mtq_owns(test_name)) return;
    for (int m = 0; m < NumMtqW; m++) begin
      mtq_staged[m] = '0;
      mtq_limit[m] = MtqLimitReset;
      mtq_pwm[m] = MtqPwmReset;
      mtq_applied[m] = 0;
      mtq_dead_floor[m] = MtqPwmReset[23:16];
      mtq_last_period[m] = MtqPwmReset[15:0];
      mtq_prev[m] = '0;
    end
    foreach (mtq_off_since[i]) mtq_off_since[i] = -1_000_000;
    if (NumMtq > 0) begin
      host_write(SafInjEnable, 32'h1);
      set_class(ERR_INJECT, int'(ECLS_SAFE));
    end
    ends_by_testbench = 1'b1;
    mtq_active = 1'b1;
  endtask

  function automatic logic [31:0] mtq_merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  // Slew step first, then the magnitude clamp
  function automatic int mtq_limit_step(int applied, int staged, logic [31:0] limit);
    int magnitude = int'(limit[15:0]);
    int slew = int'(limit[31:16]);
    int step = staged;
    if (step < applied - slew) step = applied - slew;
    if (step > applied + slew) step = applied + slew;
    if (step < -magnitude) return -magnitude;
    if (step > magnitude) return magnitude;
    return step;
  endfunction

  function automatic void mtq_model_store(logic [31:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [11:0] offset = addr[11:0];
    int m;
    logic [31:0] word;
    logic [31:0] pwm;

    if (offset == MtqReleaseOffset) begin
      mtq_releases++;
      if (safe_mode) return;
      for (int i = 0; i < NumMtq; i++) begin
        mtq_applied[i] = mtq_limit_step(mtq_applied[i], int'(shortint'(mtq_staged[i])), mtq_limit[i]);
      end
      return;
    end
    if (offset < MtqFirstOffset || offset >= MtqFirstOffset + 12'(16 * NumMtq)) return;

    m = int'((offset - MtqFirstOffset) >> 4);
    case (offset[3:0])
      MtqCmdOffset: begin
        word = mtq_merge({16'h0, mtq_staged[m]}, data, strb);
        mtq_staged[m] = word[15:0];
      end
      MtqLimitOffset: mtq_limit[m] = mtq_merge(mtq_limit[m], data, strb);
      MtqPwmOffset: begin
        // The design may take a new dead time at any point of the period, so the smaller of the
        // two holds until the next measurement
        pwm = mtq_merge(mtq_pwm[m], data, strb);
        if (pwm[23:16] < mtq_dead_floor[m]) mtq_dead_floor[m] = pwm[23:16];
        mtq_pwm[m] = pwm;
      end
      default: ;
    endcase
  endfunction

  // Committed stores into the model, and the gates into the record
  function automatic void mtq_sample();
    mtq_now++;
    while (mtq_act_seen < scoreboard.committed_act.size()) begin
      mtq_model_store(scoreboard.committed_act[mtq_act_seen].addr,
                      scoreboard.committed_act[mtq_act_seen].data,
                      scoreboard.committed_act[mtq_act_seen].strb);
      mtq_act_seen++;
    end

    if (NumMtq == 0 && mtq_gate != '0) begin
      mtq_small_gate_cycles++;
      mtq_fail($sformatf("gate lines %b driven in a build without torquers", mtq_gate));
    end

    for (int m = 0; m < NumMtq; m++) begin
      logic [3:0] gate = mtq_gate[m];
      logic [3:0] prev = mtq_prev[m];

      // Legs: shoot-through and the off time before every turn-on
      for (int leg = 0; leg < 2; leg++) begin
        int high = 2 * leg;
        int low = 2 * leg + 1;
        int line = 2 * m + leg;
        bit was_on = prev[high] || prev[low];
        longint gap;
        if (gate[high] && gate[low]) begin
          mtq_shoot_through++;
          mtq_fail($sformatf("torquer %0d leg %s: both gates on", m, leg ? "B" : "A"));
        end
        if ((gate[high] && !prev[high]) || (gate[low] && !prev[low])) begin
          gap = was_on ? 0 : mtq_now - mtq_off_since[line];
          mtq_gaps[line].push_back('{at: mtq_now, length: gap});
          if (gap < mtq_dead_floor[m]) begin
            mtq_dead_misses++;
            mtq_fail($sformatf("torquer %0d leg %s: gate on after %0d off cycles, dead time %0d",
                               m, leg ? "B" : "A", gap, mtq_dead_floor[m]));
          end
        end
        if (was_on && !gate[high] && !gate[low]) mtq_off_since[line] = mtq_now;
      end

      // Pulses of every gate
      for (int g = 0; g < 4; g++) begin
        int line = 4 * m + g;
        if (gate[g] && !prev[g]) mtq_rises[line].push_back(mtq_now);
        if (!gate[g] && prev[g]) mtq_pulses[line].push_back('{rise: mtq_rises[line][$], fall: mtq_now});
      end
      mtq_prev[m] = gate;
    end
  endfunction

  always @(posedge clk) begin
    if (mtq_active && rst_n && por_done) mtq_sample();
  end

  always @(negedge clk) begin
    if (mtq_active && NumMtq > 0 && !safe_mode) mtq_gate_before_safe = mtq_gate[0];
  end

  // Cycles a gate was on in [from, to)
  function automatic longint mtq_on_cycles(int line, longint from, longint to);
    longint total = 0;
    longint first;
    longint last;
    for (int i = 0; i < mtq_pulses[line].size(); i++) begin
      first = (mtq_pulses[line][i].rise > from) ? mtq_pulses[line][i].rise : from;
      last = (mtq_pulses[line][i].fall < to) ? mtq_pulses[line][i].fall : to;
      if (last > first) total += last - first;
    end
    if (mtq_prev[line / 4][line % 4] && mtq_rises[line].size() > 0) begin
      first = (mtq_rises[line][$] > from) ? mtq_rises[line][$] : from;
      last = (mtq_now + 1 < to) ? mtq_now + 1 : to;
      if (last > first) total += last - first;
    end
    return total;
  endfunction

  function automatic int mtq_rises_after(int line, longint from, output longint rises[$]);
    rises.delete();
    for (int i = 0; i < mtq_rises[line].size(); i++) begin
      if (mtq_rises[line][i] > from) rises.push_back(mtq_rises[line][i]);
    end
    return rises.size();
  endfunction

  function automatic void mtq_widths(int line, longint from, longint to, output longint widths[$]);
    widths.delete();
    for (int i = 0; i < mtq_pulses[line].size(); i++) begin
      if (mtq_pulses[line][i].rise >= from && mtq_pulses[line][i].rise < to) begin
        widths.push_back(mtq_pulses[line][i].fall - mtq_pulses[line][i].rise);
      end
    end
  endfunction

  function automatic void mtq_off_times(int leg_line, longint from, longint to, output longint gaps[$]);
    gaps.delete();
    for (int i = 0; i < mtq_gaps[leg_line].size(); i++) begin
      if (mtq_gaps[leg_line][i].at >= from && mtq_gaps[leg_line][i].at < to) begin
        gaps.push_back(mtq_gaps[leg_line][i].length);
      end
    end
  endfunction

  // One torquer in one step. A nonzero duty gives a period that starts with the off time and the
  // high side of the driving leg for |d| cycles in all, then the off time and the low side for
  // the rest; the other leg keeps its low side on. A zero duty turns every gate off.
  task automatic mtq_check_torquer(int unsigned step, int m, longint marker_at);
    int duty = mtq_applied[m];
    int unsigned period = mtq_pwm[m][15:0];
    int unsigned dead = mtq_pwm[m][23:16];
    int unsigned span = (duty < 0) ? -duty : duty;
    int drive_high = 4 * m + ((duty < 0) ? MtqBHigh : MtqAHigh);
    int drive_low = drive_high + 1;
    int idle_high = 4 * m + ((duty < 0) ? MtqAHigh : MtqBHigh);
    int idle_low = idle_high + 1;
    int drive_leg = 2 * m + ((duty < 0) ? 1 : 0);
    longint rises[$];
    longint start;
    longint stop;
    longint widths_high[$];
    longint widths_low[$];
    longint gaps[$];
    longint gap_min = -1;
    longint gap_max = -1;
    string name = $sformatf("step %0d torquer %0d", step, m);

    if (duty == 0 || period == 0) begin
      int unsigned longest = (mtq_last_period[m] > period) ? mtq_last_period[m] : period;
      start = marker_at + MtqSettle * longest;
      stop = start + MtqMeasure * ((period > 0) ? period : mtq_last_period[m]);
      while (mtq_now < stop) @(posedge clk);
      for (int g = 0; g < 4; g++) begin
        longint on = mtq_on_cycles(4 * m + g, start, stop);
        if (on != 0) mtq_fail($sformatf("%s: duty 0, gate %0d on for %0d of %0d cycles", name, g, on, stop - start));
      end
      $display("MEASURE mtq_pwm %s: duty 0, every gate off for %0d cycles", name, stop - start);
      mtq_dead_floor[m] = dead;
      mtq_last_period[m] = period;
      return;
    end

    if (span <= dead || span + dead >= period) begin
      mtq_fail($sformatf("%s: duty %0d with dead time %0d and period %0d leaves no pulse to measure",
                         name, duty, dead, period));
      return;
    end

    // Skip the periods that may still run on the old settings
    while (mtq_rises_after(drive_high, marker_at, rises) < MtqSettle + MtqMeasure + 1) begin
      if (mtq_now > marker_at + MtqWaitLimit) begin
        mtq_fail($sformatf("%s: %0d high-side pulses in %0d cycles, %0d wanted at a period of %0d",
                           name, rises.size(), MtqWaitLimit, MtqSettle + MtqMeasure + 1, period));
        return;
      end
      repeat (16) @(posedge clk);
    end
    start = rises[MtqSettle];
    stop = rises[MtqSettle + MtqMeasure];
    mtq_dead_floor[m] = dead;
    mtq_last_period[m] = period;

    for (int i = MtqSettle; i < MtqSettle + MtqMeasure; i++) begin
      if (rises[i + 1] - rises[i] != period) begin
        mtq_fail($sformatf("%s: period of %0d cycles, %0d written", name, rises[i + 1] - rises[i], period));
      end
    end

    // Off time and on time of each gate of the driving leg
    mtq_widths(drive_high, start, stop, widths_high);
    mtq_widths(drive_low, start, stop, widths_low);
    mtq_off_times(drive_leg, start, stop, gaps);
    if (widths_high.size() != MtqMeasure || widths_low.size() != MtqMeasure || gaps.size() != 2 * MtqMeasure) begin
      mtq_fail($sformatf("%s: %0d high-side and %0d low-side pulses and %0d off times in %0d periods, %0d, %0d and %0d expected",
                         name, widths_high.size(), widths_low.size(), gaps.size(), MtqMeasure,
                         MtqMeasure, MtqMeasure, 2 * MtqMeasure));
    end else begin
      for (int i = 0; i < MtqMeasure; i++) begin
        longint off_high = gaps[2 * i];
        longint off_low = gaps[2 * i + 1];
        if (off_high < dead || off_high > dead + MtqDeadSlack || off_low < dead || off_low > dead + MtqDeadSlack) begin
          mtq_fail($sformatf("%s: off times %0d and %0d, dead time %0d", name, off_high, off_low, dead));
        end
        if (off_high + widths_high[i] != span) begin
          mtq_fail($sformatf("%s: leg driven high for %0d cycles (%0d off, %0d on), duty %0d", name,
                             off_high + widths_high[i], off_high, widths_high[i], duty));
        end
        if (off_low + widths_low[i] != period - span) begin
          mtq_fail($sformatf("%s: leg driven low for %0d cycles (%0d off, %0d on), %0d expected", name,
                             off_low + widths_low[i], off_low, widths_low[i], period - span));
        end
      end
    end

    // The other leg stays low
    if (mtq_on_cycles(idle_high, start, stop) != 0) mtq_fail($sformatf("%s: high side of the other leg on", name));
    if (mtq_on_cycles(idle_low, start, stop) != stop - start) mtq_fail($sformatf("%s: low side of the other leg off", name));

    foreach (gaps[i]) begin
      if (i == 0 || gaps[i] < gap_min) gap_min = gaps[i];
      if (i == 0 || gaps[i] > gap_max) gap_max = gaps[i];
    end
    $display("MEASURE mtq_pwm %s: duty %0d, period %0d (written %0d), high side %0d cycles (%0d - %0d = %0d), low side %0d, off times %0d to %0d",
             name, duty, rises[MtqSettle + 1] - rises[MtqSettle], period,
             (widths_high.size() > 0) ? widths_high[0] : -1, span, dead, span - dead,
             (widths_low.size() > 0) ? widths_low[0] : -1, gap_min, gap_max);
  endtask

  // The host reads every register the model holds, and in the first step its writes to PWM
  // are refused and change nothing
  task automatic mtq_host_check(int unsigned step);
    for (int m = 0; m < NumMtq; m++) begin
      logic [31:0] base = ActuatorBase + 32'(MtqFirstOffset) + 32'(16 * m);
      logic [31:0] value;
      logic err;
      if (step == 1) begin
        apb_lock.get();
        apb.write(base + 32'(MtqPwmOffset), MtqPwmReset, err);
        apb_lock.put();
        if (!err) mtq_fail($sformatf("host write to torquer %0d PWM not refused", m));
      end
      host_read(base + 32'(MtqPwmOffset), value);
      if (value[23:0] != mtq_pwm[m][23:0]) mtq_fail($sformatf("step %0d: torquer %0d PWM reads %08h, the program wrote %08h", step, m, value, mtq_pwm[m]));
      host_read(base + 32'(MtqLimitOffset), value);
      if (value != mtq_limit[m]) mtq_fail($sformatf("step %0d: torquer %0d LIMIT reads %08h, the program wrote %08h", step, m, value, mtq_limit[m]));
      host_read(base + 32'(MtqAppliedOffset), value);
      if (value != 32'(mtq_applied[m])) mtq_fail($sformatf("step %0d: torquer %0d APPLIED reads %08h, the model gives %0d", step, m, value, mtq_applied[m]));
    end
  endtask

  // Small build: every torquer offset answers the host with an error
  task automatic mtq_host_absent();
    for (int m = 0; m < 3; m++) begin
      for (int r = 0; r < 4; r++) begin
        logic [31:0] addr = ActuatorBase + 32'(MtqFirstOffset) + 32'(16 * m + 4 * r);
        logic [31:0] value;
        logic err;
        apb_lock.get();
        apb.read(addr, value, err);
        if (!err) mtq_fail($sformatf("host read of %08h answered without an error in a build without torquers", addr));
        apb.write(addr, 32'h0000_0100, err);
        if (!err) mtq_fail($sformatf("host write to %08h answered without an error in a build without torquers", addr));
        apb_lock.put();
      end
    end
  endtask

  // Safe mode lands inside a high-side pulse of torquer 0, and the gates are sampled at the
  // falling edge so that both simulators see the same cycle
  task automatic mtq_safe_check();
    int unsigned longest = 0;
    for (int m = 0; m < NumMtq; m++) if (mtq_pwm[m][15:0] > longest) longest = mtq_pwm[m][15:0];
    while (!ahb.mailbox_written) @(posedge clk);
    if (ahb.mailbox_value != MailboxPass) return;
    mtq_pass_seen = 1'b1;

    do @(negedge clk); while (!mtq_gate[0][MtqAHigh]);
    host_write(SafInjEvent, MtqSafeEvent);
    model.raise(ERR_INJECT, MtqSafeEvent, '1, cycle);
    while (!safe_mode) @(negedge clk);
    repeat (2 * longest) begin
      if (mtq_gate != '0) mtq_fail($sformatf("gates %b in safe mode", mtq_gate));
      else mtq_safe_cycles++;
      @(negedge clk);
    end
  endtask

  task automatic mtq_run(output bit handled);
    handled = mtq_owns(test_name);
    if (!handled) return;
    if (NumMtq == 0) begin
      mtq_host_absent();
      while (ahb_write_index(MarkerAddr, 32'h1) < 0 && !ahb.mailbox_written) @(posedge clk);
      ahb.poke(MtqGoAddr, 32'h1);
      while (!ahb.mailbox_written) @(posedge clk);
      mtq_pass_seen = ahb.mailbox_value == MailboxPass;
      repeat (MtqFrameCycles) @(posedge clk);
      run_done = 1'b1;
      return;
    end
    for (int unsigned step = 1; step <= MtqSteps; step++) begin
      longint marker_at;
      while (ahb_write_index(MarkerAddr, step) < 0 && !ahb.mailbox_written) @(posedge clk);
      if (ahb_write_index(MarkerAddr, step) < 0) begin
        fail($sformatf("the program ended before step %0d with code %08h", step, ahb.mailbox_value));
        run_done = 1'b1;
        return;
      end
      marker_at = mtq_now;
      mtq_host_check(step);
      for (int m = 0; m < NumMtq; m++) mtq_check_torquer(step, m, marker_at);
      mtq_steps_checked++;
      ahb.poke(MtqGoAddr, step);
    end
    mtq_safe_check();
    run_done = 1'b1;
  endtask

  task automatic mtq_finish();
    log_entry_t entries[$];
    if (!mtq_owns(test_name)) return;
    if (!mtq_pass_seen) fail("the program did not pass");
    if (NumMtq == 0) begin
      $display("MEASURE mtq_pwm: %0d torquer loads faulted, gate lines driven in %0d cycles",
               ahb_word(ReportAddr), mtq_small_gate_cycles);
      if (ahb_word(ReportAddr) != 12) fail($sformatf("%0d torquer loads faulted, 12 expected", ahb_word(ReportAddr)));
      check_wheel_streams();
      check_fault_log(entries);
      return;
    end
    $display("MEASURE mtq_pwm: %0d steps measured, %0d releases, %0d shoot-through cycles, %0d short off times, gates %b before safe mode and off for %0d cycles in it",
             mtq_steps_checked, mtq_releases, mtq_shoot_through, mtq_dead_misses, mtq_gate_before_safe, mtq_safe_cycles);
    if (mtq_steps_checked != MtqSteps) fail($sformatf("%0d of %0d steps measured", mtq_steps_checked, MtqSteps));
    if (mtq_pass_seen && !mtq_gate_before_safe[MtqAHigh]) fail("torquer 0 high side off when safe mode came, so the override is not tested");
    if (mtq_pass_seen && safe_rise < 0) fail("safe mode never entered");
    check_fault_log(entries);
  endtask
