// Directed upsets of the registers between the verified commit and the pins, during the short
// control law

  hardep_flip_t path_plan[$];

  function automatic bit path_owns(string name);
    return name inside {"path_router", "path_match", "path_log_ptr", "path_log_entry",
                        "path_ostage", "path_ahb", "path_dtcm", "path_regbus"};
  endfunction

  // One flip a step, for the eleven steps of the program. The copy and the bit turn with the
  // step, so that each test reaches every copy and fields across the register. The older name,
  // used when the register is not in the flop list, is that of the same bits before
  // triplication.
  function automatic void path_add(string unit, string flop, int unsigned width, string plain,
                                   int unsigned plain_width = width);
    string copies[3] = '{"copy_a_q", "copy_b_q", "copy_c_q"};
    int unsigned number = path_plan.size();
    int unsigned bit_index = (7 + 37 * number) % width;
    string name = $sformatf("%s.%s", flop, copies[number % 3]);
    path_plan.push_back('{unit, name, bit_index, plain, bit_index % plain_width, 1 + number % 11,
                          60 + 41 * number});
  endfunction

  // Log entries hold 75 bits each: address, data, error flag and tag. The flips take the top tag
  // bit of one entry a step, which the verify pointer reads.
  localparam int unsigned PathLogEntryW = 75;

  function automatic void path_plan_of(string name);
    path_plan = {};
    case (name)
      "path_router": begin
        path_add("data_router", "u_slot_valid", 2, "slot_valid_q");
        path_add("data_router", "g_slot[0].u_slot", 140, "slot_q");
        path_add("data_router", "g_slot[1].u_slot", 140, "slot_q");
        path_add("data_router", "u_alloc", 1, "alloc_q");
        path_add("data_router", "u_head", 1, "head_q");
        path_add("data_router", "u_lk_valid", 1, "lk_valid_q");
        path_add("data_router", "u_lk_slot", 1, "lk_slot_q");
        path_add("data_router", "g_slot[0].u_slot", 140, "slot_q");
        path_add("data_router", "g_slot[1].u_slot", 140, "slot_q");
        path_add("data_router", "u_head", 1, "head_q");
        path_add("data_router", "u_slot_valid", 2, "slot_valid_q");
      end
      "path_match": begin
        path_add("data_router", "u_match.u_match_rd", 4, "u_match.match_rd_q");
        path_add("data_router", "u_match.u_match_wr", 4, "u_match.match_wr_q");
        path_add("data_router", "u_match.u_match_stale", 1, "u_match.match_stale_q");
        for (int i = 0; i < 8; i++) begin
          path_add("data_router", $sformatf("u_match.g_match_fifo[%0d].u_entry", i), 13,
                   "u_match.match_fifo_q");
        end
      end
      "path_log_ptr": begin
        string names[4] = '{"u_head", "u_verify", "u_replay", "u_tail"};
        string plain[4] = '{"head_q", "verify_q", "replay_q", "tail_q"};
        for (int i = 0; i < 11; i++) path_add("replay_log", names[i % 4], 6, plain[i % 4]);
      end
      "path_log_entry": begin
        for (int i = 0; i < 11; i++) begin
          path_plan.push_back('{"replay_log", "entry_q", i * PathLogEntryW + TagW - 1, "entry_q",
                                i * PathLogEntryW + TagW - 1, 1 + i, 60 + 41 * i});
        end
      end
      "path_ostage": begin
        for (int i = 0; i < 11; i++) path_add("store_buffer", "u_ostage", 74, "ostage_q");
      end
      "path_ahb": begin
        for (int i = 0; i < 11; i++) path_add("ahb_manager", "u_state", 196, "addr_q", 67);
      end
      "path_dtcm": begin
        for (int i = 0; i < 11; i++) begin
          if (i % 2 == 0) path_add("dtcm", "u_s1", 56, "s1_wdata_q", 32);
          else path_add("dtcm", "u_s2", 92, "s2_wdata_q", 32);
        end
      end
      "path_regbus": begin
        for (int i = 0; i < 11; i++) path_add("regbus", "u_route", 7, "rsp_block_q", 3);
      end
      default: ;
    endcase
  endfunction

  task automatic path_configure();
    if (!path_owns(test_name)) return;
    path_plan_of(test_name);
    hardep_plan = path_plan;
    flips_wanted = hardep_plan.size();
  endtask

  // The flips go in through the large build's flop list, and the checks are those of the
  // triplicated epoch registers: no error event, no rollback, no core reset, and streams equal
  // to the fault-free run
  task automatic path_run(output bit handled);
    handled = path_owns(test_name);
    if (!handled) return;
    if (Build != BUILD_LARGE) begin
      fail("path: the flop list covers the large build only");
      return;
    end
    hardep_resets_before = core_resets_seen;
    hardep_rollbacks_before = rollbacks_seen;
    hardep_run_large();
  endtask

  task automatic path_finish();
    if (path_owns(test_name)) hardep_check();
  endtask
