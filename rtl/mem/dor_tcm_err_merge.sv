// Error events of the ITCM and the DTCM onto one source of the safety manager.
// An event passes in its own cycle when nothing waits. When both TCMs raise an event in one
// cycle, or an older one still waits, the events queue in arrival order (ITCM first) and leave
// one a cycle. backlog_o is high while the queue holds one, and the top pauses both scrubbers
// then, so a long run of scrub events cannot outgrow the queue.
`include "dor_assert.svh"

module dor_tcm_err_merge
  import dor_pkg::*;
#(
  parameter int unsigned Depth = 4
) (
  input logic clk_i,
  input logic rst_ni,

  input  err_event_t itcm_i,
  input  err_event_t dtcm_i,
  output err_event_t event_o,
  output logic       backlog_o,
  output logic       tmr_mismatch_o
);

  localparam int unsigned CountW = $clog2(Depth + 3);

  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    word_t detail;
    logic  parity;
  } detail_t;

  detail_t [Depth-1:0] detail_q;
  detail_t [Depth-1:0] detail_d;
  count_t              count_q;
  count_t              count_d;

  // Waiting details, then this cycle's arrivals; the first one leaves
  detail_t [Depth+1:0] line;
  count_t              line_count;

  always_comb begin
    line = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      line[i] = detail_q[i];
    end
    line_count = count_q;
    if (itcm_i.valid) begin
      for (int unsigned i = 0; i < Depth + 2; i++) begin
        if (count_t'(i) == line_count) begin
          line[i] = '{detail: itcm_i.detail, parity: itcm_i.parity};
        end
      end
      line_count = line_count + 1'b1;
    end
    if (dtcm_i.valid) begin
      for (int unsigned i = 0; i < Depth + 2; i++) begin
        if (count_t'(i) == line_count) begin
          line[i] = '{detail: dtcm_i.detail, parity: dtcm_i.parity};
        end
      end
      line_count = line_count + 1'b1;
    end
  end

  assign event_o.valid  = (line_count != '0);
  assign event_o.detail = line[0].detail;
  assign event_o.parity = line[0].parity;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      detail_d[i] = line[i+1];
    end
    count_d = (line_count != '0) ? line_count - 1'b1 : '0;
  end

  // A flipped count would send a stale detail as a new event or drop a waiting one, so the
  // count is triplicated. The details carry their parity bits.
  dor_tmr_reg #(
    .Width     (CountW),
    .ResetValue('0)
  ) u_count (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (count_d),
    .q_o       (count_q),
    .mismatch_o(tmr_mismatch_o)
  );

  // Only entries below the count are ever read, so the details need no reset
  always_ff @(posedge clk_i) begin
    detail_q <= detail_d;
  end

  assign backlog_o = (count_q != '0);

  `DOR_ASSERT(a_no_overflow, count_d <= count_t'(Depth))
  `DOR_ASSERT(a_passes_when_idle, count_q == '0 && (itcm_i.valid || dtcm_i.valid) |-> event_o.valid)
  `DOR_COVER(c_both, itcm_i.valid && dtcm_i.valid)
  `DOR_COVER(c_queued_two, count_q >= count_t'(2))

endmodule
