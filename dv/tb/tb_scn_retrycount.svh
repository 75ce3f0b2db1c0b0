// Retry count across a rollback, and flags on instructions that also fault

  int unsigned flags_seen;
  tag_t flag_tags[$];
  int unsigned flagged_traps;

  // Residue flags from the lockstep, and flagged trap retires of the core that holds the flip.
  // A thread of these tests alone, since a static process would shift the random streams of
  // every other test.
  task automatic watch_flags();
    forever begin
      @(posedge clk);
      if (rst_n && por_done && !core_reset) begin
        retire_t flagged;
        if (dut.flag.valid) begin
          flags_seen++;
          flag_tags.push_back(dut.flag.tag);
        end
        flagged = (flip_target == InjCoreChecker) ? dut.checker_out.retire : dut.main_out.retire;
        if (flagged.valid && flagged.res_err && flagged.cls == CLS_TRAP) flagged_traps++;
      end
    end
  endtask

  task automatic retrycount_configure();
    case (test_name)
      "retry_count", "flag_fault": host_write(SafInjEnable, 32'h1);
      default: ;
    endcase
  endtask

  task automatic retrycount_run(output bit handled);
    handled = 1'b1;
    if (test_name inside {"retry_count", "flag_fault"}) begin
      fork
        watch_flags();
      join_none
    end
    case (test_name)
      "retry_count": scenario_retry_count();
      "flag_fault": scenario_flag_fault();
      default: handled = 1'b0;
    endcase
  endtask

  // The program's only division is flagged three times: two retries, then the retry limit and a
  // rollback. One more flag after the rollback must be retried again.
  task automatic scenario_retry_count();
    host_write(SafInjSel, inj_sel(InjCoreMain, int'(INJ_DIV), 5, 0));
    model.stuck_fault = 1'b1;
    for (int k = 0; k < 3; k++) begin
      host_write(SafInjFire, 32'h1);
      if (k < 2) model.inject_result();
      wait (flags_seen == k + 1);
    end

    wait (rollbacks_seen == 1);
    model.stuck_fault = 1'b0;
    host_write(SafInjFire, 32'h1);
    model.inject_result();
    wait (flags_seen == 4);
  endtask

  // Bit 23 of a loop's base register moves the address out of every region, so the flagged
  // store or load also faults. Bit 30 moves it to AHB memory instead.
  localparam int unsigned StoreBase = 18;
  localparam int unsigned LoadBase = 20;

  task automatic scenario_flag_fault();
    bit load_loop = $test$plusargs("flip_load");
    int unsigned bit_index = 23;
    void'($value$plusargs("flip_bit=%d", bit_index));
    // Under Verilator a wait on a function call never wakes. We poll at the falling edge,
    // because a poll at the rising edge would race the AHB model's record of the write.
    while (ahb_write_index(MarkerAddr, load_loop ? 32'h2 : 32'h1) < 0) @(negedge clk);
    repeat (500) @(posedge clk);
    fire_injection(inj_sel(flip_target, int'(INJ_REGFILE), bit_index, load_loop ? LoadBase : StoreBase));
    model.inject_result();
  endtask

  task automatic retrycount_finish();
    log_entry_t entries[$];
    case (test_name)
      "retry_count": begin
        $display("MEASURE retry_count: %0d flags, %0d retries, %0d rollbacks, %0d core resets",
                 flags_seen, model.retries, rollbacks_seen, core_resets_seen);
        if (flags_seen != 4) fail($sformatf("%0d flags seen, 4 planted", flags_seen));
        foreach (flag_tags[i]) begin
          if (flag_tags[i] != flag_tags[0]) begin
            fail($sformatf("flag %0d on tag %0d, the first on tag %0d", i, flag_tags[i], flag_tags[0]));
          end
        end
        if (model.retries != 3 || model.rollbacks != 1) begin
          fail($sformatf("the model counts %0d retries and %0d rollbacks, the test plants 3 and 1",
                         model.retries, model.rollbacks));
        end
        if (rollbacks_seen != model.rollbacks) fail("rollbacks differ from the model");
        if (core_resets_seen != model.core_resets) fail("core resets differ from the model");
        if (model.pending_injections != 0) begin
          fail($sformatf("%0d flips were never retried", model.pending_injections));
        end
        check_counter(SysRollbacks, model.rollbacks, "SYS.ROLLBACKS");
        check_fault_log(entries);
      end
      "flag_fault": begin
        $display("MEASURE flag_fault: %0d flags, %0d flagged traps, %0d retries, %0d rollbacks",
                 flags_seen, flagged_traps, model.retries, rollbacks_seen);
        if (flags_seen == 0) fail("the upset base register raised no residue flag");
        if (flagged_traps == 0 && !$test$plusargs("flip_bit")) fail("the upset base address did not fault");
        if (model.pending_injections != 0) fail("the flip was never retried");
        if (model.unmatched_retries != 0) fail("retry without a planted flip");
        if (rollbacks_seen != 0 || core_resets_seen != 0) fail("the flagged store was not retried in place");
        check_counter(SysRetries, model.retries, "SYS.RETRIES");
        check_counter(SysRollbacks, 0, "SYS.ROLLBACKS");
        check_fault_log(entries);
      end
      default: ;
    endcase
  endtask
