// Upsets of the star-tracker UART receiver and frame parser while frames arrive during the short
// control law, compared with a fault-free run of the same build

  // Receiver states as the RTL numbers them
  localparam int unsigned UartupRxData = 2;

  // Parser states
  localparam int unsigned UartupHunt = 0;
  localparam int unsigned UartupPayload = 2;

  // Count bit 8 takes the count far past any bit time of the reset divider, as in the campaign
  localparam int unsigned UartupCountBit = 8;
  localparam int unsigned UartupCountAt = 10;
  localparam int unsigned UartupStateAt = 5;

  int unsigned uartup_resets_before;
  int unsigned uartup_rollbacks_before;
  int unsigned uartup_number;
  int unsigned uartup_frames_done;
  logic [FlipWordW-1:0] uartup_word;

  function automatic bit uartup_owns(string name);
    return name inside {"uart_count_upset", "uart_state_upset"};
  endfunction

  task automatic uartup_configure();
    case (test_name)
      "uart_count_upset": flips_wanted = 1;
      "uart_state_upset": flips_wanted = 6;
      default: ;
    endcase
  endtask

  always @(posedge clk) begin
    if (rst_n && dut.u_periph.u_sensor_unit.frame_done[0]) uartup_frames_done++;
  end

`define UARTUP_FLIP(PATH, BIT) \
      begin \
        uartup_word = FlipWordW'(PATH) ^ (FlipWordW'(1) << (BIT)); \
        force PATH = uartup_word[$bits(PATH)-1:0]; \
        #1ps; \
        release PATH; \
      end

  // One copy of each triplicated register, one flop of one synchronizer chain
  task automatic uartup_force(string flop, int unsigned bit_index);
    case (flop)
      "rx_count": `UARTUP_FLIP(dut.u_periph.u_sensor_unit.gen_uart[0].u_rx.u_count.copy_b_q, bit_index)
      "rx_state": `UARTUP_FLIP(dut.u_periph.u_sensor_unit.gen_uart[0].u_rx.u_state.copy_a_q, bit_index)
      "rx_flags": `UARTUP_FLIP(dut.u_periph.u_sensor_unit.gen_uart[0].u_rx.u_flags.copy_c_q, bit_index)
      "rx_sync":
      `UARTUP_FLIP(dut.u_periph.u_sensor_unit.gen_uart[0].u_rx_sync.g_chain[1].u_sync.sync_q, bit_index)
      "frame_pos": `UARTUP_FLIP(dut.u_periph.u_sensor_unit.gen_uart[0].u_frame.u_pos.copy_c_q, bit_index)
      "frame_crc": `UARTUP_FLIP(dut.u_periph.u_sensor_unit.gen_uart[0].u_frame.u_crc.copy_a_q, bit_index)
      "frame_gap": `UARTUP_FLIP(dut.u_periph.u_sensor_unit.gen_uart[0].u_frame.u_gap.copy_b_q, bit_index)
      default: fail($sformatf("uartup: no force for %s", flop));
    endcase
  endtask

`undef UARTUP_FLIP

  // One flip with the bookkeeping of a replay, planted at the falling edge the caller waited for
  task automatic uartup_plant(string flop, int unsigned bit_index);
    int unsigned errors_before = scoreboard.errors;
    uc2_now = '{unit: "sensor", flop: flop, field: "", bit_index: bit_index, flip_cycle: cycle,
                detect_cycle: -1, detect_src: ERR_RESIDUE, detect_class: ECLS_LOG,
                rolled_back: 1'b0, safe: 1'b0, rewind_cycle: -1, rollback: 1'b0,
                core_reset: 1'b0, resume_cycle: -1};
    uc2_armed = 1'b1;
    uartup_force(flop, bit_index);
    $display("uartup: %s bit %0d flipped at cycle %0d", flop, bit_index, cycle);
    repeat (20) @(posedge clk);
    uc2_armed = 1'b0;
    uc2_report(uartup_number, uc2_now);
    void'(uc2_escaped(uartup_number, errors_before, 1'b0));
    uartup_number++;
  endtask

  // Into the payload of the next frame
  task automatic uartup_next_frame();
    wait (int'(dut.u_periph.u_sensor_unit.gen_uart[0].u_frame.state_q) == UartupHunt);
    wait (int'(dut.u_periph.u_sensor_unit.gen_uart[0].u_frame.state_q) == UartupPayload);
  endtask

  // Falling edge with the receiver inside a data bit at the given count
  task automatic uartup_wait_count(int unsigned count);
    do begin
      @(negedge clk);
    end while (int'(dut.u_periph.u_sensor_unit.gen_uart[0].u_rx.state_q) != UartupRxData
               || int'(dut.u_periph.u_sensor_unit.gen_uart[0].u_rx.count_q) != count);
  endtask

  // Falling edge between two characters of a frame, with the line idle
  task automatic uartup_wait_between();
    do begin
      @(negedge clk);
    end while (int'(dut.u_periph.u_sensor_unit.gen_uart[0].u_rx.state_q) != 0
               || int'(dut.u_periph.u_sensor_unit.gen_uart[0].u_frame.state_q) != UartupPayload);
  endtask

  // The bit counter of the campaign's escape, in the second frame
  task automatic uartup_count();
    uartup_next_frame();
    uartup_next_frame();
    uartup_wait_count(UartupCountAt);
    uartup_plant("rx_count", UartupCountBit);
  endtask

  // Receiver state (data to stop), the line as a data bit is sampled, payload position, CRC,
  // gap count, and a byte-valid pulse of its own (bit 1 of the receiver flags)
  task automatic uartup_state();
    int unsigned bit_time = int'(dut.u_periph.u_sensor_unit.gen_uart[0].u_rx.bit_time);
    uartup_next_frame();
    uartup_wait_count(UartupStateAt);
    uartup_plant("rx_state", 0);
    uartup_next_frame();
    uartup_wait_count(bit_time - 1);
    uartup_plant("rx_sync", 0);
    uartup_next_frame();
    uartup_wait_count(UartupStateAt);
    uartup_plant("frame_pos", 1);
    uartup_wait_count(UartupStateAt);
    uartup_plant("frame_crc", 5);
    uartup_next_frame();
    uartup_wait_between();
    uartup_plant("frame_gap", 12);
    uartup_wait_count(UartupStateAt);
    uartup_plant("rx_flags", 1);
  endtask

  task automatic uartup_run(output bit handled);
    string wheel_path;
    string ahb_path;
    handled = uartup_owns(test_name);
    if (!handled) return;
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else begin
      fail("no fault-free wheel and AHB streams to compare with");
    end
    uartup_resets_before = core_resets_seen;
    uartup_rollbacks_before = rollbacks_seen;
    fork
      run_fixed_sensors();
      replay_monitor();
    join_none
    case (test_name)
      "uart_count_upset": uartup_count();
      "uart_state_upset": uartup_state();
      default: ;
    endcase
    wait (ahb.mailbox_written);
  endtask

  // An outvoted upset leaves no trace: every frame sent is taken as good, nothing is counted as
  // junk or as a dropped frame, no error event, rollback or core reset follows, and the streams
  // equal the fault-free run
  task automatic uartup_finish();
    dor_periph_pkg::uart_health_t health;
    dor_periph_pkg::uart_count_t counts;
    int unsigned sent;
    if (!uartup_owns(test_name)) return;
    finish_uc2();
    health = dut.u_periph.u_sensor_unit.uart_health[0];
    counts = dut.u_periph.u_sensor_unit.uart_count[0];
    sent = g_tracker[0].tracker.frames_sent;
    $display("MEASURE %s: %0d flips, %0d frames sent, %0d taken, health %08h, junk %0d, %0d error events, %0d rollbacks, %0d core resets",
             test_name, uc2_flips.size(), sent, uartup_frames_done, health, counts.junk,
             replay_event_cycle.size(), rollbacks_seen - uartup_rollbacks_before,
             core_resets_seen - uartup_resets_before);
    if (health != '0) fail($sformatf("uartup: frames dropped, health %08h", health));
    if (counts.junk != '0) fail($sformatf("uartup: %0d junk bytes", counts.junk));
    // The last frame can be taken before the transmitter finishes its stop bit
    if (uartup_frames_done != sent && uartup_frames_done != sent + 1) begin
      fail($sformatf("uartup: %0d good frames for %0d sent", uartup_frames_done, sent));
    end
    if (core_resets_seen != uartup_resets_before) fail("uartup: the upsets ended in a core reset");
    if (replay_event_cycle.size() != 0) fail("uartup: an error event followed the upsets");
    if (rollbacks_seen != uartup_rollbacks_before) fail("uartup: a rollback followed the upsets");
  endtask
