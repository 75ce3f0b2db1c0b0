// TCM unit testbench with a reference memory model
`include "dor_tb_flip.svh"
`timescale 1ns / 1ps

module tb_tcm #(
  parameter int unsigned Bytes    = 65536,
  parameter bit          HasFetch = 1'b1
);
  import dor_pkg::*;

  localparam int unsigned Words        = Bytes / 4;
  localparam int unsigned WordAddrW    = $clog2(Words);
  localparam int unsigned DataWords    = 8192;
  localparam int unsigned CheckWords   = 4096;
  localparam int unsigned DataAddrW    = $clog2(DataWords);
  localparam int unsigned CheckAddrW   = $clog2(CheckWords);
  localparam int unsigned NumData      = Words / DataWords;
  localparam int unsigned NumCheck     = Words / CheckWords;
  // Hot windows straddle a data macro boundary, or a check macro one in a single-macro TCM
  localparam int unsigned Boundary     = (NumData > 1) ? DataWords : CheckWords;
  // Clearing writes every data macro in parallel, one row per cycle
  localparam int unsigned InitCycles   = DataWords;
  localparam int unsigned StoredW      = 39;
  localparam int unsigned DataW        = 32;
  localparam word_t       Base         = DtcmBase;
  localparam int unsigned DrainMaxWait = 8;
  localparam int unsigned ApbMaxWait   = 16;
  localparam int unsigned ScrubMaxWait = 32;
  localparam longint      Watchdog     = 450000;

  // Hold-off bounds as documented for the unit
  localparam int unsigned DrainBound = DrainMaxWait + 2;
  localparam int unsigned ApbBound   = ApbMaxWait + 5;
  localparam int unsigned ScrubBound = ScrubMaxWait + 8;

  typedef logic [StoredW-1:0] stored_t;

  logic clk = 1'b0;
  // Reset falls at time zero, so two-state simulators see the edge too
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;
  always #7.8125 clk = ~clk;

  tcm_req_t    fetch_req, load_req, drain_req, apb_req;
  logic        fetch_denied;
  logic        fetch_ready, load_ready, drain_ready, apb_ready;
  tcm_rsp_t    fetch_rsp, load_rsp, apb_rsp;
  logic [15:0] scrub_period;
  bit_inj_t    inj;
  err_event_t  err_ue_fetch, err_ue_load, err_ce, err_scrub_ue;
  logic        init_done;

  dor_tcm #(
    .Bytes       (Bytes),
    .HasFetch    (HasFetch),
    .BaseAddr    (Base),
    .DrainMaxWait(DrainMaxWait),
    .ApbMaxWait  (ApbMaxWait),
    .ScrubMaxWait(ScrubMaxWait)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .fetch_req_i   (fetch_req),
    .fetch_denied_i(fetch_denied),
    .fetch_ready_o (fetch_ready),
    .fetch_rsp_o   (fetch_rsp),
    .load_req_i    (load_req),
    .load_ready_o  (load_ready),
    .load_rsp_o    (load_rsp),
    .drain_req_i   (drain_req),
    .drain_ready_o (drain_ready),
    .apb_req_i     (apb_req),
    .apb_ready_o   (apb_ready),
    .apb_rsp_o     (apb_rsp),
    .scrub_period_i(scrub_period),
    .scrub_hold_i  (1'b0),
    .inj_i         (inj),
    .err_ue_fetch_o(err_ue_fetch),
    .err_ue_load_o (err_ue_load),
    .err_ce_o      (err_ce),
    .err_scrub_ue_o(err_scrub_ue),
    .init_done_o   (init_done)
  );

  // Code check of the encoder and decoder on their own
  word_t        chk_data_in, chk_data_out;
  logic [6:0]   chk_check, chk_check_in;
  word_t        chk_data_flipped;
  logic         chk_single, chk_double;

  dor_secded_enc u_enc (
    .data_i (chk_data_in),
    .check_o(chk_check)
  );

  dor_secded_dec u_dec (
    .data_i  (chk_data_flipped),
    .check_i (chk_check_in),
    .data_o  (chk_data_out),
    .single_o(chk_single),
    .double_o(chk_double)
  );

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Backdoor into the macro models: stored bits 0-31 sit in the data macros,
  // bits 32-38 in bits 0-6 of the check macros
  localparam int BdPoke = 0;
  localparam int BdFlip = 1;
  localparam int BdPeek = 2;

  int      bd_word;
  int      bd_bit;
  int      bd_mode;
  stored_t bd_value;
  stored_t bd_seen;
  event    bd_go;

  for (genvar d = 0; d < NumData; d++) begin : g_bd_data
    always @(bd_go) begin
      if (bd_word / DataWords == d) begin
        if (bd_mode == BdPoke) begin
          dut.g_data[d].u_sram.u_model.poke(DataAddrW'(bd_word % DataWords), bd_value[31:0]);
        end else if (bd_mode == BdFlip && bd_bit < DataW) begin
          dut.g_data[d].u_sram.u_model.flip_bit(DataAddrW'(bd_word % DataWords), 5'(bd_bit));
        end
        bd_seen[31:0] = dut.g_data[d].u_sram.u_model.peek(DataAddrW'(bd_word % DataWords));
      end
    end
  end

  for (genvar c = 0; c < NumCheck; c++) begin : g_bd_check
    always @(bd_go) begin
      if (bd_word / CheckWords == c) begin
        if (bd_mode == BdPoke) begin
          dut.g_check[c].u_sram.u_model.poke(CheckAddrW'(bd_word % CheckWords),
                                             {1'b0, bd_value[38:32]});
        end else if (bd_mode == BdFlip && bd_bit >= DataW) begin
          dut.g_check[c].u_sram.u_model.flip_bit(CheckAddrW'(bd_word % CheckWords),
                                                 3'(bd_bit - DataW));
        end
        bd_seen[38:32] = 7'(dut.g_check[c].u_sram.u_model.peek(
            CheckAddrW'(bd_word % CheckWords)));
      end
    end
  end

  task automatic bd_poke(int word, stored_t value);
    bd_word  = word;
    bd_value = value;
    bd_mode  = BdPoke;
    ->bd_go;
    #1ps;
  endtask

  // Read a stored word without changing it
  task automatic bd_peek(int word, output stored_t value);
    bd_word = word;
    bd_mode = BdPeek;
    ->bd_go;
    #1ps;
    value = bd_seen;
  endtask

  task automatic bd_flip_bit(int word, int bit_index);
    bd_word = word;
    bd_bit  = bit_index;
    bd_mode = BdFlip;
    ->bd_go;
    #1ps;
  endtask

  // Reference model
  word_t  ref_data [Words];
  bit     ref_bad  [Words];
  bit     planted  [Words];
  bit     single_words[int];
  bit     double_words[int];
  longint last_grant[int];

  typedef struct {
    longint due;
    int     word;
    word_t  data;
    bit     bad;
  } expect_t;

  localparam int PortLoad = 0;
  localparam int PortFetch = 1;
  localparam int PortApb = 2;
  expect_t expected[3][$];

  int ce_events[int];
  int scrub_ue_events[int];
  int load_ue_events;
  int fetch_ue_events;
  int responses;

  int drain_wait, apb_wait, scrub_wait;
  int init_cycles;
  int scrub_grants;
  bit init_seen;
  int inits;
  int drain_wait_max, apb_wait_max, scrub_wait_max;

  function automatic int word_of(word_t addr);
    return int'(addr[WordAddrW+1:2]);
  endfunction

  function automatic word_t merge(word_t old_data, word_t new_data, logic [3:0] strb);
    word_t result;
    for (int b = 0; b < 4; b++) begin
      result[b*8+:8] = strb[b] ? new_data[b*8+:8] : old_data[b*8+:8];
    end
    return result;
  endfunction

  function automatic void note_read(int port, int word);
    expect_t item;
    item.due  = cycle + 2;
    item.word = word;
    item.data = ref_data[word];
    item.bad  = ref_bad[word];
    expected[port].push_back(item);
    last_grant[word] = cycle;
  endfunction

  function automatic void note_write(int word, word_t data, logic [3:0] strb);
    if (strb == 4'hF) begin
      ref_bad[word] = 1'b0;
    end
    ref_data[word]   = merge(ref_data[word], data, strb);
    last_grant[word] = cycle;
  endfunction

  function automatic void check_rsp(int index, string port, tcm_rsp_t rsp);
    expect_t item;
    if (!rsp.valid) begin
      if (expected[index].size() != 0 && expected[index][0].due <= cycle) begin
        fail($sformatf("%s: response for word %0d missing", port, expected[index][0].word));
        void'(expected[index].pop_front());
      end
      return;
    end
    if (expected[index].size() == 0) begin
      fail($sformatf("%s: response without a request", port));
      return;
    end
    item = expected[index].pop_front();
    responses++;
    if (item.due != cycle) begin
      fail($sformatf("%s: response for word %0d at cycle %0d, expected %0d",
                     port, item.word, cycle, item.due));
    end
    if (rsp.ecc_err != item.bad) begin
      fail($sformatf("%s: word %0d ecc_err %0b, expected %0b", port, item.word, rsp.ecc_err,
                     item.bad));
    end else if (!item.bad && rsp.rdata !== item.data) begin
      fail($sformatf("%s: word %0d read %08h, expected %08h", port, item.word, rsp.rdata,
                     item.data));
    end
  endfunction

  // Monitor: grants, responses, events and hold-off
  always @(posedge clk) begin
    if (rst_n) begin
      check_rsp(PortLoad, "load", load_rsp);
      check_rsp(PortFetch, "fetch", fetch_rsp);
      check_rsp(PortApb, "apb", apb_rsp);

      if (err_ce.valid) begin
        if (!single_words.exists(word_of(err_ce.detail)) || err_ce.detail[31:16] != Base[31:16]) begin
          fail($sformatf("corrected-error event at %08h, no single error planted there",
                         err_ce.detail));
        end
        ce_events[word_of(err_ce.detail)]++;
      end
      if (err_scrub_ue.valid) begin
        if (!double_words.exists(word_of(err_scrub_ue.detail))) begin
          fail($sformatf("scrub uncorrectable event at %08h, no double error planted there",
                         err_scrub_ue.detail));
        end
        scrub_ue_events[word_of(err_scrub_ue.detail)]++;
      end
      if (err_ue_load.valid) begin
        if (!double_words.exists(word_of(err_ue_load.detail))) begin
          fail($sformatf("load uncorrectable event at %08h", err_ue_load.detail));
        end
        load_ue_events++;
      end
      if (err_ue_fetch.valid) begin
        if (!double_words.exists(word_of(err_ue_fetch.detail))) begin
          fail($sformatf("fetch uncorrectable event at %08h", err_ue_fetch.detail));
        end
        fetch_ue_events++;
      end

      // Grants in this cycle, at most one
      if ((load_req.valid && load_ready) + (fetch_req.valid && fetch_ready)
          + (drain_req.valid && drain_ready) + (apb_req.valid && apb_ready)
          + int'(dut.grant_scrub) > 1) begin
        fail("more than one grant in a cycle");
      end
      if (load_req.valid && load_ready) begin
        note_read(PortLoad, word_of(load_req.addr));
      end
      if (fetch_req.valid && fetch_ready) begin
        note_read(PortFetch, word_of(fetch_req.addr));
      end
      if (drain_req.valid && drain_ready) begin
        note_write(word_of(drain_req.addr), drain_req.wdata, drain_req.strb);
      end
      if (apb_req.valid && apb_ready) begin
        if (apb_req.write) begin
          note_write(word_of(apb_req.addr), apb_req.wdata, apb_req.strb);
        end else begin
          note_read(PortApb, word_of(apb_req.addr));
        end
      end
      if (dut.grant_scrub) begin
        scrub_grants++;
        last_grant[int'(dut.scrub_word)] = cycle;
      end

      // Hold-off, measured from the ports once the array is clear
      drain_wait = (init_done && drain_req.valid && !drain_ready) ? drain_wait + 1 : 0;
      apb_wait   = (init_done && apb_req.valid && !apb_ready) ? apb_wait + 1 : 0;
      scrub_wait = (init_done && dut.scrub_valid && !dut.grant_scrub) ? scrub_wait + 1 : 0;
      if (drain_wait > drain_wait_max) drain_wait_max = drain_wait;
      if (apb_wait > apb_wait_max) apb_wait_max = apb_wait;
      if (scrub_wait > scrub_wait_max) scrub_wait_max = scrub_wait;
      if (drain_wait > DrainBound) fail($sformatf("drain held off %0d cycles", drain_wait));
      if (apb_wait > ApbBound) fail($sformatf("APB held off %0d cycles", apb_wait));
      if (scrub_wait > ScrubBound) fail($sformatf("scrubber held off %0d cycles", scrub_wait));
    end
    // Clearing: nothing ready, done after exactly InitCycles cycles out of reset
    if (!init_done && (load_ready !== 1'b0 || fetch_ready !== 1'b0 || drain_ready !== 1'b0
                       || apb_ready !== 1'b0 || dut.grant_scrub !== 1'b0)) begin
      fail("a port is ready while the array is being cleared");
    end
    if (!rst_n) begin
      init_cycles = 0;
      init_seen   = 1'b0;
    end else if (!init_done) begin
      init_cycles++;
    end else if (!init_seen) begin
      init_seen = 1'b1;
      inits++;
      if (init_cycles != InitCycles) begin
        fail($sformatf("clearing took %0d cycles, expected %0d", init_cycles, InitCycles));
      end
    end
    if (init_seen && !init_done) fail("init_done fell without a reset");

    cycle++;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: test did not finish");
    end
  end

  // Stimulus helpers
  task automatic idle_ports();
    fetch_req <= '0;
    fetch_denied <= 1'b0;
    load_req  <= '0;
    drain_req <= '0;
    apb_req   <= '0;
    inj       <= '0;
  endtask

  function automatic stored_t encode(word_t data);
    stored_t value;
    value[31:0] = data;
    for (int r = 0; r < 7; r++) begin
      value[32+r] = ^(data & dor_mem_pkg::check_row_mask(r));
    end
    return value;
  endfunction

  // Reference after clearing: every word zero, nothing planted
  function automatic void forget_errors();
    foreach (ref_data[w]) begin
      ref_data[w] = '0;
      ref_bad[w]  = 1'b0;
      planted[w]  = 1'b0;
    end
    single_words.delete();
    double_words.delete();
    last_grant.delete();
  endfunction

  task automatic check_cleared();
    stored_t value;
    int      bad;
    for (int w = 0; w < Words; w++) begin
      bd_peek(w, value);
      if (value !== encode('0)) begin
        if (bad < 4) fail($sformatf("word %0d holds %010h after clearing", w, value));
        bad++;
      end
    end
    if (bad != 0) fail($sformatf("%0d words not cleared", bad));
  endtask

  task automatic preload();
    for (int w = 0; w < Words; w++) begin
      ref_data[w] = $urandom();
      ref_bad[w]  = 1'b0;
      bd_poke(w, encode(ref_data[w]));
    end
  endtask

  function automatic bit quiet(int word);
    return !last_grant.exists(word) || (cycle - last_grant[word] > 4);
  endfunction

  // Plant errors only where no access is in flight, so the reference stays exact
  task automatic plant_single(int word, int bit_index);
    planted[word] = 1'b1;
    single_words[word] = 1'b1;
    bd_flip_bit(word, bit_index);
  endtask

  task automatic plant_double(int word);
    int first, second;
    first  = $urandom_range(StoredW - 1);
    second = (first + 1 + $urandom_range(StoredW - 2)) % StoredW;
    planted[word] = 1'b1;
    double_words[word] = 1'b1;
    ref_bad[word] = 1'b1;
    bd_flip_bit(word, first);
    bd_flip_bit(word, second);
  endtask

  function automatic int pick_word(int hot_base, int hot_size);
    if ($urandom_range(3) != 0) begin
      return (hot_base + $urandom_range(hot_size - 1)) % Words;
    end
    return $urandom_range(Words - 1);
  endfunction

  function automatic tcm_req_t read_req(int word);
    tcm_req_t req;
    req       = '0;
    req.valid = 1'b1;
    req.addr  = word_t'(word) << 2;
    return req;
  endfunction

  function automatic tcm_req_t write_req(int word, word_t data, logic [3:0] strb);
    tcm_req_t req;
    req       = '0;
    req.valid = 1'b1;
    req.write = 1'b1;
    req.addr  = word_t'(word) << 2;
    req.strb  = strb;
    req.wdata = data;
    return req;
  endfunction

  function automatic logic [3:0] random_strb(int partial_pct);
    logic [3:0] strb;
    if ($urandom_range(99) >= partial_pct) return 4'hF;
    case ($urandom_range(2))
      0: strb = 4'b0001 << $urandom_range(3);
      1: strb = $urandom_range(1) ? 4'b0011 : 4'b1100;
      default: strb = 4'(1 + $urandom_range(13));
    endcase
    return strb;
  endfunction

  // Random traffic on every port for a number of cycles
  task automatic run_random(int cycles, int load_pct, int fetch_pct, int drain_pct, int apb_pct,
                            int partial_pct, int plant_pct, int hot_base, int hot_size);
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      load_req  <= ($urandom_range(99) < load_pct) ? read_req(pick_word(hot_base, hot_size)) : '0;
      fetch_req <= (HasFetch && $urandom_range(99) < fetch_pct)
                   ? read_req(pick_word(hot_base, hot_size)) : '0;
      if (!drain_req.valid || drain_ready) begin
        drain_req <= ($urandom_range(99) < drain_pct)
                     ? write_req(pick_word(hot_base, hot_size), $urandom(), random_strb(partial_pct))
                     : '0;
      end
      if (!apb_req.valid || apb_ready) begin
        if ($urandom_range(99) < apb_pct) begin
          apb_req <= $urandom_range(1)
                     ? read_req(pick_word(hot_base, hot_size))
                     : write_req(pick_word(hot_base, hot_size), $urandom(), random_strb(partial_pct));
        end else begin
          apb_req <= '0;
        end
      end
      if ($urandom_range(999) < plant_pct) begin
        @(negedge clk);
        begin
          int word;
          word = pick_word(hot_base, hot_size);
          if (!planted[word] && quiet(word)) begin
            if ($urandom_range(3) == 0) plant_double(word);
            else plant_single(word, $urandom_range(StoredW - 1));
          end
        end
      end
    end
    @(posedge clk);
    load_req  <= '0;
    fetch_req <= '0;
    while ((drain_req.valid && !drain_ready) || (apb_req.valid && !apb_ready)) begin
      if (drain_ready) drain_req <= '0;
      if (apb_ready) apb_req <= '0;
      @(posedge clk);
    end
    idle_ports();
    repeat (8) @(posedge clk);
  endtask

  // APB read of one word, checked by the monitor
  task automatic apb_read(int word);
    @(posedge clk);
    apb_req <= read_req(word);
    do @(posedge clk); while (!apb_ready);
    apb_req <= '0;
  endtask

  task automatic readback(int first, int last);
    for (int w = first; w <= last; w++) begin
      apb_read(w);
    end
    repeat (4) @(posedge clk);
  endtask

  // Tests
  task automatic test_secded();
    int cases;
    for (int n = 0; n < 300; n++) begin
      word_t data;
      data = (n == 0) ? '0 : (n == 1) ? '1 : $urandom();
      chk_data_in = data;
      #1;
      chk_data_flipped = data;
      chk_check_in = chk_check;
      #1;
      if (chk_single || chk_double || chk_data_out !== data) fail("clean word flagged");
      for (int i = 0; i < StoredW; i++) begin
        stored_t stored;
        stored = {chk_check, data} ^ (stored_t'(1) << i);
        {chk_check_in, chk_data_flipped} = stored;
        #1;
        cases++;
        if (!chk_single || chk_double || chk_data_out !== data) begin
          fail($sformatf("single flip of bit %0d in %08h not corrected", i, data));
        end
        for (int j = i + 1; j < StoredW; j++) begin
          {chk_check_in, chk_data_flipped} = stored ^ (stored_t'(1) << j);
          #1;
          cases++;
          if (chk_single || !chk_double) begin
            fail($sformatf("double flip of bits %0d, %0d in %08h not detected", i, j, data));
          end
        end
      end
    end
    $display("secded: %0d flipped words checked", cases);
  endtask

  task automatic test_random();
    scrub_period <= 16'd7;
    run_random(6000, 60, 30, 40, 20, 40, 20, 0, 48);
    run_random(6000, 40, 40, 50, 30, 50, 20, Boundary - 24, 48);
    run_random(6000, 90, 50, 60, 40, 30, 10, Words - 32, 32);
    scrub_period <= 16'd1;
    run_random(3000, 20, 10, 30, 30, 50, 20, 100, 64);
    scrub_period <= 16'd0;
    readback(0, 47);
    readback(Boundary - 24, Boundary + 23);
    readback(Words - 32, Words - 1);
    readback(100, 163);
    $display("random: %0d responses, %0d corrected events, %0d uncorrectable scrub events",
             responses, ce_events.size(), scrub_ue_events.size());
    if (ce_events.size() == 0 || scrub_ue_events.size() == 0) fail("no error events seen");
  endtask

  // Upsets: one copy of a stage register takes a flipped bit at a falling edge every five
  // cycles while the stage holds an access, and every fourth upset goes to one copy of the
  // clearing flags, the injection flag, the hold-off counters or the scrub position instead.
  // Responses and the array must be as without them.
  logic [255:0] upset_word;
  int upsets = 0;
  int flag_upsets = 0;

  task automatic upset_flag(int index, int copy);
    case (3 * index + copy)
      0: `DOR_TB_FLIP_COPY(dut.u_init_busy.copy_a_q, upset_word)
      1: `DOR_TB_FLIP_COPY(dut.u_init_busy.copy_b_q, upset_word)
      2: `DOR_TB_FLIP_COPY(dut.u_init_busy.copy_c_q, upset_word)
      3: `DOR_TB_FLIP_COPY(dut.u_init_row.copy_a_q, upset_word)
      4: `DOR_TB_FLIP_COPY(dut.u_init_row.copy_b_q, upset_word)
      5: `DOR_TB_FLIP_COPY(dut.u_init_row.copy_c_q, upset_word)
      6: `DOR_TB_FLIP_COPY(dut.u_inj_pending.copy_a_q, upset_word)
      7: `DOR_TB_FLIP_COPY(dut.u_inj_pending.copy_b_q, upset_word)
      8: `DOR_TB_FLIP_COPY(dut.u_inj_pending.copy_c_q, upset_word)
      9: `DOR_TB_FLIP_COPY(dut.u_arb.u_wait.copy_a_q, upset_word)
      10: `DOR_TB_FLIP_COPY(dut.u_arb.u_wait.copy_b_q, upset_word)
      11: `DOR_TB_FLIP_COPY(dut.u_arb.u_wait.copy_c_q, upset_word)
      12: `DOR_TB_FLIP_COPY(dut.u_scrubber.u_word.copy_a_q, upset_word)
      13: `DOR_TB_FLIP_COPY(dut.u_scrubber.u_word.copy_b_q, upset_word)
      default: `DOR_TB_FLIP_COPY(dut.u_scrubber.u_word.copy_c_q, upset_word)
    endcase
  endtask

  task automatic upset_loop();
    forever begin
      repeat (5) @(negedge clk);
      if (upsets % 4 == 3) begin
        upset_flag(flag_upsets % 5, (flag_upsets / 5) % 3);
        flag_upsets++;
        upsets++;
      end else if (dut.s1_valid_q || dut.s2_valid_q) begin
        case (upsets % 6)
          0: `DOR_TB_FLIP_COPY(dut.u_s1.copy_a_q, upset_word)
          1: `DOR_TB_FLIP_COPY(dut.u_s2.copy_b_q, upset_word)
          2: `DOR_TB_FLIP_COPY(dut.u_s1.copy_c_q, upset_word)
          3: `DOR_TB_FLIP_COPY(dut.u_s2.copy_a_q, upset_word)
          4: `DOR_TB_FLIP_COPY(dut.u_s1.copy_b_q, upset_word)
          default: `DOR_TB_FLIP_COPY(dut.u_s2.copy_c_q, upset_word)
        endcase
        upsets++;
      end
    end
  endtask

  // Upsets of the clearing flags while the array is cleared, one copy every three cycles. The
  // clearing must end on time and leave every word clear.
  int clear_upsets = 0;

  task automatic clear_upset_loop();
    wait (rst_n);
    while (!init_done) begin
      repeat (3) @(negedge clk);
      if (!init_done) begin
        upset_flag(clear_upsets % 2, (clear_upsets / 2) % 3);
        clear_upsets++;
      end
    end
  endtask

  task automatic test_init_upset();
    if (clear_upsets < 100) fail($sformatf("only %0d upsets while clearing", clear_upsets));
    fork
      upset_loop();
    join_none
    test_init();
    disable fork;
    $display("init_upset: %0d upsets while clearing, %0d after", clear_upsets, upsets);
  endtask

  task automatic test_upset();
    fork
      upset_loop();
    join_none
    run_random(6000, 60, 30, 60, 20, 70, 0, 0, 48);
    disable fork;
    readback(0, 47);
    $display("upset: %0d upsets, %0d of them in the flags, %0d responses", upsets, flag_upsets,
             responses);
    if (upsets < 500) fail($sformatf("only %0d upsets planted", upsets));
  endtask

  // Flips in count fresh words, a double flip in every period-th one and a single in the rest
  task automatic plant_mix(int count, int period, output int singles[$], output int doubles[$]);
    singles.delete();
    doubles.delete();
    for (int n = 0; n < count; n++) begin
      int word;
      do word = $urandom_range(Words - 1); while (planted[word]);
      if (n % period == period - 1) begin
        plant_double(word);
        doubles.push_back(word);
      end else begin
        plant_single(word, $urandom_range(StoredW - 1));
        singles.push_back(word);
      end
    end
  endtask

  // Scrubber repairs every single flip within one pass and reports doubles
  task automatic test_scrub();
    int singles[$];
    int doubles[$];
    int pass_cycles;
    plant_mix(40, 4, singles, doubles);
    // One pass at period 2 under light load traffic; the bound covers hold-off
    pass_cycles = Words * (2 + 1) + 64;
    @(posedge clk);
    scrub_period <= 16'd2;
    run_random(pass_cycles, 20, 10, 0, 0, 0, 0, 0, Words);
    scrub_period <= 16'd0;
    foreach (singles[i]) begin
      if (!ce_events.exists(singles[i])) begin
        fail($sformatf("single flip in word %0d not corrected in one pass", singles[i]));
      end
    end
    foreach (doubles[i]) begin
      if (!scrub_ue_events.exists(doubles[i])) begin
        fail($sformatf("double flip in word %0d not reported by the scrubber", doubles[i]));
      end
    end
    // Repaired: a second flip in a different bit must now be a single error
    ce_events.delete();
    foreach (singles[i]) begin
      bd_flip_bit(singles[i], 38 - (i % 5));
      apb_read(singles[i]);
    end
    repeat (6) @(posedge clk);
    foreach (singles[i]) begin
      if (!ce_events.exists(singles[i])) begin
        fail($sformatf("word %0d: second flip not corrected, first flip was not repaired",
                       singles[i]));
      end
    end
    $display("scrub: %0d singles repaired, %0d doubles reported", singles.size(),
             doubles.size());
  endtask

  logic [WordAddrW-1:0] force_word;

  // DR-07: a store to a word with a correctable error races the correction rewrite
  task automatic race_one(bit from_scrub, logic [3:0] strb, int offset);
    int word;
    word_t data;
    do word = $urandom_range(Words - 1); while (planted[word]);
    data = $urandom();
    plant_single(word, $urandom_range(StoredW - 1));
    @(posedge clk);
    if (from_scrub) begin
      // Walk the scrubber to the word, then race the store against its read
      force_word = WordAddrW'(word);
      force dut.u_scrubber.word_q = force_word;
      scrub_period <= 16'd1;
      @(posedge clk);
      release dut.u_scrubber.word_q;
      while (!dut.grant_scrub) @(posedge clk);
      scrub_period <= 16'd0;
    end else begin
      load_req <= read_req(word);
      @(posedge clk);
      while (!load_ready) @(posedge clk);
      load_req <= '0;
    end
    repeat (offset) @(posedge clk);
    drain_req <= write_req(word, data, strb);
    @(posedge clk);
    while (!drain_ready) @(posedge clk);
    drain_req <= '0;
    // Load right behind the store, where a stale rewrite would show
    load_req  <= read_req(word);
    @(posedge clk);
    while (!load_ready) @(posedge clk);
    load_req <= '0;
    repeat (3) @(posedge clk);
    apb_read(word);
    repeat (3) @(posedge clk);
  endtask

  task automatic test_race();
    scrub_period <= 16'd0;
    for (int n = 0; n < 24; n++) begin
      race_one(n % 2, (n % 3 == 0) ? 4'hF : ((n % 3 == 1) ? 4'b0010 : 4'b1100), (n / 6) % 3);
    end
    // Load, then the APB writing the same word, then a load again
    for (int n = 0; n < 8; n++) begin
      int word;
      do word = $urandom_range(Words - 1); while (planted[word]);
      plant_single(word, n);
      @(posedge clk);
      load_req <= read_req(word);
      apb_req  <= write_req(word, $urandom(), (n % 2) ? 4'hF : 4'b0100);
      @(posedge clk);
      load_req <= read_req(word);
      while (!apb_ready) @(posedge clk);
      apb_req <= '0;
      load_req <= '0;
      repeat (4) @(posedge clk);
      apb_read(word);
    end
    // Injected flip on the next write
    for (int n = 0; n < 8; n++) begin
      int word;
      do word = $urandom_range(Words - 1); while (planted[word]);
      planted[word] = 1'b1;
      single_words[word] = 1'b1;
      @(posedge clk);
      inj <= '{valid: 1'b1, bit_index: 6'(n * 5)};
      @(posedge clk);
      inj <= '0;
      drain_req <= write_req(word, $urandom(), 4'hF);
      @(posedge clk);
      while (!drain_ready) @(posedge clk);
      drain_req <= '0;
      apb_read(word);
      repeat (4) @(posedge clk);
      if (ce_events[word] != 1) fail($sformatf("injected flip in word %0d not corrected", word));
    end
    // Back-to-back stores to one word, mixed strobes, with APB writes and loads in between
    for (int n = 0; n < 64; n++) begin
      int word;
      word = $urandom_range(Words - 1);
      @(posedge clk);
      for (int k = 0; k < 4; k++) begin
        drain_req <= write_req(word, $urandom(), random_strb(50));
        if (k == 1) apb_req <= write_req(word, $urandom(), random_strb(50));
        if (k == 2) load_req <= read_req(word);
        else load_req <= '0;
        do begin
          @(posedge clk);
          load_req <= '0;
          if (apb_ready) apb_req <= '0;
        end while (!drain_ready);
        drain_req <= '0;
      end
      while (apb_req.valid && !apb_ready) @(posedge clk);
      apb_req <= '0;
      apb_read(word);
    end
    $display("race: %0d corrected events", ce_events.size());
  endtask

  // DR-07 count: a whole-word drain granted in the cycle after the read that met a single error.
  // The store replaces the word, so the rewrite must not land, but the error is still counted.
  task automatic ce_race_one(bit from_scrub);
    int      word;
    int      earlier;
    word_t   data;
    stored_t seen;
    do word = $urandom_range(Words - 1); while (planted[word]);
    data = $urandom();
    plant_single(word, $urandom_range(StoredW - 1));
    earlier = ce_events.exists(word) ? ce_events[word] : 0;
    @(posedge clk);

    // Read of the word granted in this cycle
    if (from_scrub) begin
      force_word = WordAddrW'(word);
      force dut.u_scrubber.word_q = force_word;
      scrub_period <= 16'd1;
      @(negedge clk);
      while (!dut.grant_scrub) @(negedge clk);
    end else begin
      load_req <= read_req(word);
      @(negedge clk);
      while (!load_ready) @(negedge clk);
    end

    // Store offered in the next cycle, and granted there
    @(posedge clk);
    release dut.u_scrubber.word_q;
    scrub_period <= 16'd0;
    load_req     <= '0;
    drain_req    <= write_req(word, data, 4'hF);
    @(negedge clk);
    if (!drain_ready) fail($sformatf("word %0d: drain not granted right after the read", word));
    while (!drain_ready) @(negedge clk);
    @(posedge clk);
    drain_req <= '0;
    repeat (4) @(posedge clk);

    if ((ce_events.exists(word) ? ce_events[word] : 0) != earlier + 1) begin
      fail($sformatf("word %0d: %0d corrected-error events after the %s read, expected 1", word,
                     (ce_events.exists(word) ? ce_events[word] : 0) - earlier,
                     from_scrub ? "scrub" : "load"));
    end
    bd_peek(word, seen);
    if (seen !== encode(data)) begin
      fail($sformatf("word %0d holds %010h, the store wrote %010h", word, seen, encode(data)));
    end
    apb_read(word);
    repeat (3) @(posedge clk);
  endtask

  task automatic test_ce_race();
    scrub_period <= 16'd0;
    for (int n = 0; n < 16; n++) begin
      ce_race_one(n % 2);
    end
    $display("ce_race: %0d words, %0d corrected events", 16, ce_events.size());
  endtask

  // Full-rate loads, then every requester at once to measure hold-off
  task automatic test_holdoff();
    int rsp_before;
    int ready_low;
    scrub_period <= 16'd0;
    rsp_before = responses;
    for (int i = 0; i < 2000; i++) begin
      @(posedge clk);
      if (i > 0 && !load_ready) ready_low++;
      load_req <= read_req($urandom_range(Words - 1));
    end
    @(posedge clk);
    load_req <= '0;
    repeat (4) @(posedge clk);
    if (ready_low != 0) fail($sformatf("load ready low %0d times with no other traffic", ready_low));
    if (responses - rsp_before != 2000) fail("full-rate loads lost responses");
    scrub_period <= 16'd1;
    run_random(8000, 100, 100, 100, 100, 50, 0, 0, 16);
    run_random(8000, 100, 100, 100, 100, 0, 0, 0, 4);
    scrub_period <= 16'd0;
    $display("holdoff: worst drain %0d (bound %0d), APB %0d (bound %0d), scrubber %0d (bound %0d)",
             drain_wait_max, DrainBound, apb_wait_max, ApbBound, scrub_wait_max, ScrubBound);
    if (drain_wait_max < DrainMaxWait) fail("drain never reached its hold-off limit");
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  int ready_in_reset;
  always @(posedge clk) begin
    if (!rst_n && (load_ready === 1'b1 || fetch_ready === 1'b1 || drain_ready === 1'b1
                   || apb_ready === 1'b1)) begin
      ready_in_reset++;
    end
  end

  task automatic test_reset();
    int first_word;
    scrub_period <= 16'd3;
    fork
      run_random(4000, 60, 30, 50, 30, 50, 0, 0, 32);
      begin
        repeat (1500) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    // Requests keep coming in reset; none may be taken
    load_req  <= read_req(3);
    drain_req <= write_req(5, 32'h0, 4'hF);
    repeat (4) @(posedge clk);
    foreach (expected[p]) expected[p].delete();
    forget_errors();
    drain_req <= '0;

    // A load held from reset is taken in the first cycle after clearing
    first_word = 7;
    load_req <= read_req(first_word);
    @(posedge clk);
    rst_n <= 1'b1;
    do @(negedge clk); while (!init_done);
    if (!load_ready) fail("held load not ready in the first cycle after clearing");
    @(posedge clk);
    load_req <= '0;
    check_cleared();

    run_random(3000, 60, 30, 50, 30, 50, 0, 0, 32);
    scrub_period <= 16'd0;
    readback(0, 31);
    if (ready_in_reset != 0) fail($sformatf("a port was ready %0d times in reset", ready_in_reset));
    if (inits != 2) fail($sformatf("%0d clearings seen, expected 2", inits));
    $display("reset: array cleared again after reset");
  endtask

  // Cleared array under traffic: sub-word stores and scrubbing meet only good zero words
  // Refused fetches: answered as usual, but no event and no correction rewrite
  task automatic fetch_words(int words[$], bit denied);
    foreach (words[i]) begin
      @(posedge clk);
      fetch_req <= read_req(words[i]);
      fetch_denied <= denied;
      do @(posedge clk); while (!fetch_ready);
      fetch_req <= '0;
      fetch_denied <= 1'b0;
    end
    repeat (6) @(posedge clk);
  endtask

  task automatic test_denied();
    int singles[$];
    int doubles[$];
    int fetch_ue_before;
    plant_mix(24, 3, singles, doubles);
    fetch_words(singles, 1'b1);
    fetch_words(doubles, 1'b1);
    if (ce_events.size() != 0 || fetch_ue_events != 0) begin
      fail($sformatf("refused fetches raised %0d corrected and %0d uncorrectable events",
                     ce_events.size(), fetch_ue_events));
    end
    foreach (singles[i]) begin
      stored_t value;
      bd_peek(singles[i], value);
      if (value === encode(ref_data[singles[i]])) begin
        fail($sformatf("word %0d rewritten after a refused fetch", singles[i]));
      end
    end

    // The same words fetched with the PMP's consent
    fetch_ue_before = fetch_ue_events;
    fetch_words(singles, 1'b0);
    fetch_words(doubles, 1'b0);
    foreach (singles[i]) begin
      if (!ce_events.exists(singles[i])) fail($sformatf("word %0d not corrected", singles[i]));
    end
    if (fetch_ue_events - fetch_ue_before != doubles.size()) begin
      fail($sformatf("%0d uncorrectable fetch events for %0d double errors",
                     fetch_ue_events - fetch_ue_before, doubles.size()));
    end
    $display("denied: %0d singles and %0d doubles fetched refused, then allowed", singles.size(),
             doubles.size());
  endtask

  task automatic test_init();
    // One scrub pass alone, then traffic with scrubbing
    scrub_period <= 16'd1;
    repeat (Words + 16) @(posedge clk);
    if (scrub_grants < Words) fail($sformatf("only %0d scrub reads in one pass", scrub_grants));
    run_random(6000, 40, 20, 40, 20, 60, 0, 0, Words);
    scrub_period <= 16'd0;
    readback(0, 63);
    readback(Words - 64, Words - 1);
    if (ce_events.size() != 0 || scrub_ue_events.size() != 0 || load_ue_events != 0
        || fetch_ue_events != 0) begin
      fail("error event on a cleared array");
    end
    $display("init: %0d scrub reads, %0d responses on the cleared array", scrub_grants,
             responses);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    idle_ports();
    scrub_period = '0;
    drain_wait_max = 0;
    apb_wait_max = 0;
    scrub_wait_max = 0;
    forget_errors();
    if (test == "init_upset") begin
      fork
        clear_upset_loop();
      join_none
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    do @(negedge clk); while (!init_done);
    check_cleared();
    if (test != "secded" && test != "init" && test != "init_upset") preload();
    repeat (2) @(posedge clk);
    case (test)
      "secded":  test_secded();
      "random":  test_random();
      "upset":   test_upset();
      "scrub":   test_scrub();
      "race":    test_race();
      "ce_race": test_ce_race();
      "holdoff": test_holdoff();
      "reset":   test_reset();
      "init":    test_init();
      "init_upset": test_init_upset();
      "denied":  test_denied();
      default:   fail($sformatf("unknown test %s", test));
    endcase
    repeat (10) @(posedge clk);
    if (expected[0].size() + expected[1].size() + expected[2].size() != 0) fail("responses outstanding");
    if (inits == 0) fail("clearing never finished");
    if (errors == 0) begin
      $display("TEST PASSED %s", test);
    end else begin
      $display("TEST FAILED %s: %0d errors", test, errors);
    end
    $finish;
  end

endmodule
