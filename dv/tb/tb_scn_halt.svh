// Upsets of a core's halt flag between the flush and the restart of a retry or rollback

  typedef enum {
    HALT_MAIN,
    HALT_CHECKER
  } halt_core_e;

  typedef struct {
    halt_core_e core;
    bit         rollback;
    int unsigned step;
    int unsigned offset;
  } halt_flip_t;

  halt_flip_t halt_plan[$];
  int unsigned halt_resets_before;
  int unsigned halt_steps;
  int unsigned halt_issued;

  function automatic bit halt_owns(string name);
    return name inside {"halt_main", "halt_checker", "halt_main_rollback", "halt_checker_rollback"};
  endfunction

  function automatic void halt_plan_of(string name);
    case (name)
      "halt_main": halt_plan = '{'{HALT_MAIN, 1'b0, 3, 150}};
      "halt_checker": halt_plan = '{'{HALT_CHECKER, 1'b0, 3, 150}};
      "halt_main_rollback": halt_plan = '{'{HALT_MAIN, 1'b1, 3, 150}};
      "halt_checker_rollback": halt_plan = '{'{HALT_CHECKER, 1'b1, 3, 150}};
      default: halt_plan = {};
    endcase
  endfunction

  function automatic bit halt_flag(halt_core_e core);
`ifndef DOR_BUILD_SMALL
    if (core == HALT_CHECKER) return dut.gen_checker.u_core_checker.halted_q;
`endif
    return dut.u_core_main.halted_q;
  endfunction

  function automatic bit halt_issue(halt_core_e core);
`ifndef DOR_BUILD_SMALL
    if (core == HALT_CHECKER) return dut.gen_checker.u_core_checker.issue;
`endif
    return dut.u_core_main.issue;
  endfunction

  function automatic bit halt_restart(halt_core_e core);
`ifndef DOR_BUILD_SMALL
    if (core == HALT_CHECKER) return dut.gen_checker.u_core_checker.restart_i;
`endif
    return dut.u_core_main.restart_i;
  endfunction

  // Clears one copy of the flag at the falling edge, so the copy is wrong until the next
  // rising edge loads it again
  task automatic halt_clear_copy(halt_core_e core);
`ifndef DOR_BUILD_SMALL
    if (core == HALT_CHECKER) begin
      dut.gen_checker.u_core_checker.u_halted.copy_b_q = 1'b0;
      return;
    end
`endif
    dut.u_core_main.u_halted.copy_a_q = 1'b0;
  endtask

  // A comparator flip starts a rollback, a main-core ALU flip a retry
  task automatic halt_start(bit rollback);
    if (rollback) begin
      fire_injection(inj_sel(InjComparator, 0, 5, 0));
    end else begin
      fire_injection(inj_sel(InjCoreMain, int'(INJ_ALU), 3, 0));
      model.inject_result();
    end
  endtask

  task automatic halt_plant(int unsigned number);
    halt_flip_t flip = halt_plan[number];
    int unsigned errors_before;
    longint limit;
    while (halt_steps < flip.step) begin
      wait_irq_entry();
      halt_steps++;
    end
    repeat (flip.offset) @(posedge clk);
    halt_start(flip.rollback);

    // Second cycle of the halt, after the retry's own report and before the rewind
    limit = cycle + 400;
    do begin
      @(negedge clk);
    end while (!halt_flag(flip.core) && cycle < limit);
    @(negedge clk);
    if (!halt_flag(flip.core)) begin
      fail($sformatf("halt: flip %0d found the core never halted", number));
      return;
    end

    errors_before = scoreboard.errors;
    uc2_now = '{unit: flip.core == HALT_MAIN ? "main" : "checker", flop: "u_halted", field: "",
                bit_index: 0, flip_cycle: cycle, detect_cycle: -1, detect_src: ERR_RESIDUE,
                detect_class: ECLS_LOG, rolled_back: 1'b0, safe: 1'b0, rewind_cycle: -1,
                rollback: 1'b0, core_reset: 1'b0, resume_cycle: -1};
    uc2_armed = 1'b1;
    halt_clear_copy(flip.core);
    $display("halt: flip %0d of the %s core's halt flag, %s, at cycle %0d", number, uc2_now.unit,
             flip.rollback ? "rollback" : "retry", cycle);

    // Issues of the flipped core until its restart
    halt_issued = 0;
    limit = cycle + 200;
    @(posedge clk);
    while (!halt_restart(flip.core) && cycle < limit) begin
      if (halt_issue(flip.core)) halt_issued++;
      @(posedge clk);
    end
    $display("halt: %0d instructions issued while halted", halt_issued);

    while (cycle < uc2_now.flip_cycle + Uc2Window && uc2_now.resume_cycle < 0) @(posedge clk);
    repeat (20) @(posedge clk);
    uc2_armed = 1'b0;
    uc2_report(number, uc2_now);
    void'(uc2_escaped(number, errors_before, 1'b0));
  endtask

  task automatic scenario_halt();
    string wheel_path;
    string ahb_path;
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else begin
      fail("no fault-free wheel and AHB streams to compare with");
    end
    halt_resets_before = core_resets_seen;
    fork
      run_fixed_sensors();
      replay_monitor();
    join_none
    foreach (halt_plan[i]) halt_plant(i);
    wait (ahb.mailbox_written);
  endtask

  // The streams, the reference model and the fault log must be those of the run with the
  // retry or rollback alone, and the flip must raise no event of its own
  task automatic halt_check();
    finish_uc2();
    foreach (uc2_flips[i]) begin
      if (uc2_flips[i].core_reset) fail($sformatf("halt: flip %0d ended in a core reset", i));
      if (uc2_flips[i].detect_cycle >= 0) begin
        fail($sformatf("halt: flip %0d raised %s", i, uc2_flips[i].detect_src.name()));
      end
    end
    if (core_resets_seen != halt_resets_before) begin
      fail($sformatf("halt: %0d core resets", core_resets_seen - halt_resets_before));
    end
  endtask

  task automatic halt_configure();
    if (!halt_owns(test_name)) return;
    halt_plan_of(test_name);
    flips_wanted = halt_plan.size();
    host_write(SafInjEnable, 32'h1);
  endtask

  task automatic halt_run(output bit handled);
    handled = halt_owns(test_name);
    if (handled) scenario_halt();
  endtask

  task automatic halt_finish();
    if (halt_owns(test_name)) halt_check();
  endtask
