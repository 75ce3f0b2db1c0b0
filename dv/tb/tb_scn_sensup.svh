// Upsets of the star-tracker frame path, the timer and the SPI managers during the short control
// law, compared with a fault-free run of the same build

  localparam int unsigned SensupTrackerState = 3;
  localparam int unsigned SensupSpiSetup = 1;

  // Frames follow every other sample set and take longer than a period, so six reach the
  // program's twelve steps
  localparam int unsigned SensupWorkFrame = 1;
  localparam int unsigned SensupBufferFrame = 3;

  localparam int unsigned SensupPhaseStepA = 3;
  localparam int unsigned SensupPhaseStepB = 6;
  localparam int unsigned SensupPhaseOffset = 150;
  localparam int unsigned SensupSpiStep = 5;

  // NBYTES bit 2 of the transfer copy: a six-byte read would end after x, and y and z would
  // read 0
  localparam int unsigned SensupSpiCfgBit = 2;

  int unsigned sensup_resets_before;
  int unsigned sensup_rollbacks_before;
  int unsigned sensup_steps;
  int unsigned sensup_number;
  logic [FlipWordW-1:0] sensup_word;

  function automatic bit sensup_owns(string name);
    return name inside {"tracker_frame_upset", "timer_phase_upset", "spi_cfg_upset"};
  endfunction

  task automatic sensup_configure();
    case (test_name)
      "tracker_frame_upset": flips_wanted = 3;
      "timer_phase_upset": flips_wanted = 2;
      "spi_cfg_upset": flips_wanted = NumGyro;
      default: ;
    endcase
  endtask

`define SENSUP_FLIP(PATH, BIT) \
      begin \
        sensup_word = FlipWordW'(PATH) ^ (FlipWordW'(1) << (BIT)); \
        force PATH = sensup_word; \
        #1ps; \
        release PATH; \
      end

  task automatic sensup_force(string flop, int unsigned bit_index);
    case (flop)
      "work_q": `SENSUP_FLIP(dut.u_periph.u_sensor_unit.gen_uart[0].u_frame.work_q, bit_index)
      "frame_q": `SENSUP_FLIP(dut.u_periph.u_sensor_unit.gen_uart[0].u_frame.frame_q, bit_index)
      "snap_frame_q": `SENSUP_FLIP(dut.u_periph.u_sensor_unit.u_regs.snap_frame_q, bit_index)
      "phase_copy_b": `SENSUP_FLIP(dut.u_periph.u_cycle_timer.u_phase.copy_b_q, bit_index)
      "phase_copy_c": `SENSUP_FLIP(dut.u_periph.u_cycle_timer.u_phase.copy_c_q, bit_index)
      "spi_cfg_0": `SENSUP_FLIP(dut.u_periph.u_sensor_unit.gen_spi[0].u_spi.u_cfg.copy_a_q, bit_index)
`ifndef DOR_BUILD_SMALL
      "spi_cfg_1": `SENSUP_FLIP(dut.u_periph.u_sensor_unit.gen_spi[1].u_spi.u_cfg.copy_b_q, bit_index)
      "spi_cfg_2": `SENSUP_FLIP(dut.u_periph.u_sensor_unit.gen_spi[2].u_spi.u_cfg.copy_c_q, bit_index)
`endif
      default: fail($sformatf("sensup: no force for %s", flop));
    endcase
  endtask

`undef SENSUP_FLIP

  // One flip with the bookkeeping of a replay, planted at the next falling edge
  task automatic sensup_plant(string unit, string flop, int unsigned bit_index);
    int unsigned errors_before = scoreboard.errors;
    uc2_now = '{unit: unit, flop: flop, field: "", bit_index: bit_index, flip_cycle: 0,
                detect_cycle: -1, detect_src: ERR_RESIDUE, detect_class: ECLS_LOG,
                rolled_back: 1'b0, safe: 1'b0, rewind_cycle: -1, rollback: 1'b0,
                core_reset: 1'b0, resume_cycle: -1};
    @(negedge clk);
    uc2_now.flip_cycle = cycle;
    uc2_armed = 1'b1;
    sensup_force(flop, bit_index);
    $display("sensup: %s bit %0d flipped at cycle %0d", flop, bit_index, cycle);
    repeat (20) @(posedge clk);
    uc2_armed = 1'b0;
    uc2_report(sensup_number, uc2_now);
    void'(uc2_escaped(sensup_number, errors_before, 1'b0));
    sensup_number++;
  endtask

  task automatic sensup_wait_step(int unsigned step);
    while (sensup_steps < step) begin
      wait_irq_entry();
      sensup_steps++;
    end
  endtask

  // Work register: byte 3 bit 7 while the CRC bytes of a frame arrive, after the payload has
  // passed the CRC. Frame buffer: payload byte 2 bit 6 just after a good frame was taken.
  // Snapshot: payload byte 5 bit 0 just after the latch that follows the one taking that
  // frame, before the program reads the words.
  task automatic sensup_tracker();
    for (int unsigned frame = 0; frame <= SensupWorkFrame; frame++) begin
      wait (int'(dut.u_periph.u_sensor_unit.gen_uart[0].u_frame.state_q) == SensupTrackerState);
      if (frame < SensupWorkFrame) begin
        wait (int'(dut.u_periph.u_sensor_unit.gen_uart[0].u_frame.state_q) != SensupTrackerState);
      end
    end
    sensup_plant("sensor", "work_q", 31);
    for (int unsigned frame = SensupWorkFrame + 1; frame <= SensupBufferFrame; frame++) begin
      @(posedge dut.u_periph.u_sensor_unit.frame_done[0]);
    end
    @(posedge clk);
    sensup_plant("sensor", "frame_q", 22);
    for (int latches = 0; latches < 2; latches++) begin
      @(posedge clk iff dut.u_periph.u_sensor_unit.u_regs.latch);
    end
    sensup_plant("sensor", "snap_frame_q", 40);
  endtask

  // Phase bits 18 and 20, one copy each, which end the period at once on a single register
  task automatic sensup_timer();
    sensup_wait_step(SensupPhaseStepA);
    repeat (SensupPhaseOffset) @(posedge clk);
    sensup_plant("timer", "phase_copy_b", 18);
    sensup_wait_step(SensupPhaseStepB);
    repeat (SensupPhaseOffset) @(posedge clk);
    sensup_plant("timer", "phase_copy_c", 20);
  endtask

  // The transfer copy of every gyro's settings, as the transfer starts
  task automatic sensup_spi();
    sensup_wait_step(SensupSpiStep);
    wait (int'(dut.u_periph.u_sensor_unit.gen_spi[0].u_spi.state_q) == SensupSpiSetup);
    for (int g = 0; g < NumGyro; g++) begin
      sensup_plant("sensor", $sformatf("spi_cfg_%0d", g), SensupSpiCfgBit);
    end
  endtask

  task automatic sensup_run(output bit handled);
    string wheel_path;
    string ahb_path;
    handled = sensup_owns(test_name);
    if (!handled) return;
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else begin
      fail("no fault-free wheel and AHB streams to compare with");
    end
    sensup_resets_before = core_resets_seen;
    sensup_rollbacks_before = rollbacks_seen;
    fork
      run_fixed_sensors();
      replay_monitor();
    join_none
    case (test_name)
      "tracker_frame_upset": sensup_tracker();
      "timer_phase_upset": sensup_timer();
      "spi_cfg_upset": sensup_spi();
      default: ;
    endcase
    wait (ahb.mailbox_written);
  endtask

  // A corrected or outvoted upset leaves no trace: no error event, no rollback, no core reset,
  // and the streams equal the fault-free run
  task automatic sensup_finish();
    if (!sensup_owns(test_name)) return;
    finish_uc2();
    $display("MEASURE %s: %0d flips, %0d error events, %0d rollbacks, %0d core resets", test_name,
             uc2_flips.size(), replay_event_cycle.size(), rollbacks_seen - sensup_rollbacks_before,
             core_resets_seen - sensup_resets_before);
    if (core_resets_seen != sensup_resets_before) fail("sensup: the upsets ended in a core reset");
    if (replay_event_cycle.size() != 0) fail("sensup: an error event followed the upsets");
    if (rollbacks_seen != sensup_rollbacks_before) fail("sensup: a rollback followed the upsets");
  endtask
