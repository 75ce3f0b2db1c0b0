// Upsets of the wheel transmitter's registers, two copies alike, and of one copy of the pending
// flag and the actuator settings during the short control law

  // The flipped flop and its bit, what the flip's time counts from, and what the line must do
  // after it. The frame numbers count from zero, so frame k goes out with sequence number k.
  typedef enum int unsigned {
    WheeltxShift,
    WheeltxCrc,
    WheeltxPending,
    WheeltxBitCount,
    WheeltxBitIndex,
    WheeltxGapCount,
    WheeltxLimitCopy,
    WheeltxBaudCopy
  } wheeltx_flop_e;

  // Cycles from the step of the sequence number that starts the frame, from the frame's first
  // start bit at the pin, or from the first idle cycle of the last cut
  typedef enum int unsigned {
    WheeltxFromSequence,
    WheeltxFromStartBit,
    WheeltxFromCut
  } wheeltx_mark_e;

  // No cut, a cut whose gap ends in the next start bit, or a gap that waits for the next
  // release or that a later failure starts again
  typedef enum int unsigned {
    WheeltxNoCut,
    WheeltxCut,
    WheeltxCutHeld
  } wheeltx_cut_e;

  typedef struct {
    wheeltx_flop_e flop;
    int unsigned bit_index;
    wheeltx_mark_e mark;
    int unsigned offset;
    wheeltx_cut_e cut;
  } wheeltx_flip_t;

  // Wheel 1 sends 170 in frame 6 of the fault-free run and -2,805 in frame 7
  localparam int unsigned WheeltxWheel = 1;
  localparam int unsigned WheeltxFrame = 6;

  // The third character (command bits 15..8) starts 20 bit times into a frame at 64 cycles a
  // bit; a frame lasts 4,480 cycles and the next release comes about 6,000 cycles after one
  localparam int unsigned WheeltxCmdHigh = 1280 + 20;
  localparam int unsigned WheeltxAfterFrame = 4700;

  // Bits of the shifter while a character starts: start bit, data bits, stop bit
  localparam int unsigned WheeltxStartBit = 0;
  localparam int unsigned WheeltxDataBit3 = 4;
  localparam int unsigned WheeltxStopBit = 9;

  // BAUD_DIV that the control_baud program writes before its first release
  localparam int unsigned WheeltxProgramBitTime = 41;

  // Bit times of a frame and of the idle gap after a cut
  localparam int unsigned WheeltxFrameBits = 70;
  localparam int unsigned WheeltxGapBits = 32;

  // We accept the next start bit 32 x BAUD_DIV to 32 x BAUD_DIV + 2 cycles after the first
  // cycle the line must be idle (the cycle after the failed check, or the one the inhibit rises
  // in), because the gap's length is specified and the latency of a frame's start is not.
  localparam int unsigned WheeltxStartSlack = 2;

  wheeltx_flip_t wheeltx_plan[$];
  int unsigned wheeltx_check_events;
  int unsigned wheeltx_bit_time = CyclesPerBit;
  logic [31:0] wheeltx_word;
  err_event_t wheeltx_events[$];
  longint wheeltx_flip_cycle = -1;
  int unsigned wheeltx_planted;
  longint wheeltx_start_bit = -1;
  longint wheeltx_cut_idle = -1;

  // Last falling edge of the flipped wheel's line, as the cycle in which the line is first low
  logic wheeltx_line_q = 1'b1;
  longint wheeltx_fall_cycle = -1;

  function automatic bit wheeltx_owns(string name);
    return name inside {"wheeltx_shift_stop", "wheeltx_shift_data", "wheeltx_shift_start",
                        "wheeltx_crc", "wheeltx_pending", "wheeltx_bit_count",
                        "wheeltx_limit_copy", "wheeltx_baud_copy", "wheeltx_cut_first",
                        "wheeltx_cut_middle", "wheeltx_cut_last", "wheeltx_idle_state",
                        "wheeltx_gap_state", "wheeltx_cut_baud"};
  endfunction

  function automatic void wheeltx_add(wheeltx_flop_e flop, int unsigned bit_index,
                                      wheeltx_mark_e mark, int unsigned offset, wheeltx_cut_e cut);
    wheeltx_plan.push_back('{flop, bit_index, mark, offset, cut});
  endfunction

  // A cut frame, planted in two copies, is reported once and sent again. A copy of the pending
  // flag set by the upset must not send the applied command again. A copy of a triplicated
  // setting is outvoted without an error: the limit copy is cleared whole, which would clamp
  // every later command of the wheel to zero, and the baud copy loses its bit 6, which would
  // turn 64 cycles a bit into 8.
  function automatic void wheeltx_make_plan(string name);
    int unsigned b = wheeltx_bit_time;
    wheeltx_check_events = 1;
    case (name)
      "wheeltx_shift_stop":
      wheeltx_add(WheeltxShift, WheeltxStopBit, WheeltxFromSequence, WheeltxCmdHigh, WheeltxCut);
      "wheeltx_shift_data":
      wheeltx_add(WheeltxShift, WheeltxDataBit3, WheeltxFromSequence, WheeltxCmdHigh, WheeltxCut);
      "wheeltx_shift_start":
      wheeltx_add(WheeltxShift, WheeltxStartBit, WheeltxFromSequence, WheeltxCmdHigh, WheeltxCut);
      "wheeltx_crc": wheeltx_add(WheeltxCrc, 3, WheeltxFromSequence, WheeltxCmdHigh, WheeltxCut);
      "wheeltx_pending": begin
        wheeltx_add(WheeltxPending, 3, WheeltxFromSequence, WheeltxAfterFrame, WheeltxNoCut);
        wheeltx_check_events = 0;
      end
      "wheeltx_bit_count":
      wheeltx_add(WheeltxBitCount, 4, WheeltxFromSequence, WheeltxCmdHigh, WheeltxCut);
      "wheeltx_limit_copy": begin
        wheeltx_add(WheeltxLimitCopy, 0, WheeltxFromSequence, WheeltxAfterFrame, WheeltxNoCut);
        wheeltx_check_events = 0;
      end
      "wheeltx_baud_copy": begin
        wheeltx_add(WheeltxBaudCopy, 6, WheeltxFromSequence, WheeltxCmdHigh, WheeltxNoCut);
        wheeltx_check_events = 0;
      end

      // Failed checks in the first cycle of data bit 3 of the third character, the middle of
      // data bit 5 of the fourth and the second-last cycle of the second character's stop bit,
      // so the line is idle from the cycle after. A bit-time count carried across the cut would
      // shorten the gap by one cycle, half a bit and almost a bit.
      "wheeltx_cut_first": wheeltx_add(WheeltxCrc, 3, WheeltxFromStartBit, 24 * b, WheeltxCut);
      "wheeltx_cut_middle":
      wheeltx_add(WheeltxShift, 8, WheeltxFromStartBit, 36 * b + b / 2, WheeltxCut);
      "wheeltx_cut_last":
      wheeltx_add(WheeltxBitIndex, 3, WheeltxFromStartBit, 20 * b - 2, WheeltxCut);

      // The bit-time count of the idle wheel three bit times after its frame. The gap runs into
      // the next release, whose frame must wait for it.
      "wheeltx_idle_state":
      wheeltx_add(WheeltxBitCount, 4, WheeltxFromStartBit, (WheeltxFrameBits + 3) * b,
                  WheeltxCutHeld);

      // A cut, then the gap count 8.5 bit times into its gap. Bit 4 takes 16 bit times off the
      // count whichever way it runs, so the resend must wait for a gap from the second failure.
      "wheeltx_gap_state": begin
        wheeltx_add(WheeltxCrc, 3, WheeltxFromStartBit, 20 * b + 20, WheeltxCutHeld);
        wheeltx_add(WheeltxGapCount, 4, WheeltxFromCut, 8 * b + b / 2, WheeltxCut);
        wheeltx_check_events = 2;
      end

      // The middle of the fourth character's start bit at the program's bit time
      "wheeltx_cut_baud":
      wheeltx_add(WheeltxBitCount, 3, WheeltxFromStartBit, 30 * b + b / 2, WheeltxCut);
      default: ;
    endcase
  endfunction

  // Idle gaps at a wheel's pin, each from the first cycle the line must be idle to the next
  // start bit, with the bounds the start bit must fall in (no upper bound when most is 0)
  typedef struct {
    string what;
    int unsigned wheel;
    longint first_idle;
    longint start_bit;
    int unsigned least;
    int unsigned most;
  } wheeltx_gap_t;

  wheeltx_gap_t wheeltx_gaps[$];
  bit wheeltx_safe_watch;
  bit wheeltx_safe_seen;

  function automatic void wheeltx_watch_gap(string what, int unsigned wheel, longint first_idle,
                                            bit bounded);
    wheeltx_gap_t gap;
    gap.what = what;
    gap.wheel = wheel;
    gap.first_idle = first_idle;
    gap.start_bit = -1;
    gap.least = WheeltxGapBits * wheeltx_bit_time;
    gap.most = bounded ? gap.least + WheeltxStartSlack : 0;
    wheeltx_gaps.push_back(gap);
  endfunction

  function automatic void wheeltx_watch_safe();
    wheeltx_safe_watch = 1'b1;
  endfunction

  // The line is sampled at the falling edge, where cycle names the cycle that the last rising
  // edge began. Safe mode reaches the pins first at the inhibit lines, so its gaps count from
  // their rise.
  always @(negedge clk) begin
    if (wheeltx_line_q === 1'b1 && wheel_tx[WheeltxWheel] === 1'b0) wheeltx_fall_cycle = cycle;
    wheeltx_line_q = wheel_tx[WheeltxWheel];
    if (wheeltx_safe_watch && !wheeltx_safe_seen && rst_n && por_done && (|wheel_inhibit)) begin
      wheeltx_safe_seen = 1'b1;
      for (int w = 0; w < NumWheel; w++) begin
        if (wheel_inhibit[w] !== 1'b1) fail($sformatf("wheel %0d inhibited after the others", w));
        wheeltx_watch_gap("safe mode", w, cycle, 1'b1);
      end
    end
    foreach (wheeltx_gaps[i]) begin
      if (wheeltx_gaps[i].start_bit < 0 && cycle >= wheeltx_gaps[i].first_idle &&
          wheel_tx[wheeltx_gaps[i].wheel] === 1'b0) begin
        wheeltx_gaps[i].start_bit = cycle;
      end
    end
  end

  function automatic void wheeltx_check_gaps();
    if (wheeltx_safe_watch && !wheeltx_safe_seen) fail("no inhibit line rose, so no gap was timed");
    foreach (wheeltx_gaps[i]) begin
      wheeltx_gap_t gap = wheeltx_gaps[i];
      longint idle = gap.start_bit - gap.first_idle;
      string window = gap.most != 0 ? $sformatf("%0d to %0d", gap.least, gap.most)
                                    : $sformatf("at least %0d", gap.least);
      if (gap.start_bit < 0) begin
        fail($sformatf("wheel %0d: no start bit after the gap of %s from cycle %0d", gap.wheel,
                       gap.what, gap.first_idle));
        continue;
      end
      $display("MEASURE %s: wheel %0d idle %0d cycles after %s at cycle %0d, window %s", test_name,
               gap.wheel, idle, gap.what, gap.first_idle, window);
      if (idle < gap.least || (gap.most != 0 && idle > gap.most)) begin
        fail($sformatf("wheel %0d: line idle %0d cycles after %s, window %s", gap.wheel, idle,
                       gap.what, window));
      end
    end
  endfunction

  // Error events into the recovery model, and the ones of the actuator kept for the checks
  task automatic wheeltx_monitor();
    forever begin
      @(posedge clk);
      if (rst_n && por_done && !core_reset) begin
        forward_error_events();
        for (int s = 0; s < NumErrSrc; s++) begin
          err_src_e source;
          source = err_src_e'(s);
          if (dut.err_events[s].valid && !(source inside {ERR_RESIDUE, ERR_ACT_CHECK})) begin
            fail($sformatf("%s raised by a transmitter upset", source.name()));
          end
        end
        if (dut.err_events[ERR_ACT_CHECK].valid) wheeltx_events.push_back(dut.err_events[ERR_ACT_CHECK]);
      end
    end
  endtask

  // The transmitter's registers are triplicated, so a check only fails when two copies are upset
  // alike. The tests of its registers flip the same bit of copies a and b.
  localparam int unsigned WheeltxRegsW = 93;
  localparam int unsigned WheeltxGapLsb = 66;
  localparam int unsigned WheeltxCrcLsb = 37;
  localparam int unsigned WheeltxShiftLsb = 54;
  localparam int unsigned WheeltxBaudLsb = 72;
  localparam int unsigned WheeltxBitIndexLsb = 84;

  logic [WheeltxRegsW-1:0] wheeltx_regs;

  // The field must hold the voted value of its register, or the flip would land elsewhere
  function automatic void wheeltx_check_field(string field, int unsigned lsb, int unsigned width,
                                              logic [15:0] named);
    logic [WheeltxRegsW-1:0] voted;
    voted = dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.u_regs.q_o;
    if (16'((voted >> lsb) & ((1 << width) - 1)) != named) begin
      fail($sformatf("wheeltx: %s is not at bit %0d of the transmitter's registers", field, lsb));
    end
  endfunction

  task automatic wheeltx_flip_two(int unsigned bit_index);
    wheeltx_regs = dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.u_regs.copy_a_q;
    wheeltx_regs[bit_index] = !wheeltx_regs[bit_index];
    dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.u_regs.copy_a_q = wheeltx_regs;
    dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.u_regs.copy_b_q = wheeltx_regs;
    #1ps;
  endtask

  task automatic wheeltx_wait_frame();
    while (dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.seq_q != 8'(WheeltxFrame + 1)) begin
      @(posedge clk);
    end
  endtask

  // The upset lands on the falling edge, as in the campaigns
  task automatic wheeltx_plant(wheeltx_flip_t flip);
    string mark_name;
    case (flip.mark)
      WheeltxFromSequence: begin
        wheeltx_wait_frame();
        repeat (flip.offset) @(posedge clk);
        @(negedge clk);
      end
      // The sequence number steps with the start bit, and the edge monitor has recorded it
      // two falling edges later
      WheeltxFromStartBit: begin
        wheeltx_wait_frame();
        repeat (2) @(negedge clk);
        wheeltx_start_bit = wheeltx_fall_cycle;
        if (wheeltx_start_bit < 0 || cycle - wheeltx_start_bit > 4) begin
          fail("wheeltx: no falling edge at the start of the frame");
        end
        while (cycle < wheeltx_start_bit + flip.offset) @(negedge clk);
      end
      default: begin
        if (wheeltx_cut_idle < 0) fail("wheeltx: a flip after a cut planned before any cut");
        while (cycle < wheeltx_cut_idle + flip.offset) @(negedge clk);
      end
    endcase
    wheeltx_flip_cycle = cycle;
    wheeltx_planted++;

    case (flip.flop)
      WheeltxShift: begin
        wheeltx_check_field("shift register", WheeltxShiftLsb, 10,
                            16'(dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.shift_q));
        wheeltx_flip_two(WheeltxShiftLsb + flip.bit_index);
      end
      WheeltxCrc: begin
        wheeltx_check_field("CRC register", WheeltxCrcLsb, 16,
                            16'(dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.crc_q));
        wheeltx_flip_two(WheeltxCrcLsb + flip.bit_index);
      end
      WheeltxPending: begin
        wheeltx_word = 32'(dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.u_queue.copy_b_q) ^
            (32'd1 << flip.bit_index);
        dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.u_queue.copy_b_q = wheeltx_word[3:0];
        #1ps;
      end
      WheeltxBitCount: begin
        wheeltx_check_field("bit-time counter", WheeltxBaudLsb, 12,
                            16'(dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.baud_q));
        wheeltx_flip_two(WheeltxBaudLsb + flip.bit_index);
      end
      WheeltxBitIndex: begin
        wheeltx_check_field("bit counter", WheeltxBitIndexLsb, 4,
                            16'(dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.bit_idx_q));
        wheeltx_flip_two(WheeltxBitIndexLsb + flip.bit_index);
      end
      WheeltxGapCount: begin
        wheeltx_check_field("gap counter", WheeltxGapLsb, 6,
                            16'(dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.gap_q));
        wheeltx_flip_two(WheeltxGapLsb + flip.bit_index);
      end
      WheeltxLimitCopy: begin
        dut.u_periph.u_actuator_unit.u_regs.gen_wheel_limit[WheeltxWheel].u_limit.copy_b_q = '0;
        #1ps;
        if (dut.u_periph.u_actuator_unit.u_regs.wheel_limit_q[WheeltxWheel] != dor_periph_pkg::ActLimitReset) begin
          fail("one limit copy moved the voted limit");
        end
        @(posedge clk);
        #1ps;
        if (dut.u_periph.u_actuator_unit.u_regs.gen_wheel_limit[WheeltxWheel].u_limit.copy_b_q
            != dor_periph_pkg::ActLimitReset) begin
          fail("the upset limit copy was not rewritten at the next edge");
        end
      end
      default: begin
        wheeltx_word = 32'(dut.u_periph.u_actuator_unit.u_regs.u_baud_div.copy_a_q) ^
            (32'd1 << flip.bit_index);
        dut.u_periph.u_actuator_unit.u_regs.u_baud_div.copy_a_q = wheeltx_word[11:0];
        #1ps;
        if (dut.u_periph.u_actuator_unit.u_regs.baud_div_q != dor_periph_pkg::BaudDivReset) begin
          fail("one BAUD_DIV copy moved the voted bit time");
        end
        @(posedge clk);
        #1ps;
        if (dut.u_periph.u_actuator_unit.u_regs.u_baud_div.copy_a_q != dor_periph_pkg::BaudDivReset) begin
          fail("the upset BAUD_DIV copy was not rewritten at the next edge");
        end
      end
    endcase
    case (flip.mark)
      WheeltxFromSequence: mark_name = $sformatf("the sequence step of frame %0d", WheeltxFrame);
      WheeltxFromStartBit: mark_name = $sformatf("the first start bit of frame %0d", WheeltxFrame);
      default: mark_name = "the first idle cycle of the last cut";
    endcase
    $display("wheeltx: %s bit %0d of wheel %0d flipped at cycle %0d, %0d cycles after %s",
             flip.flop.name(), flip.bit_index, WheeltxWheel, wheeltx_flip_cycle, flip.offset,
             mark_name);
    if (flip.mark == WheeltxFromStartBit) begin
      if (wheeltx_flip_cycle != wheeltx_start_bit + flip.offset) fail("wheeltx: the flip missed its cycle");
      $display("wheeltx: the failed check is in cycle %0d of a bit at the pin",
               (wheeltx_flip_cycle - wheeltx_start_bit) % wheeltx_bit_time);
    end

    // The line must be idle from the next cycle
    if (flip.cut != WheeltxNoCut) begin
      wheeltx_cut_idle = wheeltx_flip_cycle + 1;
      wheeltx_watch_gap($sformatf("the %s failure", flip.flop.name()), WheeltxWheel,
                        wheeltx_cut_idle, flip.cut == WheeltxCut);
    end
  endtask

  task automatic scenario_wheeltx();
    fork
      run_fixed_sensors();
      wheeltx_monitor();
    join_none
    foreach (wheeltx_plan[i]) wheeltx_plant(wheeltx_plan[i]);
    wait (ahb.mailbox_written);
  endtask

  // Sequence numbers of the frames a wheel accepted
  function automatic void wheel_sequences(int w, output byte unsigned sequences[$]);
    case (w)
      0: sequences = g_wheel[0].wheel.sequences;
      1: sequences = g_wheel[1].wheel.sequences;
`ifndef DOR_BUILD_SMALL
      2: sequences = g_wheel[2].wheel.sequences;
      3: sequences = g_wheel[3].wheel.sequences;
`endif
      default: sequences = {};
    endcase
  endfunction

  // Every wheel must accept exactly the commands of the committed releases, the cut frame
  // through its resend, each under its own sequence number and with no bad CRC on any line
  task automatic wheeltx_check();
    log_entry_t entries[$];
    repeat (6000) @(posedge clk);
    if (wheeltx_planted != wheeltx_plan.size()) fail("the program ended before the last flip");
    for (int w = 0; w < NumWheel; w++) begin
      shortint seen[$];
      shortint want[$];
      byte unsigned sequences[$];
      byte unsigned want_sequences[$];
      wheel_commands(w, seen);
      wheel_sequences(w, sequences);
      expected_wheel_stream(w, want);
      foreach (want[i]) want_sequences.push_back(8'(i));
      if (seen != want) begin
        fail($sformatf("wheel %0d accepted %0d frames, %0d expected; %s", w, seen.size(),
                       want.size(), wheeltx_first_difference(seen, want)));
      end
      if (sequences != want_sequences) begin
        fail($sformatf("wheel %0d accepted sequence numbers %p, expected %p", w, sequences,
                       want_sequences));
      end
      if (wheel_crc_errors(w) != 0) begin
        fail($sformatf("wheel %0d saw %0d frames with a bad CRC", w, wheel_crc_errors(w)));
      end
    end
    $display("MEASURE %s: %0d actuator check events; wheel %0d %s", test_name,
             wheeltx_events.size(), WheeltxWheel, wheeltx_line_counts());
    if (wheeltx_events.size() != wheeltx_check_events) begin
      fail($sformatf("%0d ERR_ACT_CHECK events, the upset must raise %0d", wheeltx_events.size(),
                     wheeltx_check_events));
    end
    foreach (wheeltx_events[i]) begin
      if (wheeltx_events[i].detail != 32'(WheeltxWheel)) begin
        fail($sformatf("ERR_ACT_CHECK detail %0d, expected wheel %0d", wheeltx_events[i].detail,
                       WheeltxWheel));
      end
    end
    wheeltx_check_gaps();
    check_fault_log(entries);
  endtask

  // What the flipped wheel's receiver made of its line
  function automatic string wheeltx_line_counts();
    return $sformatf("%0d framing errors, %0d bytes without sync, %0d cut frames, %0d bad CRCs",
                     g_wheel[WheeltxWheel].wheel.framing_errors,
                     g_wheel[WheeltxWheel].wheel.bad_sync, g_wheel[WheeltxWheel].wheel.cut_frames,
                     g_wheel[WheeltxWheel].wheel.crc_errors);
  endfunction

  function automatic string wheeltx_first_difference(shortint seen[$], shortint want[$]);
    foreach (want[i]) begin
      if (i >= seen.size()) return $sformatf("frame %0d missing", i);
      if (seen[i] != want[i]) return $sformatf("frame %0d command %0d, expected %0d", i, seen[i], want[i]);
    end
    if (seen.size() > want.size()) return $sformatf("extra frame %0d command %0d", want.size(), seen[want.size()]);
    return "same commands";
  endfunction

  // The wheels decode at the program's bit time
  task automatic wheeltx_configure();
    if (!wheeltx_owns(test_name)) return;
    if (test_name == "wheeltx_cut_baud") begin
      wheeltx_bit_time = WheeltxProgramBitTime;
      g_wheel[0].wheel.cycles_per_bit = wheeltx_bit_time;
      g_wheel[1].wheel.cycles_per_bit = wheeltx_bit_time;
`ifndef DOR_BUILD_SMALL
      g_wheel[2].wheel.cycles_per_bit = wheeltx_bit_time;
      g_wheel[3].wheel.cycles_per_bit = wheeltx_bit_time;
`endif
    end
    wheeltx_make_plan(test_name);
  endtask

  task automatic wheeltx_run(output bit handled);
    handled = wheeltx_owns(test_name);
    if (handled) scenario_wheeltx();
  endtask

  task automatic wheeltx_finish();
    if (wheeltx_owns(test_name)) wheeltx_check();
  endtask
