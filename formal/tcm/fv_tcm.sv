// DR-07 and power-on clearing properties of an 8-word TCM
module fv_tcm
  import dor_pkg::*;
(
  input logic           clk_i,
  input logic           rst_ni,
  input tcm_req_t       fetch_req_i,
  input tcm_req_t       load_req_i,
  input tcm_req_t       drain_req_i,
  input tcm_req_t       apb_req_i,
  input logic     [1:0] scrub_period_i,
  input bit_inj_t       inj_i
);

  // Two data macros of 4 rows and four check macros of 2 rows
  localparam int unsigned Bytes = 32;
  localparam int unsigned DataDepth = 4;
  localparam int unsigned CheckDepth = 2;
  localparam int unsigned InitCycles = DataDepth;
  localparam int unsigned WordAddrW = 3;

  typedef logic [WordAddrW-1:0] fv_word_t;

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
    .fetch_ready_o (fetch_ready),
    .fetch_rsp_o   (fetch_rsp),
    .load_req_i    (load_req_i),
    .load_ready_o  (load_ready),
    .load_rsp_o    (load_rsp),
    .drain_req_i   (drain_req_i),
    .drain_ready_o (drain_ready),
    .apb_req_i     (apb_req_i),
    .apb_ready_o   (apb_ready),
    .apb_rsp_o     (apb_rsp),
    .scrub_period_i(scrub_period_i),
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

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Port rules the requesters keep
  logic     drain_waiting_q;
  logic     apb_waiting_q;
  tcm_req_t drain_held_q;
  tcm_req_t apb_held_q;

  always_ff @(posedge clk_i) begin
    drain_waiting_q <= rst_ni && drain_req_i.valid && !drain_ready;
    apb_waiting_q   <= rst_ni && apb_req_i.valid && !apb_ready;
    drain_held_q    <= drain_req_i;
    apb_held_q      <= apb_req_i;
  end

  always_comb begin
    assume (!load_req_i.write);
    assume (!fetch_req_i.write);
    assume (!drain_req_i.valid || (drain_req_i.write && (|drain_req_i.strb)));
    assume (!apb_req_i.valid || !apb_req_i.write || (|apb_req_i.strb));
    assume (!drain_waiting_q || (drain_req_i == drain_held_q));
    assume (!apb_waiting_q || (apb_req_i == apb_held_q));
  end

  // Grants seen at the ports
  logic     drain_grant;
  logic     apb_write_grant;
  logic     full_write;
  logic     any_write;
  fv_word_t write_word;
  word_t    write_data;
  logic     read_grant;
  fv_word_t read_word;
  tcm_rsp_t read_rsp;

  assign drain_grant     = drain_req_i.valid && drain_ready;
  assign apb_write_grant = apb_req_i.valid && apb_ready && apb_req_i.write;
  assign any_write       = drain_grant || apb_write_grant;
  assign full_write      = (drain_grant && (&drain_req_i.strb))
                           || (apb_write_grant && (&apb_req_i.strb));
  assign write_word      = drain_grant ? word_of(drain_req_i.addr) : word_of(apb_req_i.addr);
  assign write_data      = drain_grant ? drain_req_i.wdata : apb_req_i.wdata;
  assign read_grant      = (load_req_i.valid && load_ready) || (fetch_req_i.valid && fetch_ready)
                           || (apb_req_i.valid && apb_ready && !apb_req_i.write);
  assign read_word       = (load_req_i.valid && load_ready) ? word_of(load_req_i.addr)
                           : (fetch_req_i.valid && fetch_ready) ? word_of(fetch_req_i.addr)
                           : word_of(apb_req_i.addr);
  assign read_rsp        = load_rsp.valid ? load_rsp : fetch_rsp.valid ? fetch_rsp : apb_rsp;

  // DR-07 window: whole-word write, no write, read of that word, response two cycles later
  logic     window_write_q;
  logic     window_quiet_q;
  logic     window_read_q;
  logic     window_check_q;
  fv_word_t window_word_q;
  fv_word_t window_word2_q;
  word_t    window_data_q;
  word_t    window_data2_q;
  word_t    window_data3_q;
  word_t    window_data4_q;

  always_ff @(posedge clk_i) begin
    window_write_q <= rst_ni && full_write;
    window_quiet_q <= rst_ni && window_write_q && !any_write;
    window_read_q  <= rst_ni && window_quiet_q && read_grant && (read_word == window_word2_q);
    window_check_q <= rst_ni && window_read_q;
    window_word_q  <= write_word;
    window_word2_q <= window_word_q;
    window_data_q  <= write_data;
    window_data2_q <= window_data_q;
    window_data3_q <= window_data2_q;
    window_data4_q <= window_data3_q;
  end

  // Clearing: count the cycles out of reset
  logic [4:0] clear_cycles_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_cycles_q <= '0;
    end else if (!init_done && !(&clear_cycles_q)) begin
      clear_cycles_q <= clear_cycles_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_dr07_write_survives_rewrite :
      assert (!window_check_q
              || (read_rsp.valid && !read_rsp.ecc_err && (read_rsp.rdata == window_data4_q)));
      a_idle_while_clearing :
      assert (init_done || !(load_ready || fetch_ready || drain_ready || apb_ready));
      a_clear_cycles :
      assert (init_done == (clear_cycles_q == 5'(InitCycles)));
    end
  end

endmodule
