// DR-01 progress: a device load is read within a bound while verification and the targets keep up
`include "fv_epoch_prop.svh"

module fv_dr01_check
  import dor_pkg::*;
  import dor_epoch_pkg::*;
#(
  parameter int unsigned Bound = 16,
  parameter int unsigned MaxLag = 6,
  parameter bit MeasureLag = 1'b1
) (
  input logic clk_i,
  input logic rst_ni,

  // verilator lint_off UNUSEDSIGNAL
  input dreq_t    dreq_i,
  input retire_t  retire_i,
  input retire_t  vret_i,
  input reg_req_t reg_req_o,
  input ahb_req_t ahb_req_o,
  input kill_t    kill_i,
  input rewind_t  rewind_i,
  // verilator lint_on UNUSEDSIGNAL
  input logic     dreq_ready_o,
  input logic     csr_ok_i,
  input logic     vcopy_ok_i,
  input logic     reg_ready_i,
  input logic     ahb_ready_i,
  input logic     itcm_drain_ready_i,
  input logic     dtcm_drain_ready_i,
  input logic     replay_active_o,
  input logic     loads_idle_o,
  input logic     ahb_idle_i,
  input logic     device_load_i
);

  localparam int unsigned CountW = $clog2(Bound + 2);
  localparam int unsigned AgeW = $clog2(MaxLag + 2);

  // Verification keeps up: nothing retired more than MaxLag cycles ago is unverified
  logic            lag_ok;
  logic [AgeW-1:0] oldest_age_q;
  tag_t            retired_next_q;
  tag_t            verified_next_q;

  if (MeasureLag) begin : g_lag
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        oldest_age_q <= '0;
        retired_next_q <= ResetTag;
        verified_next_q <= ResetTag;
      end else begin
        if (retire_i.valid) begin
          retired_next_q <= retire_i.tag + tag_t'(1);
        end
        if (vret_i.valid) begin
          verified_next_q <= vret_i.tag + tag_t'(1);
        end
        if (rewind_i.valid) begin
          retired_next_q <= rewind_i.tag;
          verified_next_q <= rewind_i.tag;
        end
        // Age of the oldest unverified instruction, restarted at each verification
        if (vret_i.valid || rewind_i.valid || (retired_next_q == verified_next_q)) begin
          oldest_age_q <= '0;
        end else if (oldest_age_q != '1) begin
          oldest_age_q <= oldest_age_q + AgeW'(1);
        end
      end
    end
    assign lag_ok = (oldest_age_q <= AgeW'(MaxLag));
  end else begin : g_no_lag
    assign oldest_age_q = '0;
    assign retired_next_q = '0;
    assign verified_next_q = '0;
    assign lag_ok = 1'b1;
  end

  logic keep_up;
  assign keep_up = lag_ok && csr_ok_i && vcopy_ok_i && !kill_i.valid && !rewind_i.valid && reg_ready_i &&
      ahb_ready_i && ahb_idle_i && loads_idle_o && itcm_drain_ready_i && dtcm_drain_ready_i;

  // Cycles since the oldest waiting device load was accepted
  logic              waiting_q;
  logic [CountW-1:0] wait_count_q;
  logic              accept_load;
  logic              device_read;

  assign accept_load = dreq_i.valid && dreq_ready_o && !dreq_i.write && device_load_i &&
      dreq_i.addr_ok;
  assign device_read = (reg_req_o.valid && !reg_req_o.write && (reg_req_o.src == REG_SRC_CORE)) ||
      (ahb_req_o.valid && !ahb_req_o.write && ahb_req_o.addr[XLEN-1]) || replay_active_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      wait_count_q <= '0;
    end else begin
      if (accept_load && !waiting_q) begin
        waiting_q <= 1'b1;
        wait_count_q <= '0;
      end else if (waiting_q) begin
        if (device_read || kill_i.valid || rewind_i.valid) begin
          waiting_q <= 1'b0;
        end else if (!keep_up) begin
          wait_count_q <= '0;
        end else if (wait_count_q != '1) begin
          wait_count_q <= wait_count_q + CountW'(1);
        end
      end
    end
  end

  `FV_CHECK(Dr01LoadProgress_P, !waiting_q || (wait_count_q < CountW'(Bound)))

endmodule
