// Reference model through DPI-C: runs a program to its result, rolling back every few steps
module tb_iss;
  import dor_iss_pkg::*;

  localparam int unsigned MaxSteps = 200000;
  localparam int unsigned TagMask = 32'h3FF;

  string program_path;
  int unsigned epoch = 37;
  int unsigned rollbacks;
  int unsigned steps;
  bit done;
  int unsigned result;

  function automatic bit state_matches(int unsigned pc, int unsigned regs[32]);
    if (dor_iss_dpi_pc() != pc) return 1'b0;
    for (int r = 1; r < 32; r++) if (dor_iss_dpi_reg(r) != regs[r]) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    int unsigned committed_pc;
    int unsigned committed_regs[32];
    int unsigned tag = 0;
    int unsigned since_commit = 0;
    bit rolled_back = 1'b0;

    if (!$value$plusargs("prog=%s", program_path)) $fatal(1, "no +prog=IMAGE given");
    void'($value$plusargs("epoch=%d", epoch));
    if (!dor_iss_dpi_init(0)) $fatal(1, "model did not start");
    if (dor_iss_dpi_load_hex(program_path, 0) != 0) $fatal(1, "cannot load %s", program_path);
    committed_pc = dor_iss_dpi_pc();
    committed_regs = '{default: 0};

    // Every epoch is executed, rolled back once and executed again before it commits
    while (!done && steps < MaxSteps) begin
      rec_t rec;
      dor_iss_dpi_step(tag & TagMask, rec);
      steps++;
      since_commit++;
      if (rec_flag(rec, FlagStore) && rec[RecStoreAddr] == 32'h8000_0000) begin
        done = 1'b1;
        result = rec[RecStoreData];
      end
      if (since_commit == epoch && !rolled_back) begin
        void'(dor_iss_dpi_rollback());
        if (!state_matches(committed_pc, committed_regs)) begin
          $error("state after rollback differs from the last commit");
        end
        rollbacks++;
        rolled_back = 1'b1;
        tag -= since_commit - 1;
        since_commit = 0;
        done = 1'b0;
        continue;
      end
      if (since_commit == epoch || done) begin
        if (dor_iss_dpi_commit(tag & TagMask) < 0) $error("commit of tag %0d failed", tag);
        committed_pc = dor_iss_dpi_pc();
        for (int r = 0; r < 32; r++) committed_regs[r] = dor_iss_dpi_reg(r);
        since_commit = 0;
        rolled_back = 1'b0;
      end
      tag++;
    end

    $display("%s: result %0d after %0d steps and %0d rollbacks", program_path, result, steps,
             rollbacks);
    if (done && result == 1 && rollbacks > 0) $display("TEST PASSED");
    else $error("program did not pass");
    $finish;
  end

endmodule
