// TCM port arbiter: one grant a cycle by fixed priority (load, fetch, drain, APB, scrubber).
// The drain, the APB port and the scrubber count the cycles they have waited, and one that
// reaches its limit goes ahead of the core ports until it has been served. We also hold off a
// whole-word write to a word whose read-modify-write is between its read and its write-back.
`include "dor_assert.svh"

module dor_tcm_arb
  import dor_pkg::*;
  import dor_mem_pkg::*;
#(
  parameter  int unsigned Words        = 16384,
  parameter  bit          HasFetch     = 1'b1,
  parameter  int unsigned DrainMaxWait = 8,
  parameter  int unsigned ApbMaxWait   = 16,
  parameter  int unsigned ScrubMaxWait = 32,
  localparam int unsigned WordAddrW    = $clog2(Words),
  localparam int unsigned NumBytes     = XLEN / 8
) (
  input logic clk_i,
  input logic rst_ni,

  // Request ports; read ports ignore the write fields
  /* verilator lint_off UNUSEDSIGNAL */
  input  tcm_req_t load_req_i,
  input  tcm_req_t fetch_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic     load_ready_o,
  output logic     fetch_ready_o,
  input  tcm_req_t drain_req_i,
  output logic     drain_ready_o,
  input  tcm_req_t apb_req_i,
  output logic     apb_ready_o,

  input  logic                 scrub_valid_i,
  input  logic [WordAddrW-1:0] scrub_word_i,
  output logic                 scrub_grant_o,

  // Macros taken by a write-back or the clearing; counters also stop while clearing
  input logic                 blocked_i,
  input logic                 clearing_i,
  input logic                 rmw_pending_i,
  input logic [WordAddrW-1:0] rmw_word_i,

  // Granted access
  output logic                     grant_any_o,
  output logic                     grant_fetch_o,
  output logic     [WordAddrW-1:0] grant_word_o,
  output word_t                    grant_wdata_o,
  output logic     [ NumBytes-1:0] grant_strb_o,
  output tcm_src_e                 grant_src_o,
  output logic                     grant_rmw_o,
  output logic                     grant_full_write_o,
  output logic                     tmr_mismatch_o
);

  // Hold-off counters count a little past their limit so the bound assertions can see it
  localparam int unsigned DrainBound = DrainMaxWait + 2;
  localparam int unsigned ApbBound = ApbMaxWait + 5;
  localparam int unsigned ScrubBound = ScrubMaxWait + 8;
  localparam int unsigned WaitW = $clog2(ScrubBound + ApbBound + DrainBound + 2);

  typedef logic [WordAddrW-1:0] tcm_word_t;
  typedef logic [WaitW-1:0] wait_t;

  typedef struct packed {
    wait_t drain;
    wait_t apb;
    wait_t scrub;
  } hold_off_t;

  // Bits above the array and the byte offset are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tcm_word_t word_of(word_t addr);
    return addr[WordAddrW+1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Requests
  logic      load_valid;
  logic      fetch_valid;
  logic      drain_valid;
  logic      apb_valid;
  logic      drain_full;
  logic      apb_full;
  logic      drain_hold;
  logic      apb_hold;
  logic      drain_cand;
  logic      apb_cand;
  tcm_word_t drain_word;
  tcm_word_t apb_word;

  assign load_valid = load_req_i.valid;
  assign fetch_valid = HasFetch && fetch_req_i.valid;
  assign drain_valid = drain_req_i.valid;
  assign apb_valid = apb_req_i.valid;

  assign drain_word = word_of(drain_req_i.addr);
  assign apb_word = word_of(apb_req_i.addr);
  assign drain_full = (&drain_req_i.strb);
  assign apb_full = apb_req_i.write && (&apb_req_i.strb);

  // A whole-word write waits while a read-modify-write of its word is in stage 1, because
  // the merged write-back would land after it and undo it.
  assign drain_hold = drain_full && rmw_pending_i && (rmw_word_i == drain_word);
  assign apb_hold = apb_full && rmw_pending_i && (rmw_word_i == apb_word);

  assign drain_cand = drain_valid && !drain_hold;
  assign apb_cand = apb_valid && !apb_hold;

  // Hold-off limits
  wait_t drain_wait_q;
  wait_t apb_wait_q;
  wait_t scrub_wait_q;
  logic  drain_urgent;
  logic  apb_urgent;
  logic  scrub_urgent;
  logic  any_urgent;

  assign drain_urgent = drain_valid && (drain_wait_q >= wait_t'(DrainMaxWait));
  assign apb_urgent   = apb_valid && (apb_wait_q >= wait_t'(ApbMaxWait));
  assign scrub_urgent = scrub_valid_i && (scrub_wait_q >= wait_t'(ScrubMaxWait));
  assign any_urgent   = drain_urgent || apb_urgent || scrub_urgent;

  // Arbitration; ready means granted if valid
  logic scrub_ready;
  logic grant_load;
  logic grant_drain;
  logic grant_apb;

  assign load_ready_o = !blocked_i && !any_urgent;
  assign fetch_ready_o = HasFetch && load_ready_o && !load_valid;
  assign drain_ready_o = !blocked_i && !drain_hold
                         && ((drain_wait_q >= wait_t'(DrainMaxWait))
                             || (!apb_urgent && !scrub_urgent && !load_valid && !fetch_valid));
  assign apb_ready_o   = !blocked_i && !apb_hold && !drain_urgent
                         && ((apb_wait_q >= wait_t'(ApbMaxWait))
                             || (!scrub_urgent && !load_valid && !fetch_valid && !drain_cand));
  assign scrub_ready   = !blocked_i && !drain_urgent && !apb_urgent
                         && ((scrub_wait_q >= wait_t'(ScrubMaxWait))
                             || (!load_valid && !fetch_valid && !drain_cand && !apb_cand));

  assign grant_load = load_valid && load_ready_o;
  assign grant_fetch_o = fetch_valid && fetch_ready_o;
  assign grant_drain = drain_valid && drain_ready_o;
  assign grant_apb = apb_valid && apb_ready_o;
  assign scrub_grant_o = scrub_valid_i && scrub_ready;
  assign grant_any_o = grant_load || grant_fetch_o || grant_drain || grant_apb || scrub_grant_o;

  // Granted access
  always_comb begin
    grant_word_o  = scrub_word_i;
    grant_wdata_o = drain_req_i.wdata;
    grant_strb_o  = drain_req_i.strb;
    grant_src_o   = TCM_SRC_SCRUB;
    grant_rmw_o   = 1'b0;
    if (grant_load) begin
      grant_word_o = word_of(load_req_i.addr);
      grant_src_o  = TCM_SRC_LOAD;
    end else if (grant_fetch_o) begin
      grant_word_o = word_of(fetch_req_i.addr);
      grant_src_o  = TCM_SRC_FETCH;
    end else if (grant_drain) begin
      grant_word_o = drain_word;
      grant_src_o  = TCM_SRC_DRAIN;
      grant_rmw_o  = !drain_full;
    end else if (grant_apb) begin
      grant_word_o  = apb_word;
      grant_wdata_o = apb_req_i.wdata;
      grant_strb_o  = apb_req_i.strb;
      grant_src_o   = TCM_SRC_APB;
      grant_rmw_o   = apb_req_i.write && !apb_full;
    end
  end

  assign grant_full_write_o = (grant_drain && drain_full) || (grant_apb && apb_full);

  // Hold-off counters. They are triplicated, because a flipped count could hold a requester
  // past its bound, and the drain's bound is part of the core reset's drain time.
  hold_off_t wait_d;
  hold_off_t wait_q;

  assign drain_wait_q = wait_q.drain;
  assign apb_wait_q   = wait_q.apb;
  assign scrub_wait_q = wait_q.scrub;

  always_comb begin
    wait_d.drain = (drain_valid && !grant_drain && !(&drain_wait_q)) ? drain_wait_q + 1'b1
                 : (drain_valid && !grant_drain) ? drain_wait_q : '0;
    wait_d.apb   = (apb_valid && !grant_apb && !(&apb_wait_q)) ? apb_wait_q + 1'b1
                 : (apb_valid && !grant_apb) ? apb_wait_q : '0;
    wait_d.scrub = (scrub_valid_i && !scrub_grant_o && !(&scrub_wait_q)) ? scrub_wait_q + 1'b1
                 : (scrub_valid_i && !scrub_grant_o) ? scrub_wait_q : '0;
  end

  dor_tmr_reg #(
    .Width     ($bits(hold_off_t)),
    .ResetValue('0)
  ) u_wait (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (!clearing_i),
    .d_i       (wait_d),
    .q_o       (wait_q),
    .mismatch_o(tmr_mismatch_o)
  );

  // Grants and hold-off bounds
  `DOR_ASSERT(a_grant_onehot, $onehot0({grant_load, grant_fetch_o, grant_drain, grant_apb,
                                        scrub_grant_o}))
  `DOR_ASSERT(a_no_grant_while_blocked, blocked_i |-> !grant_any_o)
  `DOR_ASSERT(a_drain_stable, drain_req_i.valid && !drain_ready_o |=> $stable(drain_req_i))
  `DOR_ASSERT(a_apb_stable, apb_req_i.valid && !apb_ready_o |=> $stable(apb_req_i))
  `DOR_ASSERT(a_drain_bound, drain_wait_q <= wait_t'(DrainBound))
  `DOR_ASSERT(a_apb_bound, apb_wait_q <= wait_t'(ApbBound))
  `DOR_ASSERT(a_scrub_bound, scrub_wait_q <= wait_t'(ScrubBound))
  `DOR_ASSERT(a_rmw_hold, rmw_pending_i && grant_full_write_o |-> grant_word_o != rmw_word_i)
  `DOR_ASSERT_KNOWN(a_load_ready_known, load_ready_o)
  `DOR_ASSERT_KNOWN(a_drain_ready_known, drain_ready_o)
  `DOR_COVER(c_drain_urgent, grant_drain && drain_urgent)

endmodule
