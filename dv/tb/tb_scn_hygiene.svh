// Refused fetches and the ITCM

  // The program jumps to this word from U mode, and PMP entry 0 denies it
  localparam logic [31:0] HygieneDeniedAddr = 32'h0000_4000;
  localparam int unsigned HygieneDeniedRow = HygieneDeniedAddr / 4;

  bit hygiene_denied_requested;

  task automatic hygiene_configure();
    case (test_name)
      "pmp_fetch_ue": begin
        // Two data bits of the denied word: uncorrectable. The word lies in the first data
        // macro of either build.
        dut.u_itcm.g_data[0].u_sram.u_model.flip_bit(HygieneDeniedRow, 3);
        dut.u_itcm.g_data[0].u_sram.u_model.flip_bit(HygieneDeniedRow, 20);
      end
      default: ;
    endcase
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
      default: ;
    endcase
  endtask
