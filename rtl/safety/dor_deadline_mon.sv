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
  output err_event_t err_o,
  output logic       tmr_mismatch_o
);

  // Arming, the report of the period and the event valid bit
  typedef struct packed {
    logic armed;
    logic done;
    logic err_valid;
  } control_t;

  control_t control_q;
  control_t control_d;
  logic     armed_q;
  logic     done_q;
  word_t    misses_q;
  word_t    cycles_q;
  word_t    elapsed_q;
  word_t    last_q;
  logic     run;
  logic     first_done;
  logic     miss;

  assign armed_q    = control_q.armed;
  assign done_q     = control_q.done;
  assign run        = enable_i && !core_reset_i;
  assign first_done = run && done_i && !done_q;
  assign miss       = run && armed_q && tick_i && !done_q && !done_i;

  // A report in the tick cycle closes the period that is ending
  always_comb begin
    control_d.armed     = run && (armed_q || done_i);
    control_d.done      = run && !tick_i && (done_q || done_i);
    control_d.err_valid = miss;
  end

  // Triplicated, because an upset of any of them raises ERR_DEADLINE, whose class software may
  // set to rollback or higher
  dor_tmr_reg #(
    .Width     ($bits(control_t)),
    .ResetValue('0)
  ) u_control (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (control_d),
    .q_o       (control_q),
    .mismatch_o(tmr_mismatch_o)
  );

  // Counters, read back only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misses_q  <= '0;
      cycles_q  <= '0;
      elapsed_q <= '0;
      last_q    <= '0;
    end else if (!run) begin
      elapsed_q <= '0;
    end else begin
      if (tick_i) begin
        elapsed_q <= '0;
      end else begin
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

  word_t detail_q;
  logic  parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detail_q <= '0;
      parity_q <= 1'b0;
    end else begin
      detail_q <= misses_q + 1'b1;
      parity_q <= err_parity(misses_q + 1'b1);
    end
  end

  assign err_o.valid  = control_q.err_valid;
  assign err_o.detail = detail_q;
  assign err_o.parity = parity_q;
  assign misses_o     = misses_q;
  assign cycles_o     = cycles_q;
  assign last_o       = last_q;

  `DOR_ASSERT(MissOnlyOnTick, err_o.valid |-> $past(tick_i))
  `DOR_ASSERT(NoMissUnarmed, !armed_q |=> !err_o.valid)
  `DOR_ASSERT_KNOWN(TickKnown, tick_i)

endmodule
