// DR-07 and power-on clearing properties of an 8-word TCM, watching one freely chosen word
module fv_tcm
  import dor_pkg::*;
  import fv_codec_pkg::*;
(
  input logic           clk_i,
  input logic           rst_ni,
  input tcm_req_t       fetch_req_i,
  input tcm_req_t       load_req_i,
  input tcm_req_t       drain_free_i,
  input tcm_req_t       apb_free_i,
  input logic     [1:0] scrub_period_i,
  input bit_inj_t       inj_i,
  input logic     [2:0] watch_word_i
);

  // Two data macros of 4 rows and four check macros of 2 rows
  localparam int unsigned Bytes = 32;
  localparam int unsigned DataDepth = 4;
  localparam int unsigned CheckDepth = 2;
  localparam int unsigned InitCycles = DataDepth;
  localparam int unsigned WordAddrW = 3;
  localparam int unsigned ClearCountW = 5;

  typedef logic [WordAddrW-1:0] fv_word_t;

  // Write data bytes are 00 or FF, one free bit each. The code is linear, so every correction
  // and rewrite decision depends on the flipped bit only, and two values per byte still tell
  // any two writes apart.
  tcm_req_t drain_req;
  tcm_req_t apb_req;

  always_comb begin
    drain_req       = drain_free_i;
    drain_req.wdata = spread_bytes(level_t'(drain_free_i.wdata));
    apb_req         = apb_free_i;
    apb_req.wdata   = spread_bytes(level_t'(apb_free_i.wdata));
  end

  logic       fetch_ready;
  logic       load_ready;
  logic       drain_ready;
  logic       apb_ready;
  tcm_rsp_t   fetch_rsp;
  tcm_rsp_t   load_rsp;
  tcm_rsp_t   apb_rsp;
  err_event_t unused_ue_fetch;
  err_event_t unused_ue_load;
  err_event_t unused_ce;
  err_event_t unused_scrub_ue;
  logic       init_done;

  dor_tcm #(
    .Bytes     (Bytes),
    .HasFetch  (1'b1),
    .BaseAddr  (ItcmBase),
    .PeriodW   (2),
    .DataDepth (DataDepth),
    .CheckDepth(CheckDepth)
  ) dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fetch_req_i   (fetch_req_i),
    .fetch_denied_i(1'b0),
    .fetch_ready_o (fetch_ready),
    .fetch_rsp_o   (fetch_rsp),
    .load_req_i    (load_req_i),
    .load_ready_o  (load_ready),
    .load_rsp_o    (load_rsp),
    .drain_req_i   (drain_req),
    .drain_ready_o (drain_ready),
    .apb_req_i     (apb_req),
    .apb_ready_o   (apb_ready),
    .apb_rsp_o     (apb_rsp),
    .scrub_period_i(scrub_period_i),
    .scrub_hold_i  (1'b0),
    .inj_i         (inj_i),
    .err_ue_fetch_o(unused_ue_fetch),
    .err_ue_load_o (unused_ue_load),
    .err_ce_o      (unused_ce),
    .err_scrub_ue_o(unused_scrub_ue),
    .init_done_o   (init_done)
  );

  function automatic fv_word_t word_of(word_t addr);
    return addr[WordAddrW+1:2];
  endfunction

  function automatic word_t merge_bytes(word_t old_data, word_t new_data,
                                        logic [NumBytes-1:0] strb);
    word_t merged;
    for (int unsigned b = 0; b < NumBytes; b++) begin
      merged[b*ByteW+:ByteW] = strb[b] ? new_data[b*ByteW+:ByteW] : old_data[b*ByteW+:ByteW];
    end
    return merged;
  endfunction

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Watched word, fixed for the whole run
  fv_word_t watch_word_q;

  always_ff @(posedge clk_i) begin
    watch_word_q <= watch_word_i;
  end

  always_comb begin
    assume (!started_q || (watch_word_i == watch_word_q));
  end

  // Port rules the requesters keep
  logic     drain_waiting_q;
  logic     apb_waiting_q;
  tcm_req_t drain_held_q;
  tcm_req_t apb_held_q;

  always_ff @(posedge clk_i) begin
    drain_waiting_q <= rst_ni && drain_req.valid && !drain_ready;
    apb_waiting_q   <= rst_ni && apb_req.valid && !apb_ready;
    drain_held_q    <= drain_req;
    apb_held_q      <= apb_req;
  end

  always_comb begin
    assume (!load_req_i.write);
    assume (!fetch_req_i.write);
    assume (!drain_req.valid || (drain_req.write && (|drain_req.strb)));
    assume (!apb_req.valid || !apb_req.write || (|apb_req.strb));
    assume (!drain_waiting_q || (drain_req == drain_held_q));
    assume (!apb_waiting_q || (apb_req == apb_held_q));
  end

  // One injected flip per run, so the watched word never holds more than one bad bit and
  // every read of it must be corrected
  logic injected_q;

  always_ff @(posedge clk_i) begin
    injected_q <= rst_ni && (injected_q || inj_i.valid);
  end

  always_comb begin
    assume (!injected_q || !inj_i.valid);
  end

  // Grants seen at the ports
  logic                load_grant;
  logic                fetch_grant;
  logic                drain_grant;
  logic                apb_grant;
  logic                write_grant;
  logic                read_grant;
  fv_word_t            write_word;
  word_t               write_data;
  logic [NumBytes-1:0] write_strb;
  fv_word_t            read_word;
  tcm_rsp_t            read_rsp;

  assign load_grant  = load_req_i.valid && load_ready;
  assign fetch_grant = fetch_req_i.valid && fetch_ready;
  assign drain_grant = drain_req.valid && drain_ready;
  assign apb_grant   = apb_req.valid && apb_ready;
  assign write_grant = drain_grant || (apb_grant && apb_req.write);
  assign read_grant  = load_grant || fetch_grant || (apb_grant && !apb_req.write);
  assign write_word  = drain_grant ? word_of(drain_req.addr) : word_of(apb_req.addr);
  assign write_data  = drain_grant ? drain_req.wdata : apb_req.wdata;
  assign write_strb  = drain_grant ? drain_req.strb : apb_req.strb;
  assign read_word   = load_grant ? word_of(load_req_i.addr)
                       : fetch_grant ? word_of(fetch_req_i.addr) : word_of(apb_req.addr);
  assign read_rsp    = load_rsp.valid ? load_rsp : fetch_rsp.valid ? fetch_rsp : apb_rsp;

  // Reference value of the watched word, zero after clearing
  word_t expected_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else if (write_grant && (write_word == watch_word_q)) begin
      expected_q <= merge_bytes(expected_q, write_data, write_strb);
    end
  end

  // Reads of the watched word and the value they must return two cycles later
  logic  watch_read1_q;
  logic  watch_read2_q;
  word_t watch_data1_q;
  word_t watch_data2_q;

  always_ff @(posedge clk_i) begin
    watch_read1_q <= rst_ni && read_grant && (read_word == watch_word_q);
    watch_read2_q <= rst_ni && watch_read1_q;
    watch_data1_q <= expected_q;
    watch_data2_q <= watch_data1_q;
  end

  // Cycles spent clearing
  logic [ClearCountW-1:0] clear_cycles_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_cycles_q <= '0;
    end else if (!init_done && !(&clear_cycles_q)) begin
      clear_cycles_q <= clear_cycles_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_one_grant :
      assert ((3'(load_grant) + 3'(fetch_grant) + 3'(drain_grant) + 3'(apb_grant)) <= 3'd1);
      a_dr07_read_sees_writes :
      assert (!watch_read2_q
              || (read_rsp.valid && !read_rsp.ecc_err && (read_rsp.rdata == watch_data2_q)));
      a_idle_while_clearing :
      assert (init_done || !(load_ready || fetch_ready || drain_ready || apb_ready));
      a_clear_cycles :
      assert (init_done == (clear_cycles_q == ClearCountW'(InitCycles)));
    end
  end

endmodule
