// AHB-Lite manager unit testbench with a behavioural subordinate
`include "dor_tb_flip.svh"
`timescale 1ns / 1ps

module tb_ahb_mgr;
  import dor_pkg::*;

  localparam longint Watchdog   = 200000;
  localparam word_t  StuckAddr  = 32'h8000_0F00;
  localparam word_t  ErrAddr    = 32'h8000_0F40;
  localparam int     Timeout    = 12;
  localparam int     StuckLong  = 60;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic core_rst_n = 1'b1;
  logic core_reset_req = 1'b0;
  always #7.8125 clk = ~clk;

  ahb_req_t    req;
  logic        ready;
  ahb_rsp_t    rsp;
  logic [15:0] timeout;
  logic [31:0] haddr, hwdata, hrdata;
  logic [1:0]  htrans;
  logic        hwrite, hmastlock, hready, hresp;
  logic [2:0]  hsize, hburst;
  logic [3:0]  hprot;
  err_event_t  err_store, err_timeout;

  dor_ahb_mgr dut (
    .clk_i        (clk),
    .rst_ni          (rst_n),
    .core_rst_ni     (core_rst_n),
    .core_reset_req_i(core_reset_req),
    .req_i        (req),
    .ready_o      (ready),
    .rsp_o        (rsp),
    .timeout_i    (timeout),
    .haddr_o      (haddr),
    .htrans_o     (htrans),
    .hwrite_o     (hwrite),
    .hsize_o      (hsize),
    .hburst_o     (hburst),
    .hprot_o      (hprot),
    .hmastlock_o  (hmastlock),
    .hwdata_o     (hwdata),
    .hrdata_i     (hrdata),
    .hready_i     (hready),
    .hresp_i      (hresp),
    .err_store_o  (err_store),
    .err_timeout_o(err_timeout)
  );

  int errors = 0;
  longint cycle = 0;

  // Core-complex reset, registered from its request as in the design
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) core_rst_n <= 1'b0;
    else core_rst_n <= !core_reset_req;
  end

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Subordinate: memory, random waits and errors, one address that can hang
  word_t  mem[word_t];
  int     max_wait = 3;
  int     err_pct = 10;
  int     stuck_cycles = StuckLong;
  bit     dp_active;
  word_t  dp_addr;
  bit     dp_write;
  int     dp_waits;
  bit     dp_err;
  int     dp_count;
  longint dp_start;
  longint stuck_start;

  typedef struct {
    word_t  addr;
    bit     write;
    word_t  wdata;
    word_t  rdata;
    bit     err;
    longint start;
    longint done;
  } bus_xfer_t;

  bus_xfer_t bus_log[$];
  int        bus_count;
  int        nonseq_in_reset;

  function automatic word_t read_mem(word_t addr);
    word_t key;
    key = {addr[31:2], 2'b00};
    return mem.exists(key) ? mem[key] : {addr[31:2], 2'b01};
  endfunction

  always @(posedge clk) begin
    if (!rst_n && htrans != 2'b00) nonseq_in_reset++;
    if (hready) begin
      if (dp_active) begin
        bus_xfer_t item;
        item.addr  = dp_addr;
        item.write = dp_write;
        item.wdata = hwdata;
        item.rdata = hrdata;
        item.err   = dp_err;
        item.start = dp_start;
        item.done  = cycle;
        if (dp_write && !dp_err) mem[{dp_addr[31:2], 2'b00}] = hwdata;
        bus_log.push_back(item);
        bus_count++;
      end
      dp_active = (htrans == 2'b10);
      if (dp_active) begin
        dp_addr  = haddr;
        dp_write = hwrite;
        dp_count = 0;
        dp_start = cycle + 1;
        dp_err   = ($urandom_range(99) < err_pct) || (haddr == ErrAddr);
        dp_waits = (haddr == StuckAddr) ? stuck_cycles : $urandom_range(max_wait);
        if (haddr == StuckAddr) stuck_start = dp_start;
      end
    end else begin
      dp_count++;
    end
    if (!dp_active) begin
      hready <= 1'b1;
      hresp  <= 1'b0;
    end else if (dp_count < dp_waits) begin
      hready <= 1'b0;
      hresp  <= 1'b0;
    end else if (dp_err && dp_count == dp_waits) begin
      hready <= 1'b0;
      hresp  <= 1'b1;
    end else begin
      hready <= 1'b1;
      hresp  <= dp_err;
      hrdata <= dp_write ? 32'hDEAD_BEEF : read_mem(dp_addr);
    end
  end

  // Requester and checker
  typedef struct {
    ahb_req_t req;
    longint   accepted;
    bit       expect_timeout;
  } sent_t;

  sent_t  sent[$];
  int     responses;
  int     store_errors;
  int     timeout_events;
  bit     timing_out;

  // The requester is reset with the core complex: its record goes, and from the second cycle
  // of the reset on nothing may reach it
  bit core_rst_seen;
  int late_responses;

  always @(posedge clk) begin
    if (rst_n && !core_rst_n) begin
      sent.delete();
      timing_out = 1'b0;
      if (ready) fail("ready in core reset");
      if (rsp.valid && core_rst_seen) late_responses++;
      if (err_store.valid) store_errors++;
      if (err_timeout.valid) timeout_events++;
      core_rst_seen = 1'b1;
    end else begin
      core_rst_seen = 1'b0;
    end
    if (rst_n && core_rst_n) begin
      if (core_reset_req && ready) fail("ready while the core reset is requested");
      if (req.valid && ready) begin
        sent_t item;
        item.req = req;
        item.accepted = cycle;
        item.expect_timeout = timing_out || (req.addr == StuckAddr);
        if (req.addr == StuckAddr) timing_out = 1'b1;
        sent.push_back(item);
      end
      if (err_timeout.valid) begin
        timeout_events++;
        if (err_timeout.detail != StuckAddr) fail("timeout event with the wrong address");
      end
      if (err_store.valid) store_errors++;
      if (rsp.valid) begin
        sent_t item;
        responses++;
        if (sent.size() == 0) begin
          fail("response without a transfer");
        end else begin
          item = sent.pop_front();
          if (item.expect_timeout) begin
            if (!rsp.err) fail($sformatf("transfer to %08h not answered with an error after the timeout",
                                         item.req.addr));
            if (item.req.addr == StuckAddr && cycle != stuck_start + Timeout) begin
              fail($sformatf("timeout answered %0d cycles into the data phase",
                             cycle - stuck_start));
            end
          end else if (bus_log.size() == 0) begin
            fail($sformatf("response for %08h before the bus finished it", item.req.addr));
          end else begin
            bus_xfer_t done;
            done = bus_log.pop_front();
            if (done.addr != item.req.addr || done.write != item.req.write) begin
              fail($sformatf("bus saw %08h (write %0b), requester sent %08h (write %0b)",
                             done.addr, done.write, item.req.addr, item.req.write));
            end
            if (rsp.err != done.err) fail($sformatf("%08h: err %0b, bus said %0b", done.addr,
                                                    rsp.err, done.err));
            if (done.write && done.wdata != item.req.wdata) begin
              fail($sformatf("%08h: bus wrote %08h, requester sent %08h", done.addr, done.wdata,
                             item.req.wdata));
            end
            if (!done.write && !done.err && rsp.rdata != done.rdata) begin
              fail($sformatf("%08h: read %08h, bus drove %08h", done.addr, rsp.rdata, done.rdata));
            end
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog: test did not finish");
  end

  // Independent AHB-Lite checks on the pins. They hold through a core reset, because the
  // subordinate is not reset with the core complex.
  logic [1:0]  htrans_q;
  logic [31:0] haddr_q;
  logic        hwrite_q;
  logic [2:0]  hsize_q;
  logic        hready_q;
  always @(posedge clk) begin
    if (rst_n && $past(rst_n)) begin
      if (htrans_q == 2'b10 && !hready_q &&
          (htrans != 2'b10 || haddr != haddr_q || hwrite != hwrite_q || hsize != hsize_q)) begin
        fail($sformatf("address phase to %08h changed while HREADY was low", haddr_q));
      end
      if (hburst != 3'b000 || hmastlock) fail("burst or lock driven");
    end
    htrans_q <= htrans;
    haddr_q  <= haddr;
    hwrite_q <= hwrite;
    hsize_q  <= hsize;
    hready_q <= hready;
  end

  function automatic ahb_req_t random_req(word_t base);
    ahb_req_t r;
    r.valid = 1'b1;
    r.write = $urandom_range(1);
    r.size  = size_e'($urandom_range(2));
    r.addr  = base + {$urandom_range(255), 2'b00};
    if (r.size == SIZE_HALF) r.addr[1] = $urandom_range(1);
    if (r.size == SIZE_BYTE) r.addr[1:0] = 2'($urandom_range(3));
    r.wdata = $urandom();
    return r;
  endfunction

  task automatic send(ahb_req_t r);
    req <= r;
    do @(posedge clk); while (!ready);
    req <= '0;
  endtask

  // Back-to-back stream: a new request in the cycle after each acceptance
  task automatic stream(int count, word_t base);
    for (int i = 0; i < count; i++) begin
      req <= random_req(base);
      do @(posedge clk); while (!ready);
    end
    req <= '0;
  endtask

  task automatic drain_all();
    int guard;
    guard = 0;
    while (sent.size() != 0 && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    if (sent.size() != 0) fail("responses missing");
    repeat (3) @(posedge clk);
  endtask

  task automatic test_random();
    max_wait = 3;
    err_pct  = 10;
    timeout  <= 16'd0;
    for (int i = 0; i < 3000; i++) begin
      if ($urandom_range(3) == 0) @(posedge clk);
      stream(1 + $urandom_range(4), $urandom_range(1) ? AhbMemBase : AhbDevBase);
    end
    drain_all();
    if (store_errors == 0) fail("no store error seen");
    $display("random: %0d responses, %0d store errors", responses, store_errors);
  endtask

  task automatic test_pipeline();
    longint start;
    int     overlap;
    max_wait = 0;
    err_pct  = 0;
    timeout  <= 16'd0;
    @(posedge clk);
    start = cycle;
    stream(200, AhbMemBase);
    drain_all();
    $display("pipeline: 200 transfers in %0d cycles", cycle - start);
    if (cycle - start > 200 + 10) fail("back-to-back transfers were not pipelined");
  endtask

  task automatic test_timeout();
    int ready_low;
    ahb_req_t skid_store;
    skid_store = fixed_req(1'b1, AhbDevBase + 32'h30, 32'h5EED_0004);
    max_wait = 2;
    err_pct  = 0;
    timeout  <= 16'(Timeout);
    stream(20, AhbMemBase);
    // The hung transfer with two more behind it
    req <= '{valid: 1'b1, write: 1'b1, addr: StuckAddr, size: SIZE_WORD, wdata: 32'h1234_5678};
    do @(posedge clk); while (!ready);
    req <= random_req(AhbDevBase);
    do @(posedge clk); while (!ready);
    req <= skid_store;
    do @(posedge clk); while (!ready);
    req <= '0;
    // Every accepted transfer is answered while the bus still hangs
    repeat (Timeout + 12) @(posedge clk);
    if (sent.size() != 0) fail("transfers behind the hung data phase not answered");
    if (timeout_events != 1) fail($sformatf("%0d timeout events", timeout_events));
    // No new request until the bus is free again
    timing_out = 1'b0;
    req <= random_req(AhbMemBase);
    ready_low = 0;
    do begin
      @(posedge clk);
      ready_low++;
    end while (!ready);
    if (ready_low < StuckLong - Timeout - 20) fail($sformatf("ready back after %0d cycles", ready_low));
    @(posedge clk);
    req <= '0;
    // The store that waited in the skid buffer was answered with the others but still written
    if (bus_log.size() != 3 || bus_log[2].addr != skid_store.addr || !bus_log[2].write ||
        bus_log[2].wdata != skid_store.wdata) begin
      fail("store in the skid buffer at the timeout not written after the hung transfer");
    end
    bus_log.delete();
    // The late transfer above was accepted after the bus freed and is checked normally
    stream(50, AhbMemBase);
    drain_all();
    $display("timeout: ready low %0d cycles after the answers", ready_low);

    // A store taken in the timeout cycle itself, with the address phase empty, is answered
    // with the hung one and still written after it
    bus_log.delete();
    req <= '{valid: 1'b1, write: 1'b1, addr: StuckAddr, size: SIZE_WORD, wdata: 32'h1234_5679};
    do @(posedge clk); while (!ready);
    req <= '0;
    @(posedge clk iff (dut.data_valid_q && dut.wait_q == 16'(Timeout - 2)));
    req <= skid_store;
    @(posedge clk);
    if (!(ready && dut.timeout)) fail("store not taken in the timeout cycle");
    req <= '0;
    for (int guard = 0; guard < 200 && bus_log.size() < 2; guard++) @(posedge clk);
    if (bus_log.size() < 2) fail("hung transfer or the store behind it never finished");
    else if (bus_log[1].addr != skid_store.addr || bus_log[1].wdata != skid_store.wdata) begin
      fail("store taken in the timeout cycle not written");
    end
    if (timeout_events != 2) fail($sformatf("%0d timeout events", timeout_events));
    repeat (5) @(posedge clk);
    timing_out = 1'b0;
    bus_log.delete();
    stream(20, AhbMemBase);
    drain_all();
  endtask

  task automatic test_reset();
    max_wait = 3;
    err_pct  = 0;
    timeout  <= 16'd0;
    stream(10, AhbMemBase);
    req <= random_req(AhbMemBase);
    @(posedge clk);
    rst_n <= 1'b0;
    req <= '0;
    repeat (5) @(posedge clk);
    if (htrans != 2'b00) fail("transfer issued in reset");
    sent.delete();
    // Let the subordinate finish whatever was in flight, then start in the first cycle
    repeat (8) @(posedge clk);
    bus_log.delete();
    req <= random_req(AhbMemBase);
    rst_n <= 1'b1;
    do @(posedge clk); while (!ready);
    req <= '0;
    stream(20, AhbMemBase);
    drain_all();
    if (nonseq_in_reset != 0) fail("NONSEQ driven during reset");
  endtask

  // Core reset while an address phase waits behind a stretched data phase. The transfers the
  // bus had started, and stores the manager had taken, must reach the subordinate with their
  // own data, a read still in the skid buffer must not, no response may come for any of them,
  // and the manager must take nothing new until they are done and the core is out of reset.
  task automatic start_req(ahb_req_t r);
    req <= r;
    do @(posedge clk); while (!ready);
  endtask

  function automatic ahb_req_t fixed_req(bit write, word_t addr, word_t wdata);
    return '{valid: 1'b1, write: write, addr: addr, size: SIZE_WORD, wdata: wdata};
  endfunction

  task automatic core_reset_case(string name, ahb_req_t first, ahb_req_t second, ahb_req_t third,
                                 int wait_before, int reset_cycles, int hang,
                                 ahb_req_t expected[$]);
    ahb_req_t late;
    longint   release_cycle;
    longint   accept_cycle;
    int       guard;
    int       stores_before;

    max_wait     = 0;
    err_pct      = 0;
    stuck_cycles = hang;
    stream(8, AhbMemBase);
    drain_all();
    bus_log.delete();
    stores_before = store_errors;
    late_responses = 0;

    // Hung data phase, an address phase behind it and one request in the skid buffer
    start_req(first);
    start_req(second);
    req <= third;
    @(posedge clk);
    if (!ready) fail($sformatf("%s: third request not taken", name));
    req <= '0;
    repeat (wait_before) @(posedge clk);
    if (!(htrans == 2'b10 && !hready)) fail($sformatf("%s: no address phase waiting at the reset", name));

    core_reset_req <= 1'b1;
    repeat (reset_cycles) @(posedge clk);
    core_reset_req <= 1'b0;
    @(posedge clk);
    release_cycle = cycle;

    // A request held from the release is taken only once the old transfers are done
    late = random_req(AhbMemBase);
    req <= late;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!ready && guard < 1000);
    accept_cycle = cycle;
    req <= '0;
    #1;
    if (accept_cycle <= release_cycle + 1) fail($sformatf("%s: request taken in the first cycle after the reset", name));
    if (bus_log.size() != expected.size()) begin
      fail($sformatf("%s: %0d transfers finished on the bus before the next was taken, %0d expected",
                     name, bus_log.size(), expected.size()));
    end
    foreach (expected[i]) begin
      if (i < bus_log.size()) begin
        bus_xfer_t done = bus_log[i];
        if (done.addr != expected[i].addr || done.write != expected[i].write ||
            (done.write && done.wdata != expected[i].wdata)) begin
          fail($sformatf("%s: bus transfer %0d was %08h write %0b data %08h, expected %08h write %0b data %08h",
                         name, i, done.addr, done.write, done.wdata, expected[i].addr,
                         expected[i].write, expected[i].wdata));
        end
        if (done.done >= accept_cycle) fail($sformatf("%s: new request taken while %08h was on the bus", name, done.addr));
      end
    end
    bus_log.delete();
    if (late_responses != 0) fail($sformatf("%s: %0d responses in core reset", name, late_responses));
    foreach (expected[i]) begin
      if (expected[i].addr == ErrAddr && store_errors != stores_before + 1) begin
        fail($sformatf("%s: store error during the reset not raised", name));
      end
    end
    drain_all();
    stream(30, AhbMemBase);
    drain_all();
    $display("%s: released in cycle %0d, next request taken in cycle %0d", name, release_cycle,
             accept_cycle);
  endtask

  task automatic test_core_reset();
    ahb_req_t hung, read_dev, store_mem, store_err, read_skid;
    ahb_req_t expected[$];
    timeout <= 16'd0;
    hung      = fixed_req(1'b1, StuckAddr, 32'h5EED_0001);
    read_dev  = fixed_req(1'b0, AhbDevBase + 32'h10, '0);
    store_mem = fixed_req(1'b1, AhbMemBase + 32'h40, 32'h5EED_0002);
    store_err = fixed_req(1'b1, ErrAddr, 32'h5EED_0003);
    read_skid = fixed_req(1'b0, AhbDevBase + 32'h20, '0);

    // Store in the data phase, device read waiting, store in the skid buffer
    expected = {};
    expected.push_back(hung);
    expected.push_back(read_dev);
    expected.push_back(store_mem);
    core_reset_case("reset9", hung, read_dev, store_mem, 3, 9, 20, expected);
    core_reset_case("reset1", hung, read_dev, store_mem, 3, 1, 20, expected);

    // A read in the skid buffer never reaches the bus
    expected = {};
    expected.push_back(hung);
    expected.push_back(store_mem);
    core_reset_case("skid_read", hung, store_mem, read_skid, 3, 9, 20, expected);

    // Everything ends inside a long reset, a store with an error among it
    expected = {};
    expected.push_back(hung);
    expected.push_back(read_dev);
    expected.push_back(store_err);
    core_reset_case("reset100", hung, read_dev, store_err, 3, 100, 20, expected);

    // Reset after a timeout and a timeout inside the reset: the answered transfers still hold
    // the bus, and the store in the skid buffer is still written
    timeout  <= 16'(Timeout);
    expected = {};
    expected.push_back(hung);
    expected.push_back(read_dev);
    expected.push_back(store_mem);
    core_reset_case("after_timeout", hung, read_dev, store_mem, Timeout + 6, 9, StuckLong, expected);
    core_reset_case("timeout_in_reset", hung, read_dev, store_mem, 3, 20, 40, expected);
    timeout  <= 16'd0;
    if (timeout_events != 2) fail($sformatf("%0d timeout events", timeout_events));

    // A read offered in the cycle the reset is requested is refused and never issued
    bus_log.delete();
    req <= read_skid;
    core_reset_req <= 1'b1;
    @(posedge clk);
    req <= '0;
    repeat (5) @(posedge clk);
    core_reset_req <= 1'b0;
    repeat (10) @(posedge clk);
    if (bus_log.size() != 0) fail("read offered with the reset request reached the bus");
    stream(20, AhbMemBase);
    drain_all();
  endtask

  // Upsets: one copy of the manager's triplicated state takes a flipped bit at a falling edge
  // every seven cycles while a transfer is in flight. The subordinate's record must be as
  // without them.
  logic [255:0] upset_word;
  int upsets = 0;

  task automatic upset_loop();
    forever begin
      repeat (7) @(negedge clk);
      if (rst_n && !dut.bus_idle) begin
        case (upsets % 3)
          0: `DOR_TB_FLIP_COPY(dut.u_state.copy_a_q, upset_word)
          1: `DOR_TB_FLIP_COPY(dut.u_state.copy_b_q, upset_word)
          default: `DOR_TB_FLIP_COPY(dut.u_state.copy_c_q, upset_word)
        endcase
        upsets++;
      end
    end
  endtask

  // One copy of the write data register takes a flipped bit at a falling edge of every write's
  // data phase. HWDATA must not move, and the subordinate must record the word sent.
  logic [255:0] wdata_word;
  logic [31:0]  wdata_before;
  int wdata_upsets = 0;

  task automatic wdata_upset_loop();
    forever begin
      @(negedge clk);
      if (rst_n && dut.data_valid_q && dut.data_write_q) begin
        wdata_before = hwdata;
        case (wdata_upsets % 3)
          0: `DOR_TB_FLIP_COPY(dut.u_hwdata.copy_a_q, wdata_word)
          1: `DOR_TB_FLIP_COPY(dut.u_hwdata.copy_b_q, wdata_word)
          default: `DOR_TB_FLIP_COPY(dut.u_hwdata.copy_c_q, wdata_word)
        endcase
        if (hwdata !== wdata_before) begin
          fail($sformatf("HWDATA moved from %08h to %08h with one copy flipped", wdata_before,
                         hwdata));
        end
        wdata_upsets++;
      end
    end
  endtask

  task automatic test_upset();
    fork
      upset_loop();
      wdata_upset_loop();
    join_none
    test_random();
    disable fork;
    if (upsets < 1000) fail($sformatf("only %0d upsets planted", upsets));
    if (wdata_upsets < 1000) fail($sformatf("only %0d write data upsets planted", wdata_upsets));
    $display("upset: %0d upsets, %0d of them in the write data", upsets + wdata_upsets,
             wdata_upsets);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    req     = '0;
    timeout = '0;
    hready  = 1'b1;
    hresp   = 1'b0;
    hrdata  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    case (test)
      "random":   test_random();
      "pipeline": test_pipeline();
      "timeout":  test_timeout();
      "reset":    test_reset();
      "upset":    test_upset();
      "core_reset": test_core_reset();
      default:    fail($sformatf("unknown test %s", test));
    endcase
    repeat (5) @(posedge clk);
    if (errors == 0) $display("TEST PASSED %s", test);
    else $display("TEST FAILED %s: %0d errors", test, errors);
    $finish;
  end

endmodule
