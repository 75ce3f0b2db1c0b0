// Unit testbench of the TCM error-event merge: random events of both TCMs against an
// arrival-order queue, with upsets of one copy of the triplicated count
`timescale 1ns / 1ps
`include "dor_tb_flip.svh"

module tb_tcm_err_merge;
  import dor_pkg::*;

  localparam int unsigned Depth = 4;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned UpsetSpacing = 7;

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
  int upsets = 0;
  int upsets_waiting = 0;
  logic [255:0] upset_word;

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

  // One copy of the count, in turn, every few cycles. The events must still leave in order, so
  // a lost or invented event shows in the reference queue.
  task automatic upset_loop();
    forever begin
      repeat (UpsetSpacing) @(negedge clk);
      if (dut.count_q != '0) upsets_waiting++;
      case (upsets % 3)
        0: `DOR_TB_FLIP_COPY(dut.u_count.copy_a_q, upset_word)
        1: `DOR_TB_FLIP_COPY(dut.u_count.copy_b_q, upset_word)
        default: `DOR_TB_FLIP_COPY(dut.u_count.copy_c_q, upset_word)
      endcase
      upsets++;
    end
  endtask

  // Both sources fire at random while the queue has room for two more; with a backlog a
  // source that models a scrubber stays quiet, as the top holds the scrubbers then
  initial begin
    itcm = '0;
    dtcm = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    fork
      upset_loop();
    join_none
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
    disable fork;
    repeat (Depth + 4) @(posedge clk);
    if (received != sent) fail($sformatf("%0d events out for %0d in", received, sent));
    if (expected.size() != 0) fail($sformatf("%0d events still waiting", expected.size()));
    if (pairs == 0 || deepest < 2) fail("the queue was never exercised");
    if (upsets_waiting < 100) fail($sformatf("only %0d upsets with events waiting", upsets_waiting));
    $display("merge: %0d events, %0d same-cycle pairs, %0d passed at once, deepest queue %0d, %0d upsets, %0d with events waiting",
             sent, pairs, passed_at_once, deepest, upsets, upsets_waiting);
    if (errors == 0) $display("TEST PASSED merge");
    else $display("TEST FAILED merge: %0d errors", errors);
    $finish;
  end

endmodule
