// AHB-Lite manager for core loads and released stores.
// We keep one transfer in its address phase and one in its data phase, with a one-entry skid
// buffer so that the request ready is a register. A data phase that outlasts the timeout is
// answered at once with an error, and so is every transfer accepted behind it; those transfers
// still finish on the bus, silently, and no new request is taken until the bus is free.
`include "dor_assert.svh"

module dor_ahb_mgr
  import dor_pkg::*;
#(
  parameter int unsigned TimeoutW = 16
) (
  input logic clk_i,
  input logic rst_ni,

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
  output err_event_t err_timeout_o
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

  // Skid buffer, address phase, data phase
  logic                    skid_valid_q;
  xfer_t                   skid_q;
  logic                    addr_valid_q;
  logic                    addr_dropped_q;
  xfer_t                   addr_q;
  logic                    data_valid_q;
  logic                    data_dropped_q;
  logic                    data_write_q;
  word_t                   data_addr_q;
  word_t                   hwdata_q;

  // Timeout
  logic     [TimeoutW-1:0] wait_q;
  logic                    timeout;
  logic     [   OwedW-1:0] owed_q;
  logic                    blocked_q;

  // Response register
  ahb_rsp_t                rsp_q;
  logic                    store_err_q;
  logic                    timeout_event_q;
  word_t                   event_addr_q;
  logic                    event_parity_q;

  logic                    accept;
  logic                    addr_done;
  logic                    data_done;
  logic                    addr_free;
  logic                    bus_idle;

  assign accept = req_i.valid && ready_o;
  assign addr_done = addr_valid_q && hready_i;
  assign data_done = data_valid_q && hready_i;
  assign addr_free = !addr_valid_q || hready_i;
  assign bus_idle = !skid_valid_q && !addr_valid_q && !data_valid_q;

  assign timeout = data_valid_q && !data_dropped_q && !hready_i && (timeout_i != '0)
                   && (wait_q + 1'b1 >= timeout_i);

  // Not ready in reset or in the cycle after it. Ready and HTRANS are also gated by the reset
  // level itself, because a flop whose reset is already low at start-up holds its start value
  // until the first clock edge in simulation.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign ready_o = rst_ni && active_q && !skid_valid_q && !blocked_q;

  // Skid buffer and address phase. A request accepted in the timeout cycle is answered with
  // the others and never issued.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q   <= 1'b0;
      addr_valid_q   <= 1'b0;
      addr_dropped_q <= 1'b0;
    end else if (timeout) begin
      skid_valid_q   <= 1'b0;
      addr_dropped_q <= addr_valid_q;
    end else begin
      if (addr_free) begin
        skid_valid_q   <= 1'b0;
        addr_valid_q   <= skid_valid_q || accept;
        addr_dropped_q <= 1'b0;
      end else if (accept) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // The address phase drives the bus pins, so it is reset like the valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_q <= '0;
      addr_q <= '0;
    end else begin
      if (accept && !addr_free) begin
        skid_q <= request;
      end
      if (addr_free && !timeout) begin
        addr_q <= skid_valid_q ? skid_q : request;
      end
    end
  end

  // Data phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q   <= 1'b0;
      data_dropped_q <= 1'b0;
      data_write_q   <= 1'b0;
      wait_q         <= '0;
    end else if (hready_i) begin
      data_valid_q   <= addr_valid_q;
      data_dropped_q <= addr_dropped_q;
      data_write_q   <= addr_q.write;
      wait_q         <= '0;
    end else begin
      if (timeout) begin
        data_dropped_q <= 1'b1;
      end
      if (data_valid_q && !(&wait_q)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // Write data is not reset: a data phase left hanging by a core reset still completes with
  // the data it started with, not with zeros.
  always_ff @(posedge clk_i) begin
    if (hready_i) begin
      data_addr_q <= addr_q.addr;
      hwdata_q    <= addr_q.wdata;
    end
  end

  // Responses: bus completions, then those owed after a timeout
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q           <= '0;
      owed_q          <= '0;
      blocked_q       <= 1'b0;
      store_err_q     <= 1'b0;
      timeout_event_q <= 1'b0;
      event_addr_q    <= '0;
      event_parity_q  <= 1'b0;
    end else begin
      rsp_q           <= '0;
      store_err_q     <= 1'b0;
      timeout_event_q <= 1'b0;

      if (timeout) begin
        rsp_q           <= '{valid: 1'b1, rdata: '0, err: 1'b1};
        timeout_event_q <= 1'b1;
        event_addr_q    <= data_addr_q;
        event_parity_q  <= err_parity(data_addr_q);
        owed_q          <= OwedW'(addr_valid_q) + OwedW'(skid_valid_q || accept);
        blocked_q       <= 1'b1;
      end else if (owed_q != '0) begin
        rsp_q  <= '{valid: 1'b1, rdata: '0, err: 1'b1};
        owed_q <= owed_q - 1'b1;
      end else if (data_done && !data_dropped_q) begin
        rsp_q          <= '{valid: 1'b1, rdata: hrdata_i, err: hresp_i == HrespError};
        store_err_q    <= data_write_q && (hresp_i == HrespError);
        event_addr_q   <= data_addr_q;
        event_parity_q <= err_parity(data_addr_q);
      end

      if (blocked_q && bus_idle && (owed_q == '0)) begin
        blocked_q <= 1'b0;
      end
    end
  end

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

  // Requester handshake
  `DOR_ASSERT(a_request_held, req_i.valid && !ready_o |=> req_i.valid && $stable(req_i))
  `DOR_ASSERT(a_no_accept_while_blocked, blocked_q |-> !ready_o)
  `DOR_ASSERT(a_not_ready_in_reset, !rst_ni |-> ready_o !== 1'b1, clk_i, 1'b1)
  `DOR_ASSERT(a_idle_in_reset, !rst_ni |-> htrans_o !== HtransNonseq, clk_i, 1'b1)
  `DOR_ASSERT(a_owed_bounded, owed_q <= OwedW'(2))
  `DOR_ASSERT_KNOWN(a_htrans_known, htrans_o)
  `DOR_ASSERT_KNOWN(a_control_known, {hwrite_o, hsize_o})
  `DOR_ASSERT_KNOWN(a_rsp_known, rsp_o.valid)
  `DOR_COVER(c_pipelined, addr_done && data_done)
  `DOR_COVER(c_timeout, timeout)

endmodule
