// RV32IMC core: five-stage in-order pipeline with residue-checked results
// Decode takes instructions from the fetch buffer and issues them into EX, where they get their
// retire tag. Results are bypassed from MEM and WB, loads and multiplies cost one stall cycle to
// a dependent instruction, branches resolve in EX and the divider holds EX. Serializing
// instructions, traps and interrupt entries run alone once everything older has been verified,
// and every retire leaves as one bundle whose residue flag collects all checks of that
// instruction.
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
  input  logic                clk_i,
  input  logic                rst_ni,
  output dor_pkg::fetch_req_t fetch_req_o,
  input  logic                fetch_ready_i,
  input  dor_pkg::fetch_rsp_t fetch_rsp_i,
  output dor_pkg::dreq_t      dreq_o,
  input  logic                dreq_ready_i,
  input  dor_pkg::drsp_t      drsp_i,
  output dor_pkg::kill_t      kill_o,
  output dor_pkg::retire_t    retire_o,
  output dor_pkg::csr_state_t csr_o,
  output logic                sync_wait_o,
  input  logic                stall_i,
  input  logic                flush_i,
  input  dor_pkg::restore_t   restore_i,
  input  logic                restart_i,
  input  dor_pkg::irq_req_t   irq_i,
  input  logic                all_verified_i,
  input  logic                drained_i,
  input  dor_pkg::core_inj_t  inj_i,
  output logic [StateSigW-1:0] state_sig_o
);

  import dor_pkg::*;
  import dor_core_pkg::*;
  import dor_core_pipe_pkg::*;

  localparam int unsigned ItcmBytes = dor_build_pkg::itcm_bytes(Build);
  localparam int unsigned DtcmBytes = dor_build_pkg::dtcm_bytes(Build);
  localparam int unsigned MaxLoads = 2;
  localparam int unsigned LoadCntW = 2;
  localparam rword_t RwordTwo = '{value: 32'd2, residue: 2'd2};
  localparam rword_t RwordFour = '{value: 32'd4, residue: 2'd1};
  localparam int unsigned InjUnits = 5;
  localparam int unsigned StateGateW = 4;
  localparam int unsigned DataSigW = StateSigW - StateGateW;

  typedef enum logic [2:0] {
    PEND_ALU   = 3'd0,
    PEND_SHIFT = 3'd1,
    PEND_MUL   = 3'd2,
    PEND_DIV   = 3'd3,
    PEND_ADDR  = 3'd4
  } inj_slot_e;

  typedef struct packed {
    word_t rdata;
    logic  err;
    logic  ecc_err;
  } load_rsp_t;

  function automatic rword_t flip_bit(rword_t word, logic enable, logic [5:0] index);
    return word ^ ((enable && (32'(index) < RWordW)) ? (RWordW'(1) << index) : '0);
  endfunction

  // Pipeline state
  ex_stage_t ex_q;
  ex_stage_t ex_d;
  late_stage_t mem_q;
  late_stage_t mem_d;
  late_stage_t wb_q;
  late_stage_t wb_d;
  tag_t tag_q;
  tag_t tag_d;
  logic halted_q;
  logic after_serial_q;
  logic retired_q;
  logic wfi_q;
  logic flag_seen_q;
  logic ex_issued_q;
  logic div_started_q;
  logic div_done_q;
  rword_t div_result_q;
  logic div_err_q;
  logic [LoadCntW-1:0] discard_q;
  logic [LoadCntW-1:0] discard_d;
  load_rsp_t [MaxLoads-1:0] rsp_fifo_q;
  logic rsp_head_q;
  logic [LoadCntW-1:0] rsp_count_q;
  logic [InjUnits-1:0] inj_pend_q;
  logic [InjUnits-1:0][5:0] inj_bit_q;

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
    .waddr_i       (wb_q.rd),
    .wdata_i       (wb_wdata),
    .restore_i     (restore_i.valid),
    .restore_regs_i(restore_i.regs),
    .flip_i        (inj_i.valid && (inj_i.unit == INJ_REGFILE)),
    .flip_reg_i    (inj_i.reg_index),
    .flip_bit_i    (inj_i.bit_index)
  );

  // Writeback in the same cycle bypasses the register file
  assign id_a = (rf_we && (wb_q.rd == id_op.rs1)) ? wb_wdata : rf_a;
  assign id_b = (rf_we && (wb_q.rd == id_op.rs2)) ? wb_wdata : rf_b;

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
  logic kill_all;
  logic ex_advance;
  logic ex_redirect;
  logic id_is_fence;
  logic id_is_mem;
  logic dispatch_ok;

  assign pipe_empty = !ex_q.valid && !mem_q.valid && !wb_q.valid;
  // A retire in the previous cycle may not have reached all_verified_i yet
  assign quiet = pipe_empty && !retired_q && all_verified_i;

  assign serial_busy = (ex_q.valid && ex_q.op.serial) ||
                       (mem_q.valid && (mem_q.serial || mem_q.exc)) ||
                       (wb_q.valid && (wb_q.serial || wb_q.exc));

  assign ex_long = ex_q.valid && ((ex_q.op.unit == UNIT_LOAD) || (ex_q.op.unit == UNIT_MUL));
  assign load_use = ex_long && ex_q.op.rd_we &&
                    ((id_op.use_rs1 && (id_op.rs1 == ex_q.op.rd)) ||
                     (id_op.use_rs2 && (id_op.rs2 == ex_q.op.rd)));

  assign id_is_fence = (id_op.sys_op == SYS_FENCE) || (id_op.sys_op == SYS_FENCEI);
  assign id_is_mem = (id_op.unit == UNIT_LOAD) || (id_op.unit == UNIT_STORE);

  assign irq_enabled = csr.mie_meie && ((csr.priv == PRIV_U) || csr.mstatus_mie);
  assign irq_wanted = irq_i.valid && irq_enabled && !halted_q;
  assign irq_take = irq_wanted && quiet && !stall_i && !flush_i;

  assign kill_all = flush_i || trap_take;

  assign dispatch_ok = id_valid && !id_ecc && !halted_q && !stall_i && !wfi_q && !irq_wanted &&
                       !serial_busy && !load_use && !kill_all &&
                       (!ex_q.valid || ex_advance) &&
                       (!(id_op.serial || after_serial_q) || quiet) &&
                       (!id_is_fence || drained_i);
  assign issue = dispatch_ok && !ex_redirect;

  assign sync_wait_o = id_valid && !halted_q && !id_op.exc && id_is_fence && !drained_i;

  // Execute

  logic mem_fwd_ok;
  logic wb_fwd_ok;
  logic wb_data_avail;
  logic [1:0] dep_wait_op;
  logic [1:0] agu_wait_op;
  logic ex_agu_unit;
  logic agu_dep_wait;
  logic ex_dep_wait;
  logic mem_long_hit;
  rword_t fwd_a;
  rword_t fwd_b;
  rword_t agu_a;
  rword_t agu_b;
  logic agu_a_err;
  logic agu_b_err;
  rword_t pc_word;
  rword_t imm_word;
  rword_t alu_a;
  rword_t alu_b;
  rword_t alu_result;
  cmp_t alu_cmp;
  logic alu_err;
  rword_t shift_result;
  logic shift_err;
  rword_t seq_sum;
  logic seq_err;
  rword_t agu_sum;
  res_t unused_agu_residue;
  logic agu_err;
  logic rs1_err;
  logic rs2_err;
  rword_t mul_result;
  logic mul_err;
  logic mul_valid;
  logic mul_out_valid;
  logic div_busy;
  logic div_done;
  rword_t div_result;
  logic div_err;
  logic div_start;

  assign mem_fwd_ok = mem_q.valid && mem_q.rd_we;
  assign wb_fwd_ok  = wb_q.valid && wb_q.rd_we;

  // Operand bypass, youngest producer first
  always_comb begin
    rword_t sources[2];
    rword_t agu_sources[2];
    reg_addr_t names[2];
    logic uses[2];
    sources      = '{ex_q.rs1, ex_q.rs2};
    agu_sources  = '{ex_q.rs1, ex_q.rs2};
    names        = '{ex_q.op.rs1, ex_q.op.rs2};
    uses         = '{ex_q.op.use_rs1, ex_q.op.use_rs2};
    mem_long_hit = 1'b0;
    for (int i = 0; i < 2; i++) begin
      dep_wait_op[i] = 1'b0;
      agu_wait_op[i] = 1'b0;
      if (mem_fwd_ok && (mem_q.rd == names[i])) begin
        sources[i]     = mem_q.result;
        agu_sources[i] = mem_q.result;
        dep_wait_op[i] = uses[i] && (mem_q.is_load || mem_q.is_mul);
        agu_wait_op[i] = dep_wait_op[i];
        mem_long_hit   = mem_long_hit || dep_wait_op[i];
      end else if (wb_fwd_ok && (wb_q.rd == names[i])) begin
        sources[i]     = wb_wdata;
        agu_sources[i] = wb_q.result;
        dep_wait_op[i] = uses[i] && !wb_data_avail;
        agu_wait_op[i] = uses[i] && wb_q.is_load;
      end
    end
    fwd_a = sources[0];
    fwd_b = sources[1];
    agu_a = agu_sources[0];
    agu_b = agu_sources[1];
  end

  // Address and store-data operands never come from the load response port, which arrives too
  // late for a request in the same cycle. Such a consumer waits one cycle in EX and takes the
  // loaded value from its own operand register.
  assign ex_agu_unit = (ex_q.op.unit == UNIT_LOAD) || (ex_q.op.unit == UNIT_STORE) ||
                       (ex_q.op.unit == UNIT_JALR);
  assign agu_dep_wait = ex_q.valid && (agu_wait_op != '0);
  assign ex_dep_wait = ex_agu_unit ? agu_dep_wait : (ex_q.valid && (dep_wait_op != '0));

  assign pc_word = '{value: ex_q.op.pc, residue: ex_q.pc_res};
  assign imm_word = '{value: ex_q.op.imm, residue: ex_q.imm_res};
  assign alu_a = ex_q.op.opa_pc ? pc_word : fwd_a;
  assign alu_b = ex_q.op.opb_imm ? imm_word : fwd_b;

  dor_res_check #(
    .W(XLEN)
  ) u_rs1_check (
    .word_i(fwd_a),
    .err_o (rs1_err)
  );

  dor_res_check #(
    .W(XLEN)
  ) u_rs2_check (
    .word_i(fwd_b),
    .err_o (rs2_err)
  );

  dor_res_check #(
    .W(XLEN)
  ) u_agu_a_check (
    .word_i(agu_a),
    .err_o (agu_a_err)
  );

  dor_res_check #(
    .W(XLEN)
  ) u_agu_b_check (
    .word_i(agu_b),
    .err_o (agu_b_err)
  );

  dor_alu #(
    .W(XLEN)
  ) u_alu (
    .op_i    (ex_q.op.alu_op),
    .a_i     (alu_a),
    .b_i     (alu_b),
    .result_o(alu_result),
    .cmp_o   (alu_cmp),
    .err_o   (alu_err)
  );

  dor_shifter #(
    .W(XLEN)
  ) u_shifter (
    .op_i    (ex_q.op.shift_op),
    .a_i     (fwd_a),
    .shamt_i (ex_q.op.opb_imm ? ex_q.op.imm[ShamtW-1:0] : fwd_b.value[ShamtW-1:0]),
    .result_o(shift_result),
    .err_o   (shift_err)
  );

  // Sequential next PC
  dor_res_add #(
    .W(XLEN)
  ) u_seq_add (
    .a_i  (pc_word),
    .b_i  (ex_q.op.compressed ? RwordTwo : RwordFour),
    .sub_i(1'b0),
    .sum_o(seq_sum),
    .err_o(seq_err)
  );

  assign mul_valid = ex_q.valid && (ex_q.op.unit == UNIT_MUL) && ex_advance;

  logic mem_hold;

  dor_mul #(
    .W(XLEN)
  ) u_mul (
    .clk_i,
    .rst_ni,
    .valid_i (mul_valid),
    .op_i    (ex_q.op.mul_op),
    .a_i     (fwd_a),
    .b_i     (fwd_b),
    .flush_i (kill_all),
    .hold_i  (mem_hold),
    .valid_o (mul_out_valid),
    .result_o(mul_result),
    .err_o   (mul_err)
  );

  assign div_start = ex_q.valid && (ex_q.op.unit == UNIT_DIV) && !div_started_q &&
                     !ex_dep_wait && !kill_all;

  dor_div #(
    .W(XLEN)
  ) u_div (
    .clk_i,
    .rst_ni,
    .start_i (div_start),
    .op_i    (ex_q.op.div_op),
    .a_i     (fwd_a),
    .b_i     (fwd_b),
    .flush_i (kill_all),
    .busy_o  (div_busy),
    .done_o  (div_done),
    .result_o(div_result),
    .err_o   (div_err)
  );

  // CSR access
  logic  csr_legal;
  word_t csr_rdata;
  logic  csr_counter_hit;
  word_t csr_counter_addr;
  logic  csr_counter;
  word_t csr_operand;
  word_t csr_wdata;
  res_t  csr_rdata_res;
  logic  is_csr;

  assign is_csr = (ex_q.op.unit == UNIT_CSR);

  // csrrw to x0 does not read, so it never loads a counter
  assign csr_counter = ex_q.valid && is_csr && csr_counter_hit && csr_legal &&
                       !((ex_q.op.csr_op == CSR_RW) && (ex_q.op.rd == '0));
  assign csr_operand = ex_q.op.csr_imm ? ex_q.op.imm : fwd_a.value;

  always_comb begin
    unique case (ex_q.op.csr_op)
      CSR_RS:  csr_wdata = csr_rdata | csr_operand;
      CSR_RC:  csr_wdata = csr_rdata & ~csr_operand;
      default: csr_wdata = csr_operand;
    endcase
  end

  dor_res_gen #(
    .W(XLEN)
  ) u_csr_res (
    .value_i  (csr_rdata),
    .residue_o(csr_rdata_res)
  );

  // Memory access
  logic is_load;
  logic is_store;
  logic load_like;
  logic ex_mem;
  word_t mem_addr;
  logic [3:0] mem_strb;
  word_t mem_wdata;
  logic addr_err;
  logic mem_device;
  logic lsu_fault;
  exc_code_e lsu_fault_code;
  rword_t load_result;
  logic agu_base_pc;
  priv_e data_priv;
  logic [LoadCntW:0] loads_busy;
  logic load_slot_ok;
  logic wb_load_waiting;
  logic rsp_held;
  load_rsp_t rsp_fifo_head;
  logic wb_load_err_now;
  logic hard_block;
  logic flag_block;
  logic dreq_valid;
  logic dreq_accept;
  logic ex_fault;
  logic ex_exc;
  exc_code_e ex_exc_code;
  word_t ex_tval;
  word_t wb_rdata;
  logic wb_ecc_err;

  assign is_load     = (ex_q.op.unit == UNIT_LOAD);
  assign is_store    = (ex_q.op.unit == UNIT_STORE);
  assign load_like   = is_load || csr_counter;
  assign ex_mem      = ex_q.valid && (is_load || is_store || csr_counter);
  assign agu_base_pc = (ex_q.op.unit == UNIT_BRANCH) || (ex_q.op.unit == UNIT_JAL);
  assign data_priv   = csr.mstatus_mprv ? csr.mstatus_mpp : csr.priv;

  dor_lsu #(
    .ItcmBytes(ItcmBytes),
    .DtcmBytes(DtcmBytes)
  ) u_lsu (
    .base_i          (agu_base_pc ? pc_word : agu_a),
    .offset_i        (imm_word),
    .sum_o           (agu_sum),
    .add_err_o       (agu_err),
    .load_i          (load_like),
    .store_i         (is_store),
    .counter_i       (csr_counter),
    .counter_addr_i  (csr_counter_addr),
    .size_i          (csr_counter ? SIZE_WORD : ex_q.op.mem_size),
    .store_data_i    (agu_b.value),
    .priv_i          (data_priv),
    .pmpcfg_i        (csr.pmpcfg),
    .pmpaddr_i       (csr.pmpaddr),
    .flip_i          (ex_q.addr_flip),
    .flip_bit_i      (ex_q.addr_flip_bit),
    .addr_o          (mem_addr),
    .strb_o          (mem_strb),
    .wdata_o         (mem_wdata),
    .addr_err_o      (addr_err),
    .device_o        (mem_device),
    .fault_o         (lsu_fault),
    .fault_code_o    (lsu_fault_code),
    .rdata_i         (wb_rdata),
    .rdata_offset_i  (wb_q.addr_low),
    .rdata_size_i    (wb_q.mem_size),
    .rdata_unsigned_i(wb_q.load_unsigned),
    .load_result_o   (load_result)
  );

  assign ex_fault = ex_q.valid && (lsu_fault || (is_csr && !csr_legal));
  assign ex_exc   = ex_q.op.exc || ex_fault;

  always_comb begin
    ex_exc_code = ex_q.op.exc_code;
    ex_tval     = ex_q.op.tval;
    if (!ex_q.op.exc && lsu_fault) begin
      ex_exc_code = lsu_fault_code;
      ex_tval     = mem_addr;
    end else if (!ex_q.op.exc && is_csr) begin
      ex_exc_code = EXC_ILLEGAL;
      ex_tval     = ex_q.op.insn;
    end
  end

  // Loads still owed a response or holding a slot. A response that arrives in this cycle is
  // not counted yet, to keep the response port off the request valid.
  assign wb_load_waiting = wb_q.valid && wb_q.is_load && !(rsp_held && !rsp_fifo_head.ecc_err);
  assign loads_busy = (LoadCntW + 1)'(mem_q.valid && mem_q.is_load) +
                      (LoadCntW + 1)'(wb_load_waiting) + (LoadCntW + 1)'(discard_q);
  assign load_slot_ok = loads_busy < (LoadCntW + 1)'(MaxLoads);

  // A flagged older instruction will be retried, so no device read may pass it
  assign hard_block = (mem_q.valid && mem_q.exc) || (wb_q.valid && wb_q.exc) ||
                      wb_load_err_now || halted_q || flush_i;
  assign flag_block = (mem_q.valid && mem_q.res_err) || (wb_q.valid && wb_q.res_err) || flag_seen_q;

  assign dreq_valid = ex_mem && !ex_fault && !ex_issued_q && !agu_dep_wait && !hard_block &&
                      (!load_like || load_slot_ok) &&
                      !(flag_block && load_like && (mem_device || csr_counter));
  assign dreq_accept = dreq_valid && dreq_ready_i;

  // The payload is not gated by valid, to keep the fault checks off the address path
  always_comb begin
    dreq_o.valid = dreq_valid;
    dreq_o.write = is_store;
    dreq_o.addr = mem_addr;
    dreq_o.size = csr_counter ? SIZE_WORD : ex_q.op.mem_size;
    dreq_o.strb = mem_strb;
    dreq_o.wdata = mem_wdata;
    dreq_o.tag = ex_q.tag;
    dreq_o.addr_ok = !(addr_err || (ex_q.op.use_rs1 && agu_a_err) ||
                       (ex_q.op.use_rs2 && agu_b_err));
  end

  // Branch resolution
  logic   taken;
  logic   ex_jump;
  word_t  ex_target;
  word_t  ex_npc;
  logic   ex_done;
  logic   ex_res_err;
  rword_t ex_result;

  always_comb begin
    unique case (ex_q.op.branch_op)
      BR_EQ:   taken = alu_cmp.eq;
      BR_NE:   taken = !alu_cmp.eq;
      BR_LT:   taken = alu_cmp.lt;
      BR_GE:   taken = !alu_cmp.lt;
      BR_LTU:  taken = alu_cmp.ltu;
      default: taken = !alu_cmp.ltu;
    endcase
  end

  assign ex_jump = (ex_q.op.unit == UNIT_JAL) || (ex_q.op.unit == UNIT_JALR) ||
                   ((ex_q.op.unit == UNIT_BRANCH) && taken);
  assign ex_target = {agu_sum.value[XLEN-1:1], 1'b0};
  assign unused_agu_residue = agu_sum.residue;

  always_comb begin
    ex_npc = seq_sum.value;
    if (ex_jump) begin
      ex_npc = ex_target;
    end else if (ex_q.op.sys_op == SYS_MRET) begin
      ex_npc = csr.mepc;
    end
  end

  assign ex_redirect = ex_advance && ex_jump && !ex_exc;

  always_comb begin
    ex_done = !ex_mem || ex_fault || ex_issued_q || dreq_accept;
    if (ex_q.op.unit == UNIT_DIV) begin
      ex_done = div_done_q || div_done;
    end
  end

  assign ex_advance = ex_q.valid && ex_done && !ex_dep_wait && !mem_hold && !kill_all;

  always_comb begin
    unique case (ex_q.op.unit)
      UNIT_ALU: ex_result = flip_bit(alu_result, inj_pend_q[PEND_ALU], inj_bit_q[PEND_ALU]);
      UNIT_SHIFT: begin
        ex_result = flip_bit(shift_result, inj_pend_q[PEND_SHIFT], inj_bit_q[PEND_SHIFT]);
      end
      UNIT_JAL, UNIT_JALR: ex_result = seq_sum;
      UNIT_CSR: ex_result = '{value: csr_rdata, residue: csr_rdata_res};
      UNIT_DIV: begin
        ex_result = flip_bit(div_done_q ? div_result_q : div_result, inj_pend_q[PEND_DIV],
                             inj_bit_q[PEND_DIV]);
      end
      default: ex_result = '0;
    endcase
  end

  always_comb begin
    ex_res_err = seq_err || (ex_q.op.use_rs1 && rs1_err) || (ex_q.op.use_rs2 && rs2_err);
    unique case (ex_q.op.unit)
      UNIT_ALU, UNIT_BRANCH: ex_res_err = ex_res_err || alu_err || (agu_base_pc && agu_err);
      UNIT_SHIFT:            ex_res_err = ex_res_err || shift_err;
      UNIT_JAL, UNIT_JALR:   ex_res_err = ex_res_err || agu_err;
      UNIT_LOAD, UNIT_STORE: ex_res_err = ex_res_err || addr_err;
      UNIT_DIV:              ex_res_err = ex_res_err || (div_done_q ? div_err_q : div_err);
      default:               ex_res_err = ex_res_err;
    endcase
  end

  // Memory and writeback

  logic mem_advance;
  logic wb_exc;
  exc_code_e wb_exc_code;
  word_t wb_tval;
  logic wb_complete;
  logic normal_retire;
  logic result_err;
  logic rsp_arrive_live;
  logic rsp_arrive_stale;
  logic wb_consume;
  word_t trap_cause;
  word_t trap_vector;
  word_t vector_cause;
  word_t irq_cause;
  logic instret_step;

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

  assign wb_exc = wb_q.exc || wb_load_err_now;
  assign wb_exc_code = wb_q.exc ? wb_q.exc_code : EXC_LOAD_FAULT;
  assign wb_tval = wb_q.tval;

  // A flagged instruction will be retried, so it traps at once instead of waiting for the older
  // ones to verify. Waiting would hold its flag back behind the other core's unflagged retire.
  assign trap_take = wb_q.valid && wb_exc && (wb_q.res_err || (!retired_q && all_verified_i)) &&
                     !flush_i && !halted_q;
  assign wb_complete = wb_q.valid && !flush_i &&
                       (wb_exc ? trap_take : (wb_data_avail && !(wb_q.is_load && wb_ecc_err)));
  assign normal_retire = wb_complete && !wb_exc;
  assign wb_consume = wb_complete && wb_q.is_load;

  assign mem_hold = mem_q.valid && wb_q.valid && !wb_complete;
  assign mem_advance = mem_q.valid && !mem_hold && !kill_all;

  assign wb_wdata = wb_q.is_load ? load_result : wb_q.result;
  assign rf_we = normal_retire && wb_q.rd_we;

  // Catches upsets between a unit and writeback
  dor_res_check #(
    .W(XLEN)
  ) u_result_check (
    .word_i(wb_q.result),
    .err_o (result_err)
  );

  // A write to minstret replaces the count of its own instruction
  assign instret_step = normal_retire &&
                        !((wb_q.cls == CLS_CSR) && wb_q.csr_write &&
                          ((wb_q.csr_addr == CsrMinstret) || (wb_q.csr_addr == CsrMinstreth)));

  assign trap_cause = {28'd0, wb_exc_code};
  assign irq_cause = {1'b1, (XLEN - 1)'(IrqCauseBase + 32'(irq_i.id))};
  assign vector_cause = trap_take ? trap_cause : irq_cause;

  dor_csr u_csr (
    .clk_i,
    .rst_ni,
    .addr_i        (ex_q.op.csr_addr),
    .access_write_i(ex_q.op.csr_write),
    .legal_o       (csr_legal),
    .rdata_o       (csr_rdata),
    .counter_o     (csr_counter_hit),
    .counter_addr_o(csr_counter_addr),
    .write_i       (normal_retire && (wb_q.cls == CLS_CSR) && wb_q.csr_write),
    .waddr_i       (wb_q.csr_addr),
    .wdata_i       (wb_q.csr_wdata),
    .trap_i        (trap_take || irq_take),
    .trap_cause_i  (vector_cause),
    .trap_tval_i   (trap_take ? wb_tval : '0),
    .trap_epc_i    (trap_take ? wb_q.pc : id_pc),
    .mret_i        (normal_retire && (wb_q.sys_op == SYS_MRET)),
    .instret_i     (instret_step),
    .restore_i     (restore_i.valid),
    .restore_csr_i (restore_i.csr),
    .vector_cause_i(vector_cause),
    .vector_o      (trap_vector),
    .csr_o         (csr)
  );

  assign csr_o = csr;

  // Retire bundle
  always_comb begin
    retire_o = '0;
    if (trap_take) begin
      retire_o.valid   = 1'b1;
      retire_o.tag     = wb_q.tag;
      retire_o.pc      = wb_q.pc;
      retire_o.npc     = trap_vector;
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
    end else if (irq_take) begin
      retire_o.valid  = 1'b1;
      retire_o.tag    = tag_q;
      retire_o.pc     = id_pc;
      retire_o.npc    = trap_vector;
      retire_o.cls    = CLS_IRQ;
      retire_o.serial = 1'b1;
      retire_o.cause  = irq_cause;
      retire_o.irq_id = irq_i.id;
    end
  end

  assign kill_o = '{
          valid: trap_take || irq_take,
          tag: trap_take ? wb_q.tag + 1'b1 : tag_q + 1'b1
      };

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
    end else if (normal_retire && wb_q.serial) begin
      // Refetch behind every serializing instruction, since it may change privilege or PMP
      fetch_redirect = 1'b1;
      fetch_target   = wb_q.npc;
    end else if (ex_redirect) begin
      fetch_redirect = 1'b1;
    end
  end

  // Stage registers

  always_comb begin
    ex_d = ex_q;
    if (issue) begin
      // An address upset is bound to its instruction, so an offered request never changes
      ex_d = '{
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
    end else if (ex_advance || kill_all) begin
      ex_d.valid = 1'b0;
    end else if (ex_q.valid) begin
      // Keep the bypassed operands, since their producers are about to leave
      ex_d.rs1 = fwd_a;
      ex_d.rs2 = fwd_b;
    end
  end

  always_comb begin
    mem_d = mem_q;
    if (ex_advance) begin
      mem_d               = '0;
      mem_d.valid         = 1'b1;
      mem_d.tag           = ex_q.tag;
      mem_d.pc            = ex_q.op.pc;
      mem_d.npc           = ex_npc;
      mem_d.cls           = ex_exc ? CLS_TRAP : ex_q.op.cls;
      mem_d.rd            = ex_q.op.rd;
      mem_d.rd_we         = ex_q.op.rd_we && !ex_exc;
      mem_d.result        = ex_result;
      mem_d.is_load       = load_like && !ex_exc;
      mem_d.is_mul        = (ex_q.op.unit == UNIT_MUL);
      mem_d.mem_size      = csr_counter ? SIZE_WORD : ex_q.op.mem_size;
      mem_d.load_unsigned = ex_q.op.load_unsigned;
      mem_d.addr_low      = csr_counter ? 2'b00 : mem_addr[1:0];
      mem_d.store         = is_store && !ex_exc;
      mem_d.dev_read      = load_like && (mem_device || csr_counter) && !ex_exc;
      mem_d.serial        = ex_q.op.serial || ex_exc;
      mem_d.sys_op        = ex_q.op.sys_op;
      mem_d.csr_write     = ex_q.op.csr_write;
      mem_d.csr_addr      = ex_q.op.csr_addr;
      mem_d.csr_wdata     = csr_wdata;
      mem_d.exc           = ex_exc;
      mem_d.exc_code      = ex_exc ? ex_exc_code : EXC_NONE;
      mem_d.tval          = ex_exc ? ex_tval : mem_addr;
      mem_d.res_err       = ex_res_err;
    end else if (mem_advance || kill_all) begin
      mem_d.valid = 1'b0;
    end
  end

  always_comb begin
    wb_d = wb_q;
    if (mem_advance) begin
      wb_d = mem_q;
      if (mem_q.is_mul) begin
        wb_d.result  = flip_bit(mul_result, inj_pend_q[PEND_MUL], inj_bit_q[PEND_MUL]);
        wb_d.res_err = mem_q.res_err || mul_err;
      end
    end else if (wb_complete || flush_i) begin
      wb_d.valid = 1'b0;
    end
  end

  // Tags continue from the first killed one
  always_comb begin
    tag_d = tag_q;
    if (restore_i.valid) begin
      tag_d = restore_i.tag;
    end else if (trap_take) begin
      tag_d = wb_q.tag + 1'b1;
    end else if (issue || irq_take) begin
      tag_d = tag_q + 1'b1;
    end
  end

  // Stale load responses still to come after a kill
  logic [LoadCntW:0] live_loads;
  logic [LoadCntW:0] arrived;

  assign live_loads = (LoadCntW + 1)'(ex_q.valid && ex_issued_q && load_like) +
                      (LoadCntW + 1)'(mem_q.valid && mem_q.is_load) +
                      (LoadCntW + 1)'(wb_q.valid && wb_q.is_load);
  assign arrived = (LoadCntW + 1)'(rsp_count_q) + (LoadCntW + 1)'(rsp_arrive_live);

  // Restores come only once the fabric has no load left, so we clear the count there. The
  // checker may have counted loads of its own that the main core never issued, and without
  // this it would wait for their responses after a retry and fall out of step.
  always_comb begin
    discard_d = discard_q - LoadCntW'(rsp_arrive_stale);
    if (kill_all) begin
      discard_d = discard_d + LoadCntW'(live_loads - arrived);
    end
    if (restore_i.valid) begin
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
    if (kill_all || restore_i.valid) begin
      rsp_head_d  = 1'b0;
      rsp_count_d = '0;
    end
  end

  // Pending injections apply to the next result of their unit
  logic [InjUnits-1:0] inj_used;
  logic [InjUnits-1:0] inj_pend_d;
  logic [InjUnits-1:0][5:0] inj_bit_d;

  always_comb begin
    inj_used = '0;
    inj_used[PEND_ALU] = ex_advance && (ex_q.op.unit == UNIT_ALU);
    inj_used[PEND_SHIFT] = ex_advance && (ex_q.op.unit == UNIT_SHIFT);
    inj_used[PEND_DIV] = ex_advance && (ex_q.op.unit == UNIT_DIV);
    inj_used[PEND_ADDR] = issue && id_is_mem;
    inj_used[PEND_MUL] = mem_advance && mem_q.is_mul;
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
      ex_q           <= '0;
      mem_q          <= '0;
      wb_q           <= '0;
      tag_q          <= '0;
      halted_q       <= 1'b0;
      after_serial_q <= 1'b0;
      retired_q      <= 1'b0;
      wfi_q          <= 1'b0;
      flag_seen_q    <= 1'b0;
      ex_issued_q    <= 1'b0;
      div_started_q  <= 1'b0;
      div_done_q     <= 1'b0;
      div_result_q   <= '0;
      div_err_q      <= 1'b0;
      discard_q      <= '0;
      rsp_fifo_q     <= '0;
      rsp_head_q     <= 1'b0;
      rsp_count_q    <= '0;
      inj_pend_q     <= '0;
      inj_bit_q      <= '0;
    end else begin
      ex_q        <= ex_d;
      mem_q       <= mem_d;
      wb_q        <= wb_d;
      tag_q       <= tag_d;
      retired_q   <= retire_o.valid;
      discard_q   <= discard_d;
      rsp_fifo_q  <= rsp_fifo_d;
      rsp_head_q  <= rsp_head_d;
      rsp_count_q <= rsp_count_d;
      inj_pend_q  <= inj_pend_d;
      inj_bit_q   <= inj_bit_d;

      if (flush_i) begin
        halted_q <= 1'b1;
      end else if (restart_i) begin
        halted_q <= 1'b0;
      end

      if (flush_i) begin
        after_serial_q <= 1'b0;
      end else if (retire_o.valid && retire_o.serial) begin
        after_serial_q <= 1'b1;
      end else if (quiet) begin
        after_serial_q <= 1'b0;
      end

      if (flush_i || irq_i.valid) begin
        wfi_q <= 1'b0;
      end else if (normal_retire && (wb_q.sys_op == SYS_WFI) && csr.mie_meie) begin
        wfi_q <= 1'b1;
      end

      if (flush_i) begin
        flag_seen_q <= 1'b0;
      end else if (retire_o.valid && retire_o.res_err) begin
        flag_seen_q <= 1'b1;
      end

      ex_issued_q   <= !(ex_advance || kill_all) && (ex_issued_q || dreq_accept);
      div_started_q <= !(ex_advance || kill_all) && (div_started_q || div_start);
      if (ex_advance || kill_all) begin
        div_done_q <= 1'b0;
      end else if (div_done) begin
        div_done_q   <= 1'b1;
        div_result_q <= div_result;
        div_err_q    <= div_err;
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
          flag_seen: flag_seen_q,
          ex_issued: ex_issued_q,
          div_started: div_started_q,
          div_done: div_done_q,
          discard: discard_q,
          rsp_head: rsp_head_q,
          rsp_count: rsp_count_q,
          tag: tag_q,
          ex_tag: ex_q.valid ? ex_q.tag : '0,
          mem_tag: mem_q.valid ? mem_q.tag : '0,
          wb_tag: wb_q.valid ? wb_q.tag : '0
      };
  assign stage_valid = {ex_q.valid, mem_q.valid, wb_q.valid};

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
  `DOR_ASSERT(
      DreqHeld,
      dreq_o.valid && !dreq_ready_i && !kill_all |=> dreq_o.valid || hard_block || flag_block)
  `DOR_ASSERT(MulResultReady, mem_q.valid && mem_q.is_mul |-> mul_out_valid)
  if (!LockstepChecker) begin : gen_response_checks
    `DOR_ASSERT(LoadsBounded, live_loads + (LoadCntW + 1)'(discard_q) <= (LoadCntW + 1)'(MaxLoads))
    `DOR_ASSERT(NoStaleResponse, !(drsp_i.valid && (discard_q == '0) && (live_loads == '0)))
    // The answer to a second voided load may arrive with the restore and is dropped as stale
    `DOR_ASSERT(RestoreWithLoadsIdle, restore_i.valid |-> discard_q == LoadCntW'(drsp_i.valid))
  end
  `DOR_ASSERT(FifoBound, rsp_count_q <= LoadCntW'(MaxLoads))
  // A load or multiply in MEM has no result yet, so its consumer must wait in EX
  `DOR_ASSERT(NoLongBypassInEx, ex_q.valid && mem_long_hit |-> !ex_advance)
  `DOR_ASSERT(SerialAlone, ex_q.valid && ex_q.op.serial |-> !mem_q.valid && !wb_q.valid)
  `DOR_ASSERT(NoRetireInFlush, flush_i |-> !retire_o.valid)
  `DOR_ASSERT(StoreNotFaulting, dreq_o.valid && dreq_o.write |-> !ex_fault)
  `DOR_ASSERT(OneTrapSource, !(trap_take && irq_take))
  `DOR_ASSERT_KNOWN(RetireKnown, retire_o.valid)
  `DOR_ASSERT_KNOWN(DreqKnown, dreq_o.valid)
  `DOR_ASSERT(
      ResidueLegal,
      retire_o.valid && retire_o.rd_we && !retire_o.res_err |-> retire_o.wdata.residue == residue32(
      retire_o.wdata.value))
  // An address or store-data operand is never taken from a load in WB
  `DOR_ASSERT(AguNotFromLoad, ex_q.valid && ex_agu_unit && ex_advance |-> agu_wait_op == '0)
  `DOR_ASSERT(TrapNotFromPort, trap_take |-> wb_q.exc || (rsp_held && rsp_fifo_head.err))
  `DOR_COVER(LoadUseStall, load_use && id_valid)
  `DOR_COVER(AguLoadWait, ex_q.valid && ex_agu_unit && wb_q.valid && wb_q.is_load && agu_dep_wait)
  `DOR_COVER(DivHeld, div_busy && ex_q.valid)

endmodule
