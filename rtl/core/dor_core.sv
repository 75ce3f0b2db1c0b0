// RV32IMC core: five-stage in-order pipeline with residue-checked results
// This level holds fetch, decode and the register file, the CSRs and the issue control, and
// hands each instruction with its retire tag to the EX stage (dor_core_ex), which passes it on
// to MEM and WB (dor_core_wb). Serializing instructions, traps and interrupt entries run alone
// once everything older has been verified, and every retire leaves as one bundle whose residue
// flag collects all checks of that instruction.
`include "dor_assert.svh"

module dor_core #(
  parameter dor_build_pkg::build_e Build           = dor_build_pkg::DefaultBuild,
  // The checker core sees the main core's responses two cycles late. Once the two cores
  // diverge after a fault, those responses no longer follow the checker's own requests, and
  // the lockstep compare, not this core, reports it. Set only on the checker instance to turn
  // off the assertions on the fetch and load response protocol.
  parameter bit                    LockstepChecker = 1'b0,
  parameter int unsigned           StateSigW       = 32
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  output dor_pkg::fetch_req_t                 fetch_req_o,
  input  logic                                fetch_ready_i,
  input  dor_pkg::fetch_rsp_t                 fetch_rsp_i,
  output dor_pkg::dreq_t                      dreq_o,
  input  logic                                dreq_ready_i,
  input  dor_pkg::drsp_t                      drsp_i,
  output dor_pkg::kill_t                      kill_o,
  output dor_pkg::retire_t                    retire_o,
  output dor_pkg::csr_state_t                 csr_o,
  output logic                                sync_wait_o,
  input  logic                                stall_i,
  input  logic                                flush_i,
  input  dor_pkg::restore_t                   restore_i,
  input  logic                                restart_i,
  input  dor_pkg::irq_req_t                   irq_i,
  input  logic                                all_verified_i,
  input  logic                                drained_i,
  input  dor_pkg::core_inj_t                  inj_i,
  output logic                [StateSigW-1:0] state_sig_o,
  output logic                                tmr_mismatch_o
);

  import dor_pkg::*;
  import dor_core_pkg::*;
  import dor_core_pipe_pkg::*;

  localparam int unsigned ItcmBytes = dor_build_pkg::itcm_bytes(Build);
  localparam int unsigned StateGateW = 4;
  localparam int unsigned DataSigW = StateSigW - StateGateW;

  // Control state
  tag_t tag_q;
  tag_t tag_d;
  logic halted_q;
  logic after_serial_q;
  logic wfi_q;
  logic [InjUnits-1:0] inj_pend_q;
  logic [InjUnits-1:0][InjBitW-1:0] inj_bit_q;

  // Stage registers of EX, MEM and WB
  ex_stage_t ex_stage;
  late_stage_t mem_stage;
  late_stage_t wb_stage;

  csr_state_t csr;

  // Decode

  logic id_valid;
  word_t id_pc;
  logic [InsnW-1:0] id_raw;
  logic id_compressed;
  logic id_fault;
  word_t id_fault_addr;
  logic id_ecc;
  logic [InsnW-1:0] id_insn;
  logic rvc_illegal;
  logic [InsnW-1:0] rvc_insn;
  decoded_t id_op;
  rword_t rf_a;
  rword_t rf_b;
  rword_t id_a;
  rword_t id_b;
  res_t id_imm_res;
  res_t id_pc_res;

  logic fetch_redirect;
  word_t fetch_target;
  logic fetch_clear;
  logic issue;
  logic [StateSigW-1:0] fetch_sig;

  dor_fetch #(
    .ItcmBytes     (ItcmBytes),
    .CheckResponses(!LockstepChecker),
    .StateSigW     (StateSigW),
    .StateGateW    (StateGateW)
  ) u_fetch (
    .clk_i,
    .rst_ni,
    .fetch_req_o,
    .fetch_ready_i,
    .fetch_rsp_i,
    .enable_i       (!halted_q),
    .redirect_i     (fetch_redirect),
    .redirect_pc_i  (fetch_target),
    .clear_i        (fetch_clear),
    .priv_i         (csr.priv),
    .pmpcfg_i       (csr.pmpcfg),
    .pmpaddr_i      (csr.pmpaddr),
    .id_valid_o     (id_valid),
    .id_pc_o        (id_pc),
    .id_insn_o      (id_raw),
    .id_compressed_o(id_compressed),
    .id_fault_o     (id_fault),
    .id_fault_addr_o(id_fault_addr),
    .id_ecc_o       (id_ecc),
    .consume_i      (issue),
    .state_sig_o    (fetch_sig)
  );

  dor_rvc_expand u_rvc (
    .parcel_i (id_raw[ParcelW-1:0]),
    .insn_o   (rvc_insn),
    .illegal_o(rvc_illegal)
  );

  assign id_insn = id_compressed ? rvc_insn : id_raw;

  dor_decode u_decode (
    .clk_i,
    .rst_ni,
    .pc_i              (id_pc),
    .insn_i            (id_insn),
    .parcel_i          (id_raw[ParcelW-1:0]),
    .compressed_i      (id_compressed),
    .rvc_illegal_i     (id_compressed && rvc_illegal),
    .fetch_fault_i     (id_fault),
    .fetch_fault_addr_i(id_fault_addr),
    .priv_i            (csr.priv),
    .decoded_o         (id_op)
  );

  logic   rf_we;
  rword_t wb_wdata;

  dor_regfile u_regfile (
    .clk_i,
    .rst_ni,
    .raddr_a_i     (id_op.rs1),
    .rdata_a_o     (rf_a),
    .raddr_b_i     (id_op.rs2),
    .rdata_b_o     (rf_b),
    .we_i          (rf_we),
    .waddr_i       (wb_stage.rd),
    .wdata_i       (wb_wdata),
    .restore_i     (restore_i.valid),
    .restore_regs_i(restore_i.regs),
    .flip_i        (inj_i.valid && (inj_i.unit == INJ_REGFILE)),
    .flip_reg_i    (inj_i.reg_index),
    .flip_bit_i    (inj_i.bit_index)
  );

  // Writeback in the same cycle bypasses the register file
  assign id_a = (rf_we && (wb_stage.rd == id_op.rs1)) ? wb_wdata : rf_a;
  assign id_b = (rf_we && (wb_stage.rd == id_op.rs2)) ? wb_wdata : rf_b;

  dor_res_gen #(
    .W(XLEN)
  ) u_imm_res (
    .value_i  (id_op.imm),
    .residue_o(id_imm_res)
  );

  dor_res_gen #(
    .W(XLEN)
  ) u_pc_res (
    .value_i  (id_pc),
    .residue_o(id_pc_res)
  );

  // Issue control

  logic pipe_empty;
  logic quiet;
  logic serial_busy;
  logic load_use;
  logic ex_long;
  logic irq_enabled;
  logic irq_wanted;
  logic irq_take;
  logic trap_take;
  logic retired;
  logic kill_all;
  logic ex_advance;
  logic ex_redirect;
  logic id_is_fence;
  logic id_is_mem;
  logic dispatch_ok;

  assign pipe_empty = !ex_stage.valid && !mem_stage.valid && !wb_stage.valid;
  // A retire in the previous cycle may not have reached all_verified_i yet
  assign quiet = pipe_empty && !retired && all_verified_i;

  assign serial_busy = (ex_stage.valid && ex_stage.op.serial) ||
                       (mem_stage.valid && (mem_stage.serial || mem_stage.exc)) ||
                       (wb_stage.valid && (wb_stage.serial || wb_stage.exc));

  assign ex_long = ex_stage.valid &&
                   ((ex_stage.op.unit == UNIT_LOAD) || (ex_stage.op.unit == UNIT_MUL));
  assign load_use = ex_long && ex_stage.op.rd_we &&
                    ((id_op.use_rs1 && (id_op.rs1 == ex_stage.op.rd)) ||
                     (id_op.use_rs2 && (id_op.rs2 == ex_stage.op.rd)));

  assign id_is_fence = (id_op.sys_op == SYS_FENCE) || (id_op.sys_op == SYS_FENCEI);
  assign id_is_mem = (id_op.unit == UNIT_LOAD) || (id_op.unit == UNIT_STORE);

  assign irq_enabled = csr.mie_meie && ((csr.priv == PRIV_U) || csr.mstatus_mie);
  assign irq_wanted = irq_i.valid && irq_enabled && !halted_q;
  assign irq_take = irq_wanted && quiet && !stall_i && !flush_i;

  assign kill_all = flush_i || trap_take;

  assign dispatch_ok = id_valid && !id_ecc && !halted_q && !stall_i && !wfi_q && !irq_wanted &&
                       !serial_busy && !load_use && !kill_all &&
                       (!ex_stage.valid || ex_advance) &&
                       (!(id_op.serial || after_serial_q) || quiet) &&
                       (!id_is_fence || drained_i);
  assign issue = dispatch_ok && !ex_redirect;

  assign sync_wait_o = id_valid && !halted_q && !id_op.exc && id_is_fence && !drained_i;

  // Operands in EX are for EX alone
  logic unused_ex_operands;
  assign unused_ex_operands = ^{ex_stage.rs1, ex_stage.rs2, ex_stage.imm_res, ex_stage.pc_res,
                                ex_stage.addr_flip, ex_stage.addr_flip_bit};

  // An address upset is bound to its instruction, so an offered request never changes
  ex_stage_t issue_entry;

  assign issue_entry = '{
          valid: 1'b1,
          op: id_op,
          tag: tag_q,
          rs1: id_a,
          rs2: id_b,
          imm_res: id_imm_res,
          pc_res: id_pc_res,
          addr_flip: inj_pend_q[PEND_ADDR] && id_is_mem,
          addr_flip_bit: inj_bit_q[PEND_ADDR]
      };

  // Pending upsets of the unit results
  result_flip_t alu_flip;
  result_flip_t shift_flip;
  result_flip_t mul_flip;
  result_flip_t div_flip;

  assign alu_flip   = '{pending: inj_pend_q[PEND_ALU], index: inj_bit_q[PEND_ALU]};
  assign shift_flip = '{pending: inj_pend_q[PEND_SHIFT], index: inj_bit_q[PEND_SHIFT]};
  assign mul_flip   = '{pending: inj_pend_q[PEND_MUL], index: inj_bit_q[PEND_MUL]};
  assign div_flip   = '{pending: inj_pend_q[PEND_DIV], index: inj_bit_q[PEND_DIV]};

  // Execute

  word_t ex_target;
  late_stage_t mem_entry;
  logic load_live;
  logic mem_hold;
  logic mem_advance;
  rword_t load_result;
  rword_t mul_result;
  logic mul_err;
  word_t wb_rdata;
  logic wb_data_avail;
  logic wb_load_waiting;
  logic wb_load_err;
  logic [LoadCntW-1:0] discard;
  logic flag_seen;
  ex_ctrl_t ex_ctrl;
  logic csr_legal;
  word_t csr_rdata;
  logic csr_counter_hit;
  word_t csr_counter_addr;

  dor_core_ex #(
    .Build(Build)
  ) u_ex (
    .clk_i,
    .rst_ni,
    .issue_i           (issue),
    .issue_entry_i     (issue_entry),
    .kill_i            (kill_all),
    .flush_i,
    .halted_i          (halted_q),
    .mem_hold_i        (mem_hold),
    .ex_o              (ex_stage),
    .ex_advance_o      (ex_advance),
    .ex_redirect_o     (ex_redirect),
    .ex_target_o       (ex_target),
    .mem_entry_o       (mem_entry),
    .load_live_o       (load_live),
    .mem_i             (mem_stage),
    .wb_i              (wb_stage),
    .wb_wdata_i        (wb_wdata),
    .wb_data_avail_i   (wb_data_avail),
    .wb_load_waiting_i (wb_load_waiting),
    .wb_load_err_i     (wb_load_err),
    .discard_i         (discard),
    .flag_seen_i       (flag_seen),
    .wb_rdata_i        (wb_rdata),
    .load_result_o     (load_result),
    .mul_result_o      (mul_result),
    .mul_err_o         (mul_err),
    .csr_i             (csr),
    .csr_legal_i       (csr_legal),
    .csr_rdata_i       (csr_rdata),
    .csr_counter_hit_i (csr_counter_hit),
    .csr_counter_addr_i(csr_counter_addr),
    .alu_flip_i        (alu_flip),
    .shift_flip_i      (shift_flip),
    .div_flip_i        (div_flip),
    .dreq_o,
    .dreq_ready_i,
    .ex_ctrl_o         (ex_ctrl)
  );

  // Memory and writeback

  logic normal_retire;
  word_t trap_cause;
  word_t trap_vector;
  word_t vector_cause;
  word_t irq_cause;
  irq_entry_t irq_entry;
  logic instret_step;
  logic rsp_head;
  logic [LoadCntW-1:0] rsp_count;

  assign irq_cause = {1'b1, (XLEN - 1)'(IrqCauseBase + 32'(irq_i.id))};

  assign irq_entry = '{take: irq_take, tag: tag_q, pc: id_pc, cause: irq_cause, id: irq_i.id};

  dor_core_wb #(
    .LockstepChecker(LockstepChecker)
  ) u_wb (
    .clk_i,
    .rst_ni,
    .ex_advance_i     (ex_advance),
    .mem_entry_i      (mem_entry),
    .load_live_i      (load_live),
    .mul_result_i     (mul_result),
    .mul_err_i        (mul_err),
    .load_result_i    (load_result),
    .kill_i           (kill_all),
    .flush_i,
    .halted_i         (halted_q),
    .restore_i        (restore_i.valid),
    .all_verified_i,
    .irq_i            (irq_entry),
    .trap_vector_i    (trap_vector),
    .mul_flip_i       (mul_flip),
    .drsp_i,
    .mem_o            (mem_stage),
    .wb_o             (wb_stage),
    .mem_hold_o       (mem_hold),
    .mem_advance_o    (mem_advance),
    .wb_wdata_o       (wb_wdata),
    .wb_rdata_o       (wb_rdata),
    .wb_data_avail_o  (wb_data_avail),
    .wb_load_waiting_o(wb_load_waiting),
    .wb_load_err_o    (wb_load_err),
    .trap_take_o      (trap_take),
    .trap_cause_o     (trap_cause),
    .normal_retire_o  (normal_retire),
    .retire_o,
    .kill_o,
    .retired_o        (retired),
    .flag_seen_o      (flag_seen),
    .discard_o        (discard),
    .rsp_head_o       (rsp_head),
    .rsp_count_o      (rsp_count)
  );

  assign rf_we = normal_retire && wb_stage.rd_we;

  // CSRs

  // A write to minstret replaces the count of its own instruction
  assign instret_step = normal_retire &&
                        !((wb_stage.cls == CLS_CSR) && wb_stage.csr_write &&
                          ((wb_stage.csr_addr == CsrMinstret) ||
                           (wb_stage.csr_addr == CsrMinstreth)));

  assign vector_cause = trap_take ? trap_cause : irq_cause;

  dor_csr u_csr (
    .clk_i,
    .rst_ni,
    .addr_i        (ex_stage.op.csr_addr),
    .access_write_i(ex_stage.op.csr_write),
    .legal_o       (csr_legal),
    .rdata_o       (csr_rdata),
    .counter_o     (csr_counter_hit),
    .counter_addr_o(csr_counter_addr),
    .write_i       (normal_retire && (wb_stage.cls == CLS_CSR) && wb_stage.csr_write),
    .waddr_i       (wb_stage.csr_addr),
    .wdata_i       (wb_stage.csr_wdata),
    .trap_i        (trap_take || irq_take),
    .trap_cause_i  (vector_cause),
    .trap_tval_i   (trap_take ? wb_stage.tval : '0),
    .trap_epc_i    (trap_take ? wb_stage.pc : id_pc),
    .mret_i        (normal_retire && (wb_stage.sys_op == SYS_MRET)),
    .instret_i     (instret_step),
    .restore_i     (restore_i.valid),
    .restore_csr_i (restore_i.csr),
    .vector_cause_i(vector_cause),
    .vector_o      (trap_vector),
    .csr_o         (csr)
  );

  assign csr_o = csr;

  // Fetch redirection, oldest cause first
  always_comb begin
    fetch_redirect = 1'b0;
    fetch_target   = ex_target;
    fetch_clear    = flush_i;
    if (restore_i.valid) begin
      fetch_redirect = 1'b1;
      fetch_target   = restore_i.pc;
    end else if (trap_take || irq_take) begin
      fetch_redirect = 1'b1;
      fetch_target   = trap_vector;
    end else if (normal_retire && wb_stage.serial) begin
      // Refetch behind every serializing instruction, since it may change privilege or PMP
      fetch_redirect = 1'b1;
      fetch_target   = wb_stage.npc;
    end else if (ex_redirect) begin
      fetch_redirect = 1'b1;
    end
  end

  // Tags continue from the first killed one
  always_comb begin
    tag_d = tag_q;
    if (restore_i.valid) begin
      tag_d = restore_i.tag;
    end else if (trap_take) begin
      tag_d = wb_stage.tag + 1'b1;
    end else if (issue || irq_take) begin
      tag_d = tag_q + 1'b1;
    end
  end

  // Halt from the flush to the restart. No compare runs while the core is halted, and a copy
  // that dropped the halt would issue instructions that the restore does not void, so the flag
  // is triplicated.
  logic halted_d;
  logic halted_en;

  assign halted_en = flush_i || restart_i;
  assign halted_d  = flush_i;

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_halted (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (halted_en),
    .d_i       (halted_d),
    .q_o       (halted_q),
    .mismatch_o(tmr_mismatch_o)
  );

  // Pending injections apply to the next result of their unit
  logic [InjUnits-1:0] inj_used;
  logic [InjUnits-1:0] inj_pend_d;
  logic [InjUnits-1:0][InjBitW-1:0] inj_bit_d;

  always_comb begin
    inj_used = '0;
    inj_used[PEND_ALU] = ex_advance && (ex_stage.op.unit == UNIT_ALU);
    inj_used[PEND_SHIFT] = ex_advance && (ex_stage.op.unit == UNIT_SHIFT);
    inj_used[PEND_DIV] = ex_advance && (ex_stage.op.unit == UNIT_DIV);
    inj_used[PEND_ADDR] = issue && id_is_mem;
    inj_used[PEND_MUL] = mem_advance && mem_stage.is_mul;
    inj_pend_d = inj_pend_q & ~inj_used;
    inj_bit_d = inj_bit_q;
    if (inj_i.valid) begin
      for (int i = 0; i < InjUnits; i++) begin
        if (inj_i.unit == inj_unit_e'(3'(i) + 3'(INJ_ALU))) begin
          inj_pend_d[i] = 1'b1;
          inj_bit_d[i]  = inj_i.bit_index;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q          <= '0;
      after_serial_q <= 1'b0;
      wfi_q          <= 1'b0;
      inj_pend_q     <= '0;
      inj_bit_q      <= '0;
    end else begin
      tag_q      <= tag_d;
      inj_pend_q <= inj_pend_d;
      inj_bit_q  <= inj_bit_d;

      if (flush_i) begin
        after_serial_q <= 1'b0;
      end else if (retire_o.valid && retire_o.serial) begin
        after_serial_q <= 1'b1;
      end else if (quiet) begin
        after_serial_q <= 1'b0;
      end

      if (flush_i || irq_i.valid) begin
        wfi_q <= 1'b0;
      end else if (normal_retire && (wb_stage.sys_op == SYS_WFI) && csr.mie_meie) begin
        wfi_q <= 1'b1;
      end
    end
  end

  // Control-state signature for the lockstep, registered. It holds the state that can keep a
  // wrong value while the core sleeps, and no data values, which the residue checks cover. The
  // stage valid bits fold into the top bits with the fetch pointers, apart from the tags they
  // gate.
  typedef struct packed {
    logic                halted;
    logic                wfi;
    logic                flag_seen;
    logic                ex_issued;
    logic                div_started;
    logic                div_done;
    logic [LoadCntW-1:0] discard;
    logic                rsp_head;
    logic [LoadCntW-1:0] rsp_count;
    tag_t                tag;
    tag_t                ex_tag;
    tag_t                mem_tag;
    tag_t                wb_tag;
  } core_state_t;

  core_state_t state;
  logic [2:0] stage_valid;
  logic [StateSigW-1:0] state_sig_d;
  logic [StateSigW-1:0] state_sig_q;

  assign state = '{
          halted: halted_q,
          wfi: wfi_q,
          flag_seen: flag_seen,
          ex_issued: ex_ctrl.issued,
          div_started: ex_ctrl.div_started,
          div_done: ex_ctrl.div_done,
          discard: discard,
          rsp_head: rsp_head,
          rsp_count: rsp_count,
          tag: tag_q,
          ex_tag: ex_stage.valid ? ex_stage.tag : '0,
          mem_tag: mem_stage.valid ? mem_stage.tag : '0,
          wb_tag: wb_stage.valid ? wb_stage.tag : '0
      };
  assign stage_valid = {ex_stage.valid, mem_stage.valid, wb_stage.valid};

  always_comb begin
    state_sig_d = fetch_sig;
    for (int i = 0; i < $bits(state); i++) begin
      state_sig_d[i%DataSigW] ^= state[i];
    end
    for (int i = 0; i < $bits(stage_valid); i++) begin
      state_sig_d[DataSigW+i%StateGateW] ^= stage_valid[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_sig_q <= '0;
    end else begin
      state_sig_q <= state_sig_d;
    end
  end

  assign state_sig_o = state_sig_q;

  // Handshakes and invariants
  `DOR_ASSERT(SerialAlone,
              ex_stage.valid && ex_stage.op.serial |-> !mem_stage.valid && !wb_stage.valid)
  `DOR_ASSERT(NoRetireInFlush, flush_i |-> !retire_o.valid)
  `DOR_ASSERT(OneTrapSource, !(trap_take && irq_take))
  `DOR_ASSERT_KNOWN(RetireKnown, retire_o.valid)
  `DOR_ASSERT(
      ResidueLegal,
      retire_o.valid && retire_o.rd_we && !retire_o.res_err |-> retire_o.wdata.residue == residue32(
      retire_o.wdata.value))
  `DOR_COVER(LoadUseStall, load_use && id_valid)

endmodule
