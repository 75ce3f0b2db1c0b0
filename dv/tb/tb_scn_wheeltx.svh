// Upsets of the wheel transmitter's registers, two copies alike, and of one copy of the pending
// flag and the actuator settings during the short control law

  // The flipped flop, its bit, and the time as cycles after the start of the given frame of the
  // wheel. The frame numbers count from zero, so frame k goes out with sequence number k.
  typedef enum int unsigned {
    WheeltxShift,
    WheeltxCrc,
    WheeltxPending,
    WheeltxBitCount,
    WheeltxLimitCopy,
    WheeltxBaudCopy
  } wheeltx_flop_e;

  typedef struct {
    wheeltx_flop_e flop;
    int unsigned bit_index;
    int unsigned frame;
    int unsigned offset;
    int unsigned check_events;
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

  wheeltx_flip_t wheeltx_plan;
  logic [31:0] wheeltx_word;
  err_event_t wheeltx_events[$];
  longint wheeltx_flip_cycle = -1;

  function automatic bit wheeltx_owns(string name);
    return name inside {"wheeltx_shift_stop", "wheeltx_shift_data", "wheeltx_shift_start",
                        "wheeltx_crc", "wheeltx_pending", "wheeltx_bit_count",
                        "wheeltx_limit_copy", "wheeltx_baud_copy"};
  endfunction

  // A cut frame, planted in two copies, is reported once and sent again. A copy of the pending flag set by the upset
  // must not send the applied command again. A copy of a triplicated setting is outvoted
  // without an error: the limit copy is cleared whole, which would clamp every later command of
  // the wheel to zero, and the baud copy loses its bit 6, which would turn 64 cycles a bit into 8.
  function automatic void wheeltx_make_plan(string name);
    case (name)
      "wheeltx_shift_stop":
      wheeltx_plan = '{WheeltxShift, WheeltxStopBit, WheeltxFrame, WheeltxCmdHigh, 1};
      "wheeltx_shift_data":
      wheeltx_plan = '{WheeltxShift, WheeltxDataBit3, WheeltxFrame, WheeltxCmdHigh, 1};
      "wheeltx_shift_start":
      wheeltx_plan = '{WheeltxShift, WheeltxStartBit, WheeltxFrame, WheeltxCmdHigh, 1};
      "wheeltx_crc": wheeltx_plan = '{WheeltxCrc, 3, WheeltxFrame, WheeltxCmdHigh, 1};
      "wheeltx_pending": wheeltx_plan = '{WheeltxPending, 3, WheeltxFrame, WheeltxAfterFrame, 0};
      "wheeltx_bit_count": wheeltx_plan = '{WheeltxBitCount, 4, WheeltxFrame, WheeltxCmdHigh, 1};
      "wheeltx_limit_copy":
      wheeltx_plan = '{WheeltxLimitCopy, 0, WheeltxFrame, WheeltxAfterFrame, 0};
      "wheeltx_baud_copy": wheeltx_plan = '{WheeltxBaudCopy, 6, WheeltxFrame, WheeltxCmdHigh, 0};
      default: ;
    endcase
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
  // alike. The shifter, CRC and bit-time counter tests flip the same bit of copies a and b.
  localparam int unsigned WheeltxRegsW = 93;
  localparam int unsigned WheeltxCrcLsb = 37;
  localparam int unsigned WheeltxShiftLsb = 54;
  localparam int unsigned WheeltxBaudLsb = 72;

  logic [WheeltxRegsW-1:0] wheeltx_regs;

  task automatic wheeltx_flip_two(int unsigned bit_index);
    wheeltx_regs = dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.u_regs.copy_a_q;
    wheeltx_regs[bit_index] = !wheeltx_regs[bit_index];
    dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.u_regs.copy_a_q = wheeltx_regs;
    dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.u_regs.copy_b_q = wheeltx_regs;
    #1ps;
  endtask

  // The upset lands on the falling edge, as in the campaigns
  task automatic wheeltx_plant(wheeltx_flip_t flip);
    while (dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.seq_q != 8'(flip.frame + 1)) begin
      @(posedge clk);
    end
    repeat (flip.offset) @(posedge clk);
    @(negedge clk);
    wheeltx_flip_cycle = cycle;
    case (flip.flop)
      WheeltxShift: wheeltx_flip_two(WheeltxShiftLsb + flip.bit_index);
      WheeltxCrc: wheeltx_flip_two(WheeltxCrcLsb + flip.bit_index);
      WheeltxPending: begin
        wheeltx_word = 32'(dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.u_queue.copy_b_q) ^
            (32'd1 << flip.bit_index);
        dut.u_periph.u_actuator_unit.gen_wheel[WheeltxWheel].u_tx.u_queue.copy_b_q = wheeltx_word[3:0];
        #1ps;
      end
      WheeltxBitCount: wheeltx_flip_two(WheeltxBaudLsb + flip.bit_index);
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
    $display("wheeltx: %s bit %0d of wheel %0d flipped at cycle %0d, %0d cycles into frame %0d",
             flip.flop.name(), flip.bit_index, WheeltxWheel, cycle, flip.offset, flip.frame);
  endtask

  task automatic scenario_wheeltx();
    fork
      run_fixed_sensors();
      wheeltx_monitor();
    join_none
    wheeltx_plant(wheeltx_plan);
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
    if (wheeltx_flip_cycle < 0) fail("the program ended before the flip");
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
    if (wheeltx_events.size() != wheeltx_plan.check_events) begin
      fail($sformatf("%0d ERR_ACT_CHECK events, the upset must raise %0d", wheeltx_events.size(),
                     wheeltx_plan.check_events));
    end else if (wheeltx_plan.check_events != 0 && wheeltx_events[0].detail != 32'(WheeltxWheel)) begin
      fail($sformatf("ERR_ACT_CHECK detail %0d, expected wheel %0d", wheeltx_events[0].detail,
                     WheeltxWheel));
    end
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

  task automatic wheeltx_configure();
    if (wheeltx_owns(test_name)) wheeltx_make_plan(test_name);
  endtask

  task automatic wheeltx_run(output bit handled);
    handled = wheeltx_owns(test_name);
    if (handled) scenario_wheeltx();
  endtask

  task automatic wheeltx_finish();
    if (wheeltx_owns(test_name)) wheeltx_check();
  endtask
