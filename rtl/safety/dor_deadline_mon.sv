// Control-cycle deadline monitor: software reports each finished control cycle,
// and a tick that arrives before the report raises ERR_DEADLINE. We start checking
// at the first report after enabling or after a core reset, so a rebooting
// program is not blamed for the periods it spends starting up.
`include "dor_assert.svh"

module dor_deadline_mon
  import dor_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       enable_i,
  input  logic       done_i,
  input  logic       tick_i,
  input  logic       core_reset_i,
  output word_t      misses_o,
  output word_t      cycles_o,
  output word_t      last_o,
  output err_event_t err_o
);

  logic  armed_q;
  logic  done_q;
  word_t misses_q;
  word_t cycles_q;
  word_t elapsed_q;
  word_t last_q;
  logic  run;
  logic  first_done;
  logic  miss;

  assign run        = enable_i && !core_reset_i;
  assign first_done = run && done_i && !done_q;
  assign miss       = run && armed_q && tick_i && !done_q && !done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      done_q    <= 1'b0;
      misses_q  <= '0;
      cycles_q  <= '0;
      elapsed_q <= '0;
      last_q    <= '0;
    end else if (!run) begin
      armed_q   <= 1'b0;
      done_q    <= 1'b0;
      elapsed_q <= '0;
    end else begin
      if (done_i) begin
        armed_q <= 1'b1;
      end

      // A report in the tick cycle closes the period that is ending
      if (tick_i) begin
        done_q    <= 1'b0;
        elapsed_q <= '0;
      end else begin
        done_q    <= done_q || done_i;
        elapsed_q <= elapsed_q + 1'b1;
      end

      if (first_done) begin
        cycles_q <= cycles_q + 1'b1;
        last_q   <= elapsed_q;
      end
      if (miss) begin
        misses_q <= misses_q + 1'b1;
      end
    end
  end

  err_event_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q.valid  <= miss;
      err_q.detail <= misses_q + 1'b1;
      err_q.parity <= err_parity(misses_q + 1'b1);
    end
  end

  assign err_o    = err_q;
  assign misses_o = misses_q;
  assign cycles_o = cycles_q;
  assign last_o   = last_q;

  `DOR_ASSERT(MissOnlyOnTick, err_o.valid |-> $past(tick_i))
  `DOR_ASSERT(NoMissUnarmed, !armed_q |=> !err_o.valid)
  `DOR_ASSERT_KNOWN(TickKnown, tick_i)

endmodule
