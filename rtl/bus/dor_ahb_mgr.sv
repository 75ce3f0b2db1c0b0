// AHB-Lite manager for core loads and released stores.
// We keep one transfer in its address phase and one in its data phase, with a one-entry skid
// buffer so that the request ready is a register. A data phase that outlasts the timeout is
// answered at once with an error, and so is every transfer accepted behind it; those transfers
// still finish on the bus, silently, and no new request is taken until the bus is free.
// The manager runs on the power-on reset. A core-complex reset only flushes it: what is on the
// bus finishes, stores finish, reads not yet on the bus are dropped, and nothing is answered.
`include "dor_assert.svh"

module dor_ahb_mgr
  import dor_pkg::*;
#(
  parameter int unsigned TimeoutW = 16
) (
  input logic clk_i,
  input logic rst_ni,
  input logic core_rst_ni,
  input logic core_reset_req_i,

  input  ahb_req_t                req_i,
  output logic                    ready_o,
  output ahb_rsp_t                rsp_o,
  input  logic     [TimeoutW-1:0] timeout_i,

  output logic [31:0] haddr_o,
  output logic [ 1:0] htrans_o,
  output logic        hwrite_o,
  output logic [ 2:0] hsize_o,
  output logic [ 2:0] hburst_o,
  output logic [ 3:0] hprot_o,
  output logic        hmastlock_o,
  output logic [31:0] hwdata_o,
  input  logic [31:0] hrdata_i,
  input  logic        hready_i,
  input  logic        hresp_i,

  output err_event_t err_store_o,
  output err_event_t err_timeout_o,
  output logic       tmr_mismatch_o
);

  // AHB encodings
  localparam logic [1:0] HtransIdle = 2'b00;
  localparam logic [1:0] HtransNonseq = 2'b10;
  localparam logic [2:0] HburstSingle = 3'b000;
  localparam logic HrespError = 1'b1;
  // Data access, privileged, not bufferable, not cacheable
  localparam logic [3:0] HprotData = 4'b0011;

  // Transfers still owed a response after a timeout: data phase, address phase, skid buffer
  localparam int unsigned OwedW = 2;

  typedef struct packed {
    logic  write;
    word_t addr;
    size_e size;
    word_t wdata;
  } xfer_t;

  xfer_t request;
  assign request = '{
          write: req_i.write,
          addr: req_i.addr,
          size: req_i.size,
          wdata: req_i.wdata
      };

  // Every register but the address of the data phase and the event address is kept in three
  // copies. The skid buffer and address phase hold a released store or the address of a device
  // read, and the response holds the read itself, so a single upset must not change them. The
  // write data of the data phase has a triplicated register of its own, whose vote drives
  // HWDATA.
  typedef struct packed {
    logic                active;
    logic                skid_valid;
    logic                skid_dropped;
    xfer_t               skid;
    logic                addr_valid;
    logic                addr_dropped;
    xfer_t               addr;
    logic                data_valid;
    logic                data_dropped;
    logic                data_write;
    logic [TimeoutW-1:0] wait_count;
    logic [OwedW-1:0]    owed;
    logic                blocked;
    logic                flush;
    ahb_rsp_t            rsp;
    logic                store_err;
    logic                timeout_event;
  } state_t;

  state_t state_q, state_d;

  logic                    active_q;
  logic                    skid_valid_q;
  logic                    skid_dropped_q;
  xfer_t                   skid_q;
  logic                    addr_valid_q;
  logic                    addr_dropped_q;
  xfer_t                   addr_q;
  logic                    data_valid_q;
  logic                    data_dropped_q;
  logic                    data_write_q;
  word_t                   data_addr_q;
  word_t                   hwdata_q;
  logic                    hwdata_mismatch;
  logic                    state_mismatch;

  // Timeout
  logic     [TimeoutW-1:0] wait_q;
  logic                    timeout;
  logic     [   OwedW-1:0] owed_q;
  logic                    blocked_q;

  // Core reset
  logic                    core_live;
  logic                    flush_q;
  logic                    discard;
  logic                    skid_kept;

  // Response register
  ahb_rsp_t                rsp_q;
  logic                    store_err_q;
  logic                    timeout_event_q;
  word_t                   event_addr_q;
  logic                    event_parity_q;

  assign active_q        = state_q.active;
  assign skid_valid_q    = state_q.skid_valid;
  assign skid_dropped_q  = state_q.skid_dropped;
  assign skid_q          = state_q.skid;
  assign addr_valid_q    = state_q.addr_valid;
  assign addr_dropped_q  = state_q.addr_dropped;
  assign addr_q          = state_q.addr;
  assign data_valid_q    = state_q.data_valid;
  assign data_dropped_q  = state_q.data_dropped;
  assign data_write_q    = state_q.data_write;
  assign wait_q          = state_q.wait_count;
  assign owed_q          = state_q.owed;
  assign blocked_q       = state_q.blocked;
  assign flush_q         = state_q.flush;
  assign rsp_q           = state_q.rsp;
  assign store_err_q     = state_q.store_err;
  assign timeout_event_q = state_q.timeout_event;

  logic accept;
  logic addr_done;
  logic data_done;
  logic addr_free;
  logic bus_idle;

  assign accept = req_i.valid && ready_o;
  assign addr_done = addr_valid_q && hready_i;
  assign data_done = data_valid_q && hready_i;
  assign addr_free = !addr_valid_q || hready_i;
  assign bus_idle = !skid_valid_q && !addr_valid_q && !data_valid_q;

  // Transfers taken before a core reset belong to a requester that is gone. They stay in the
  // pipeline until the bus is free, because an address phase may not be withdrawn and a store
  // in the skid buffer has already left the store buffer. A read still in the skid buffer has
  // not reached the bus and is dropped, so no device sees a read that nobody takes. We start
  // one cycle early, with the reset request, so that the requester's last offer before the
  // reset edge is refused rather than taken from a buffer whose drop count is already logged.
  assign core_live = core_rst_ni && !core_reset_req_i;
  assign discard = !core_live || flush_q;
  assign skid_kept = skid_valid_q && (core_live || skid_q.write);

  assign timeout = data_valid_q && !data_dropped_q && !hready_i && (timeout_i != '0)
                   && (wait_q + 1'b1 >= timeout_i);

  // Not ready in reset or in the cycle after it. Ready and HTRANS are also gated by the reset
  // level itself, because a flop whose reset is already low at start-up holds its start value
  // until the first clock edge in simulation.
  assign ready_o = rst_ni && core_live && active_q && !skid_valid_q && !blocked_q && !flush_q;

  always_comb begin
    state_d = state_q;
    state_d.active = 1'b1;

    // Skid buffer and address phase. A request accepted in the timeout cycle is answered
    // with the others. A store in the skid buffer is still issued, unanswered, because it has
    // left the store buffer; a read there never is.
    if (timeout) begin
      state_d.skid_valid   = accept ? req_i.write : skid_valid_q && skid_q.write;
      state_d.skid_dropped = 1'b1;
      state_d.addr_dropped = addr_valid_q;
    end else if (addr_free) begin
      state_d.skid_valid   = 1'b0;
      state_d.addr_valid   = skid_kept || accept;
      state_d.addr_dropped = skid_kept && skid_dropped_q;
    end else if (accept) begin
      state_d.skid_valid   = 1'b1;
      state_d.skid_dropped = 1'b0;
    end else begin
      state_d.skid_valid = skid_kept;
    end
    if (accept && (!addr_free || timeout)) begin
      state_d.skid = request;
    end
    if (addr_free && !timeout) begin
      state_d.addr = skid_valid_q ? skid_q : request;
    end

    // Data phase
    if (hready_i) begin
      state_d.data_valid   = addr_valid_q;
      state_d.data_dropped = addr_dropped_q;
      state_d.data_write   = addr_q.write;
      state_d.wait_count   = '0;
    end else begin
      if (timeout) begin
        state_d.data_dropped = 1'b1;
      end
      if (data_valid_q && !(&wait_q)) begin
        state_d.wait_count = wait_q + 1'b1;
      end
    end

    // Responses: bus completions, then those owed after a timeout
    state_d.rsp           = '0;
    state_d.store_err     = 1'b0;
    state_d.timeout_event = 1'b0;
    if (timeout) begin
      state_d.rsp           = '{valid: 1'b1, rdata: '0, err: 1'b1};
      state_d.timeout_event = 1'b1;
      state_d.owed          = OwedW'(addr_valid_q) + OwedW'(skid_valid_q || accept);
      state_d.blocked       = 1'b1;
    end else if (owed_q != '0) begin
      state_d.rsp  = '{valid: 1'b1, rdata: '0, err: 1'b1};
      state_d.owed = owed_q - 1'b1;
    end else if (data_done && !data_dropped_q) begin
      state_d.rsp       = '{valid: 1'b1, rdata: hrdata_i, err: hresp_i == HrespError};
      state_d.store_err = data_write_q && (hresp_i == HrespError);
    end
    if (blocked_q && bus_idle && (owed_q == '0)) begin
      state_d.blocked = 1'b0;
    end

    // Flush after a core reset. Events are still raised, because the safety manager is not
    // reset with the core complex.
    if (discard) begin
      state_d.rsp  = '0;
      state_d.owed = '0;
    end
    state_d.flush = !core_live || (flush_q && !bus_idle);
  end

  dor_tmr_reg #(
    .Width     ($bits(state_t)),
    .ResetValue('0)
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (state_d),
    .q_o       (state_q),
    .mismatch_o(state_mismatch)
  );

  // Event address, single like the detail of every error event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_addr_q   <= '0;
      event_parity_q <= 1'b0;
    end else if (timeout || ((owed_q == '0) && data_done && !data_dropped_q)) begin
      event_addr_q   <= data_addr_q;
      event_parity_q <= err_parity(data_addr_q);
    end
  end

  // Address of the data phase, not reset
  always_ff @(posedge clk_i) begin
    if (hready_i) begin
      data_addr_q <= addr_q.addr;
    end
  end

  // Write data of the data phase, loaded at the end of every address phase and held while
  // HREADY is low. The reset clears it at once, where the single register took the same zero
  // from the cleared address phase at the first edge of the reset with HREADY high.
  dor_tmr_reg #(
    .Width     ($bits(word_t)),
    .ResetValue('0)
  ) u_hwdata (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (hready_i),
    .d_i       (addr_q.wdata),
    .q_o       (hwdata_q),
    .mismatch_o(hwdata_mismatch)
  );

  assign tmr_mismatch_o = state_mismatch || hwdata_mismatch;

  // Bus outputs
  assign haddr_o       = addr_q.addr;
  assign htrans_o      = (rst_ni && addr_valid_q) ? HtransNonseq : HtransIdle;
  assign hwrite_o      = addr_q.write;
  assign hsize_o       = {1'b0, addr_q.size};
  assign hburst_o      = HburstSingle;
  assign hprot_o       = HprotData;
  assign hmastlock_o   = 1'b0;
  assign hwdata_o      = hwdata_q;

  assign rsp_o         = rsp_q;
  assign err_store_o   = '{valid: store_err_q, detail: event_addr_q, parity: event_parity_q};
  assign err_timeout_o = '{valid: timeout_event_q, detail: event_addr_q, parity: event_parity_q};

  // AHB-Lite rules
  `DOR_ASSERT(a_addr_held_while_waiting, addr_valid_q && !hready_i |=> addr_valid_q && $stable
                                         (haddr_o) && $stable(hwrite_o) && $stable(hsize_o))
  `DOR_ASSERT(a_wdata_held_while_waiting, data_valid_q && data_write_q && !hready_i |=> $stable
                                          (hwdata_o))
  `DOR_ASSERT(a_error_two_cycles,
              data_valid_q && hresp_i == HrespError && !hready_i |=> hresp_i == HrespError)
  `DOR_ASSERT(a_single_only, hburst_o == HburstSingle && !hmastlock_o)
  `DOR_ASSERT(a_word_aligned, addr_valid_q && addr_q.size == SIZE_WORD |-> haddr_o[1:0] == 2'b00)
  `DOR_ASSERT(a_half_aligned, addr_valid_q && addr_q.size == SIZE_HALF |-> !haddr_o[0])

  // Requester handshake. The requester is reset with the core complex and may drop its offer
  // then.
  logic offer_waiting;
  assign offer_waiting = core_live && req_i.valid && !ready_o;

  `DOR_ASSERT(a_request_held, offer_waiting |=> req_i.valid && $stable(req_i))
  `DOR_ASSERT(a_no_accept_while_blocked, blocked_q |-> !ready_o)
  `DOR_ASSERT(a_not_ready_in_core_reset, !core_live |-> !ready_o)
  `DOR_ASSERT(a_no_response_while_flushing, flush_q |-> !rsp_o.valid)
  `DOR_ASSERT(a_no_read_kept_in_core_reset, !core_live |=> !(skid_valid_q && !skid_q.write))
  `DOR_ASSERT(a_kept_store_dropped, timeout |=> !skid_valid_q || (skid_dropped_q && skid_q.write))
  `DOR_ASSERT(a_not_ready_in_reset, !rst_ni |-> ready_o !== 1'b1, clk_i, 1'b1)
  `DOR_ASSERT(a_idle_in_reset, !rst_ni |-> htrans_o !== HtransNonseq, clk_i, 1'b1)
  `DOR_ASSERT(a_owed_bounded, owed_q <= OwedW'(2))
  `DOR_ASSERT_KNOWN(a_htrans_known, htrans_o)
  `DOR_ASSERT_KNOWN(a_control_known, {hwrite_o, hsize_o})
  `DOR_ASSERT_KNOWN(a_rsp_known, rsp_o.valid)
  `DOR_COVER(c_pipelined, addr_done && data_done)
  `DOR_COVER(c_timeout, timeout)
  `DOR_COVER(c_core_reset_waiting, !core_rst_ni && addr_valid_q && !hready_i)

endmodule
