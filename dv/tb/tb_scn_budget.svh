// Rollback budget, device reads held behind an interrupt entry, and a second edge over a rollback

  localparam logic [31:0] BudgetEvent = 32'hB0D6_0000;
  localparam logic [31:0] BudgetGoAddr = 32'h8000_0080;
  localparam int unsigned BudgetAttempts = 6;
  localparam int unsigned BudgetIrqRounds = 8;
  localparam int unsigned BudgetIrqSpacing = 7000;
  localparam int unsigned BudgetWatch = 60;

  // With +budget_dry every wait runs and nothing is planted, for the fault-free streams
  bit budget_dry;
  int unsigned budget_hits;
  int unsigned budget_wanted;
  int unsigned budget_rises;
  int unsigned budget_requests;
  bit budget_trace;
  longint budget_inject_at[$];
  longint budget_request_at[$];
  longint budget_commit_at[$];
  longint budget_rewind_at[$];
  longint budget_entry_at = -1;
  longint budget_main_entry_at[$];
  longint budget_handler_at[$];
  bit budget_in_handler;
  logic [31:0] budget_vcopy_detail = 32'h0004_0000;
  longint budget_hold_end = -1;
  longint budget_held_at[$];

  function automatic bit budget_owns(string name);
    return name inside {"budget_two", "budget_three", "budget_during", "budget_during_spent", "irq_fifo_hold",
                        "irq_again"};
  endfunction

  function automatic bit budget_irq_test(string name);
    return name inside {"irq_fifo_hold", "irq_again"};
  endfunction

  // A load waits in a router slot while the interrupt entry flag is set
  function automatic bit budget_load_held();
    logic flag_a = dut.u_epoch_unit.u_entry_open.copy_a_q;
    logic flag_b = dut.u_epoch_unit.u_entry_open.copy_b_q;
    logic flag_c = dut.u_epoch_unit.u_entry_open.copy_c_q;
    return ((flag_a & flag_b) | (flag_a & flag_c) | (flag_b & flag_c)) &&
           dut.u_epoch_unit.u_data_router.u_slot_valid.copy_a_q != '0;
  endfunction

  // Recovery events for the checks, and rollback requests into the model. ERR_VCOPY_PARITY comes
  // only from the planted verified-copy upsets, whose detail the round sets.
  task automatic budget_monitor();
    forever begin
      @(posedge clk);
      if (!rst_n || !por_done || !scoreboard.enable || core_reset) continue;
      if (dut.err_events[ERR_VCOPY_PARITY].valid) model.raise(ERR_VCOPY_PARITY, budget_vcopy_detail, '1, cycle);
      if (dut.rollback_req) begin
        budget_request_at.push_back(cycle);
        budget_requests++;
        model.rollback_requested(cycle);
      end
      if (dut.rewind.valid && dut.rewind.rollback) budget_rewind_at.push_back(cycle);
      if (dut.commit.valid) budget_commit_at.push_back(cycle);
      if (dut.main_out.retire.valid) begin
        if (dut.main_out.retire.cls == CLS_IRQ) begin
          budget_main_entry_at.push_back(cycle);
          budget_in_handler = 1'b1;
        end else if (budget_in_handler) begin
          budget_handler_at.push_back(cycle);
          budget_in_handler = 1'b0;
        end
      end

      if (budget_trace && budget_entry_at >= 0 && cycle <= budget_entry_at + 16) begin
        if (htrans == 2'b10) begin
          $display("budget: AHB %s of %08h at entry + %0d", hwrite ? "write" : "read", haddr, cycle - budget_entry_at);
        end
        if (dut.main_out.retire.valid) begin
          $display("budget: main core retires pc %08h at entry + %0d", dut.main_out.retire.pc, cycle - budget_entry_at);
        end
      end

      // Loads seen waiting at the gate while the entry waits for its release
      if (dut.vret.valid && dut.vret.cls == CLS_IRQ) begin
        budget_entry_at = cycle;
        budget_hold_end = -1;
      end
      if (budget_entry_at >= 0 && budget_hold_end < 0 &&
          (dut.commit.valid || (dut.rewind.valid && dut.rewind.rollback))) begin
        budget_hold_end = cycle;
      end
      if (budget_entry_at >= 0 && budget_hold_end < 0 && budget_load_held()) begin
        if (budget_held_at.size() == 0 || budget_held_at[$] < budget_entry_at) begin
          budget_held_at.push_back(cycle);
        end
      end
    end
  endtask

  // No device read may leave, to a device or to the replay log, while an interrupt entry verified
  // before it waits for the commit of its epoch. An entry is watched from its verification until
  // a commit covers it, a rollback's rewind undoes it or the core complex is reset. A read in
  // the commit's own cycle is after the entry has become final, and one in the rewind's own
  // cycle has left although the entry is undone. Entries verified before the first commit after
  // a reset are not watched, because without a checkpoint nothing can undo them.
  typedef struct {
    tag_t   tag;
    longint verified;
  } entry_hold_t;

  entry_hold_t entry_hold_open[$];
  bit entry_hold_ckpt;
  longint entry_hold_commit_at = -1;
  bit entry_hold_read_due;
  int unsigned entry_hold_entries;
  int unsigned entry_hold_undone;
  int unsigned entry_hold_reads;
  int unsigned entry_hold_first_reads;
  longint entry_hold_gap_min = -1;
  int unsigned entry_hold_violations;

  // A device read leaves this cycle: a core request taken by the register fabric or a device
  // read taken by the AHB manager goes to a device, and a response goes to the replay log
  function automatic void entry_hold_reads_leaving(output string to_device, output bit to_log);
    reg_req_t request = dut.u_epoch_unit.reg_req_o;
    to_device = "";
    if (request.valid && dut.u_epoch_unit.reg_ready_i && request.src == REG_SRC_CORE && !request.write) begin
      to_device = $sformatf("register read of %04h", request.addr);
    end else if (dut.ahb_req.valid && dut.ahb_ready && !dut.ahb_req.write &&
                 addr_region(dut.ahb_req.addr, itcm_bytes(Build), dtcm_bytes(Build)) == REGION_AHB_DEV) begin
      to_device = $sformatf("AHB read of %08h", dut.ahb_req.addr);
    end
    to_log = dut.u_epoch_unit.u_io_log.append;
  endfunction

  task automatic entry_hold_watch();
    forever begin
      string to_device;
      bit to_log;
      bit leaves;
      @(posedge clk);
      if (!rst_n || !por_done || !scoreboard.enable || core_reset || scoreboard.ckpt_off) begin
        entry_hold_open.delete();
        entry_hold_ckpt = 1'b0;
        entry_hold_read_due = 1'b0;
        continue;
      end

      if (dut.vret.valid && dut.vret.cls == CLS_IRQ && entry_hold_ckpt) begin
        entry_hold_open.push_back('{tag: dut.vret.tag, verified: cycle});
        entry_hold_entries++;
        entry_hold_read_due = 1'b0;
      end
      if (dut.commit.valid) begin
        entry_hold_ckpt = 1'b1;
        while (entry_hold_open.size() > 0 && scoreboard.covered(entry_hold_open[0].tag, dut.commit.tag)) begin
          void'(entry_hold_open.pop_front());
          entry_hold_commit_at = cycle;
          entry_hold_read_due = entry_hold_open.size() == 0;
        end
      end

      entry_hold_reads_leaving(to_device, to_log);
      leaves = to_device != "" || to_log;
      if (to_device != "") entry_hold_reads++;
      if (leaves && entry_hold_open.size() > 0) begin
        entry_hold_violations++;
        fail($sformatf("%s at cycle %0d, %0d cycles after the interrupt entry of tag %0d was verified and before its epoch committed",
                       to_device != "" ? to_device : "replay-log append", cycle, cycle - entry_hold_open[0].verified,
                       entry_hold_open[0].tag));
      end else if (leaves && entry_hold_read_due) begin
        entry_hold_read_due = 1'b0;
        entry_hold_first_reads++;
        if (entry_hold_gap_min < 0 || cycle - entry_hold_commit_at < entry_hold_gap_min) begin
          entry_hold_gap_min = cycle - entry_hold_commit_at;
        end
      end

      if (dut.rewind.valid && dut.rewind.rollback) begin
        entry_hold_undone += entry_hold_open.size();
        entry_hold_open.delete();
        entry_hold_read_due = 1'b0;
      end
    end
  endtask

  // The event is raised in the cycle the write completes
  task automatic budget_fire(logic [31:0] detail);
    host_write(SafInjEvent, detail);
    budget_inject_at.push_back(cycle);
    model.raise(ERR_INJECT, detail, '1, cycle);
  endtask

  // First entry of a list at or after a cycle, or -1
  function automatic longint budget_first_after(longint list[$], longint since);
    foreach (list[i]) if (list[i] >= since) return list[i];
    return -1;
  endfunction

  function automatic bit budget_commit_between(longint first, longint last);
    foreach (budget_commit_at[i]) if (budget_commit_at[i] > first && budget_commit_at[i] <= last) return 1'b1;
    return 1'b0;
  endfunction

  // The restart that ends the rollback requested at or after since
  task automatic budget_wait_restart(longint since, output longint restart);
    longint limit = cycle + CornerWaitLimit;
    restart = -1;
    while (restart < 0 && cycle < limit) begin
      @(posedge clk);
      if (corner_phase == CORNER_REEXECUTION && corner_restart > since) restart = corner_restart;
    end
    if (restart < 0) fail("no restart after the rollback");
  endtask

  task automatic budget_count_hit(bit hit, string what);
    budget_wanted++;
    if (hit) budget_hits++;
    else fail($sformatf("case not reached: %s", what));
  endtask

  // Into a control step, with a checkpoint and the budget whole
  task automatic budget_settle();
    wait_irq_entry();
    corner_settle(3);
    repeat (200) @(posedge clk);
  endtask

  // Rollback-class events at the start of each re-execution: before its first commit, the
  // first two are rolled back and a third fails the rollback
  task automatic budget_chain(int unsigned errors, output bit hit);
    longint restart = -1;
    longint last_event;
    hit = 1'b1;
    budget_settle();
    for (int unsigned k = 0; k < errors; k++) begin
      budget_fire(BudgetEvent + 32'h100 * budget_wanted + k);
      last_event = budget_inject_at[$];
      if (k > 0) begin
        bit before_commit = last_event > restart && !budget_commit_between(restart, last_event);
        $display("budget: event %0d at cycle %0d, %0d cycles after the restart, %0s", k, last_event,
                 last_event - restart, before_commit ? "before the first commit" : "after a commit");
        hit &= before_commit;
      end
      if (k + 1 < errors) begin
        corner_wait_rollback_req(last_event);
        budget_wait_restart(last_event, restart);
      end
    end
  endtask

  task automatic budget_two();
    for (int attempt = 0; attempt < BudgetAttempts && budget_hits == 0; attempt++) begin
      bit hit;
      budget_chain(2, hit);
      if (hit) budget_count_hit(1'b1, "two rollback-class events before a commit");
      corner_wait_phase(CORNER_RUN);
    end
    if (budget_hits == 0) budget_count_hit(1'b0, "two rollback-class events before a commit");
  endtask

  task automatic budget_three();
    for (int attempt = 0; attempt < BudgetAttempts && budget_hits == 0; attempt++) begin
      bit hit;
      int unsigned resets_before = core_resets_seen;
      budget_chain(3, hit);
      if (hit) begin
        budget_count_hit(1'b1, "three rollback-class events before a commit");
        wait (core_reset_fall.size() == resets_before + 1);
      end else begin
        corner_wait_phase(CORNER_RUN);
      end
    end
    if (budget_hits == 0) budget_count_hit(1'b0, "three rollback-class events before a commit");
  endtask

  // The second event lands between the rollback request and the restart
  task automatic budget_during();
    for (int attempt = 0; attempt < BudgetAttempts && budget_hits == 0; attempt++) begin
      longint request;
      longint restart;
      longint second;
      longint next_request;
      budget_settle();
      budget_fire(BudgetEvent + 32'h100 * attempt);
      corner_wait_rollback_req(budget_inject_at[$]);
      request = corner_rollback_req;
      budget_fire(BudgetEvent + 32'h100 * attempt + 1);
      second = budget_inject_at[$];
      budget_wait_restart(request, restart);
      corner_wait_phase(CORNER_RUN);
      next_request = budget_first_after(budget_request_at, request + 1);
      $display("budget_during %0d: request %0d, second event %0d, restart %0d, next request %0d", attempt,
               request, second, restart, next_request);
      if (second >= request && second < restart) begin
        budget_count_hit(1'b1, "rollback-class event during a rollback");
        if (next_request < 0) fail("no rollback followed the event during the rollback");
        else if (next_request < restart) fail("the pending rollback was not requested after the running one ended");
      end
    end
    if (budget_hits == 0) budget_count_hit(1'b0, "rollback-class event during a rollback");
  endtask

  // A third event during the pending rollback finds the budget spent
  task automatic budget_during_spent();
    for (int attempt = 0; attempt < BudgetAttempts && budget_hits == 0; attempt++) begin
      longint first_request;
      longint pending_request;
      longint third;
      longint rewind;
      int unsigned requests_before;
      int unsigned resets_before = core_resets_seen;
      budget_settle();
      budget_fire(BudgetEvent + 32'h100 * attempt);
      corner_wait_rollback_req(budget_inject_at[$]);
      first_request = corner_rollback_req;
      requests_before = budget_requests;
      budget_fire(BudgetEvent + 32'h100 * attempt + 1);
      while (budget_requests == requests_before && cycle < first_request + CornerWaitLimit) @(posedge clk);
      pending_request = corner_rollback_req;
      budget_fire(BudgetEvent + 32'h100 * attempt + 2);
      third = budget_inject_at[$];
      rewind = budget_first_after(budget_rewind_at, pending_request);
      $display("budget_during_spent %0d: requests %0d and %0d, third event %0d, rewind %0d", attempt,
               first_request, pending_request, third, rewind);
      if (pending_request > first_request && third >= pending_request && core_resets_seen == resets_before) begin
        budget_count_hit(1'b1, "rollback-class event during the pending rollback");
        wait (core_reset_fall.size() == resets_before + 1);
      end else begin
        corner_wait_phase(CORNER_RUN);
      end
    end
    if (budget_hits == 0) budget_count_hit(1'b0, "rollback-class event during the pending rollback");
  endtask

  task automatic budget_pulse();
    irq[0] <= 1'b1;
    repeat (2) @(posedge clk);
    irq[0] <= 1'b0;
    budget_rises++;
  endtask

  // An entry is undone in one of two ways. The hold flag is set in all three copies as the main
  // core retires the entry, which is reported at once, or (large build, every other undone round) a check bit of
  // a CSR word of the verified copy is flipped just after the entry has written it, which holds
  // the commit due two cycles later and is reported then. The CSR word is one the walker does
  // not reach before that commit. With again set a second rise of the source reaches the VIC
  // two cycles after the entry is verified.
  int unsigned budget_waits_reached;

  // The count words are encoded afresh at every count step, which would heal the flip before
  // the commit, so the flip goes into a word above them
  localparam int unsigned BudgetFirstStoredWord = 2;

  function automatic int unsigned budget_far_csr_word();
    int unsigned walk = 32'(dut.u_recovery_unit.u_checkpoint.walk_q);
    for (int unsigned word = BudgetFirstStoredWord; word < CornerCsrWords; word++) begin
      if ((CornerEntryCsr0 + word + CornerEntries - walk) % CornerEntries >= 12) return word;
    end
    return BudgetFirstStoredWord;
  endfunction

  task automatic budget_irq_rounds(bit again);
    wait_ahb_write(MarkerAddr, 32'h1);
    for (int round = 0; round < BudgetIrqRounds; round++) begin
      bit undo = round % 2 == 0 && !budget_dry;
      bit by_parity = undo && Build == BUILD_LARGE && round % 4 == 2;
      int unsigned word = 0;
      longint main_entry;
      longint verified;
      longint rewind;
      longint commit;
      longint handler;
      longint held;
      corner_settle(2);
      repeat (BudgetIrqSpacing) @(posedge clk);
      fork
        budget_pulse();
      join_none
      do @(posedge clk); while (!(dut.main_out.retire.valid && dut.main_out.retire.cls == CLS_IRQ));
      main_entry = cycle;
      if (undo && !by_parity) begin
        budget_vcopy_detail = 32'h0004_0000;
        @(negedge clk);
        vcopy_set_flag();
        #1;
      end
      while (!(dut.vret.valid && dut.vret.cls == CLS_IRQ)) @(posedge clk);
      verified = cycle;
      if (again) begin
        irq[0] <= 1'b1;
        fork
          begin
            repeat (3) @(posedge clk);
            irq[0] <= 1'b0;
            budget_rises++;
          end
        join_none
      end
      if (by_parity) begin
        @(negedge clk);
        word = budget_far_csr_word();
        budget_vcopy_detail = 32'h0001_0000 | (CornerEntryCsr0 + word);
        dut.u_recovery_unit.u_checkpoint.vcopy_q.csr_check[word][0] = ~dut.u_recovery_unit.u_checkpoint.vcopy_q.csr_check[word][0];
        #1;
      end
      repeat (BudgetWatch) @(posedge clk);
      rewind = budget_first_after(budget_rewind_at, verified);
      commit = budget_first_after(budget_commit_at, verified);
      handler = budget_first_after(budget_handler_at, main_entry + 1);
      held = budget_first_after(budget_held_at, verified);
      $display("budget %s %0d: %0s, entry retired %0d, verified %0d, first handler retire %0d, load held %0d, commit %0d, rollback rewind %0d",
               test_name, round, !undo ? "no upset" : by_parity ? $sformatf("CSR word %0d check bit", word) : "hold flag",
               main_entry, verified, handler, held, commit, rewind);
      if (undo) begin
        bit undone = rewind >= verified && (commit < 0 || commit > rewind);
        if (again) begin
          // The second rise reaches the VIC before the rewind
          budget_count_hit(undone && rewind >= verified + 4, "second rise before the rollback undoes the entry");
        end else begin
          budget_count_hit(undone, "entry undone by the rollback");
          // The handler's load came to the gate before the rewind: either the handler's first
          // instruction retired, so the pop behind it had issued, or a load was seen waiting
          // in the router while the entry flag was set
          if (undone && ((handler > 0 && handler < rewind) || (held >= 0 && held < rewind))) begin
            budget_waits_reached++;
          end
        end
      end
      corner_wait_phase(CORNER_RUN);
    end
    if (!again && !budget_dry) begin
      $display("MEASURE %s: the handler's load reached the gate before the rewind in %0d rounds", test_name,
               budget_waits_reached);
    end
    repeat (BudgetIrqSpacing) @(posedge clk);
    ahb.poke(BudgetGoAddr, 32'h1);
  endtask

  task automatic budget_configure();
    if (!budget_owns(test_name)) return;
    budget_dry = $test$plusargs("budget_dry");
    budget_trace = $test$plusargs("budget_trace");
    model.track_requests = 1'b1;
    if (!budget_irq_test(test_name)) begin
      host_write(SafInjEnable, 32'h1);
      set_class(ERR_INJECT, int'(ECLS_ROLLBACK));
    end
  endtask

  task automatic budget_run(output bit handled);
    string wheel_path;
    string ahb_path;
    handled = budget_owns(test_name);
    if (!handled) return;
    if (!budget_dry) begin
      if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
        uc2_read_golden(wheel_path, ahb_path);
      end else begin
        fail("no fault-free wheel and AHB streams to compare with");
      end
    end
    fork
      budget_monitor();
      entry_hold_watch();
    join_none
    if (budget_irq_test(test_name)) begin
      budget_irq_rounds(test_name == "irq_again");
      return;
    end
    fork
      run_fixed_sensors();
    join_none
    if (budget_dry) return;
    case (test_name)
      "budget_two": budget_two();
      "budget_three": budget_three();
      "budget_during": budget_during();
      "budget_during_spent": budget_during_spent();
      default: ;
    endcase
  endtask

  task automatic budget_finish();
    log_entry_t entries[$];
    string path;
    bit reboots;
    if (!budget_owns(test_name)) return;
    // The last release's frames are still on the wheel lines
    repeat (6000) @(posedge clk);
    reboots = test_name inside {"budget_three", "budget_during_spent"} && !budget_dry;
    $display("MEASURE %s: %0d of %0d cases reached, %0d rollback requests, %0d rollbacks and %0d core resets predicted, %0d core resets",
             test_name, budget_hits, budget_wanted, budget_requests, model.rollbacks, model.core_resets,
             core_resets_seen);
    if ($value$plusargs("stream_out=%s", path)) write_stream(path);
    if ($value$plusargs("ahb_out=%s", path)) uc2_write_ahb(path);
    if (!budget_dry && budget_wanted == 0) fail("the program ended before any case was tried");
    if (budget_requests != model.rollbacks) begin
      fail($sformatf("%0d rollback requests, the model predicts %0d", budget_requests, model.rollbacks));
    end
    if (core_resets_seen != model.core_resets) begin
      fail($sformatf("%0d core resets, the model predicts %0d", core_resets_seen, model.core_resets));
    end
    if (model.rollback_pending) fail("the model holds a pending rollback that was never requested");
    if (reboots && model.core_resets != 1) fail("the model predicts no core reset for the third event");
    if (!reboots && !budget_dry && uc2_have_golden) begin
      string seen = uc2_difference(1'b1);
      if (seen != "") fail($sformatf("streams differ from the fault-free run: %s", seen));
    end
    if (!reboots) check_wheel_streams();
    $display("MEASURE %s: %0d interrupt entries watched until their commit, %0d undone, %0d device reads, %0d of them the first after a committed entry (at least %0d cycles after the commit), %0d before the commit",
             test_name, entry_hold_entries, entry_hold_undone, entry_hold_reads, entry_hold_first_reads,
             entry_hold_gap_min, entry_hold_violations);
    if (test_name == "irq_fifo_hold" && (entry_hold_entries == 0 || entry_hold_first_reads == 0)) begin
      fail("no interrupt entry followed by a device read was watched");
    end
    if (budget_irq_test(test_name)) begin
      $display("MEASURE %s: %0d rises, handler ran %0d times, %0d FIFO pops", test_name, budget_rises,
               ahb_word(ReportAddr), ahb.fifo_pops);
      if (ahb_word(ReportAddr) != budget_rises) begin
        fail($sformatf("handler ran %0d times for %0d rises", ahb_word(ReportAddr), budget_rises));
      end
      if (ahb.fifo_pops != ahb_word(ReportAddr)) begin
        fail($sformatf("FIFO popped %0d times by %0d handler runs", ahb.fifo_pops, ahb_word(ReportAddr)));
      end
    end
    check_fault_log(entries);
    check_counter(SysRollbacks, model.rollbacks, "SYS.ROLLBACKS");
    check_counter(SysCoreResets, model.core_resets, "SYS.CORE_RESETS");
  endtask
