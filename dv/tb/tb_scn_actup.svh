// Upsets of the actuator's commands and of the wheel transmitters during the short control law,
// compared with a fault-free run of the same build

  // Wheel 1 sends 170 in frame 6 of the fault-free run and wheel 0 sends 6200 in frame 4. A
  // frame lasts 4,480 cycles at 64 cycles a bit and the releases come 6,000 cycles apart.
  localparam int unsigned ActupFrameCycles = 4480;
  localparam int unsigned ActupCharCycles = 640;
  localparam int unsigned ActupIdle = ActupFrameCycles + 200;

  // A data bit of the last character, the CRC low byte
  localparam int unsigned ActupLastChar = 6 * ActupCharCycles + 3 * 64 + 20;

  // Frame the flip waits for, and the cycles after its start
  typedef struct {
    string       flop;
    int unsigned wheel;
    int unsigned bit_index;
    int unsigned frame;
    int unsigned offset;
  } actup_flip_t;

  actup_flip_t actup_plan[$];
  int unsigned actup_resets_before;
  int unsigned actup_rollbacks_before;
  logic [FlipWordW-1:0] actup_word;
  int unsigned actup_number;

  function automatic bit actup_owns(string name);
    return name inside {"applied_upset", "staged_upset", "wheeltx_count_upset",
                        "wheeltx_data_upset"};
  endfunction

  // Commands and duties. The program gives the torquers no duty, so their flips land on zero.
  function automatic void actup_plan_commands(string name);
    case (name)
      "applied_upset": begin
        actup_plan.push_back('{"wheel_applied", 1, 6, 3, ActupIdle});
        actup_plan.push_back('{"wheel_applied", 0, 9, 6, 1300});
        actup_plan.push_back('{"wheel_applied_check", 1, 1, 8, ActupIdle});
        if (NumMtq > 0) begin
          actup_plan.push_back('{"mtq_applied_0", 0, 3, 9, 100});
          actup_plan.push_back('{"mtq_duty_1", 0, 5, 9, 2000});
          actup_plan.push_back('{"mtq_applied_2", 0, 16, 10, 100});
        end
      end
      "staged_upset": begin
        actup_plan.push_back('{"wheel_staged", 1, 4, 4, 0});
        actup_plan.push_back('{"wheel_staged_check", 0, 1, 6, 0});
        actup_plan.push_back('{"wheel_staged", 1, 15, 8, 0});
        if (NumMtq > 0) begin
          actup_plan.push_back('{"mtq_staged_0", 0, 2, 9, 100});
          actup_plan.push_back('{"mtq_staged_2", 0, 17, 10, 100});
        end
      end
      default: ;
    endcase
  endfunction

  // Transmitter state, in the order of their times. The flips in the last character or the last
  // stop bit cut a frame whose gap runs into the next release.
  function automatic void actup_plan_wheeltx(string name);
    case (name)
      "wheeltx_count_upset": begin
        actup_plan.push_back('{"baud", 0, 3, 1, 1300});
        actup_plan.push_back('{"bit_idx", 1, 1, 1, 1400});
        actup_plan.push_back('{"state", 1, 0, 3, 2000});
        actup_plan.push_back('{"byte_idx", 0, 0, 3, ActupLastChar});
        actup_plan.push_back('{"safe_frame", 1, 0, 5, 1300});
        actup_plan.push_back('{"gap", 0, 2, 5, ActupIdle});
        actup_plan.push_back('{"control_parity", 0, 0, 7, 3000});
        actup_plan.push_back('{"state", 1, 1, 7, ActupLastChar});
        actup_plan.push_back('{"baud", 0, 5, 9, ActupFrameCycles - 40});
      end
      "wheeltx_data_upset": begin
        actup_plan.push_back('{"shift_parity", 1, 0, 1, 1300});
        actup_plan.push_back('{"shift", 0, 5, 1, ActupLastChar});
        actup_plan.push_back('{"crc_parity", 1, 0, 3, 700});
        actup_plan.push_back('{"crc", 0, 3, 3, 3500});
        actup_plan.push_back('{"frame_cmd", 0, 11, 5, 100});
        actup_plan.push_back('{"frame_seq", 1, 2, 5, 1300});
        actup_plan.push_back('{"frame_seq_parity", 0, 0, 7, 1300});
        actup_plan.push_back('{"seq", 1, 1, 7, 3000});
        actup_plan.push_back('{"seq_parity", 0, 0, 9, 1000});
      end
      default: ;
    endcase
  endfunction

  task automatic actup_configure();
    if (!actup_owns(test_name)) return;
    actup_plan_commands(test_name);
    actup_plan_wheeltx(test_name);
    flips_wanted = actup_plan.size();
  endtask

  // Lowest bit of each field in a copy of the transmitter's registers, from the frame sequence
  // parity at bit 0 up to the state at the top
  function automatic int unsigned actup_tx_offset(string flop);
    case (flop)
      "frame_seq_parity": return 0;
      "frame_seq": return 1;
      "seq_parity": return 9;
      "seq": return 10;
      "frame_cmd": return 18;
      "crc_parity": return 36;
      "crc": return 37;
      "shift_parity": return 53;
      "shift": return 54;
      "control_parity": return 64;
      "safe_frame": return 65;
      "gap": return 66;
      "baud": return 72;
      "bit_idx": return 84;
      "byte_idx": return 88;
      "state": return 91;
      default: return 0;
    endcase
  endfunction

  localparam int unsigned ActupTxRegsW = 93;

`define ACTUP_TX(W, NAME) \
      ((W) == 0 ? 64'(dut.u_periph.u_actuator_unit.gen_wheel[0].u_tx.NAME) \
                : 64'(dut.u_periph.u_actuator_unit.gen_wheel[1].u_tx.NAME))

  // A field of the voted transmitter registers, by name and by its place in a copy; the two must
  // agree, or the flips would land in another field
  function automatic void actup_check_tx_field(int unsigned wheel, string flop);
    logic [ActupTxRegsW-1:0] voted;
    logic [63:0] named;
    int unsigned width;
    case (flop)
      "frame_seq_parity": begin named = `ACTUP_TX(wheel, frame_seq_parity_q); width = 1; end
      "frame_seq": begin named = `ACTUP_TX(wheel, frame_seq_q); width = 8; end
      "seq_parity": begin named = `ACTUP_TX(wheel, seq_parity_q); width = 1; end
      "seq": begin named = `ACTUP_TX(wheel, seq_q); width = 8; end
      "frame_cmd": begin named = `ACTUP_TX(wheel, frame_cmd_q); width = 18; end
      "crc_parity": begin named = `ACTUP_TX(wheel, crc_parity_q); width = 1; end
      "crc": begin named = `ACTUP_TX(wheel, crc_q); width = 16; end
      "shift_parity": begin named = `ACTUP_TX(wheel, shift_parity_q); width = 1; end
      "shift": begin named = `ACTUP_TX(wheel, shift_q); width = 10; end
      "control_parity": begin named = `ACTUP_TX(wheel, control_parity_q); width = 1; end
      "safe_frame": begin named = `ACTUP_TX(wheel, safe_frame_q); width = 1; end
      "gap": begin named = `ACTUP_TX(wheel, gap_q); width = 6; end
      "baud": begin named = `ACTUP_TX(wheel, baud_q); width = 12; end
      "bit_idx": begin named = `ACTUP_TX(wheel, bit_idx_q); width = 4; end
      "byte_idx": begin named = `ACTUP_TX(wheel, byte_idx_q); width = 3; end
      default: begin named = `ACTUP_TX(wheel, state_q); width = 2; end
    endcase
    voted = (wheel == 0) ? dut.u_periph.u_actuator_unit.gen_wheel[0].u_tx.u_regs.q_o
                         : dut.u_periph.u_actuator_unit.gen_wheel[1].u_tx.u_regs.q_o;
    if (64'((voted >> actup_tx_offset(flop)) & ((1 << width) - 1)) != named) begin
      fail($sformatf("actup: %s is not at bit %0d of the transmitter's register copies", flop,
                     actup_tx_offset(flop)));
    end
  endfunction

`undef ACTUP_TX

`define ACTUP_FLIP(PATH, BIT) \
      begin \
        actup_word = FlipWordW'(PATH) ^ (FlipWordW'(1) << (BIT)); \
        force PATH = actup_word; \
        #1ps; \
        release PATH; \
      end

  // One copy of the triplicated register, the copy chosen by the flip's number
`define ACTUP_COPY_FLIP(INST, BIT) \
      case (actup_number % 3) \
        0: `ACTUP_FLIP(INST.copy_a_q, BIT) \
        1: `ACTUP_FLIP(INST.copy_b_q, BIT) \
        default: `ACTUP_FLIP(INST.copy_c_q, BIT) \
      endcase

`define ACTUP_WHEEL_FLIP(W, INST, BIT) \
      case (W) \
        0: `ACTUP_COPY_FLIP(dut.u_periph.u_actuator_unit.gen_wheel[0].INST, BIT) \
        default: `ACTUP_COPY_FLIP(dut.u_periph.u_actuator_unit.gen_wheel[1].INST, BIT) \
      endcase

`define ACTUP_STAGED_FLIP(W, BIT) \
      case (W) \
        0: `ACTUP_COPY_FLIP(dut.u_periph.u_actuator_unit.u_regs.gen_wheel_staged[0].u_staged, BIT) \
        default: `ACTUP_COPY_FLIP(dut.u_periph.u_actuator_unit.u_regs.gen_wheel_staged[1].u_staged, BIT) \
      endcase

  // The applied value and the frame command carry their two check bits below the value
  task automatic actup_force(actup_flip_t flip);
    case (flip.flop)
      "wheel_applied": `ACTUP_WHEEL_FLIP(flip.wheel, u_limit.u_applied, flip.bit_index + 2)
      "wheel_applied_check": `ACTUP_WHEEL_FLIP(flip.wheel, u_limit.u_applied, flip.bit_index)
      "wheel_staged": `ACTUP_STAGED_FLIP(flip.wheel, flip.bit_index + 2)
      "wheel_staged_check": `ACTUP_STAGED_FLIP(flip.wheel, flip.bit_index)
`ifndef DOR_BUILD_SMALL
      "mtq_applied_0": `ACTUP_COPY_FLIP(dut.u_periph.u_actuator_unit.gen_mtq[0].u_limit.u_applied, flip.bit_index)
      "mtq_duty_1": `ACTUP_COPY_FLIP(dut.u_periph.u_actuator_unit.gen_mtq[1].u_pwm.u_duty, flip.bit_index)
      "mtq_applied_2": `ACTUP_COPY_FLIP(dut.u_periph.u_actuator_unit.gen_mtq[2].u_limit.u_applied, flip.bit_index)
      "mtq_staged_0": `ACTUP_COPY_FLIP(dut.u_periph.u_actuator_unit.u_regs.gen_mtq_staged[0].u_staged, flip.bit_index)
      "mtq_staged_2": `ACTUP_COPY_FLIP(dut.u_periph.u_actuator_unit.u_regs.gen_mtq_staged[2].u_staged, flip.bit_index)
`endif
      default: begin
        if (flip.flop inside {"frame_seq_parity", "frame_seq", "seq_parity", "seq", "frame_cmd",
                              "crc_parity", "crc", "shift_parity", "shift", "control_parity",
                              "safe_frame", "gap", "baud", "bit_idx", "byte_idx", "state"}) begin
          actup_check_tx_field(flip.wheel, flip.flop);
          `ACTUP_WHEEL_FLIP(flip.wheel, u_tx.u_regs, actup_tx_offset(flip.flop) + flip.bit_index)
        end else begin
          fail($sformatf("actup: no force for %s", flip.flop));
        end
      end
    endcase
  endtask

`undef ACTUP_STAGED_FLIP
`undef ACTUP_WHEEL_FLIP
`undef ACTUP_COPY_FLIP
`undef ACTUP_FLIP

  function automatic logic [7:0] actup_seq(int unsigned wheel);
    return (wheel == 0) ? dut.u_periph.u_actuator_unit.gen_wheel[0].u_tx.seq_q
                        : dut.u_periph.u_actuator_unit.gen_wheel[1].u_tx.seq_q;
  endfunction

  // Where the wheel's transmitter stands: state, character and bit
  function automatic string actup_position(int unsigned wheel);
    if (wheel == 0) begin
      return $sformatf("state %0d character %0d bit %0d",
                       dut.u_periph.u_actuator_unit.gen_wheel[0].u_tx.state_q,
                       dut.u_periph.u_actuator_unit.gen_wheel[0].u_tx.byte_idx_q,
                       dut.u_periph.u_actuator_unit.gen_wheel[0].u_tx.bit_idx_q);
    end
    return $sformatf("state %0d character %0d bit %0d",
                     dut.u_periph.u_actuator_unit.gen_wheel[1].u_tx.state_q,
                     dut.u_periph.u_actuator_unit.gen_wheel[1].u_tx.byte_idx_q,
                     dut.u_periph.u_actuator_unit.gen_wheel[1].u_tx.bit_idx_q);
  endfunction

  function automatic logic actup_cmd_write(int unsigned wheel);
    return dut.u_periph.u_actuator_unit.wheel_cmd_write[wheel];
  endfunction

  // Start cycle of the latest frame of wheels 0 and 1
  longint actup_frame_start[2];
  logic [7:0] actup_last_seq[2];

  // Sampled at the falling edge, so the frame start is recorded before any wait reads it
  always @(negedge clk) begin
    for (int w = 0; w < 2; w++) begin
      if (actup_seq(w) != actup_last_seq[w]) actup_frame_start[w] = cycle;
      actup_last_seq[w] = actup_seq(w);
    end
  end

  // Frame f of a wheel starts when its sequence number steps to f + 1, and the offset counts
  // from that cycle. A staged flip with no offset lands right after the wheel's command write
  // that precedes the next frame's release.
  task automatic actup_wait(actup_flip_t flip);
    while (actup_seq(flip.wheel) < 8'(flip.frame + 1)) @(posedge clk);
    @(negedge clk);
    if (flip.offset == 0 && flip.flop inside {"wheel_staged", "wheel_staged_check"}) begin
      @(posedge clk iff actup_cmd_write(flip.wheel));
    end else begin
      if (cycle > actup_frame_start[flip.wheel] + flip.offset) begin
        fail($sformatf("actup: %s planned %0d cycles into frame %0d, which has passed", flip.flop,
                       flip.offset, flip.frame));
      end
      while (cycle < actup_frame_start[flip.wheel] + flip.offset) @(posedge clk);
    end
  endtask

  // One flip with the bookkeeping of a replay, planted at the next falling edge
  task automatic actup_plant(actup_flip_t flip);
    int unsigned errors_before = scoreboard.errors;
    uc2_now = '{unit: "actuator", flop: flip.flop, field: "", bit_index: flip.bit_index,
                flip_cycle: 0, detect_cycle: -1, detect_src: ERR_RESIDUE, detect_class: ECLS_LOG,
                rolled_back: 1'b0, safe: 1'b0, rewind_cycle: -1, rollback: 1'b0,
                core_reset: 1'b0, resume_cycle: -1};
    actup_wait(flip);
    @(negedge clk);
    uc2_now.flip_cycle = cycle;
    uc2_armed = 1'b1;
    actup_force(flip);
    $display("actup: %s bit %0d of wheel %0d flipped at cycle %0d, %0d cycles into frame %0d (%s)",
             flip.flop, flip.bit_index, flip.wheel, cycle, flip.offset, flip.frame,
             actup_position(flip.wheel));
    repeat (20) @(posedge clk);
    uc2_armed = 1'b0;
    uc2_report(actup_number, uc2_now);
    void'(uc2_escaped(actup_number, errors_before, 1'b0));
    actup_number++;
  endtask

  task automatic actup_run(output bit handled);
    string wheel_path;
    string ahb_path;
    string pwm_path;
    handled = actup_owns(test_name);
    if (!handled) return;
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else begin
      fail("no fault-free wheel and AHB streams to compare with");
    end
    if ($value$plusargs("pwm_in=%s", pwm_path)) uc2_read_pwm(pwm_path);
    actup_resets_before = core_resets_seen;
    actup_rollbacks_before = rollbacks_seen;
    fork
      run_fixed_sensors();
      replay_monitor();
      uc2_watch_gates();
    join_none
    foreach (actup_plan[i]) actup_plant(actup_plan[i]);
    wait (ahb.mailbox_written);
  endtask

  // An outvoted upset leaves no trace: no error event, no rollback, no core reset, the streams
  // of the fault-free run, and every wheel's sequence numbers counting from zero
  task automatic actup_finish();
    if (!actup_owns(test_name)) return;
    finish_uc2();
    $display("MEASURE %s: %0d flips, %0d error events, %0d rollbacks, %0d core resets", test_name,
             uc2_flips.size(), replay_event_cycle.size(), rollbacks_seen - actup_rollbacks_before,
             core_resets_seen - actup_resets_before);
    for (int w = 0; w < NumWheel; w++) begin
      byte unsigned sequences[$];
      wheel_sequences(w, sequences);
      foreach (sequences[i]) begin
        if (sequences[i] != 8'(i)) begin
          fail($sformatf("actup: wheel %0d frame %0d under sequence number %0d", w, i, sequences[i]));
          break;
        end
      end
    end
    if (core_resets_seen != actup_resets_before) fail("actup: the upsets ended in a core reset");
    if (replay_event_cycle.size() != 0) fail("actup: an error event followed the upsets");
    if (rollbacks_seen != actup_rollbacks_before) fail("actup: a rollback followed the upsets");
  endtask
