// Reserved VIC sources, and request mismatches that a failed address check explains

  // Reserved sources (vic_reserved): the host and then the core set, enable and retype sources 6
  // to 15 while interrupts are open. None may pend, be presented or be entered.
  localparam logic [31:0] VicPending = VicBase + 32'h000;
  localparam logic [31:0] VicPendSet = VicBase + 32'h004;
  localparam logic [31:0] VicEnable = VicBase + 32'h00C;
  localparam logic [31:0] VicType = VicBase + 32'h010;
  localparam logic [31:0] VicActive = VicBase + 32'h014;
  localparam logic [31:0] VicRaw = VicBase + 32'h018;
  localparam logic [31:0] VicPrio0 = VicBase + 32'h020;
  localparam logic [31:0] VicPrio1 = VicBase + 32'h024;
  localparam logic [31:0] VicReserved = 32'h0000_FFC0;
  localparam logic [31:0] AddrchkGoAddr = 32'h8000_0080;

  // Address flips (addr_fifo, addr_wait, addr_random): every flip of the ADDR unit fails the
  // address check of its core, so each must give exactly one retry and no ERR_LOCKSTEP. The
  // programs' results come from the models below, not from a run of the design.
  localparam int unsigned AddrchkFifoReads = 200;
  localparam int unsigned AddrchkWaitWords = 32;
  localparam logic [31:0] AddrchkWaitTable = 32'h4000_0400;
  localparam int unsigned AddrchkRandomWords = 64;
  localparam int unsigned AddrchkRandomSteps = 360;
  localparam logic [31:0] AddrchkRandomTable = 32'h4000_0800;
  localparam int unsigned AddrchkSettle = 3000;

  int unsigned addrchk_target;
  int unsigned addrchk_bit = 12;
  int unsigned addrchk_seed = 1;
  int unsigned addrchk_fires;
  int unsigned addrchk_retries;
  int unsigned addrchk_rollbacks;
  longint addrchk_fire_at[$];
  bit addrchk_stop;

  function automatic bit addrchk_owns(string name);
    return name inside {"vic_reserved", "addr_fifo", "addr_wait", "addr_random"};
  endfunction

  task automatic addrchk_configure();
    if (!addrchk_owns(test_name)) return;
    void'($value$plusargs("addr_target=%d", addrchk_target));
    void'($value$plusargs("addr_bit=%d", addrchk_bit));
    void'($value$plusargs("addr_seed=%d", addrchk_seed));
    if (test_name != "vic_reserved") host_write(SafInjEnable, 32'h1);
  endtask

  task automatic addrchk_watch();
    forever begin
      @(posedge clk);
      if (rst_n && por_done && scoreboard.enable && !core_reset && dut.rewind.valid) begin
        if (dut.rewind.rollback) addrchk_rollbacks++;
        else addrchk_retries++;
      end
    end
  endtask

  task automatic addrchk_fire(int unsigned target, int unsigned bit_index);
    host_write(SafInjSel, inj_sel(target, int'(INJ_ADDR), bit_index, 0));
    addrchk_fire_at.push_back(cycle);
    addrchk_fires++;
    host_write(SafInjFire, 32'h1);
    model.inject_result();
    $display("address flip %0d at cycle %0d: target %0d bit %0d", addrchk_fires, cycle, target,
             bit_index);
  endtask

  // Reserved sources from the host, with the sources given the highest priority
  task automatic addrchk_vic_step(string step, logic [31:0] type_value);
    logic [31:0] pending;
    logic [31:0] active;
    logic [31:0] raw;
    host_write(VicType, type_value);
    host_write(VicPendSet, VicReserved);
    host_write(VicEnable, VicReserved);
    host_read(VicPending, pending);
    host_read(VicActive, active);
    host_read(VicRaw, raw);
    $display("vic_reserved %s: PENDING %08h ACTIVE %08h RAW %08h", step, pending, active, raw);
    if ((pending & VicReserved) != 0) begin
      fail($sformatf("%s: VIC.PENDING reads %08h, reserved sources never pend", step, pending));
    end
    if (active[31]) fail($sformatf("%s: VIC.ACTIVE reads %08h with no source allowed to pend", step, active));
    if ((raw & VicReserved) != 0) fail($sformatf("%s: VIC.RAW reads %08h", step, raw));
  endtask

  task automatic addrchk_vic();
    wait_ahb_write(MarkerAddr, 32'h1);
    host_write(VicPrio0, 32'h7700_0000);
    host_write(VicPrio1, 32'h7777_7777);
    addrchk_vic_step("host, edge", 32'hFFFF_FFFF);
    addrchk_vic_step("host, level", ~VicReserved);
    addrchk_vic_step("host, back to edge", 32'hFFFF_FFFF);
    host_write(VicEnable, 32'h0);
    ahb.poke(AddrchkGoAddr, 32'h1);
  endtask

  // One flip once the reads run
  task automatic addrchk_fifo();
    while (ahb.fifo_pops < 40) @(posedge clk);
    addrchk_fire(addrchk_target, addrchk_bit);
  endtask

  // One flip once the second load of the table is on the bus
  task automatic addrchk_wait();
    int unsigned seen;
    do begin
      @(posedge clk);
      seen = 0;
      foreach (ahb.reads[i]) begin
        if (ahb.reads[i].addr >= AddrchkWaitTable && ahb.reads[i].addr < AddrchkWaitTable + 4 * AddrchkWaitWords) seen++;
      end
    end while (seen < 2);
    addrchk_fire(addrchk_target, addrchk_bit);
  endtask

  // Flips every 300 to 600 cycles at a drawn target and address bit, while the program's random
  // steps run (between its markers 1 and 2). Bits 2 to 29 keep the address aligned and in AHB
  // memory. The draws come from a generator of our own, so that both simulators plant the same
  // flips. A flip waits until the one before it has ended in a retry or a rollback.
  int unsigned addrchk_state;

  function automatic int unsigned addrchk_draw(int unsigned low, int unsigned high);
    addrchk_state = addrchk_state * 32'd1103515245 + 32'd12345;
    return low + (addrchk_state >> 8) % (high - low + 1);
  endfunction

  // The markers are taken from the main core's requests, because a device store reaches the
  // pins only at an epoch commit, and a flip fired after the program's last load or store would
  // never be used
  task automatic addrchk_wait_marker(logic [31:0] value);
    do @(posedge clk);
    while (!(!core_reset && dut.main_out.dreq.valid && dut.main_in.dreq_ready && dut.main_out.dreq.write &&
             dut.main_out.dreq.addr == MarkerAddr && dut.main_out.dreq.wdata == value));
  endtask

  task automatic addrchk_random();
    addrchk_state = addrchk_seed;
    addrchk_wait_marker(32'h1);
    fork
      begin
        addrchk_wait_marker(32'h2);
        addrchk_stop = 1'b1;
      end
    join_none
    while (!addrchk_stop) begin
      int unsigned gap = addrchk_draw(300, 600);
      int unsigned target = (Build == BUILD_SMALL) ? InjCoreMain : addrchk_draw(0, 1);
      int unsigned bit_index = addrchk_draw(2, 29);
      repeat (gap) @(posedge clk);
      while (!addrchk_stop && (addrchk_retries + addrchk_rollbacks < addrchk_fires || core_reset)) begin
        @(posedge clk);
      end
      if (addrchk_stop) break;
      addrchk_fire(target, bit_index);
    end
  endtask

  task automatic addrchk_run(output bit handled);
    handled = addrchk_owns(test_name);
    if (!handled) return;
    fork
      addrchk_watch();
    join_none
    case (test_name)
      "vic_reserved": addrchk_vic();
      "addr_fifo": addrchk_fifo();
      "addr_wait": addrchk_wait();
      "addr_random": addrchk_random();
      default: ;
    endcase
    wait (ahb.mailbox_written);
  endtask

  // Expected AHB memory writes and result of each program
  function automatic void addrchk_expected(output logic [31:0] addr[$], output logic [31:0] data[$],
                                           output logic [31:0] result);
    addr.delete();
    data.delete();
    result = 0;
    case (test_name)
      "addr_fifo": begin
        for (int unsigned k = 0; k < AddrchkFifoReads; k++) result += 32'hF1F0_0000 + k;
        addr.push_back(32'h4000_0200);
        data.push_back(result);
      end
      "addr_wait": begin
        for (int unsigned i = 0; i < AddrchkWaitWords; i++) begin
          addr.push_back(AddrchkWaitTable + 4 * i);
          data.push_back(32'h0100_0193 * (i + 1));
          result += 32'h0100_0193 * (i + 1);
        end
        addr.push_back(AddrchkWaitTable + 4 * AddrchkWaitWords);
        data.push_back(result);
      end
      "addr_random": begin
        logic [31:0] table_words[AddrchkRandomWords];
        logic [31:0] state = 32'h2545_F491;
        for (int unsigned i = 0; i < AddrchkRandomWords; i++) begin
          table_words[i] = i * 32'h9E37_79B9;
          addr.push_back(AddrchkRandomTable + 4 * i);
          data.push_back(table_words[i]);
        end
        for (int unsigned step = 0; step < AddrchkRandomSteps; step++) begin
          int unsigned index;
          state = state * 32'd1664525 + 32'd1013904223;
          index = (state >> 10) % AddrchkRandomWords;
          if (state[31]) begin
            table_words[index] = state ^ result;
            addr.push_back(AddrchkRandomTable + 4 * index);
            data.push_back(table_words[index]);
          end else begin
            result = {result[28:0], result[31:29]} + table_words[index] * (index | 1);
          end
        end
        for (int unsigned i = 0; i < AddrchkRandomWords; i += 8) result ^= table_words[i];
        addr.push_back(AddrchkRandomTable + 4 * AddrchkRandomWords);
        data.push_back(result);
      end
      default: ;
    endcase
  endfunction

  task automatic addrchk_finish_vic();
    logic [31:0] pending;
    logic [31:0] active;
    $display("MEASURE vic_reserved: %0d interrupt entries (first mcause %08h), core stage PENDING %08h ACTIVE %08h, after edge PENDING %08h ACTIVE %08h",
             ahb_word(ReportAddr), ahb_word(ReportAddr + 4), ahb_word(ReportAddr + 8),
             ahb_word(ReportAddr + 12), ahb_word(ReportAddr + 16), ahb_word(ReportAddr + 20));
    if (ahb_word(ReportAddr) != 0) begin
      fail($sformatf("%0d interrupt entries, the first with mcause %08h", ahb_word(ReportAddr),
                     ahb_word(ReportAddr + 4)));
    end
    if (scoreboard.interrupts != 0) fail($sformatf("%0d interrupt entries verified", scoreboard.interrupts));
    if ((ahb_word(ReportAddr + 8) & VicReserved) != 0 || (ahb_word(ReportAddr + 16) & VicReserved) != 0) begin
      fail("a reserved source pends after the core's own PEND_SET");
    end
    if (ahb_word(ReportAddr + 12) != 0 || ahb_word(ReportAddr + 20) != 0) begin
      fail("VIC.ACTIVE valid after the core's own PEND_SET");
    end
    host_read(VicPending, pending);
    host_read(VicActive, active);
    if ((pending & VicReserved) != 0 || active[31]) begin
      fail($sformatf("at the end VIC.PENDING reads %08h and VIC.ACTIVE %08h", pending, active));
    end
  endtask

  task automatic addrchk_finish_flips();
    logic [31:0] want_addr[$];
    logic [31:0] want_data[$];
    logic [31:0] result;
    int unsigned index = 0;
    log_entry_t entries[$];
    int lockstep;
    addrchk_expected(want_addr, want_data, result);
    $display("MEASURE %s: %0d address flips, %0d retries, %0d rollbacks, %0d FIFO pops",
             test_name, addrchk_fires, addrchk_retries, addrchk_rollbacks, ahb.fifo_pops);
    if (addrchk_fires == 0) fail("no address flip planted");
    if (addrchk_retries != addrchk_fires) fail($sformatf("%0d retries for %0d address flips", addrchk_retries, addrchk_fires));
    if (addrchk_rollbacks != 0) fail($sformatf("%0d rollbacks after address flips", addrchk_rollbacks));
    if (model.pending_injections != 0) fail($sformatf("%0d flips were never retried", model.pending_injections));
    check_counter(SysRetries, addrchk_fires, "SYS.RETRIES");
    check_counter(SysRollbacks, 0, "SYS.ROLLBACKS");
    if (ahb_word(ReportAddr) != result) fail($sformatf("result %08h, expected %08h", ahb_word(ReportAddr), result));
    if (test_name == "addr_fifo" && ahb.fifo_pops != AddrchkFifoReads) begin
      fail($sformatf("the device was read %0d times for %0d loads", ahb.fifo_pops, AddrchkFifoReads));
    end
    foreach (ahb.writes[i]) begin
      if (ahb.writes[i].addr[31:28] inside {4'h4, 4'h5, 4'h6, 4'h7}) begin
        if (index >= want_addr.size()) begin
          fail($sformatf("AHB memory write %08h=%08h beyond the %0d expected", ahb.writes[i].addr,
                         ahb.writes[i].data, want_addr.size()));
        end else if (ahb.writes[i].addr != want_addr[index] || ahb.writes[i].data != want_data[index]) begin
          fail($sformatf("AHB memory write %0d %08h=%08h, expected %08h=%08h", index, ahb.writes[i].addr,
                         ahb.writes[i].data, want_addr[index], want_data[index]));
        end
        index++;
      end
    end
    if (index != want_addr.size()) fail($sformatf("%0d AHB memory writes, expected %0d", index, want_addr.size()));
    check_wheel_streams();
    check_fault_log(entries);
    lockstep = first_entry(entries, ERR_LOCKSTEP);
    if (lockstep >= 0) fail($sformatf("ERR_LOCKSTEP logged, detail %08h", entries[lockstep].detail));
  endtask

  task automatic addrchk_finish();
    if (!addrchk_owns(test_name)) return;
    repeat (AddrchkSettle) @(posedge clk);
    if (core_resets_seen != 0) fail($sformatf("%0d core resets", core_resets_seen));
    if (test_name == "vic_reserved") begin
      log_entry_t entries[$];
      addrchk_finish_vic();
      check_fault_log(entries);
    end else begin
      addrchk_finish_flips();
    end
  endtask
