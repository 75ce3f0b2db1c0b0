// Released AHB stores dropped by a core reset: the drop count in the log against the AHB record

  // The program's twelve stores to its scratch words are released together by one commit and
  // drain at 200 wait states each. The host forces the core reset once the first of them is on
  // the bus, so the drain bound runs out with most of them still in the store buffer.
  localparam logic [31:0] DropScratch = 32'h4000_0200;
  localparam int unsigned DropStores = 12;
  localparam logic [31:0] DropEvent = 32'hC0DE_0D70;

  longint drop_forced = -1;
  int unsigned drop_written_at_reset;

  function automatic bit storedrop_owns(string name);
    return name == "store_drop";
  endfunction

  function automatic bit storedrop_scratch(logic [31:0] addr);
    return addr >= DropScratch && addr < DropScratch + 4 * DropStores;
  endfunction

  task automatic storedrop_configure();
    if (!storedrop_owns(test_name)) return;
    host_write(SafInjEnable, 32'h1);
    set_class(ERR_INJECT, int'(ECLS_RESET));
    expect_store_drop = 1'b1;
  endtask

  task automatic storedrop_run(output bit handled);
    handled = storedrop_owns(test_name);
    if (!handled) return;
    wait_ahb_write(DropScratch, 32'h5D00_0000);
    drop_forced = cycle;
    host_write(SafInjEvent, DropEvent);
    model.raise(ERR_INJECT, DropEvent, '1, cycle);
    wait (core_reset);
    foreach (ahb.writes[i]) if (storedrop_scratch(ahb.writes[i].addr)) drop_written_at_reset++;
  endtask

  task automatic storedrop_finish();
    log_entry_t entries[$];
    int unsigned released = 0;
    int unsigned written = 0;
    int unsigned unwritten;
    int drop;
    if (!storedrop_owns(test_name)) return;
    check_fault_log(entries);
    check_counter(SysCoreResets, 1, "SYS.CORE_RESETS");
    if (drop_forced < 0) begin
      fail("the program ended before the core reset was forced");
      return;
    end

    // Released stores of the first run that the AHB record never shows
    foreach (scoreboard.released_log[i]) if (storedrop_scratch(scoreboard.released_log[i].addr)) released++;
    foreach (ahb.writes[i]) if (storedrop_scratch(ahb.writes[i].addr)) written++;
    unwritten = (released > written) ? released - written : 0;
    if (written > released) fail($sformatf("%0d scratch writes on the bus, only %0d released", written, released));
    if (released != DropStores) fail($sformatf("%0d scratch stores released, the program makes %0d", released, DropStores));

    drop = last_entry(entries, ERR_STORE_DROP);
    $display("MEASURE store_drop: %0d stores released, %0d written (%0d of them after the core reset began), %0d never written, ERR_STORE_DROP detail %0d",
             released, written, written - drop_written_at_reset, unwritten,
             (drop >= 0) ? entries[drop].detail : -1);
    if (written - drop_written_at_reset > 3) fail("more stores written after the reset than the AHB manager holds");
    if (drop < 0) begin
      fail("no ERR_STORE_DROP in the fault log");
    end else if (entries[drop].detail != unwritten) begin
      fail($sformatf("ERR_STORE_DROP detail %0d, %0d released stores never reached the bus",
                     entries[drop].detail, unwritten));
    end
    if (unwritten == 0) fail("no released store was dropped, so the count is not tested");
    if (scoreboard.dropped_stores != unwritten) begin
      fail($sformatf("the scoreboard dropped %0d stores at the reset, the AHB record lacks %0d",
                     scoreboard.dropped_stores, unwritten));
    end
  endtask
