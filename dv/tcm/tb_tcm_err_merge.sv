// Unit testbench of the TCM error-event merge: random events of both TCMs against an
// arrival-order queue
`timescale 1ns / 1ps

module tb_tcm_err_merge;
  import dor_pkg::*;

  localparam int unsigned Depth = 4;
  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;
  always #7.8125 clk = ~clk;

  err_event_t itcm;
  err_event_t dtcm;
  err_event_t merged;
  logic       backlog;

  dor_tcm_err_merge #(
    .Depth(Depth)
  ) dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .itcm_i   (itcm),
    .dtcm_i   (dtcm),
    .event_o  (merged),
    .backlog_o(backlog)
  );

  int errors = 0;
  int cycle = 0;
  // Detail with its parity bit below it
  logic [32:0] expected[$];
  int sent = 0;
  int received = 0;
  int pairs = 0;
  int passed_at_once = 0;
  int deepest = 0;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Arrivals join the reference queue in the order the unit documents: ITCM, then DTCM
  always @(posedge clk) begin
    if (rst_n) begin
      take_cycle();
      cycle++;
    end
  end

  function automatic void take_cycle();
    if (itcm.valid) expected.push_back({itcm.detail, itcm.parity});
    if (dtcm.valid) expected.push_back({dtcm.detail, dtcm.parity});
    if (itcm.valid && dtcm.valid) pairs++;
    if (merged.valid) begin
      received++;
      if (expected.size() == 0) begin
        fail("event without an arrival");
      end else begin
        logic [32:0] want = expected.pop_front();
        if ({merged.detail, merged.parity} !== want) begin
          fail($sformatf("event %08h parity %0b, expected %08h parity %0b", merged.detail,
                         merged.parity, want[32:1], want[0]));
        end
      end
    end
    if (expected.size() > deepest) deepest = expected.size();
    if (!backlog && (itcm.valid || dtcm.valid)) begin
      if (!merged.valid) fail("an arrival with nothing waiting did not pass at once");
      else passed_at_once++;
    end
  endfunction

  // Both sources fire at random while the queue has room for two more; with a backlog a
  // source that models a scrubber stays quiet, as the top holds the scrubbers then
  initial begin
    itcm = '0;
    dtcm = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int i = 0; i < Cycles; i++) begin
      int unsigned rate;
      bit room;
      rate = ((i / 2000) % 2 != 0) ? 70 : 30;
      @(negedge clk);
      room = (dut.count_q <= Depth - 2);
      itcm.valid  = room && ($urandom_range(99) < rate);
      itcm.detail = ItcmBase | ($urandom() & 32'h0000_FFFC);
      itcm.parity = 1'($urandom());
      dtcm.valid  = room && ($urandom_range(99) < rate);
      dtcm.detail = DtcmBase | ($urandom() & 32'h0000_FFFC);
      dtcm.parity = 1'($urandom());
      sent += int'(itcm.valid) + int'(dtcm.valid);
    end
    @(negedge clk);
    itcm = '0;
    dtcm = '0;
    repeat (Depth + 4) @(posedge clk);
    if (received != sent) fail($sformatf("%0d events out for %0d in", received, sent));
    if (expected.size() != 0) fail($sformatf("%0d events still waiting", expected.size()));
    if (pairs == 0 || deepest < 2) fail("the queue was never exercised");
    $display("merge: %0d events, %0d same-cycle pairs, %0d passed at once, deepest queue %0d",
             sent, pairs, passed_at_once, deepest);
    if (errors == 0) $display("TEST PASSED merge");
    else $display("TEST FAILED merge: %0d errors", errors);
    $finish;
  end

endmodule
