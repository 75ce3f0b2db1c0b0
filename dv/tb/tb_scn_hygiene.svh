// Refused fetches and the ITCM, and TCM events that meet on one source

  // The program jumps to this word from U mode, and PMP entry 0 denies it
  localparam logic [31:0] HygieneDeniedAddr = 32'h0000_4000;
  localparam int unsigned HygieneDeniedRow = HygieneDeniedAddr / 4;

  bit hygiene_denied_requested;

  // Pairs of single-bit errors met by both scrubbers in one cycle, in words clear of the program
  localparam int unsigned HygienePairWords = 20;
  localparam int unsigned HygieneSafeLow = 512;
  localparam int unsigned HygieneSafeHigh = 4096;
  localparam logic [31:0] HygieneItcmScrub = SysBase + 32'h018;
  localparam logic [31:0] HygieneDtcmScrub = SysBase + 32'h01C;

  logic [31:0] hygiene_pair_addrs[$];
  int unsigned hygiene_pair_meets;

  task automatic hygiene_configure();
    case (test_name)
      "pmp_fetch_ue": begin
        // Two data bits of the denied word: uncorrectable. The word lies in the first data
        // macro of either build.
        dut.u_itcm.g_data[0].u_sram.u_model.flip_bit(HygieneDeniedRow, 3);
        dut.u_itcm.g_data[0].u_sram.u_model.flip_bit(HygieneDeniedRow, 20);
      end
      "tcm_ce_pair": ends_by_testbench = 1'b1;
      default: ;
    endcase
  endtask

  // With both scrubbers at period 1, a flip planted in each scrubbed word just before the macro
  // read of a cycle in which both scrubbers are granted gives two rewrites in one cycle
  task automatic hygiene_ce_pair();
    host_write(HygieneItcmScrub, 32'd1);
    host_write(HygieneDtcmScrub, 32'd1);
    fork
      forever begin
        @(posedge clk);
        if (dut.itcm_err_ce.valid && dut.dtcm_err_ce.valid) hygiene_pair_meets++;
      end
    join_none
    while (hygiene_pair_addrs.size() < 2 * HygienePairWords) begin
      @(negedge clk);
      if (dut.u_itcm.grant_scrub && dut.u_dtcm.grant_scrub) begin
        int unsigned itcm_word = dut.u_itcm.scrub_word;
        int unsigned dtcm_word = dut.u_dtcm.scrub_word;
        // Clear of the program, its data and the stack
        if (itcm_word >= HygieneSafeLow && dtcm_word >= HygieneSafeLow
            && itcm_word < HygieneSafeHigh && dtcm_word < HygieneSafeHigh) begin
          dut.u_itcm.g_data[0].u_sram.u_model.flip_bit(itcm_word, itcm_word % 32);
          dut.u_dtcm.g_data[0].u_sram.u_model.flip_bit(dtcm_word, (dtcm_word + 7) % 32);
          hygiene_pair_addrs.push_back(ItcmBase + 4 * itcm_word);
          hygiene_pair_addrs.push_back(DtcmBase + 4 * dtcm_word);
        end
      end
    end
    repeat (20) @(posedge clk);
    host_write(HygieneItcmScrub, 32'd0);
    host_write(HygieneDtcmScrub, 32'd0);
    run_done = 1'b1;
  endtask

  task automatic hygiene_run(output bit handled);
    handled = 1'b1;
    case (test_name)
      // The core sends the refused fetch, so the test only means something once it was seen
      "pmp_fetch_ue": begin
        forever begin
          @(posedge clk);
          if (dut.main_out.fetch_req.valid && dut.main_out.fetch_req.addr == HygieneDeniedAddr) begin
            hygiene_denied_requested = 1'b1;
          end
        end
      end
      "tcm_ce_pair": hygiene_ce_pair();
      default: handled = 1'b0;
    endcase
  endtask

  task automatic hygiene_finish();
    log_entry_t entries[$];
    case (test_name)
      "pmp_fetch_ue": begin
        if (!hygiene_denied_requested) fail("the core never asked for the denied word");
        check_fault_log(entries);
        foreach (entries[i]) begin
          if (entries[i].src inside {ERR_ITCM_UE_FETCH, ERR_TCM_CE, ERR_SCRUB_UE}) begin
            fail($sformatf("%s logged at %08h for a refused fetch", entries[i].src.name(),
                           entries[i].detail));
          end
        end
      end
      // Every rewritten word is counted and logged once, whichever TCM holds it
      "tcm_ce_pair": begin
        int unsigned lost;
        logic [31:0] count;
        int unsigned seen[logic [31:0]];
        read_fault_log(entries, lost);
        host_read(SafCountBase + 4 * int'(ERR_TCM_CE), count);
        $display("MEASURE tcm_ce_pair: %0d words, %0d same-cycle pairs, COUNT %0d, %0d entries, %0d lost",
                 hygiene_pair_addrs.size(), hygiene_pair_meets, count, entries.size(), lost);
        if (hygiene_pair_meets == 0) fail("no two corrected events met in one cycle");
        if (count != hygiene_pair_addrs.size()) begin
          fail($sformatf("COUNT[ERR_TCM_CE] is %0d for %0d rewritten words", count,
                         hygiene_pair_addrs.size()));
        end
        if (lost != 0) fail($sformatf("%0d events lost to the log", lost));
        foreach (entries[i]) begin
          if (entries[i].src != ERR_TCM_CE) begin
            fail($sformatf("unexpected %s at %08h", entries[i].src.name(), entries[i].detail));
          end else begin
            seen[entries[i].detail]++;
          end
        end
        foreach (hygiene_pair_addrs[i]) begin
          if (!seen.exists(hygiene_pair_addrs[i])) begin
            fail($sformatf("%08h never logged", hygiene_pair_addrs[i]));
          end else if (seen[hygiene_pair_addrs[i]] != 1) begin
            fail($sformatf("%08h logged %0d times", hygiene_pair_addrs[i], seen[hygiene_pair_addrs[i]]));
          end
        end
      end
      default: ;
    endcase
  endtask
