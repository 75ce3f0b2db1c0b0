// Memory and writeback stages of the core
// MEM waits for the multiplier and WB for its load response, which may arrive early and wait
// in a two-entry queue. WB takes traps, retires each instruction or interrupt entry as one
// bundle and kills everything younger after a trap. Responses still owed to killed loads are
// counted here and dropped when they come.
`include "dor_assert.svh"

module dor_core_wb #(
  // Set only on the checker core, whose responses stop following its own requests once the two
  // cores diverge
  parameter bit LockstepChecker = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,
  // from EX
  input logic ex_advance_i,
  input dor_core_pipe_pkg::late_stage_t mem_entry_i,
  input logic load_live_i,
  input dor_pkg::rword_t mul_result_i,
  input logic mul_err_i,
  input dor_pkg::rword_t load_result_i,
  // control
  input logic kill_i,
  input logic flush_i,
  input logic halted_i,
  input logic restore_i,
  input logic all_verified_i,
  input dor_core_pipe_pkg::irq_entry_t irq_i,
  input dor_pkg::word_t trap_vector_i,
  input dor_core_pipe_pkg::result_flip_t mul_flip_i,
  // load response
  input dor_pkg::drsp_t drsp_i,
  // stage state for EX and issue
  output dor_core_pipe_pkg::late_stage_t mem_o,
  output dor_core_pipe_pkg::late_stage_t wb_o,
  output logic mem_hold_o,
  output logic mem_advance_o,
  output dor_pkg::rword_t wb_wdata_o,
  output dor_pkg::word_t wb_rdata_o,
  output logic wb_data_avail_o,
  output logic wb_load_waiting_o,
  output logic wb_load_err_o,
  // retire
  output logic trap_take_o,
  output dor_pkg::word_t trap_cause_o,
  output logic normal_retire_o,
  output dor_pkg::retire_t retire_o,
  output dor_pkg::kill_t kill_o,
  // control state
  output logic retired_o,
  output logic flag_seen_o,
  output logic [dor_core_pipe_pkg::LoadCntW-1:0] discard_o,
  output logic rsp_head_o,
  output logic [dor_core_pipe_pkg::LoadCntW-1:0] rsp_count_o
);

  import dor_pkg::*;
  import dor_core_pkg::*;
  import dor_core_pipe_pkg::*;

  typedef struct packed {
    word_t rdata;
    logic  err;
    logic  ecc_err;
  } load_rsp_t;

  late_stage_t mem_q;
  late_stage_t mem_d;
  late_stage_t wb_q;
  late_stage_t wb_d;
  logic retired_q;
  logic flag_seen_q;
  logic [LoadCntW-1:0] discard_q;
  logic [LoadCntW-1:0] discard_d;
  load_rsp_t [MaxLoads-1:0] rsp_fifo_q;
  logic rsp_head_q;
  logic [LoadCntW-1:0] rsp_count_q;

  // Response port and queue head

  logic rsp_arrive_live;
  logic rsp_arrive_stale;
  logic rsp_held;
  load_rsp_t rsp_fifo_head;
  word_t wb_rdata;
  logic wb_ecc_err;
  logic wb_data_avail;
  logic wb_load_err_now;

  assign rsp_arrive_live = drsp_i.valid && (discard_q == '0);
  assign rsp_arrive_stale = drsp_i.valid && (discard_q != '0);

  assign rsp_held = (rsp_count_q != '0);
  assign rsp_fifo_head = rsp_fifo_q[rsp_head_q];
  assign wb_rdata = rsp_held ? rsp_fifo_head.rdata : drsp_i.rdata;
  assign wb_ecc_err = rsp_held ? rsp_fifo_head.ecc_err : drsp_i.ecc_err;

  // A bus error is queued first and trapped on in the next cycle, so that neither the trap nor
  // the request block depends on the response port
  assign wb_data_avail = !wb_q.is_load || rsp_held || (rsp_arrive_live && !drsp_i.err);
  assign wb_load_err_now = wb_q.valid && wb_q.is_load && rsp_held && rsp_fifo_head.err;

  assign wb_rdata_o = wb_rdata;
  assign wb_data_avail_o = wb_data_avail;
  assign wb_load_err_o = wb_load_err_now;
  assign wb_load_waiting_o = wb_q.valid && wb_q.is_load && !(rsp_held && !rsp_fifo_head.ecc_err);

  // Trap and retire decision

  logic mem_advance;
  logic mem_hold;
  logic wb_exc;
  exc_code_e wb_exc_code;
  word_t wb_tval;
  logic trap_take;
  logic wb_complete;
  logic normal_retire;
  logic result_err;
  logic wb_consume;
  word_t trap_cause;
  rword_t wb_wdata;

  assign wb_exc = wb_q.exc || wb_load_err_now;
  assign wb_exc_code = wb_q.exc ? wb_q.exc_code : EXC_LOAD_FAULT;
  assign wb_tval = wb_q.tval;

  // A flagged instruction will be retried, so it traps at once instead of waiting for the older
  // ones to verify. Waiting would hold its flag back behind the other core's unflagged retire.
  assign trap_take = wb_q.valid && wb_exc && (wb_q.res_err || (!retired_q && all_verified_i)) &&
                     !flush_i && !halted_i;
  assign wb_complete = wb_q.valid && !flush_i &&
                       (wb_exc ? trap_take : (wb_data_avail && !(wb_q.is_load && wb_ecc_err)));
  assign normal_retire = wb_complete && !wb_exc;
  assign wb_consume = wb_complete && wb_q.is_load;

  assign mem_hold = mem_q.valid && wb_q.valid && !wb_complete;
  assign mem_advance = mem_q.valid && !mem_hold && !kill_i;

  assign wb_wdata = wb_q.is_load ? load_result_i : wb_q.result;

  // Catches upsets between a unit and writeback
  dor_res_check #(
    .W(XLEN)
  ) u_result_check (
    .word_i(wb_q.result),
    .err_o (result_err)
  );

  assign trap_cause      = {28'd0, wb_exc_code};

  assign mem_o           = mem_q;
  assign wb_o            = wb_q;
  assign mem_hold_o      = mem_hold;
  assign mem_advance_o   = mem_advance;
  assign wb_wdata_o      = wb_wdata;
  assign trap_take_o     = trap_take;
  assign trap_cause_o    = trap_cause;
  assign normal_retire_o = normal_retire;

  // Retire bundle
  always_comb begin
    retire_o = '0;
    if (trap_take) begin
      retire_o.valid   = 1'b1;
      retire_o.tag     = wb_q.tag;
      retire_o.pc      = wb_q.pc;
      retire_o.npc     = trap_vector_i;
      retire_o.cls     = CLS_TRAP;
      retire_o.serial  = 1'b1;
      retire_o.cause   = trap_cause;
      retire_o.tval    = wb_tval;
      retire_o.res_err = wb_q.res_err;
    end else if (normal_retire) begin
      retire_o.valid    = 1'b1;
      retire_o.tag      = wb_q.tag;
      retire_o.pc       = wb_q.pc;
      retire_o.npc      = wb_q.npc;
      retire_o.cls      = wb_q.cls;
      retire_o.rd       = wb_q.rd_we ? wb_q.rd : '0;
      retire_o.rd_we    = wb_q.rd_we;
      retire_o.wdata    = wb_q.rd_we ? wb_wdata : '0;
      retire_o.store    = wb_q.store;
      retire_o.dev_read = wb_q.dev_read;
      retire_o.serial   = wb_q.serial;
      retire_o.res_err  = wb_q.res_err || (wb_q.rd_we && !wb_q.is_load && result_err);
    end else if (irq_i.take) begin
      retire_o.valid  = 1'b1;
      retire_o.tag    = irq_i.tag;
      retire_o.pc     = irq_i.pc;
      retire_o.npc    = trap_vector_i;
      retire_o.cls    = CLS_IRQ;
      retire_o.serial = 1'b1;
      retire_o.cause  = irq_i.cause;
      retire_o.irq_id = irq_i.id;
    end
  end

  assign kill_o = '{
          valid: trap_take || irq_i.take,
          tag: trap_take ? wb_q.tag + 1'b1 : irq_i.tag + 1'b1
      };

  // Stage registers

  always_comb begin
    mem_d = mem_q;
    if (ex_advance_i) begin
      mem_d = mem_entry_i;
    end else if (mem_advance || kill_i) begin
      mem_d.valid = 1'b0;
    end
  end

  always_comb begin
    wb_d = wb_q;
    if (mem_advance) begin
      wb_d = mem_q;
      if (mem_q.is_mul) begin
        wb_d.result  = flip_bit(mul_result_i, mul_flip_i);
        wb_d.res_err = mem_q.res_err || mul_err_i;
      end
    end else if (wb_complete || flush_i) begin
      wb_d.valid = 1'b0;
    end
  end

  // Stale load responses still to come after a kill
  logic [LoadCntW:0] live_loads;
  logic [LoadCntW:0] arrived;

  assign live_loads = (LoadCntW + 1)'(load_live_i) +
                      (LoadCntW + 1)'(mem_q.valid && mem_q.is_load) +
                      (LoadCntW + 1)'(wb_q.valid && wb_q.is_load);
  assign arrived = (LoadCntW + 1)'(rsp_count_q) + (LoadCntW + 1)'(rsp_arrive_live);

  // Restores come only once the fabric has no load left, so we clear the count there. The
  // checker may have counted loads of its own that the main core never issued, and without
  // this it would wait for their responses after a retry and fall out of step.
  always_comb begin
    discard_d = discard_q - LoadCntW'(rsp_arrive_stale);
    if (kill_i) begin
      discard_d = discard_d + LoadCntW'(live_loads - arrived);
    end
    if (restore_i) begin
      discard_d = '0;
    end
  end

  // Load response queue
  load_rsp_t [MaxLoads-1:0] rsp_fifo_d;
  logic rsp_head_d;
  logic [LoadCntW-1:0] rsp_count_d;
  logic rsp_push;
  logic rsp_pop;

  assign rsp_pop  = wb_consume && (rsp_count_q != '0);
  assign rsp_push = rsp_arrive_live && !(wb_consume && (rsp_count_q == '0));

  always_comb begin
    rsp_fifo_d  = rsp_fifo_q;
    rsp_head_d  = rsp_head_q ^ rsp_pop;
    rsp_count_d = rsp_count_q - LoadCntW'(rsp_pop) + LoadCntW'(rsp_push);
    if (rsp_push) begin
      rsp_fifo_d[rsp_head_q+rsp_count_q[0]] = '{
          rdata: drsp_i.rdata,
          err: drsp_i.err,
          ecc_err: drsp_i.ecc_err
      };
    end
    if (kill_i || restore_i) begin
      rsp_head_d  = 1'b0;
      rsp_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q       <= '0;
      wb_q        <= '0;
      retired_q   <= 1'b0;
      flag_seen_q <= 1'b0;
      discard_q   <= '0;
      rsp_fifo_q  <= '0;
      rsp_head_q  <= 1'b0;
      rsp_count_q <= '0;
    end else begin
      mem_q       <= mem_d;
      wb_q        <= wb_d;
      retired_q   <= retire_o.valid;
      discard_q   <= discard_d;
      rsp_fifo_q  <= rsp_fifo_d;
      rsp_head_q  <= rsp_head_d;
      rsp_count_q <= rsp_count_d;

      if (flush_i) begin
        flag_seen_q <= 1'b0;
      end else if (retire_o.valid && retire_o.res_err) begin
        flag_seen_q <= 1'b1;
      end
    end
  end

  assign retired_o   = retired_q;
  assign flag_seen_o = flag_seen_q;
  assign discard_o   = discard_q;
  assign rsp_head_o  = rsp_head_q;
  assign rsp_count_o = rsp_count_q;

  // Response protocol and invariants
  if (!LockstepChecker) begin : gen_response_checks
    `DOR_ASSERT(LoadsBounded, live_loads + (LoadCntW + 1)'(discard_q) <= (LoadCntW + 1)'(MaxLoads))
    `DOR_ASSERT(NoStaleResponse, !(drsp_i.valid && (discard_q == '0) && (live_loads == '0)))
    // The answer to a second voided load may arrive with the restore and is dropped as stale
    `DOR_ASSERT(RestoreWithLoadsIdle, restore_i |-> discard_q == LoadCntW'(drsp_i.valid))
  end
  `DOR_ASSERT(FifoBound, rsp_count_q <= LoadCntW'(MaxLoads))
  `DOR_ASSERT(TrapNotFromPort, trap_take |-> wb_q.exc || (rsp_held && rsp_fifo_head.err))

endmodule
