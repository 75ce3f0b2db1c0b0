// Cover points of the I/O replay log: full, emptied, and a device read replayed after a rollback
module dor_cov_io_log
  import dor_pkg::*;
  import dor_epoch_pkg::*;
(
  input logic               clk_i,
  input logic               rst_ni,
  input logic               full_o,
  input logic [LogPtrW-1:0] count,
  input log_take_t          take_i,
  input logic               replay_active_o,
  input rewind_t            rewind_i
);

  logic was_empty_q;
  logic after_rollback_q;

  // Kind of the last rewind, so that a replay can be told apart from one after a retry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_empty_q      <= 1'b1;
      after_rollback_q <= 1'b0;
    end else begin
      was_empty_q <= (count == '0);
      if (rewind_i.valid) begin
        after_rollback_q <= rewind_i.rollback;
      end
    end
  end

  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  LogFull_C: cover property (full_o);
  LogEmptied_C: cover property (count == '0 && !was_empty_q);
  ReplayAfterRollback_C: cover property (take_i.valid && replay_active_o && after_rollback_q);

endmodule
