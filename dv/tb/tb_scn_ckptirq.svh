// Checkpointing switched off by an epoch commit that falls inside a rollback, and the control
// tick after it (review row R10-1)

  // The program ckpt_off_irq runs eleven trials. Each switches checkpointing off through
  // SYS.CKPT_CTRL, and the commit of the second epoch after the store (the trial's commit) is the
  // first that could take the new value. The first trial is dry and gives the delay from the tick
  // entry that starts the trial to that commit, which stays the same from trial to trial within a
  // cycle. Every other trial raises ERR_INJECT, of rollback class here, so that the ladder takes
  // it a set number of cycles before that commit (CkptIrqDeltas, 0 for the ladder's own cycle).
  // The second trial lies well before the commit and gives the delay from the host write to the
  // rollback request, which places the later trials. Because the commit can land a cycle off the
  // plan, the last offsets are tried twice, and each trial is judged by where its commit really
  // fell. A trial that ends in a core reset does not stop the plan, because the rebooted program
  // starts its trials again.
  //
  // A trial's commit in the ladder's cycle or inside the rollback keeps checkpointing on, and the
  // first commit after the rollback switches it off. That commit also ends the rollback budget.
  localparam int unsigned CkptIrqTrials = 11;
  localparam int CkptIrqDeltas[CkptIrqTrials] = '{0, -12, -4, -3, -3, -2, -2, -1, -1, 0, 0};
  // After the last trial the run goes on for longer than that limit
  localparam int unsigned CkptIrqTail = 2200;
  localparam logic [31:0] CkptIrqEvent = 32'hC4A0_0000;

  // The tick comes every PERIOD cycles (the program's 2,000). It reaches irq_o one edge after
  // its pulse, and the sleeping core enters once its pipeline is empty and its wfi is verified.
  // Allowing 24 cycles for that, a tick entry must be verified at most PERIOD + 24 cycles after
  // the trial's last recovery event, since the mask holds nothing back once that has ended.
  localparam int unsigned CkptIrqPeriod = 2000;
  localparam int unsigned CkptIrqEntryCycles = 24;
  // Once the commit after the rollback has ended the budget, no replay entry, retry count or
  // budget remains, so the VIC's mask must be low within a few cycles of that commit
  localparam int unsigned CkptIrqMaskCycles = 4;

  // The program's four AHB stores behind the switching commit
  localparam logic [31:0] CkptIrqStoreBase = 32'h4000_0300;
  localparam int unsigned CkptIrqStores = 4;

  typedef struct {
    longint off_at;        // SYS.CKPT_CTRL.ENABLE seen low
    longint start_tick;    // the tick entry verified before it
    longint write_at;      // host write of INJ_EVENT started
    longint ladder_at;     // the cycle in which the ladder takes the event
    longint commit_at;     // the trial's commit, the first after the register fall, at the safety manager
    longint switch_at;     // the commit that switched checkpointing off
    longint valid_fall;    // ckpt_valid_i seen low after it
    longint request_at;    // rollback request
    longint done_at;       // rollback done
    longint rewind_at;     // rollback rewind
    longint tick_at;       // first tick entry verified after the trial's last recovery event
    longint mask_low_at;   // first cycle with the mask low once the valid flag has fallen
    longint reset_at;      // a core reset during the trial
    int     stores;        // AHB writes of the program's four stores
    logic [31:0] status;   // SAFETY.STATUS read once the trial has settled
  } ckptirq_trial_t;

  ckptirq_trial_t ckptirq[CkptIrqTrials];
  int ckptirq_current = -1;
  longint ckptirq_commits[$];
  longint ckptirq_ticks[$];
  longint ckptirq_delay = -1;     // starting tick entry to the trial's commit, from the dry trial
  longint ckptirq_latency = -1;   // host write to rollback request, from the second trial
  int unsigned ckptirq_ladder_hits;
  int unsigned ckptirq_rollback_hits;
  bit ckptirq_plan_done;

  function automatic bit ckptirq_owns(string name);
    return name == "ckpt_off_irq";
  endfunction

  task automatic ckptirq_configure();
    if (!ckptirq_owns(test_name)) return;
    ends_by_testbench = 1'b1;
    // A trial whose rollback never runs ends in a core reset, and the reboot window would turn
    // the next such reset into safe mode
    host_write(SafRebootWindow, 32'h0);
    model.reboot_window = 0;
    host_write(SafInjEnable, 32'h1);
    set_class(ERR_INJECT, int'(ECLS_ROLLBACK));
    foreach (ckptirq[k]) begin
      ckptirq[k] = '{default: -1};
      ckptirq[k].status = '0;
      ckptirq[k].stores = 0;
    end
  endtask

  function automatic longint ckptirq_first_after(longint list[$], longint since);
    foreach (list[i]) if (list[i] >= since) return list[i];
    return -1;
  endfunction

  // The scoreboard treats verified instructions as final while the model's epoch unit has
  // checkpointing off. The model switches at the first commit outside a rollback and hears a
  // cycle's commit and ladder events by its end, so the scoreboard follows at the falling edge
  // after it, ahead of the next verified retire.
  task automatic ckptirq_follow_model();
    forever begin
      @(negedge clk);
      scoreboard.ckpt_off = !model.ckpt_on;
    end
  endtask

  // The ladder takes an event in the cycle after its arrival and judges it by the checkpoint's
  // valid flag of that cycle, before a commit of the same cycle. The model is told in the middle
  // of that cycle, ahead of the commit, which it hears at the cycle's end.
  task automatic ckptirq_raise(int k);
    @(negedge clk);
    ckptirq[k].ladder_at = cycle;
    model.raise(ERR_INJECT, CkptIrqEvent + k, '1, cycle);
  endtask

  // Events of each trial as the safety manager sees them
  task automatic ckptirq_monitor();
    logic enable_q = 1'b1;
    logic valid_q = 1'b0;
    logic reset_q = 1'b0;
    forever begin
      @(posedge clk);
      if (core_reset && !reset_q && ckptirq_current >= 0 && ckptirq[ckptirq_current].reset_at < 0) begin
        ckptirq[ckptirq_current].reset_at = cycle;
      end
      reset_q = core_reset;
      if (ckptirq_current >= 0 && htrans == 2'b10 && hready && hwrite &&
          haddr[31:4] == CkptIrqStoreBase[31:4]) begin
        ckptirq[ckptirq_current].stores++;
      end
      if (!rst_n || !por_done || !scoreboard.enable || core_reset) continue;
      begin
        logic enable = dut.u_periph.u_sys_regs.sys_cfg_o.ckpt_enable;
        logic valid = dut.u_periph.u_safety_unit.ckpt_valid_i;
        int k;
        if (enable_q && !enable) begin
          model.set_ckpt_enable(1'b0);
          if (ckptirq_current + 1 < CkptIrqTrials) begin
            ckptirq_current++;
            ckptirq[ckptirq_current].off_at = cycle;
            if (ckptirq_ticks.size() > 0) ckptirq[ckptirq_current].start_tick = ckptirq_ticks[$];
          end
        end
        if (!enable_q && enable) begin
          model.set_ckpt_enable(1'b1);
        end
        enable_q = enable;
        k = ckptirq_current;
        if (k >= 0 && dut.u_periph.u_safety_unit.u_collect.arrive[ERR_INJECT]) begin
          fork
            ckptirq_raise(k);
          join_none
        end
        if (dut.u_periph.u_safety_unit.commit_i.valid) begin
          ckptirq_commits.push_back(cycle);
          if (k >= 0 && ckptirq[k].commit_at < 0 && cycle > ckptirq[k].off_at) begin
            ckptirq[k].commit_at = cycle;
            if (k == 0 && ckptirq[k].start_tick >= 0) ckptirq_delay = cycle - ckptirq[k].start_tick;
          end
        end
        if (dut.vret.valid && dut.vret.cls == CLS_IRQ && dut.vret.irq_id == 0) ckptirq_ticks.push_back(cycle);
        if (k >= 0) begin
          if (ckptirq[k].write_at >= 0 && ckptirq[k].request_at < 0 &&
              dut.u_periph.u_safety_unit.rollback_req_o) begin
            ckptirq[k].request_at = cycle;
          end
          if (ckptirq[k].request_at >= 0 && ckptirq[k].done_at < 0 &&
              dut.u_periph.u_safety_unit.rollback_done_i) begin
            ckptirq[k].done_at = cycle;
          end
          if (ckptirq[k].request_at >= 0 && ckptirq[k].rewind_at < 0 && dut.rewind.valid &&
              dut.rewind.rollback) begin
            ckptirq[k].rewind_at = cycle;
          end
          // The switching commit is the last one up to the fall of the checkpoint's valid flag
          if (valid_q && !valid && ckptirq[k].valid_fall < 0) begin
            ckptirq[k].valid_fall = cycle;
            if (ckptirq_commits.size() > 0 && ckptirq_commits[$] > ckptirq[k].off_at) begin
              ckptirq[k].switch_at = ckptirq_commits[$];
            end
          end
          if (ckptirq[k].switch_at >= 0 && ckptirq[k].mask_low_at < 0 && !dut.u_periph.u_vic.mask_i) begin
            ckptirq[k].mask_low_at = cycle;
          end
        end
        valid_q = valid;
      end
    end
  endtask

  // The trial's last recovery event: its commit, the end of its rollback or the switching commit
  function automatic longint ckptirq_settled(int k);
    longint last = ckptirq[k].commit_at;
    if (ckptirq[k].done_at > last) last = ckptirq[k].done_at;
    if (ckptirq[k].switch_at > last) last = ckptirq[k].switch_at;
    return last;
  endfunction

  task automatic ckptirq_drive();
    for (int k = 0; k < CkptIrqTrials; k++) begin
      longint start;
      logic [31:0] status;
      while (ckptirq_current < k) @(posedge clk);
      if (k > 0) begin
        longint latency = (ckptirq_latency >= 0) ? ckptirq_latency : 6;
        if (ckptirq_delay < 0) begin
          fail("the dry trial gave no commit");
          ckptirq_plan_done = 1'b1;
          return;
        end
        // Planned request: one cycle after the ladder takes the event at commit + delta
        start = ckptirq[k].start_tick + ckptirq_delay + CkptIrqDeltas[k] + 1 - latency;
        if (start <= cycle) begin
          fail($sformatf("trial %0d: the host write would start at cycle %0d, already past", k, start));
          ckptirq_plan_done = 1'b1;
          return;
        end
        while (cycle < start) @(posedge clk);
        ckptirq[k].write_at = cycle;
        host_write(SafInjEvent, CkptIrqEvent + k);
        while (ckptirq[k].request_at < 0 && cycle < ckptirq[k].write_at + 100) @(posedge clk);
        if (k == 1 && ckptirq[k].request_at >= 0) ckptirq_latency = ckptirq[k].request_at - ckptirq[k].write_at;
        while (ckptirq[k].request_at >= 0 && ckptirq[k].done_at < 0 &&
               cycle < ckptirq[k].request_at + 100) @(posedge clk);
      end
      while (ckptirq[k].valid_fall < 0 && cycle < ckptirq[k].off_at + 4000) @(posedge clk);

      // The switching commit ends the rollback count, and nothing commits after it until the
      // program switches checkpointing on again after the next tick
      while (cycle < ckptirq_settled(k) + 8) @(posedge clk);
      host_read(SafStatus, status);
      ckptirq[k].status = status;

      while (ckptirq[k].tick_at < 0 && cycle < ckptirq_settled(k) + 2 * CkptIrqPeriod) begin
        @(posedge clk);
        ckptirq[k].tick_at = ckptirq_first_after(ckptirq_ticks, ckptirq_settled(k) + 1);
      end
    end
    ckptirq_plan_done = 1'b1;
  endtask

  // The run ends with the program, or a while after the last trial of the plan
  task automatic ckptirq_end();
    fork
      wait (ahb.mailbox_written);
      begin
        wait (ckptirq_plan_done);
        repeat (CkptIrqTail) @(posedge clk);
      end
    join_any
    disable fork;
    run_done = 1'b1;
  endtask

  task automatic ckptirq_run(output bit handled);
    handled = ckptirq_owns(test_name);
    if (!handled) return;
    fork
      ckptirq_monitor();
      ckptirq_follow_model();
      ckptirq_drive();
      ckptirq_end();
    join_none
  endtask

  task automatic ckptirq_finish();
    log_entry_t entries[$];
    if (!ckptirq_owns(test_name)) return;
    $display("ckpt_off_irq: the trial's commit %0d cycles after the starting tick entry, rollback request %0d cycles after the host write",
             ckptirq_delay, ckptirq_latency);
    for (int k = 0; k < CkptIrqTrials; k++) begin
      ckptirq_trial_t t = ckptirq[k];
      longint settled = ckptirq_settled(k);
      longint ladder = t.ladder_at;
      string kind;
      bit hit;
      bit late;
      if (t.off_at < 0) begin
        fail($sformatf("trial %0d: checkpointing was never switched off", k));
        continue;
      end
      if (k == 0) kind = "dry";
      else if (ladder < 0) kind = "no event";
      else if (t.commit_at < 0) kind = "no commit";
      else if (t.commit_at == ladder) kind = "commit in the ladder's cycle";
      else if (t.commit_at < ladder) kind = "commit before the ladder's cycle";
      else if (t.request_at < 0) kind = "no rollback";
      else if (t.done_at >= 0 && t.commit_at > t.done_at) kind = "commit after the rollback";
      else kind = "commit during the rollback";
      hit = kind inside {"commit in the ladder's cycle", "commit during the rollback"};
      late = kind == "commit before the ladder's cycle";
      $display("ckpt_off_irq trial %0d (planned %0d): tick entry %0d, register fall %0d, write %0d, ladder %0d, request %0d, commit %0d, rewind %0d, done %0d, switching commit %0d, valid low %0d, reset %0d, next tick +%0d, mask low +%0d, STATUS %03h, %0d AHB writes: %s",
               k, CkptIrqDeltas[k], t.start_tick, t.off_at, t.write_at, ladder, t.request_at, t.commit_at,
               t.rewind_at, t.done_at, t.switch_at, t.valid_fall, t.reset_at, t.tick_at < 0 ? -1 : t.tick_at - settled,
               t.mask_low_at < 0 ? -1 : t.mask_low_at - t.switch_at, t.status, t.stores, kind);
      if (t.stores != CkptIrqStores) begin
        fail($sformatf("trial %0d (%s): the program's %0d AHB stores were written %0d times", k, kind,
                       CkptIrqStores, t.stores));
      end
      if (kind == "commit in the ladder's cycle") ckptirq_ladder_hits++;
      if (kind == "commit during the rollback") ckptirq_rollback_hits++;
      if (k > 0 && !late && t.request_at < 0) fail($sformatf("trial %0d: no rollback requested", k));
      if (t.request_at >= 0 && t.request_at != ladder + 1) begin
        fail($sformatf("trial %0d: rollback request %0d cycles after the ladder's cycle, not one", k,
                       t.request_at - ladder));
      end

      // Checkpointing was already off when the ladder took the event: the rollback is refused
      // and the core reset that follows is the model's to predict
      if (late) begin
        $display("ckpt_off_irq trial %0d: the ladder took the event after the trial's commit, core reset %0s",
                 k, t.reset_at >= 0 ? $sformatf("%0d cycles after the ladder's cycle", t.reset_at - ladder) : "not seen");
        continue;
      end
      if (t.request_at >= 0 && t.done_at < 0) begin
        $display("MEASURE ckpt_off_irq: trial %0d (%s, planned %0d): rollback requested at cycle %0d and never done, core reset %0s",
                 k, kind, CkptIrqDeltas[k], t.request_at,
                 t.reset_at >= 0 ? $sformatf("%0d cycles after the request", t.reset_at - t.request_at) : "not seen");
        fail($sformatf("trial %0d: rollback requested at cycle %0d and never done", k, t.request_at));
        continue;
      end
      if (t.tick_at < 0 || t.tick_at > settled + CkptIrqPeriod + CkptIrqEntryCycles) begin
        fail($sformatf("trial %0d: no tick entry within %0d cycles of the trial's last recovery event at %0d",
                       k, CkptIrqPeriod + CkptIrqEntryCycles, settled));
      end
      if (t.reset_at >= 0) fail($sformatf("trial %0d: core reset at cycle %0d", k, t.reset_at));
      if (hit) begin
        $display("MEASURE ckpt_off_irq: trial %0d hit (%s, planned %0d, commit %0d cycles after the ladder's cycle), switching commit %0d cycles after the rollback's end, tick entry %0d cycles after the switching commit, mask low %0d cycles after it",
                 k, kind, CkptIrqDeltas[k], t.commit_at - ladder, t.switch_at - t.done_at,
                 t.tick_at - t.switch_at, t.mask_low_at - t.switch_at);
        if (t.valid_fall >= 0 && t.valid_fall <= t.done_at) begin
          fail($sformatf("trial %0d: checkpoint's valid flag low at cycle %0d, before the rollback's end at %0d",
                         k, t.valid_fall, t.done_at));
        end
        if (t.switch_at < 0 || t.switch_at <= t.done_at) begin
          fail($sformatf("trial %0d: checkpointing not switched off by a commit after the rollback", k));
        end
        if (t.mask_low_at < 0 || t.mask_low_at > t.switch_at + CkptIrqMaskCycles) begin
          fail($sformatf("trial %0d: interrupt mask still high %0d cycles after the switching commit", k,
                         CkptIrqMaskCycles));
        end
        if (t.status[3]) fail($sformatf("trial %0d: STATUS.AWAIT high after the switching commit", k));
      end
    end
    $display("MEASURE ckpt_off_irq: of %0d injected trials %0d landed the commit in the ladder's cycle and %0d during the rollback",
             CkptIrqTrials - 1, ckptirq_ladder_hits, ckptirq_rollback_hits);
    if (ckptirq_ladder_hits == 0) fail("case not reached: no trial's commit fell in the ladder's cycle");
    if (ckptirq_rollback_hits == 0) fail("case not reached: no trial's commit fell during the rollback");
    if (core_resets_seen != model.core_resets) begin
      fail($sformatf("%0d core resets, the model predicts %0d", core_resets_seen, model.core_resets));
    end
    check_fault_log(entries);
    check_counter(SysRollbacks, model.rollbacks, "SYS.ROLLBACKS");
    check_counter(SysCoreResets, model.core_resets, "SYS.CORE_RESETS");
  endtask
