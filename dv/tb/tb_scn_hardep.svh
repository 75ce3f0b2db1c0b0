// Directed upsets of the epoch unit's triplicated registers, during the short control law

  // One upset: unit and register as the flop list names them after triplication, the bit, the
  // same register and bit before triplication, and the time as in the replay tests. The older
  // name lets the same test run on a design without the copies, where it must fail.
  typedef struct {
    string       unit;
    string       flop;
    int unsigned bit_index;
    string       plain;
    int unsigned plain_bit;
    int unsigned step;
    int unsigned offset;
  } hardep_flip_t;

  localparam int unsigned HardepMetaW = $bits(dor_epoch_pkg::sb_meta_t);

  hardep_flip_t hardep_plan[$];
  int unsigned hardep_resets_before;
  int unsigned hardep_rollbacks_before;

  function automatic bit hardep_owns(string name);
    return name inside {"hardep_outstanding", "hardep_open_first", "hardep_sb_head",
                        "hardep_sb_err_valid", "hardep_sb_tag", "hardep_ahb_rd",
                        "hardep_ctrl_all", "hardep_ctrl_order", "hardep_sb_flags",
                        "hardep_sb_lookup",
                        "hardep_issue_queue", "hardep_issue_hold"};
  endfunction

  // The sweeps flip one copy of every register of a module, one register a step. The program
  // has twelve steps, so the store buffer and the issue stage take two sweeps each.
  function automatic void hardep_sweep(string unit, string prefix, string names[$],
                                       string plain[$]);
    string copies[3] = '{"copy_a_q", "copy_b_q", "copy_c_q"};
    foreach (names[i]) begin
      hardep_plan.push_back('{unit, $sformatf("%s%s.%s", prefix, names[i], copies[i % 3]), 0,
                              plain[i], 0, 1 + i % 11, 60 + 41 * i});
    end
  endfunction

  function automatic void hardep_plan_of(string name);
    hardep_plan = {};
    case (name)
      "hardep_outstanding": begin
        hardep_plan = '{'{"epoch_ctrl", "u_outstanding.copy_a_q", 2, "outstanding_q", 2, 3, 150}};
      end
      "hardep_open_first": begin
        hardep_plan = '{'{"epoch_ctrl", "u_open_first.copy_b_q", 9, "open_first_q", 9, 4, 200}};
      end
      "hardep_sb_head": begin
        hardep_plan = '{'{"store_buffer", "u_head.copy_c_q", 1, "head_q", 1, 4, 300}};
      end
      // The valid bit is the top bit of the error event before triplication
      "hardep_sb_err_valid": begin
        hardep_plan = '{'{"store_buffer", "u_err_commit_valid.copy_a_q", 0, "err_commit_o",
                          $bits(err_event_t) - 1, 3, 100}};
      end
      // One copy of the top tag bit of the youngest store, after the last load of the step and
      // before its epoch commits. Without the vote the store is never released and the program
      // stops. The builds differ in the entry and the time.
      "hardep_sb_tag": begin
        if (Build == BUILD_LARGE) begin
          hardep_plan = '{'{"store_buffer", "g_entry[3].u_meta.copy_a_q", TagW - 1, "meta_q",
                            3 * HardepMetaW + TagW - 1, 3, 463}};
        end else begin
          hardep_plan = '{'{"store_buffer", "g_entry[1].u_meta.copy_b_q", TagW - 1, "meta_q",
                            HardepMetaW + TagW - 1, 3, 398}};
        end
      end
      "hardep_ahb_rd": begin
        hardep_plan = '{'{"data_router", "u_issue.u_ahb_rd.copy_b_q", 2, "u_issue.ahb_rd_q", 2, 4,
                          300}};
      end
      "hardep_ctrl_all": begin
        hardep_sweep("epoch_ctrl", "", '{"u_mode", "u_ckpt_valid", "u_count", "u_open_first",
                                         "u_last_retired", "u_verify_next", "u_verified_any",
                                         "u_outstanding", "u_closed", "u_closed_count", "u_defer"},
                     '{"mode_q", "ckpt_valid_q", "count_q", "open_first_q", "last_retired_q",
                       "verify_next_q", "verified_any_q", "outstanding_q", "closed_q",
                       "closed_count_q", "defer_q"});
      end
      "hardep_ctrl_order": begin
        hardep_sweep("epoch_ctrl", "", '{"u_order_stop", "u_order_valid"}, '{"order_stop_q", ""});
      end
      "hardep_sb_flags": begin
        hardep_sweep("store_buffer", "", '{"u_valid", "u_retired", "u_released", "u_bad", "u_head",
                                           "u_tail", "u_commit_tag"},
                     '{"valid_q", "retired_q", "released_q", "bad_q", "head_q", "tail_q",
                       "commit_tag_q"});
      end
      "hardep_sb_lookup": begin
        hardep_sweep("store_buffer", "", '{"u_ostage_valid", "u_lk_valid", "u_lk_hit", "u_lk_idx",
                                           "g_entry[5].u_meta", "u_err_commit_valid",
                                           "u_err_uncommit_valid"},
                     '{"ostage_valid_q", "lk_valid_q", "lk_hit_q", "lk_idx_q", "", "", ""});
      end
      "hardep_issue_queue": begin
        hardep_sweep("data_router", "u_issue.", '{"u_ahb_rd", "u_ahb_wr", "g_ahb_fifo[0].u_entry",
                                                  "g_ahb_fifo[1].u_entry", "g_ahb_fifo[2].u_entry",
                                                  "g_ahb_fifo[3].u_entry"},
                     '{"u_issue.ahb_rd_q", "u_issue.ahb_wr_q", "", "", "", ""});
      end
      "hardep_issue_hold": begin
        hardep_sweep("data_router", "u_issue.", '{"u_reg_hold_drain", "u_ahb_hold_drain",
                                                  "u_issue_hold", "u_issue_hold_slot", "u_reg_pend",
                                                  "u_reg_pend_slot"},
                     '{"u_issue.reg_hold_drain_q", "u_issue.ahb_hold_drain_q",
                       "u_issue.issue_hold_q", "u_issue.issue_hold_slot_q", "u_issue.reg_pend_q",
                       "u_issue.reg_pend_slot_q"});
      end
      default: ;
    endcase
  endfunction

  // Large build: the replay scenario plants the flips through the flop list. A register that
  // is not in the list under its triplicated name is looked up under its older name.
  task automatic hardep_run_large();
    replay_plan = {};
    foreach (hardep_plan[i]) begin
      hardep_flip_t flip = hardep_plan[i];
      replay_flip_t candidate = '{flip.unit, flip.flop, flip.bit_index, flip.step, flip.offset};
      int unsigned bit_number;
      bit found;
      replay_find(candidate, bit_number, found);
      if (!found && flip.plain != "") begin
        candidate = '{flip.unit, flip.plain, flip.plain_bit, flip.step, flip.offset};
        replay_find(candidate, bit_number, found);
        if (found) begin
          $display("hardep: %s is not in the flop list, flipping %s bit %0d instead", flip.flop,
                   flip.plain, flip.plain_bit);
        end
      end
      replay_plan.push_back(candidate);
    end
    scenario_replay();
  endtask

  // Small build: the flop list covers the large build only, so the copies are forced here
  logic [FlipWordW-1:0] hardep_word;

`define HARDEP_FLIP(PATH, NAME) \
      NAME: begin \
        hardep_word = FlipWordW'(PATH) ^ (FlipWordW'(1) << bit_index); \
        force PATH = hardep_word; \
        #1ps; \
        release PATH; \
        found = 1'b1; \
      end

  task automatic hardep_force(string unit, string flop, int unsigned bit_index, output bit found);
    found = 1'b0;
`ifdef DOR_BUILD_SMALL
    case ({unit, ".", flop})
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_mode.copy_a_q, "epoch_ctrl.u_mode.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_ckpt_valid.copy_b_q,
                   "epoch_ctrl.u_ckpt_valid.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_count.copy_c_q, "epoch_ctrl.u_count.copy_c_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_open_first.copy_a_q,
                   "epoch_ctrl.u_open_first.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_open_first.copy_b_q,
                   "epoch_ctrl.u_open_first.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_last_retired.copy_b_q,
                   "epoch_ctrl.u_last_retired.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_verify_next.copy_c_q,
                   "epoch_ctrl.u_verify_next.copy_c_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_verified_any.copy_a_q,
                   "epoch_ctrl.u_verified_any.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_outstanding.copy_a_q,
                   "epoch_ctrl.u_outstanding.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_outstanding.copy_b_q,
                   "epoch_ctrl.u_outstanding.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_closed.copy_c_q, "epoch_ctrl.u_closed.copy_c_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_closed_count.copy_a_q,
                   "epoch_ctrl.u_closed_count.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_defer.copy_b_q, "epoch_ctrl.u_defer.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_order_stop.copy_a_q,
                   "epoch_ctrl.u_order_stop.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_epoch_ctrl.u_order_valid.copy_b_q,
                   "epoch_ctrl.u_order_valid.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_valid.copy_a_q, "store_buffer.u_valid.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_retired.copy_b_q,
                   "store_buffer.u_retired.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_released.copy_c_q,
                   "store_buffer.u_released.copy_c_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_bad.copy_a_q, "store_buffer.u_bad.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_head.copy_b_q, "store_buffer.u_head.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_head.copy_c_q, "store_buffer.u_head.copy_c_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_tail.copy_c_q, "store_buffer.u_tail.copy_c_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_commit_tag.copy_a_q,
                   "store_buffer.u_commit_tag.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_ostage_valid.copy_a_q,
                   "store_buffer.u_ostage_valid.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_lk_valid.copy_b_q,
                   "store_buffer.u_lk_valid.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_lk_hit.copy_c_q,
                   "store_buffer.u_lk_hit.copy_c_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_lk_idx.copy_a_q,
                   "store_buffer.u_lk_idx.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.g_entry[5].u_meta.copy_b_q,
                   "store_buffer.g_entry[5].u_meta.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_err_commit_valid.copy_a_q,
                   "store_buffer.u_err_commit_valid.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_err_commit_valid.copy_c_q,
                   "store_buffer.u_err_commit_valid.copy_c_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.u_err_uncommit_valid.copy_a_q,
                   "store_buffer.u_err_uncommit_valid.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_store_buffer.g_entry[1].u_meta.copy_b_q,
                   "store_buffer.g_entry[1].u_meta.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_data_router.u_issue.u_ahb_rd.copy_a_q,
                   "data_router.u_issue.u_ahb_rd.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_data_router.u_issue.u_ahb_rd.copy_b_q,
                   "data_router.u_issue.u_ahb_rd.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_data_router.u_issue.u_ahb_wr.copy_b_q,
                   "data_router.u_issue.u_ahb_wr.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_data_router.u_issue.g_ahb_fifo[0].u_entry.copy_c_q,
                   "data_router.u_issue.g_ahb_fifo[0].u_entry.copy_c_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_data_router.u_issue.g_ahb_fifo[1].u_entry.copy_a_q,
                   "data_router.u_issue.g_ahb_fifo[1].u_entry.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_data_router.u_issue.g_ahb_fifo[2].u_entry.copy_b_q,
                   "data_router.u_issue.g_ahb_fifo[2].u_entry.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_data_router.u_issue.g_ahb_fifo[3].u_entry.copy_c_q,
                   "data_router.u_issue.g_ahb_fifo[3].u_entry.copy_c_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_data_router.u_issue.u_reg_hold_drain.copy_a_q,
                   "data_router.u_issue.u_reg_hold_drain.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_data_router.u_issue.u_ahb_hold_drain.copy_b_q,
                   "data_router.u_issue.u_ahb_hold_drain.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_data_router.u_issue.u_issue_hold.copy_c_q,
                   "data_router.u_issue.u_issue_hold.copy_c_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_data_router.u_issue.u_issue_hold_slot.copy_a_q,
                   "data_router.u_issue.u_issue_hold_slot.copy_a_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_data_router.u_issue.u_reg_pend.copy_b_q,
                   "data_router.u_issue.u_reg_pend.copy_b_q")
      `HARDEP_FLIP(dut.u_epoch_unit.u_data_router.u_issue.u_reg_pend_slot.copy_c_q,
                   "data_router.u_issue.u_reg_pend_slot.copy_c_q")
      default: ;
    endcase
`endif
  endtask

`undef HARDEP_FLIP

  // The same waits and window as a replay, with the force above in place of the flop list
  task automatic hardep_plant_small(int unsigned number);
    hardep_flip_t flip = hardep_plan[number];
    int unsigned errors_before;
    bit found;
    while (replay_steps < flip.step) begin
      wait_irq_entry();
      replay_steps++;
    end
    repeat (flip.offset) @(posedge clk);
    errors_before = scoreboard.errors;
    uc2_now = '{unit: flip.unit, flop: flip.flop, field: "", bit_index: flip.bit_index,
                flip_cycle: 0, detect_cycle: -1, detect_src: ERR_RESIDUE, detect_class: ECLS_LOG,
                rolled_back: 1'b0, safe: 1'b0, rewind_cycle: -1, rollback: 1'b0, core_reset: 1'b0,
                resume_cycle: -1};
    @(negedge clk);
    uc2_now.flip_cycle = cycle;
    uc2_armed = 1'b1;
    hardep_force(flip.unit, flip.flop, flip.bit_index, found);
    if (!found) path_force(flip.unit, flip.flop, flip.bit_index, found);
    if (!found) fail($sformatf("hardep: no force for %s %s", flip.unit, flip.flop));
    $display("replay: flip %0d in step %0d, offset %0d, at cycle %0d", number, flip.step,
             flip.offset, cycle);
    while (cycle < uc2_now.flip_cycle + Uc2Window && uc2_now.resume_cycle < 0) @(posedge clk);
    repeat (20) @(posedge clk);
    uc2_armed = 1'b0;
    uc2_report(number, uc2_now);
    void'(uc2_escaped(number, errors_before, 1'b0));
  endtask

  task automatic hardep_run_small();
    string wheel_path;
    string ahb_path;
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else begin
      fail("no fault-free wheel and AHB streams to compare with");
    end
    fork
      run_fixed_sensors();
      replay_monitor();
    join_none
    foreach (hardep_plan[i]) hardep_plant_small(i);
    wait (ahb.mailbox_written);
  endtask

  // With +hardep_dry nothing is planted, and the streams are written for the tests to compare
  // with
  task automatic hardep_run_dry();
    fork
      run_fixed_sensors();
    join_none
    wait (ahb.mailbox_written);
  endtask

  // A triplicated register outvotes its upset, so nothing may follow it: no error event, no
  // rollback and no core reset. The streams and the verified stream must match the fault-free
  // run and the model.
  task automatic hardep_check();
    string path;
    if ($test$plusargs("hardep_dry")) begin
      repeat (6000) @(posedge clk);
      if ($value$plusargs("stream_out=%s", path)) write_stream(path);
      if ($value$plusargs("ahb_out=%s", path)) uc2_write_ahb(path);
      return;
    end
    finish_uc2();
    $display("MEASURE %s: %0d flips, %0d error events, %0d rollbacks, %0d core resets", test_name,
             uc2_flips.size(), replay_event_cycle.size(), rollbacks_seen - hardep_rollbacks_before,
             core_resets_seen - hardep_resets_before);
    if (core_resets_seen != hardep_resets_before) fail("hardep: the upsets ended in a core reset");
    if (replay_event_cycle.size() != 0) fail("hardep: an error event followed an outvoted upset");
    if (rollbacks_seen != hardep_rollbacks_before) fail("hardep: a rollback followed an outvoted upset");
  endtask

  task automatic hardep_configure();
    if (!hardep_owns(test_name)) return;
    hardep_plan_of(test_name);
    flips_wanted = $test$plusargs("hardep_dry") ? 0 : hardep_plan.size();
  endtask

  task automatic hardep_run(output bit handled);
    handled = hardep_owns(test_name);
    if (!handled) return;
    hardep_resets_before = core_resets_seen;
    hardep_rollbacks_before = rollbacks_seen;
    if ($test$plusargs("hardep_dry")) hardep_run_dry();
    else if (Build == BUILD_LARGE) hardep_run_large();
    else hardep_run_small();
  endtask

  task automatic hardep_finish();
    if (hardep_owns(test_name)) hardep_check();
  endtask
