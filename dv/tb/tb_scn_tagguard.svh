// Main-core retire tag upsets at chosen instructions of the short control law

  // One upset of the main core's tag register: the bit, the control step to wait for, and the
  // instruction in decode that takes the first moved tag. What the moved tags reach before the
  // rewind is counted, and a test that reaches nothing it names fails.
  typedef struct {
    int unsigned bit_index;
    int unsigned step;
    logic [31:0] pc;
    bit          needs_store;
    bit          needs_no_append;
    bit          needs_release;
  } tagguard_flip_t;

  tagguard_flip_t tagguard_plan[$];

  function automatic bit tagguard_owns(string name);
    return name inside {"tagguard_store_bit9", "tagguard_store_bit0", "tagguard_entry_bit4",
                        "tagguard_commit_bit9", "tagguard_commit_bit8", "tagguard_commit_late_bit9",
                        "tagguard_read_bit9", "tagguard_read_bit1", "tagguard_inflight_bit9"};
  endfunction

  // The stores at 0x408 and in the trap entry from 0x13a have no store among the three
  // instructions before them, so every store pushed between the flip and the rewind carries a
  // moved tag. The trap entry's stores fill the buffer to its watermark, which closes the epoch
  // a few stores in, so its commit falls between the flip and the rewind. The device reads at
  // 0x2a0 and 0x2a4 follow the wait for the step.
  function automatic void tagguard_plan_of(string name);
    case (name)
      "tagguard_store_bit9": tagguard_plan = '{'{9, 5, 32'h0000_0408, 1'b1, 1'b0, 1'b0}};
      "tagguard_store_bit0": tagguard_plan = '{'{0, 6, 32'h0000_0408, 1'b1, 1'b0, 1'b0}};
      "tagguard_entry_bit4": tagguard_plan = '{'{4, 7, 32'h0000_013a, 1'b1, 1'b0, 1'b0}};
      "tagguard_commit_bit9": tagguard_plan = '{'{9, 5, 32'h0000_0150, 1'b1, 1'b0, 1'b1}};
      "tagguard_commit_bit8": tagguard_plan = '{'{8, 6, 32'h0000_0152, 1'b1, 1'b0, 1'b1}};
      "tagguard_commit_late_bit9": tagguard_plan = '{'{9, 7, 32'h0000_0156, 1'b1, 1'b0, 1'b1}};
      "tagguard_read_bit9": tagguard_plan = '{'{9, 5, 32'h0000_02a0, 1'b0, 1'b1, 1'b0}};
      "tagguard_read_bit1": tagguard_plan = '{'{1, 8, 32'h0000_02a0, 1'b0, 1'b1, 1'b0}};
      "tagguard_inflight_bit9": tagguard_plan = '{'{9, 6, 32'h0000_02a8, 1'b0, 1'b0, 1'b0}};
      default: tagguard_plan = {};
    endcase
  endfunction

  function automatic bit tagguard_at(tagguard_flip_t flip);
    return dut.u_core_main.id_valid && (dut.u_core_main.id_pc == flip.pc);
  endfunction

  task automatic tagguard_plant(int unsigned number);
    tagguard_flip_t flip = tagguard_plan[number];
    int unsigned errors_before;
    int unsigned pushes = 0;
    int unsigned releases = 0;
    int unsigned appends = 0;
    bit released_moved = 1'b0;
    logic [SbDepth-1:0] moved = '0;
    longint stop_cycle = -1;

    while (replay_steps < flip.step) begin
      wait_irq_entry();
      replay_steps++;
    end

    // The flip lands while the instruction waits in decode, so it issues with the moved tag
    do begin
      @(negedge clk);
    end while (!tagguard_at(flip) && cycle < Uc2Window * 40);
    if (!tagguard_at(flip)) begin
      fail($sformatf("tagguard: flip %0d never found its instruction in decode", number));
      return;
    end

    errors_before = scoreboard.errors;
    uc2_now = '{unit: "", flop: "", field: "", bit_index: 0, flip_cycle: 0, detect_cycle: -1,
                detect_src: ERR_RESIDUE, detect_class: ECLS_LOG, rolled_back: 1'b0, safe: 1'b0,
                rewind_cycle: -1, rollback: 1'b0, core_reset: 1'b0, resume_cycle: -1};
    uc2_now.flip_cycle = cycle;
    uc2_armed = 1'b1;
    uc2_dry = $test$plusargs("replay_dry");
    flip_population_bit(replay_population[number], uc2_now.unit, uc2_now.flop, uc2_now.field,
                        uc2_now.bit_index);
    $display("tagguard: flip %0d, tag bit %0d, in step %0d at pc %08h, cycle %0d", number,
             flip.bit_index, flip.step, flip.pc, cycle);
    uc2_dry = 1'b0;
    uc2_core_assertions(uc2_now.unit, 1'b0);

    // Stores and device reads of moved tags, up to two cycles after the rewind
    while (cycle < uc2_now.flip_cycle + Uc2Window && uc2_now.resume_cycle < 0) begin
      @(negedge clk);
      if (uc2_now.rewind_cycle >= 0 && stop_cycle < 0) stop_cycle = cycle + 2;
      if (stop_cycle < 0 || cycle <= stop_cycle) begin
        if ((moved & dut.u_epoch_unit.u_store_buffer.valid_q &
             dut.u_epoch_unit.u_store_buffer.released_q) != '0) begin
          released_moved = 1'b1;
        end
      end
      if (stop_cycle < 0 && !dut.rewind.valid) begin
        if (dut.u_epoch_unit.u_store_buffer.push) begin
          moved[dut.u_epoch_unit.u_store_buffer.tail_idx] = 1'b1;
          pushes++;
        end
        if (dut.u_epoch_unit.release_event.valid) releases++;
        if (dut.u_epoch_unit.u_io_log.append) appends++;
      end
    end
    $display("tagguard: flip %0d: %0d stores pushed, %0d releases and %0d log appends before the rewind",
             number, pushes, releases, appends);
    if (released_moved) fail($sformatf("tagguard: flip %0d: a store with a moved tag was released", number));
    if (flip.needs_store && pushes == 0) fail($sformatf("tagguard: flip %0d: no store took a moved tag", number));
    if (flip.needs_release && (pushes == 0 || releases == 0)) begin
      fail($sformatf("tagguard: flip %0d: no release while a store with a moved tag waited", number));
    end
    if (flip.needs_no_append && appends != 0) begin
      fail($sformatf("tagguard: flip %0d: a device read with a moved tag reached the log", number));
    end

    repeat (20) @(posedge clk);
    uc2_core_assertions(uc2_now.unit, 1'b1);
    uc2_armed = 1'b0;
    uc2_report(number, uc2_now);
    void'(uc2_escaped(number, errors_before, 1'b0));
  endtask

  task automatic scenario_tagguard();
    string wheel_path;
    string ahb_path;
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else begin
      fail("no fault-free wheel and AHB streams to compare with");
    end
    foreach (tagguard_plan[i]) begin
      int unsigned bit_number;
      bit found;
      replay_find('{"main", "tag_q", tagguard_plan[i].bit_index, 0, 0}, bit_number, found);
      if (!found) begin
        fail($sformatf("tagguard: no bit %0d of tag_q in the main core's flop list",
                       tagguard_plan[i].bit_index));
        return;
      end
      replay_population.push_back(bit_number);
    end
    replay_resets_before = core_resets_seen;
    fork
      run_fixed_sensors();
      replay_monitor();
    join_none
    foreach (tagguard_plan[i]) tagguard_plant(i);
    wait (ahb.mailbox_written);
  endtask

  task automatic tagguard_configure();
    if (!tagguard_owns(test_name)) return;
    tagguard_plan_of(test_name);
    flips_wanted = tagguard_plan.size();
  endtask

  task automatic tagguard_run(output bit handled);
    handled = tagguard_owns(test_name);
    if (handled) scenario_tagguard();
  endtask

  task automatic tagguard_finish();
    if (tagguard_owns(test_name)) replay_check();
  endtask
