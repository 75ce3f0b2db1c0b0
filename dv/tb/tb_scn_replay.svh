// Directed replays of flop upsets found by the use-case-2 campaign, during the short control law

  // One upset: core, register as the flop list names it, bit of that register, and the time as
  // cycles after the verified entry of a control-step interrupt. Steps count from the first entry
  // and are waited for as the campaign waits for them, so an entry inside an earlier flip's
  // window is not counted.
  typedef struct {
    string       unit;
    string       flop;
    int unsigned bit_index;
    int unsigned step;
    int unsigned offset;
  } replay_flip_t;

  replay_flip_t replay_plan[$];
  int unsigned replay_population[$];
  int unsigned replay_steps;
  longint replay_event_cycle[$];
  int unsigned replay_resets_before;
  int unsigned replay_reads;
  localparam int unsigned ReplayReadsShown = 24;

  // Last retire of the verified stream, the main core and the checker, for the case reports
  typedef struct {
    tag_t        tag;
    logic [31:0] pc;
    longint      cycle;
  } replay_retire_t;
  replay_retire_t replay_last[3];

  function automatic bit replay_owns(string name);
    return name inside {"replay_minstret", "replay_minstret_rollback", "replay_x25_bit0",
                        "replay_x25_bit1", "replay_pmpaddr", "replay_tag"};
  endfunction

  // Flips of the earlier full-population campaign at their own cycles: seed 517 flips 2 and 3,
  // seed 63 flip 8 and seed 263 flip 9. The first minstret case keeps only the second flip. The
  // pmpaddr flip is flip 0 of seed 250 in the campaign on main af03475, and the tag flip is flip 3
  // of seed 138 in the campaign on d9437f6.
  function automatic void replay_plan_of(string name);
    case (name)
      "replay_minstret": replay_plan = '{'{"main", "u_csr.state_q", 16, 5, 199}};
      "replay_minstret_rollback": begin
        replay_plan = '{'{"checker", "u_regfile.regs_q", 862, 4, 187},
                        '{"main", "u_csr.state_q", 16, 5, 199}};
      end
      "replay_x25_bit0": replay_plan = '{'{"checker", "u_regfile.regs_q", 816, 10, 308}};
      "replay_x25_bit1": replay_plan = '{'{"checker", "u_regfile.regs_q", 817, 11, 657}};
      "replay_pmpaddr": replay_plan = '{'{"checker", "u_csr.state_q", 291, 2, 0}};
      "replay_tag": replay_plan = '{'{"main", "tag_q", 9, 5, 242}};
      default: replay_plan = {};
    endcase
  endfunction

  // Population bit of a register bit. The register names come from the generated table, which
  // flips nothing while uc2_dry is set.
  task automatic replay_find(replay_flip_t flip, output int unsigned bit_number, output bit found);
    found = 1'b0;
    bit_number = 0;
    uc2_dry = 1'b1;
    for (int unsigned run = 0; run < FlopRuns && !found; run++) begin
      int unsigned register = FlopRunRegister[run];
      int unsigned length = ((run + 1 < FlopRuns) ? FlopRunStart[run + 1] : FlopBits) - FlopRunStart[run];
      string name;
      if (flop_unit_name(flop_register_unit(register)) != flip.unit) continue;
      if (flip.bit_index < FlopRunFirst[run] || flip.bit_index >= FlopRunFirst[run] + length) continue;
      flip_register(register, FlopRunFirst[run], name);
      if (name != flip.flop) continue;
      bit_number = FlopRunStart[run] + flip.bit_index - FlopRunFirst[run];
      found = 1'b1;
    end
    uc2_dry = 1'b0;
  endtask

  // Error events into the recovery model, as in the campaign
  task automatic replay_monitor();
    forever begin
      @(posedge clk);
      if (rst_n && por_done && scoreboard.enable && !core_reset) begin
        forward_error_events();
        for (int s = 0; s < NumErrSrc; s++) begin
          if (dut.err_events[s].valid) replay_event_cycle.push_back(cycle);
        end
        if (dut.flag.valid) $display("replay: residue flag on tag %0d at cycle %0d", dut.flag.tag, cycle);
        if (dut.vret.valid) replay_last[0] = '{dut.vret.tag, dut.vret.pc, cycle};
        if (dut.vret.valid && dut.vret.dev_read && uc2_flips.size() + uc2_armed > 0 && replay_reads < ReplayReadsShown) begin
          $display("replay: verified device read tag %0d pc %08h value %08h at cycle %0d", dut.vret.tag,
                   dut.vret.pc, dut.vret.wdata.value, cycle);
          replay_reads++;
        end
        if (dut.main_out.retire.valid) replay_last[1] = '{dut.main_out.retire.tag, dut.main_out.retire.pc, cycle};
        if (dut.checker_out.retire.valid) begin
          replay_last[2] = '{dut.checker_out.retire.tag, dut.checker_out.retire.pc, cycle};
        end
      end
    end
  endtask

  // The flip and its window follow the campaign, so the latency is measured the same way
  task automatic replay_plant(int unsigned number);
    replay_flip_t flip = replay_plan[number];
    int unsigned errors_before;
    while (replay_steps < flip.step) begin
      wait_irq_entry();
      replay_steps++;
    end
    repeat (flip.offset) @(posedge clk);
    errors_before = scoreboard.errors;
    uc2_now = '{unit: "", flop: "", field: "", bit_index: 0, flip_cycle: 0, detect_cycle: -1,
                detect_src: ERR_RESIDUE, detect_class: ECLS_LOG, rolled_back: 1'b0, safe: 1'b0,
                rewind_cycle: -1, rollback: 1'b0, core_reset: 1'b0, resume_cycle: -1};
    @(negedge clk);
    uc2_now.flip_cycle = cycle;
    uc2_armed = 1'b1;
    // +replay_dry keeps every wait and plants nothing, for a fault-free run to compare with
    uc2_dry = $test$plusargs("replay_dry");
    flip_population_bit(replay_population[number], uc2_now.unit, uc2_now.flop, uc2_now.field,
                        uc2_now.bit_index);
    $display("replay: flip %0d in step %0d, offset %0d, at cycle %0d", number, flip.step,
             flip.offset, cycle);
    uc2_dry = 1'b0;
    uc2_core_assertions(uc2_now.unit, 1'b0);

    while (cycle < uc2_now.flip_cycle + Uc2Window && uc2_now.resume_cycle < 0) @(posedge clk);
    repeat (20) @(posedge clk);
    uc2_core_assertions(uc2_now.unit, 1'b1);
    uc2_armed = 1'b0;
    uc2_report(number, uc2_now);
    void'(uc2_escaped(number, errors_before, 1'b0));
  endtask

  task automatic scenario_replay();
    string wheel_path;
    string ahb_path;
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else begin
      fail("no fault-free wheel and AHB streams to compare with");
    end
    foreach (replay_plan[i]) begin
      int unsigned bit_number;
      bit found;
      replay_find(replay_plan[i], bit_number, found);
      if (!found) begin
        fail($sformatf("replay: no bit %0d of %s in the %s core's flop list", replay_plan[i].bit_index,
                       replay_plan[i].flop, replay_plan[i].unit));
        return;
      end
      replay_population.push_back(bit_number);
    end
    replay_resets_before = core_resets_seen;
    fork
      run_fixed_sensors();
      replay_monitor();
    join_none
    foreach (replay_plan[i]) replay_plant(i);
    wait (ahb.mailbox_written);
  endtask

  // Use case 2 asks for every upset to be recovered by retry or rollback, so a core reset fails
  // even where the ladder orders it. The flipped state is read by the program or compared by the
  // lockstep, so an error event must follow each upset, if need be after its window.
  task automatic replay_check();
    string names[3] = '{"verified", "main", "checker"};
    foreach (replay_last[i]) begin
      $display("replay: last %s retire tag %0d pc %08h at cycle %0d", names[i], replay_last[i].tag,
               replay_last[i].pc, replay_last[i].cycle);
    end
    finish_uc2();
    foreach (uc2_flips[i]) begin
      longint flipped = uc2_flips[i].flip_cycle;
      longint later[$] = replay_event_cycle.find_first with (item >= flipped);
      if (uc2_flips[i].core_reset) fail($sformatf("replay: flip %0d ended in a core reset", i));
      if (later.size() == 0) fail($sformatf("replay: no error event after flip %0d", i));
    end
    if (core_resets_seen != replay_resets_before) begin
      fail($sformatf("replay: %0d core resets", core_resets_seen - replay_resets_before));
    end
  endtask

  task automatic replay_configure();
    if (!replay_owns(test_name)) return;
    replay_plan_of(test_name);
    flips_wanted = replay_plan.size();
  endtask

  task automatic replay_run(output bit handled);
    handled = replay_owns(test_name);
    if (handled) scenario_replay();
  endtask

  task automatic replay_finish();
    if (replay_owns(test_name)) replay_check();
  endtask
