// Register fabric: data side and APB onto the device register blocks.
// We pass one request a cycle to the block named by address bits 15:12, with the data side
// first; the APB is served first only after it has waited ApbMaxWait cycles. Every block
// answers exactly one cycle after its request, and the fabric answers for a missing block.
`include "dor_assert.svh"

module dor_regbus
  import dor_pkg::*;
#(
  parameter int unsigned                 NumBlocks  = NumDevBlocks,
  parameter logic        [NumBlocks-1:0] Populated  = '1,
  parameter int unsigned                 ApbMaxWait = 16
) (
  input logic clk_i,
  input logic rst_ni,

  // Core device loads and released stores
  input  reg_req_t data_req_i,
  output logic     data_ready_o,
  output reg_rsp_t data_rsp_o,

  // Host
  input  reg_req_t apb_req_i,
  output logic     apb_ready_o,
  output reg_rsp_t apb_rsp_o,

  // Register blocks
  output reg_req_t [NumBlocks-1:0] block_req_o,
  input  reg_rsp_t [NumBlocks-1:0] block_rsp_i,
  output logic                     tmr_mismatch_o
);

  localparam int unsigned BlockIdW = RegAddrBits - DevBlockW;
  localparam int unsigned WaitW = $clog2(ApbMaxWait + 2);

  typedef logic [BlockIdW-1:0] block_id_t;

  // Copy mismatches of the triplicated registers
  logic active_mismatch;
  logic apb_wait_mismatch;
  logic route_mismatch;

  assign tmr_mismatch_o = active_mismatch || apb_wait_mismatch || route_mismatch;

  // Arbitration
  logic      [WaitW-1:0] apb_wait_q;
  logic                  apb_urgent;
  logic                  grant_data;
  logic                  grant_apb;
  reg_req_t              granted;
  block_id_t             block;
  logic                  block_present;

  // Neither side is ready in reset or in the cycle after it. The reset also gates ready
  // directly, because a flop that powers up set and never sees a reset edge would otherwise
  // open the port until the first clock. The flag and the wait count are triplicated, because
  // an upset of either would change which side reaches a register first.
  logic                  active_q;
  logic      [WaitW-1:0] apb_wait_d;

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_active (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (1'b1),
    .q_o       (active_q),
    .mismatch_o(active_mismatch)
  );

  assign apb_urgent   = apb_req_i.valid && (apb_wait_q >= WaitW'(ApbMaxWait));
  assign data_ready_o = rst_ni && active_q && !apb_urgent;
  assign apb_ready_o  = rst_ni && active_q && (!data_req_i.valid || apb_urgent);
  assign grant_data   = data_req_i.valid && data_ready_o;
  assign grant_apb    = apb_req_i.valid && apb_ready_o;

  always_comb begin
    granted       = grant_apb ? apb_req_i : data_req_i;
    granted.valid = grant_data || grant_apb;
  end

  assign block = granted.addr[RegAddrBits-1:DevBlockW];
  always_comb begin
    block_present = 1'b0;
    for (int unsigned b = 0; b < NumBlocks; b++) begin
      if (block == block_id_t'(b)) begin
        block_present = Populated[b];
      end
    end
  end

  always_comb begin
    if (apb_req_i.valid && !grant_apb) begin
      apb_wait_d = (apb_wait_q == '1) ? apb_wait_q : apb_wait_q + 1'b1;
    end else begin
      apb_wait_d = '0;
    end
  end

  dor_tmr_reg #(
    .Width     (WaitW),
    .ResetValue('0)
  ) u_apb_wait (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (apb_wait_d),
    .q_o       (apb_wait_q),
    .mismatch_o(apb_wait_mismatch)
  );

  // Fan-out; only the addressed block sees valid
  for (genvar b = 0; b < NumBlocks; b++) begin : g_block
    always_comb begin
      block_req_o[b]       = granted;
      block_req_o[b].valid = granted.valid && block_present && (block == block_id_t'(b));
    end
  end

  // Response, one cycle after the request. The route of a device read is triplicated,
  // because an upset here hands its word to the wrong requester or drops it.
  typedef struct packed {
    logic      pending;
    logic      to_apb;
    logic      missing;
    block_id_t block;
  } route_t;

  route_t    route_q;
  route_t    route_d;
  logic      rsp_pending_q;
  logic      rsp_to_apb_q;
  logic      rsp_missing_q;
  block_id_t rsp_block_q;
  reg_rsp_t  rsp;

  assign route_d = '{
          pending: granted.valid,
          to_apb: grant_apb,
          missing: !block_present,
          block: block
      };

  dor_tmr_reg #(
    .Width     ($bits(route_t)),
    .ResetValue('0)
  ) u_route (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (route_d),
    .q_o       (route_q),
    .mismatch_o(route_mismatch)
  );

  assign rsp_pending_q = route_q.pending;
  assign rsp_to_apb_q  = route_q.to_apb;
  assign rsp_missing_q = route_q.missing;
  assign rsp_block_q   = route_q.block;

  always_comb begin
    rsp = '0;
    if (rsp_pending_q) begin
      if (rsp_missing_q) begin
        rsp = '{valid: 1'b1, rdata: '0, err: 1'b1};
      end else begin
        for (int unsigned b = 0; b < NumBlocks; b++) begin
          if (rsp_block_q == block_id_t'(b)) begin
            rsp = block_rsp_i[b];
          end
        end
      end
    end
  end

  always_comb begin
    data_rsp_o = rsp;
    apb_rsp_o = rsp;
    data_rsp_o.valid = rsp.valid && !rsp_to_apb_q;
    apb_rsp_o.valid = rsp.valid && rsp_to_apb_q;
  end

  // Handshakes and response timing
  `DOR_ASSERT(a_one_grant, !(grant_data && grant_apb))
  `DOR_ASSERT(a_not_ready_in_reset, !rst_ni |-> (data_ready_o !== 1'b1) && (apb_ready_o !== 1'b1),
              clk_i, 1'b1)
  `DOR_ASSERT(a_apb_held, apb_req_i.valid && !apb_ready_o |=> apb_req_i.valid && $stable(apb_req_i))
  `DOR_ASSERT(a_apb_source, apb_req_i.valid |-> apb_req_i.src == REG_SRC_APB)
  `DOR_ASSERT(a_apb_bound, apb_wait_q <= WaitW'(ApbMaxWait + 1))
  `DOR_ASSERT(a_block_answers, rsp_pending_q && !rsp_missing_q |-> rsp.valid)
  for (genvar b = 0; b < NumBlocks; b++) begin : g_block_check
    `DOR_ASSERT(a_block_rsp_timing, block_rsp_i[b].valid |-> $past(block_req_o[b].valid))
  end
  `DOR_ASSERT_KNOWN(a_rsp_known, {data_rsp_o.valid, apb_rsp_o.valid})

endmodule
