// Epochs and commits around the main core's wfi sleep, fault-free short control law

  // A wfi is serializing, so it ends its epoch and that epoch commits once the checker has
  // verified it. Every instruction retired before a sleep must therefore be committed by the
  // time the core wakes, and a rollback after a wake-up never reaches back past the sleep.
  typedef struct {
    tag_t   tag;
    longint cycle;
  } sleep_retire_t;

  sleep_retire_t sleep_uncommitted[$];
  longint sleep_start = -1;
  int unsigned sleep_count;
  int unsigned sleep_woken;
  longint sleep_cycles;
  longint sleep_held_cycles;
  longint sleep_held_worst;
  longint sleep_open_cycles;
  longint sleep_age_worst;
  int unsigned sleep_late_wakes;
  int unsigned sleep_vic_wakes;

  function automatic bit sleep_owns(string name);
    return name inside {"sleep_epochs"};
  endfunction

  function automatic void sleep_commit(tag_t tag);
    while (sleep_uncommitted.size() > 0 && dor_epoch_pkg::tag_ge(tag, sleep_uncommitted[0].tag)) begin
      if (cycle - sleep_uncommitted[0].cycle > sleep_age_worst) begin
        sleep_age_worst = cycle - sleep_uncommitted[0].cycle;
      end
      void'(sleep_uncommitted.pop_front());
    end
  endfunction

  // Retires of the main core against commits, sampled every cycle
  task automatic sleep_monitor();
    bit asleep_before = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && por_done && scoreboard.enable && !core_reset) begin
        bit asleep = dut.u_core_main.wfi_q;

        // Wake-up: the first retire after a sleep, normally the interrupt entry
        if (dut.main_out.retire.valid && sleep_start >= 0) begin
          sleep_woken++;
          if (sleep_uncommitted.size() > 0) begin
            sleep_late_wakes++;
            $display("sleep: woke at cycle %0d with tag %0d, retired at cycle %0d, not committed",
                     cycle, sleep_uncommitted[0].tag, sleep_uncommitted[0].cycle);
          end
          if (dut.u_periph.u_vic.unconfirmed_q != '0) sleep_vic_wakes++;
          sleep_start = -1;
        end

        if (dut.main_out.retire.valid) begin
          sleep_uncommitted.push_back('{dut.main_out.retire.tag, cycle});
        end
        if (dut.rewind.valid) begin
          sleep_uncommitted = sleep_uncommitted.find with (!dor_epoch_pkg::tag_ge(item.tag, dut.rewind.tag));
        end
        if (dut.commit.valid) sleep_commit(dut.commit.tag);

        if (asleep && !asleep_before) begin
          sleep_start = cycle;
          sleep_count++;
        end
        // The interrupt entry retires a cycle before wfi_q falls
        if (asleep && sleep_start >= 0) begin
          sleep_cycles++;
          if (dut.u_epoch_unit.u_epoch_ctrl.count_q != '0) sleep_open_cycles++;
          if (sleep_uncommitted.size() > 0) begin
            sleep_held_cycles++;
            if (cycle - sleep_start + 1 > sleep_held_worst) sleep_held_worst = cycle - sleep_start + 1;
          end
        end
        asleep_before = asleep;
      end
    end
  endtask

  task automatic sleep_run(output bit handled);
    handled = sleep_owns(test_name);
    if (!handled) return;
    fork
      run_fixed_sensors();
      sleep_monitor();
    join_none
  endtask

  // The short control law sleeps once before each of its 12 steps
  task automatic sleep_finish();
    log_entry_t entries[$];
    if (!sleep_owns(test_name)) return;
    $display("MEASURE sleep: %0d sleeps, %0d cycles asleep, %0d of them with a retired instruction not committed (longest %0d from the sleep's start), %0d with an open epoch holding instructions, worst retire to commit %0d cycles",
             sleep_count, sleep_cycles, sleep_held_cycles, sleep_held_worst, sleep_open_cycles,
             sleep_age_worst);
    if (sleep_woken < 12) fail($sformatf("sleep: %0d wake-ups seen, 12 expected", sleep_woken));
    if (sleep_late_wakes != 0) fail($sformatf("sleep: %0d wake-ups before the sleep's epoch committed", sleep_late_wakes));
    if (sleep_open_cycles != 0) fail($sformatf("sleep: an epoch held instructions for %0d cycles of sleep", sleep_open_cycles));
    if (sleep_vic_wakes != 0) fail($sformatf("sleep: %0d wake-ups with an unreleased interrupt entry", sleep_vic_wakes));
    check_fault_log(entries);
  endtask
