// Directed upsets of the registers between the verified commit and the pins, during the short
// control law

  hardep_flip_t path_plan[$];

  function automatic bit path_owns(string name);
    return name inside {"path_router", "path_match", "path_log_ptr", "path_log_entry",
                        "path_ostage", "path_ahb", "path_dtcm", "path_regbus", "path_sb_meta"};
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
        for (int i = 0; i < 11; i++) path_add("store_buffer", "u_ostage", 80, "ostage_q", 74);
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
    if (test_name == "path_sb_meta") flips_wanted = $test$plusargs("hardep_dry") ? 0 : 11;
  endtask

  // The meta test picks its entry when the flip is due, so the copies are forced here
  localparam int unsigned PathWaddrLsb =
      $bits(dor_epoch_pkg::sb_meta_t) - dor_epoch_pkg::WordAddrW;
  logic [$bits(dor_epoch_pkg::sb_meta_t)-1:0] path_meta_word;

`define PATH_META_FLIP(ENTRY, COPY) \
      ENTRY: begin \
        path_meta_word = dut.u_epoch_unit.u_store_buffer.g_entry[ENTRY].u_meta.COPY; \
        path_meta_word[flip] = !path_meta_word[flip]; \
        force dut.u_epoch_unit.u_store_buffer.g_entry[ENTRY].u_meta.COPY = path_meta_word; \
        #1ps; \
        release dut.u_epoch_unit.u_store_buffer.g_entry[ENTRY].u_meta.COPY; \
      end

`define PATH_META_COPY(COPY) \
      case (entry) \
        `PATH_META_FLIP(0, COPY) \
        `PATH_META_FLIP(1, COPY) \
        `PATH_META_FLIP(2, COPY) \
        `PATH_META_FLIP(3, COPY) \
        `PATH_META_FLIP(4, COPY) \
        `PATH_META_FLIP(5, COPY) \
        `PATH_META_FLIP(6, COPY) \
        `PATH_META_FLIP(7, COPY) \
        `PATH_META_FLIP(8, COPY) \
        `PATH_META_FLIP(9, COPY) \
        `PATH_META_FLIP(10, COPY) \
        `PATH_META_FLIP(11, COPY) \
        `PATH_META_FLIP(12, COPY) \
        `PATH_META_FLIP(13, COPY) \
        `PATH_META_FLIP(14, COPY) \
        `PATH_META_FLIP(15, COPY) \
        default: ; \
      endcase

  task automatic path_meta_force(int entry, int copy, int unsigned flip);
    case (copy)
      0: `PATH_META_COPY(copy_a_q)
      1: `PATH_META_COPY(copy_b_q)
      default: `PATH_META_COPY(copy_c_q)
    endcase
  endtask

`undef PATH_META_COPY
`undef PATH_META_FLIP

  // A released AHB store that waits behind the one in the output stage
  function automatic int path_waiting_ahb_store();
    int head;
    head = int'(dut.u_epoch_unit.u_store_buffer.head_q[dor_epoch_pkg::SbIdxW-1:0]);
    if (!dut.u_epoch_unit.u_store_buffer.ostage_valid_q) return -1;
    for (int k = 1; k < SbDepth; k++) begin
      int entry = (head + k) % SbDepth;
      if (dut.u_epoch_unit.u_store_buffer.valid_q[entry] &&
          dut.u_epoch_unit.u_store_buffer.released_q[entry] &&
          dut.u_epoch_unit.u_store_buffer.meta_q[entry].target == dor_epoch_pkg::TGT_AHB) begin
        return entry;
      end
    end
    return -1;
  endfunction

  // One copy of one word-address bit of such a store. The copy and the bit turn with the flip.
  // The flipped copy heals at the next edge, and the store drains within a few AHB transfers,
  // so a short window is enough.
  localparam int unsigned PathMetaWindow = 200;

  task automatic path_sb_meta_plant(int unsigned number);
    string copies[3] = '{"copy_a_q", "copy_b_q", "copy_c_q"};
    int unsigned errors_before;
    int unsigned flip;
    int unsigned waited;
    int entry;
    entry = -1;
    waited = 0;
    while (entry < 0 && waited < 20000) begin
      @(negedge clk);
      entry = path_waiting_ahb_store();
      waited++;
    end
    if (entry < 0) begin
      fail($sformatf("path: no released AHB store waited for flip %0d", number));
      return;
    end
    flip = PathWaddrLsb + (3 + 7 * number) % dor_epoch_pkg::WordAddrW;
    errors_before = scoreboard.errors;
    uc2_now = '{unit: "store_buffer",
                flop: $sformatf("g_entry[%0d].u_meta.%s", entry, copies[number%3]),
                field: "waddr", bit_index: flip, flip_cycle: cycle, detect_cycle: -1,
                detect_src: ERR_RESIDUE, detect_class: ECLS_LOG, rolled_back: 1'b0, safe: 1'b0,
                rewind_cycle: -1, rollback: 1'b0, core_reset: 1'b0, resume_cycle: -1};
    uc2_armed = 1'b1;
    path_meta_force(entry, number % 3, flip);
    $display("replay: flip %0d, %s bit %0d at cycle %0d", number, uc2_now.flop, flip, cycle);
    while (cycle < uc2_now.flip_cycle + PathMetaWindow && uc2_now.resume_cycle < 0) begin
      @(posedge clk);
    end
    uc2_armed = 1'b0;
    uc2_report(number, uc2_now);
    void'(uc2_escaped(number, errors_before, 1'b0));
  endtask

  task automatic path_sb_meta_run();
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
    for (int unsigned i = 0; i < 11; i++) path_sb_meta_plant(i);
    wait (ahb.mailbox_written);
  endtask

  // Small build: the flop list covers the large build only, so the registers are forced here.
  // The plan takes its bits from the large build's widths, so a register that is narrower here
  // takes the planned bit modulo its own width, and the log says so.
  logic [FlipWordW-1:0] path_word;
  int unsigned path_bit;

`define PATH_FORCE(PATH, BIT) \
        path_bit = (BIT) % $bits(PATH); \
        path_word = FlipWordW'(PATH) ^ (FlipWordW'(1) << path_bit); \
        force PATH = path_word; \
        #1ps; \
        release PATH;

`define PATH_FLIP(PATH, NAME) \
      NAME: begin \
        found = 1'b1; \
        case (copy) \
          "copy_a_q": begin `PATH_FORCE(PATH.copy_a_q, bit_index) end \
          "copy_b_q": begin `PATH_FORCE(PATH.copy_b_q, bit_index) end \
          "copy_c_q": begin `PATH_FORCE(PATH.copy_c_q, bit_index) end \
          default: found = 1'b0; \
        endcase \
      end

  task automatic path_force(string unit, string flop, int unsigned bit_index, output bit found);
    int dot = flop.len() - 9;
    string copy = dot > 0 ? flop.substr(dot + 1, flop.len() - 1) : "";
    string reg_name = dot > 0 ? {unit, ".", flop.substr(0, dot - 1)} : {unit, ".", flop};
    found = 1'b0;
`ifdef DOR_BUILD_SMALL
    if (flop == "entry_q" && unit == "replay_log") begin
      `PATH_FORCE(dut.u_epoch_unit.u_io_log.entry_q, bit_index)
      found = 1'b1;
    end else begin
      case (reg_name)
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_slot_valid, "data_router.u_slot_valid")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.g_slot[0].u_slot, "data_router.g_slot[0].u_slot")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.g_slot[1].u_slot, "data_router.g_slot[1].u_slot")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_alloc, "data_router.u_alloc")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_head, "data_router.u_head")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_lk_valid, "data_router.u_lk_valid")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_lk_slot, "data_router.u_lk_slot")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_match.u_match_rd, "data_router.u_match.u_match_rd")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_match.u_match_wr, "data_router.u_match.u_match_wr")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_match.u_match_stale,
                   "data_router.u_match.u_match_stale")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_match.g_match_fifo[0].u_entry,
                   "data_router.u_match.g_match_fifo[0].u_entry")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_match.g_match_fifo[1].u_entry,
                   "data_router.u_match.g_match_fifo[1].u_entry")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_match.g_match_fifo[2].u_entry,
                   "data_router.u_match.g_match_fifo[2].u_entry")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_match.g_match_fifo[3].u_entry,
                   "data_router.u_match.g_match_fifo[3].u_entry")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_match.g_match_fifo[4].u_entry,
                   "data_router.u_match.g_match_fifo[4].u_entry")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_match.g_match_fifo[5].u_entry,
                   "data_router.u_match.g_match_fifo[5].u_entry")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_match.g_match_fifo[6].u_entry,
                   "data_router.u_match.g_match_fifo[6].u_entry")
        `PATH_FLIP(dut.u_epoch_unit.u_data_router.u_match.g_match_fifo[7].u_entry,
                   "data_router.u_match.g_match_fifo[7].u_entry")
        `PATH_FLIP(dut.u_epoch_unit.u_io_log.u_head, "replay_log.u_head")
        `PATH_FLIP(dut.u_epoch_unit.u_io_log.u_verify, "replay_log.u_verify")
        `PATH_FLIP(dut.u_epoch_unit.u_io_log.u_replay, "replay_log.u_replay")
        `PATH_FLIP(dut.u_epoch_unit.u_io_log.u_tail, "replay_log.u_tail")
        `PATH_FLIP(dut.u_epoch_unit.u_store_buffer.u_ostage, "store_buffer.u_ostage")
        `PATH_FLIP(dut.u_ahb_mgr.u_state, "ahb_manager.u_state")
        `PATH_FLIP(dut.u_dtcm.u_s1, "dtcm.u_s1")
        `PATH_FLIP(dut.u_dtcm.u_s2, "dtcm.u_s2")
        `PATH_FLIP(dut.u_periph.u_regbus.u_route, "regbus.u_route")
        default: ;
      endcase
    end
    if (found && path_bit != bit_index) begin
      $display("path: %s %s is narrower here, bit %0d flipped for %0d", unit, flop, path_bit,
               bit_index);
    end
`endif
  endtask

`undef PATH_FLIP
`undef PATH_FORCE

  // The checks are those of the triplicated epoch registers: no error event, no rollback, no
  // core reset, and streams equal to the fault-free run. The large build plants through the
  // flop list.
  task automatic path_run(output bit handled);
    handled = path_owns(test_name);
    if (!handled) return;
    hardep_resets_before = core_resets_seen;
    hardep_rollbacks_before = rollbacks_seen;
    if (Build != BUILD_LARGE) hardep_run_small();
    else if ($test$plusargs("hardep_dry")) hardep_run_dry();
    else if (test_name == "path_sb_meta") path_sb_meta_run();
    else hardep_run_large();
  endtask

  task automatic path_finish();
    if (path_owns(test_name)) hardep_check();
  endtask
