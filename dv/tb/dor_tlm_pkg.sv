// Transaction-level model of retry, rollback and escalation, for the top-level fault tests
package dor_tlm_pkg;
  import dor_pkg::*;

  typedef enum int {
    LADDER_RUN,
    LADDER_ROLLBACK,
    LADDER_DRAIN,
    LADDER_HOLD,
    LADDER_SAFE
  } ladder_e;

  // One fault-log entry as predicted or as read back over the APB
  typedef struct {
    err_src_e    src;
    err_class_e  cls;
    logic [31:0] detail;
    logic [31:0] detail_mask;   // bits of detail that the prediction fixes
    bit          detail_bad;    // detail failed its parity on the way to the log
    logic [31:0] stamp;
    int unsigned seq;
    bit          stamp_known;   // the prediction fixes the timestamp
    bit          seq_known;     // the prediction fixes the sequence number
    bit [2:0]    double_error;  // word 3: source, detail and class word with a double error
    bit          any_double;    // word 0 bit 14, as read
  } log_entry_t;

  // Rollback-fail detail bits. FailNoCommit is the spent rollback budget.
  localparam logic [31:0] FailNoCkpt = 32'h1;
  localparam logic [31:0] FailNoCommit = 32'h2;
  localparam logic [31:0] FailTimeout = 32'h4;
  localparam logic [31:0] FailCauses = FailNoCkpt | FailNoCommit | FailTimeout;

  // Rollbacks to one checkpoint before a rollback-class error fails
  localparam int unsigned RollbackBudget = 2;

  // Cycles from the edge that samples an error to safe_mode_o, with one cycle of slack for the
  // register stage that feeds the safety manager
  localparam int unsigned SafeLatencyMin = 1;
  localparam int unsigned SafeLatencyMax = 4;

  localparam int unsigned FlagsPerRetryLimit = 3;

  // Entries of the fault log, the newest of which it keeps
  localparam int unsigned LogDepth = 64;

  function automatic string source_name(err_src_e src);
    return src.name();
  endfunction

  // Units of the triplication reports, in the bit order of SYS.TMR_STUCK
  localparam int unsigned TmrUnits = 10;

  typedef enum int unsigned {
    UNIT_MAIN = 0,
    UNIT_CHECKER = 1,
    UNIT_RECOVERY = 2,
    UNIT_EPOCH = 3,
    UNIT_ITCM = 4,
    UNIT_DTCM = 5,
    UNIT_BUS = 6,
    UNIT_SENSOR = 7,
    UNIT_ACTUATOR = 8,
    UNIT_SAFETY = 9
  } report_unit_e;

  typedef logic [TmrUnits-1:0] tmr_units_t;

  // SYS.TMR_CORRECTIONS, SYS.TMR_STUCK and the ERR_TMR_STUCK details from the unit bits of each
  // cycle. A unit bit is high in every cycle in which the copies of one of the unit's
  // triplicated registers differ.
  class dor_tmr_model;
    tmr_units_t  stuck = '0;
    tmr_units_t  last = '0;
    tmr_units_t  before_last = '0;
    int unsigned corrections;
    tmr_units_t  events[$];

    // One cycle. A rise counts unless the unit's TMR_STUCK bit is already set, and a unit high
    // in two of the last three cycles sets its bit. Returns the bits this cycle sets, which are
    // the detail of its ERR_TMR_STUCK, or zero when it raises none.
    function automatic tmr_units_t step(tmr_units_t high);
      tmr_units_t rise = high & ~last;
      tmr_units_t twice = (high & last) | (high & before_last) | (last & before_last);
      tmr_units_t newly = twice & ~stuck;
      corrections += $countones(rise & ~stuck);
      stuck |= newly;
      before_last = last;
      last = high;
      if (newly != '0) events.push_back(newly);
      return newly;
    endfunction

    // Write of TMR_STUCK: every one clears its bit
    function automatic void clear(tmr_units_t bits);
      stuck &= ~bits;
    endfunction

    function automatic void power_on_reset();
      stuck = '0;
      last = '0;
      before_last = '0;
      corrections = 0;
      events.delete();
    endfunction
  endclass

  class dor_recovery_model;
    // Configuration, as the test writes it into the SAFETY and SYS blocks
    err_class_e  source_class[NumErrSrc];
    longint unsigned reboot_window = 64'h0100_0000;
    bit          ckpt_enable = 1'b1;
    bit          stuck_fault;        // the flip comes back on every re-execution
    bit          safe_store_drop;    // released stores still wait when safe mode is entered

    // Ladder state
    ladder_e     state = LADDER_RUN;
    bit          ckpt_valid;
    int unsigned rollback_count;     // rollbacks since the last commit in the running state
    bit          rollback_pending;   // a rollback-class error arrived during a rollback
    int unsigned requests_due;       // ordered rollbacks whose rollback_req_o is still to come
    int unsigned rewinds_due;        // requested rollbacks whose rewind is still to come
    bit          commit_since_rollback = 1'b1;   // rollback count is 0
    // With track_requests set the test reports every rollback_req_o, and the pending rollback
    // is counted at its request as the ladder counts it. Otherwise it is counted at its rewind,
    // which misjudges an error that lands between that request and that rewind.
    bit          track_requests;
    realtime     rollback_error_time = -1;
    realtime     rollback_order_time = -1;
    realtime     commit_time = -1;
    int unsigned count_before_commit;
    bit          window_open;
    longint unsigned window_end;
    bit          enable_pending;     // checkpointing switched on, first commit not yet seen
    bit          ckpt_on = 1'b1;     // the epoch unit's mode, set by the last switching commit
    realtime     switch_time = -1;   // the last commit that applied the enable, and what it changed
    bit          valid_before_switch;
    bit          pending_before_switch;
    bit          on_before_switch;

    // Interrupt rule. With irq_rule set, an interrupt entry must not be taken while a retry
    // count is held for an unverified instruction or while the rollback budget is in use, so
    // the commit that clears the budget is the program's own.
    bit          irq_rule;
    bit          budget_rewound;     // a rollback has rewound since the budget was last whole
    bit          masked_entry_open;  // an entry taken against the rule, not yet committed
    tag_t        masked_entry_tag;
    int unsigned irq_entries;
    int unsigned irq_entries_masked;

    // With predict_seq set, every event reaches the log and entry n since power-on has sequence
    // number n. Residue flags and lost events leave that to the log itself.
    bit          predict_seq;

    // Predictions and counts
    log_entry_t  expected[$];
    int unsigned retries;
    int unsigned rollbacks;
    int unsigned core_resets;
    int unsigned retry_limits;
    int unsigned wait_limits;         // retries whose wait for idle loads ran out
    int unsigned restore_limits;      // rollbacks whose wait for idle loads ran out
    int unsigned safe_entries;
    longint unsigned safe_cycle;      // cycle of the event that entered safe mode
    int unsigned flags_by_tag[int unsigned];
    bit          hard_tags[int unsigned];
    int unsigned pending_injections;
    int unsigned unmatched_retries;
    int unsigned sys_retries;         // SYS.RETRIES as the flag stream predicts it
    int unsigned flags_since_clear[int unsigned];
    string       errors[$];
    string       steps[$];            // ladder steps in the order the model takes them
    dor_tmr_model tmr = new();

    function new();
      foreach (source_class[s]) source_class[s] = err_min_class(err_src_e'(s));
    endfunction

    function automatic void error(string text);
      errors.push_back(text);
    endfunction

    function automatic void step(string text);
      steps.push_back(text);
    endfunction

    // Tags wrap, so a tag is at or after another when it lies less than half the tag space on
    function automatic bit tag_at_or_after(tag_t tag, tag_t first);
      tag_t distance = tag - first;
      return !distance[TagW-1];
    endfunction

    // CLASS[s] write: raised above the minimum, never below it, values above safe are safe
    function automatic void set_class(err_src_e src, int unsigned value);
      err_class_e floor_class = err_min_class(src);
      if (value > int'(ECLS_SAFE)) source_class[src] = ECLS_SAFE;
      else if (value < int'(floor_class)) source_class[src] = floor_class;
      else source_class[src] = err_class_e'(value);
    endfunction

    function automatic void expect_entry(err_src_e src, logic [31:0] detail,
                                         logic [31:0] detail_mask);
      log_entry_t entry;
      entry.src = src;
      entry.cls = source_class[src];
      entry.detail = detail;
      entry.detail_mask = detail_mask;
      entry.detail_bad = 1'b0;
      entry.seq = expected.size() % (1 << 16);
      entry.seq_known = predict_seq;
      entry.stamp_known = 1'b0;
      entry.double_error = '0;
      entry.any_double = 1'b0;
      expected.push_back(entry);
    endfunction

    // Timestamp of predicted entry index, from the cycle the event arrived
    function automatic void expect_stamp(int unsigned index, logic [31:0] stamp);
      expected[index].stamp = stamp;
      expected[index].stamp_known = 1'b1;
    endfunction

    // Two flips planted in word (0 source, 1 detail, 2 class) of predicted entry index. The
    // entry reads with that word's flag and word 0 bit 14, and the fields of that word are not
    // compared. A detail word with a double error also reads as a bad detail.
    function automatic void expect_double_error(int unsigned index, int unsigned word);
      expected[index].double_error[word] = 1'b1;
      if (word == 1) begin
        expected[index].detail_mask = '0;
        expected[index].detail_bad = 1'b1;
      end
    endfunction

    // The drop count is taken when the reset request rises, so an entry from HOLD adds none
    function automatic void enter_safe(longint unsigned cycle);
      if (state != LADDER_SAFE && state != LADDER_HOLD && safe_store_drop) begin
        expect_entry(ERR_STORE_DROP, '0, '0);
      end
      if (state != LADDER_SAFE) begin
        state = LADDER_SAFE;
        safe_entries++;
        safe_cycle = cycle;
        step("safe mode");
      end
    endfunction

    // An error event reaches the safety manager
    function automatic void raise(err_src_e src, logic [31:0] detail, logic [31:0] detail_mask,
                                  longint unsigned cycle);
      err_class_e cls = source_class[src];
      expect_entry(src, detail, detail_mask);
      if (cls >= ECLS_ROLLBACK) step($sformatf("%s detail %08h", src.name(), detail & detail_mask));
      unique case (cls)
        ECLS_LOG, ECLS_RETRY: ;
        // Two rollbacks to one checkpoint. An error during a rollback waits for its end.
        ECLS_ROLLBACK: begin
          bit budget_left;
          // A commit in the cycle the ladder takes the error leaves the count alone. The model
          // knows the ladder's cycle only as the cycle in which both reach it.
          if (commit_time == $realtime) begin
            rollback_count = count_before_commit;
            commit_since_rollback = rollback_count == 0;
            budget_rewound = rollback_count > 0;
          end
          // Nor does such a commit switch checkpointing, so the ladder judges the valid flag it had
          if (switch_time == $realtime) begin
            ckpt_valid = valid_before_switch;
            enable_pending = pending_before_switch;
            ckpt_on = on_before_switch;
            switch_time = -1;
          end
          rollback_error_time = $realtime;
          budget_left = rollback_count < RollbackBudget;
          if (state == LADDER_RUN) begin
            if (ckpt_valid && budget_left && !enable_pending) begin
              state = LADDER_ROLLBACK;
              rollback_order_time = $realtime;
              rollbacks++;
              rollback_count++;
              requests_due++;
              rewinds_due++;
              commit_since_rollback = 1'b0;
              step($sformatf("rollback %0d", rollback_count));
            end else begin
              raise(ERR_ROLLBACK_FAIL, (ckpt_valid && !enable_pending ? 32'h0 : FailNoCkpt) |
                    (budget_left ? 32'h0 : FailNoCommit),
                    FailCauses, cycle);
            end
          end else if (state == LADDER_ROLLBACK) begin
            // Events of one cycle cost one rollback
            if (rollback_order_time != $realtime) begin
              if (budget_left) begin
                rollback_pending = 1'b1;
              end else begin
                rollback_pending = 1'b0;
                raise(ERR_ROLLBACK_FAIL, FailNoCommit, FailCauses, cycle);
              end
            end
          end
        end
        ECLS_RESET: begin
          rollback_pending = 1'b0;
          if (state inside {LADDER_DRAIN, LADDER_HOLD}) enter_safe(cycle);
          else if (state == LADDER_SAFE) ;
          else if (window_open && cycle < window_end) enter_safe(cycle);
          else begin
            state = LADDER_DRAIN;
            core_resets++;
            step("core reset");
          end
        end
        ECLS_SAFE: begin
          rollback_pending = 1'b0;
          enter_safe(cycle);
        end
        default: error($sformatf("class %0d of %s out of range", cls, source_name(src)));
      endcase
    endfunction

    // The triplication reports of one cycle. A stuck copy raises ERR_TMR_STUCK with the units
    // whose TMR_STUCK bit it sets.
    function automatic void tmr_cycle(tmr_units_t high, longint unsigned cycle);
      tmr_units_t newly = tmr.step(high);
      if (newly != '0) raise(ERR_TMR_STUCK, 32'(newly), '1, cycle);
    endfunction

    // A rollback-class source injected directly, for example a comparator flip
    function automatic void lockstep_mismatch(longint unsigned cycle);
      raise(ERR_LOCKSTEP, '0, '0, cycle);
    endfunction

    // A flip planted in a core result: one residue flag and one retry are expected
    function automatic void inject_result();
      pending_injections++;
    endfunction

    // A retry seen on the rewind stream. Two retries of one instruction are the most there can
    // be: with a stuck fault the third execution is flagged again, and that flag is the hard
    // fault, which is never retried.
    function automatic void retry(tag_t tag, longint unsigned cycle);
      int unsigned key = int'(tag);
      if (state inside {LADDER_HOLD, LADDER_SAFE}) return;
      retries++;
      step($sformatf("retry of tag %0d", key));
      if (pending_injections > 0) pending_injections--;
      else if (!stuck_fault) unmatched_retries++;
      expect_entry(ERR_RESIDUE, '0, '0);
      if (!flags_by_tag.exists(key)) flags_by_tag[key] = 0;
      flags_by_tag[key]++;
      if (flags_by_tag[key] >= FlagsPerRetryLimit) begin
        error($sformatf("instruction with tag %0d retried a third time", key));
      end else if (stuck_fault && flags_by_tag[key] == FlagsPerRetryLimit - 1) begin
        retry_limits++;
        hard_tags[key] = 1'b1;
        raise(ERR_RETRY_LIMIT, '0, '0, cycle);
      end
    endfunction

    // Loads that hold the retry's and the rollback's wait for idle loads: TCM loads and device
    // loads (register fabric and AHB devices) that passed their gate. A load from AHB memory
    // never holds either wait, because the rewind voids it and drops its answer.
    function automatic bit load_holds_wait(region_e region);
      return region inside {REGION_ITCM, REGION_DTCM, REGION_DEV, REGION_AHB_DEV};
    endfunction

    // End of a flag's wait for idle loads, 16 cycles from the flush. open holds the region of
    // every load issued before the flag and not answered by then. A load that holds the wait
    // makes it run out: the flag is logged and the wait ends in ERR_RETRY_LIMIT, with no retry.
    function automatic bit retry_wait_end(region_e open[$], longint unsigned cycle);
      region_e holding[$] = open.find with (load_holds_wait(item));
      if (holding.size() == 0 || state inside {LADDER_HOLD, LADDER_SAFE}) return 1'b0;
      wait_limits++;
      step($sformatf("retry wait runs out on a %s load", holding[0].name()));
      expect_entry(ERR_RESIDUE, '0, '0);
      raise(ERR_RETRY_LIMIT, '0, '0, cycle);
      return 1'b1;
    endfunction

    // End of a rollback's WAIT, 255 cycles plus five data phases of AHB_TIMEOUT from the request
    // (the testbench times it), with the loads issued before the
    // request and not answered by then. A load that holds it makes the rollback restore nothing
    // and report ERR_CKPT_RESTORE with all ones as detail, a reset-class error.
    function automatic bit restore_wait_end(region_e open[$], longint unsigned cycle);
      region_e holding[$] = open.find with (load_holds_wait(item));
      if (holding.size() == 0) return 1'b0;
      restore_limits++;
      step($sformatf("rollback wait runs out on a %s load", holding[0].name()));
      raise(ERR_CKPT_RESTORE, '1, '1, cycle);
      return 1'b1;
    endfunction

    // A data phase that times out. The AHB manager raises ERR_AHB_TIMEOUT with its address, also
    // for a read that a rewind made dead, whose answer the data router drops without an event.
    function automatic void ahb_timeout(logic [31:0] addr, longint unsigned cycle);
      raise(ERR_AHB_TIMEOUT, addr, '1, cycle);
    endfunction

    // A residue flag. SYS.RETRIES counts the retries that flags start: the first and second flag
    // of an instruction since it was last verified or rolled back, never the third, which is the
    // hard fault. Only tests that feed the flag stream read sys_retries.
    function automatic void flag(tag_t tag);
      int unsigned key = int'(tag);
      if (state inside {LADDER_HOLD, LADDER_SAFE}) return;
      if (!flags_since_clear.exists(key)) flags_since_clear[key] = 0;
      flags_since_clear[key]++;
      if (flags_since_clear[key] < FlagsPerRetryLimit) sys_retries++;
    endfunction

    function automatic void verified(tag_t tag);
      flags_by_tag.delete(int'(tag));
      hard_tags.delete(int'(tag));
      flags_since_clear.delete(int'(tag));
    endfunction

    // rollback_req_o, for tests that set track_requests. A request the model did not order
    // itself must be the pending rollback, which the ladder asks for as the previous one ends.
    function automatic void rollback_requested(longint unsigned cycle);
      if (state != LADDER_ROLLBACK) begin
        error($sformatf("rollback request at cycle %0d that the model did not order", cycle));
      end else if (requests_due > 0) begin
        requests_due--;
      end else if (rollback_pending) begin
        start_pending();
      end else begin
        error($sformatf("second rollback request at cycle %0d with none pending", cycle));
      end
    endfunction

    function automatic void start_pending();
      rollback_pending = 1'b0;
      rollbacks++;
      rollback_count++;
      rewinds_due++;
      step($sformatf("rollback %0d (pending)", rollback_count));
    endfunction

    // A rollback clears the flag counts, as the retry controller does, so the instruction that
    // reached the limit is retried again after it
    function automatic void rollback_seen(longint unsigned cycle);
      if (!track_requests) begin
        requests_due = 0;
        if (rewinds_due == 0 && rollback_pending && state == LADDER_ROLLBACK) start_pending();
      end
      if (state != LADDER_ROLLBACK) begin
        error($sformatf("rollback on the rewind stream at cycle %0d that the model did not order", cycle));
      end else if (rewinds_due > 0) begin
        rewinds_due--;
      end else begin
        error($sformatf("second rollback on the rewind stream at cycle %0d with none pending", cycle));
      end
      flags_by_tag.delete();
      hard_tags.delete();
      flags_since_clear.delete();
      budget_rewound = 1'b1;
    endfunction

    // The first verified retire after a rollback. The ladder runs again from the rollback's end,
    // so while a rollback is pending or requested the model stays in ROLLBACK.
    function automatic void restarted();
      if (state == LADDER_ROLLBACK && !rollback_pending && requests_due == 0 && rewinds_due == 0) begin
        state = LADDER_RUN;
      end
    endfunction

    // Commits during a rollback belong to the discarded epochs. Under the interrupt rule the
    // commit of an entry taken against it leaves the budget alone, because the rule leaves no
    // such entry to commit. The epoch unit applies the checkpoint enable only at a commit outside
    // a rollback, so from the ladder's cycle of a rollback-class error until the rollback ends a
    // commit keeps the mode and the valid flag, and the first commit after it applies the enable.
    function automatic void commit(tag_t tag);
      if (state == LADDER_ROLLBACK || rollback_error_time == $realtime) return;
      switch_time = $realtime;
      valid_before_switch = ckpt_valid;
      pending_before_switch = enable_pending;
      on_before_switch = ckpt_on;
      ckpt_on = ckpt_enable;
      ckpt_valid = ckpt_enable;
      if (ckpt_enable) enable_pending = 1'b0;

      if (state != LADDER_RUN) return;
      if (masked_entry_open && tag_at_or_after(tag, masked_entry_tag)) begin
        masked_entry_open = 1'b0;
      end else begin
        commit_time = $realtime;
        count_before_commit = rollback_count;
        rollback_count = 0;
        commit_since_rollback = 1'b1;
        budget_rewound = 1'b0;
      end
    endfunction

    // Why the VIC holds its request off for an entry with this tag, or "" if it may present it.
    // A retry count masks from the retry's rewind, although the rule masks from the flag: an
    // entry verified in between is older than the flagged instruction. The budget masks from
    // the rollback's rewind, because entries verified before it are undone by it.
    function automatic string irq_mask_reason(tag_t tag);
      foreach (flags_by_tag[key]) begin
        if (tag_at_or_after(tag, tag_t'(key))) return $sformatf("retry count held for tag %0d", key);
      end
      if (budget_rewound && (state == LADDER_ROLLBACK || rollback_count > 0)) begin
        return $sformatf("rollback budget in use (count %0d)", rollback_count);
      end
      return "";
    endfunction

    // A verified interrupt entry, reported before its retire goes to verified()
    function automatic void irq_entry(tag_t tag, longint unsigned cycle);
      string reason;
      irq_entries++;
      if (!irq_rule) return;
      reason = irq_mask_reason(tag);
      if (reason == "") return;
      irq_entries_masked++;
      masked_entry_open = 1'b1;
      masked_entry_tag = tag;
      step($sformatf("interrupt entry of tag %0d against the rule", tag));
      if (irq_entries_masked <= 4) begin
        error($sformatf("interrupt entry of tag %0d verified at cycle %0d while the VIC must hold it off: %s",
                        tag, cycle, reason));
      end
    endfunction

    function automatic void set_ckpt_enable(bit enable);
      if (enable && !ckpt_enable) enable_pending = 1'b1;
      ckpt_enable = enable;
    endfunction

    // The reset request rises after the drain: stores left then are dropped and logged
    function automatic void drain_end(bit dropped);
      if (state != LADDER_DRAIN) return;
      if (dropped) expect_entry(ERR_STORE_DROP, '0, '0);
      state = LADDER_HOLD;
      step("drain ends, hold");
    endfunction

    // core_reset_o falls: the core complex reboots and the reboot window opens
    function automatic void core_reset_released(longint unsigned cycle);
      if (state == LADDER_SAFE) error("core reset released in safe mode");
      state = LADDER_RUN;
      step("reboot");
      ckpt_valid = 1'b0;
      rollback_count = 0;
      budget_rewound = 1'b0;
      masked_entry_open = 1'b0;
      rollback_pending = 1'b0;
      requests_due = 0;
      rewinds_due = 0;
      commit_since_rollback = 1'b1;
      enable_pending = 1'b0;
      window_open = reboot_window != 0;
      window_end = cycle + reboot_window;
      flags_by_tag.delete();
      hard_tags.delete();
      pending_injections = 0;
    endfunction

    function automatic void power_on_reset();
      state = LADDER_RUN;
      ckpt_valid = 1'b0;
      rollback_count = 0;
      budget_rewound = 1'b0;
      masked_entry_open = 1'b0;
      rollback_pending = 1'b0;
      requests_due = 0;
      rewinds_due = 0;
      commit_since_rollback = 1'b1;
      window_open = 1'b0;
      enable_pending = 1'b0;
      ckpt_on = 1'b1;
      switch_time = -1;
      flags_by_tag.delete();
      hard_tags.delete();
      pending_injections = 0;
      expected.delete();
      tmr.power_on_reset();
      foreach (source_class[s]) source_class[s] = err_min_class(err_src_e'(s));
    endfunction

    // Entries that the model fixes exactly, in order; residue flags are counted instead
    function automatic void significant(ref log_entry_t entries[$], output log_entry_t kept[$],
                                        output int unsigned residues);
      kept.delete();
      residues = 0;
      foreach (entries[i]) begin
        if (entries[i].src == ERR_RESIDUE && !entries[i].double_error[0]) residues++;
        else kept.push_back(entries[i]);
      end
    endfunction

    // Compare the log read back with the prediction. lost is LOG_LOST, which excuses missing
    // residue entries only.
    function automatic int unsigned compare_log(log_entry_t seen[$], int unsigned lost);
      log_entry_t want[$];
      log_entry_t got[$];
      int unsigned want_residues;
      int unsigned got_residues;
      int unsigned mismatches = 0;
      log_entry_t newest[$] = expected;
      while (newest.size() > LogDepth) void'(newest.pop_front());
      significant(newest, want, want_residues);
      significant(seen, got, got_residues);
      if (got.size() != want.size()) begin
        error($sformatf("fault log holds %0d entries besides residue flags, the model predicts %0d",
                        got.size(), want.size()));
        mismatches++;
      end
      for (int i = 0; i < want.size() && i < got.size(); i++) begin
        bit source_trusted = !want[i].double_error[0];
        bit class_trusted = !want[i].double_error[2];
        // Four-state compares, so an entry read back as X never passes
        if ((source_trusted && got[i].src !== want[i].src) ||
            (source_trusted && want[i].seq_known && got[i].seq != want[i].seq) ||
            (class_trusted && got[i].cls !== want[i].cls) ||
            (class_trusted && want[i].stamp_known && got[i].stamp !== want[i].stamp) ||
            ((got[i].detail ^ want[i].detail) & want[i].detail_mask) !== '0 ||
            got[i].detail_bad !== want[i].detail_bad ||
            got[i].double_error != want[i].double_error ||
            got[i].any_double != (want[i].double_error != '0)) begin
          error($sformatf("fault log entry %0d: %s class %0d seq %0d detail %08h bad %0b time %08h double %03b/%0b, predicted %s class %0d seq %0d%s detail %08h/%08h bad %0b time %08h%s double %03b",
                          i, source_name(got[i].src), got[i].cls, got[i].seq, got[i].detail,
                          got[i].detail_bad, got[i].stamp, got[i].double_error, got[i].any_double,
                          source_name(want[i].src), want[i].cls, want[i].seq,
                          want[i].seq_known ? "" : " (any)", want[i].detail, want[i].detail_mask,
                          want[i].detail_bad, want[i].stamp, want[i].stamp_known ? "" : " (any)",
                          want[i].double_error));
          mismatches++;
        end
      end
      // Residue flags are counted, not matched, and none is predicted with a bad detail
      foreach (seen[i]) begin
        if (seen[i].src == ERR_RESIDUE && seen[i].detail_bad && !seen[i].double_error[0]) begin
          error($sformatf("fault log residue flag at %08h marks its detail bad", seen[i].detail));
          mismatches++;
        end
      end
      // The third flag on one instruction may be logged as a residue flag as well
      if (got_residues + lost < want_residues || got_residues > want_residues + retry_limits) begin
        error($sformatf("fault log holds %0d residue flags (%0d lost), the model predicts %0d to %0d",
                        got_residues, lost, want_residues, want_residues + retry_limits));
        mismatches++;
      end
      foreach (seen[i]) begin
        if (seen[i].src == ERR_RESIDUE && !seen[i].double_error[0] &&
            seen[i].cls != source_class[ERR_RESIDUE]) begin
          error($sformatf("residue flag logged with class %0d", seen[i].cls));
          mismatches++;
        end
      end
      return mismatches;
    endfunction

    function automatic void report();
      $display("model: %0d retries, %0d retry limits, %0d retry waits and %0d rollback waits expired, %0d rollbacks, %0d core resets, %0d safe-mode entries, %0d log entries predicted",
               retries, retry_limits, wait_limits, restore_limits, rollbacks, core_resets, safe_entries,
               expected.size());
      if (irq_rule) begin
        $display("model: %0d interrupt entries verified, %0d of them against the interrupt rule",
                 irq_entries, irq_entries_masked);
      end
    endfunction

    // The ladder steps and the predicted log
    function automatic void report_prediction();
      foreach (steps[i]) $display("model step %0d: %s", i, steps[i]);
      foreach (expected[i]) begin
        $display("model log %2d: %s class %0d detail %08h mask %08h", i, expected[i].src.name(),
                 expected[i].cls, expected[i].detail, expected[i].detail_mask);
      end
    endfunction

  endclass

endpackage
