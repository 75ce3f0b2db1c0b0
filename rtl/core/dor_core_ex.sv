// Execute stage of the core
// EX takes one instruction from issue and holds it until its result, its data request or its
// divide is done. Operands are bypassed from MEM and WB, branches and jumps resolve here, and
// the stage hands its finished instruction to MEM as one entry. The LSU sits here for the
// address path, so it also formats the load data of WB.
`include "dor_assert.svh"

module dor_core_ex #(
  parameter dor_build_pkg::build_e Build = dor_build_pkg::DefaultBuild
) (
  input logic clk_i,
  input logic rst_ni,
  // issue and stage control
  input logic issue_i,
  input dor_core_pipe_pkg::ex_stage_t issue_entry_i,
  input logic kill_i,
  input logic flush_i,
  input logic halted_i,
  input logic mem_hold_i,
  output dor_core_pipe_pkg::ex_stage_t ex_o,
  output logic ex_advance_o,
  output logic ex_redirect_o,
  output dor_pkg::word_t ex_target_o,
  output dor_core_pipe_pkg::late_stage_t mem_entry_o,
  output logic load_live_o,
  // later stages
  input dor_core_pipe_pkg::late_stage_t mem_i,
  input dor_core_pipe_pkg::late_stage_t wb_i,
  input dor_pkg::rword_t wb_wdata_i,
  input logic wb_data_avail_i,
  input logic wb_load_waiting_i,
  input logic wb_load_err_i,
  input logic [dor_core_pipe_pkg::LoadCntW-1:0] discard_i,
  input logic flag_seen_i,
  input dor_pkg::word_t wb_rdata_i,
  output dor_pkg::rword_t load_result_o,
  output dor_pkg::rword_t mul_result_o,
  output logic mul_err_o,
  // CSR read port
  input dor_pkg::csr_state_t csr_i,
  input logic csr_legal_i,
  input dor_pkg::word_t csr_rdata_i,
  input logic csr_counter_hit_i,
  input dor_pkg::word_t csr_counter_addr_i,
  // pending result upsets
  input dor_core_pipe_pkg::result_flip_t alu_flip_i,
  input dor_core_pipe_pkg::result_flip_t shift_flip_i,
  input dor_core_pipe_pkg::result_flip_t div_flip_i,
  // data request
  output dor_pkg::dreq_t dreq_o,
  input logic dreq_ready_i,
  // control state for the signature
  output dor_core_pipe_pkg::ex_ctrl_t ex_ctrl_o
);

  import dor_pkg::*;
  import dor_core_pkg::*;
  import dor_core_pipe_pkg::*;

  localparam int unsigned ItcmBytes = dor_build_pkg::itcm_bytes(Build);
  localparam int unsigned DtcmBytes = dor_build_pkg::dtcm_bytes(Build);
  localparam rword_t RwordTwo = '{value: 32'd2, residue: 2'd2};
  localparam rword_t RwordFour = '{value: 32'd4, residue: 2'd1};

  ex_stage_t ex_q;
  ex_stage_t ex_d;
  logic ex_issued_q;
  logic div_started_q;
  logic div_done_q;
  rword_t div_result_q;
  logic div_err_q;

  // Operands

  logic mem_fwd_ok;
  logic wb_fwd_ok;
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
  logic ex_advance;

  assign mem_fwd_ok = mem_i.valid && mem_i.rd_we;
  assign wb_fwd_ok  = wb_i.valid && wb_i.rd_we;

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
      if (mem_fwd_ok && (mem_i.rd == names[i])) begin
        sources[i]     = mem_i.result;
        agu_sources[i] = mem_i.result;
        dep_wait_op[i] = uses[i] && (mem_i.is_load || mem_i.is_mul);
        agu_wait_op[i] = dep_wait_op[i];
        mem_long_hit   = mem_long_hit || dep_wait_op[i];
      end else if (wb_fwd_ok && (wb_i.rd == names[i])) begin
        sources[i]     = wb_wdata_i;
        agu_sources[i] = wb_i.result;
        dep_wait_op[i] = uses[i] && !wb_data_avail_i;
        agu_wait_op[i] = uses[i] && wb_i.is_load;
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

  // Arithmetic units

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

  dor_mul #(
    .W(XLEN)
  ) u_mul (
    .clk_i,
    .rst_ni,
    .valid_i (mul_valid),
    .op_i    (ex_q.op.mul_op),
    .a_i     (fwd_a),
    .b_i     (fwd_b),
    .flush_i (kill_i),
    .hold_i  (mem_hold_i),
    .valid_o (mul_out_valid),
    .result_o(mul_result),
    .err_o   (mul_err)
  );

  assign mul_result_o = mul_result;
  assign mul_err_o = mul_err;

  assign div_start = ex_q.valid && (ex_q.op.unit == UNIT_DIV) && !div_started_q &&
                     !ex_dep_wait && !kill_i;

  dor_div #(
    .W(XLEN)
  ) u_div (
    .clk_i,
    .rst_ni,
    .start_i (div_start),
    .op_i    (ex_q.op.div_op),
    .a_i     (fwd_a),
    .b_i     (fwd_b),
    .flush_i (kill_i),
    .busy_o  (div_busy),
    .done_o  (div_done),
    .result_o(div_result),
    .err_o   (div_err)
  );

  // CSR access
  logic  csr_legal;
  logic  csr_counter;
  word_t csr_operand;
  word_t csr_wdata;
  res_t  csr_rdata_res;
  logic  is_csr;

  assign csr_legal = csr_legal_i;
  assign is_csr = (ex_q.op.unit == UNIT_CSR);

  // csrrw to x0 does not read, so it never loads a counter
  assign csr_counter = ex_q.valid && is_csr && csr_counter_hit_i && csr_legal &&
                       !((ex_q.op.csr_op == CSR_RW) && (ex_q.op.rd == '0));
  assign csr_operand = ex_q.op.csr_imm ? ex_q.op.imm : fwd_a.value;

  always_comb begin
    unique case (ex_q.op.csr_op)
      CSR_RS:  csr_wdata = csr_rdata_i | csr_operand;
      CSR_RC:  csr_wdata = csr_rdata_i & ~csr_operand;
      default: csr_wdata = csr_operand;
    endcase
  end

  dor_res_gen #(
    .W(XLEN)
  ) u_csr_res (
    .value_i  (csr_rdata_i),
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
  logic agu_base_pc;
  priv_e data_priv;
  logic [LoadCntW:0] loads_busy;
  logic load_slot_ok;
  logic hard_block;
  logic flag_block;
  logic dreq_valid;
  logic dreq_accept;
  logic ex_fault;
  logic ex_exc;
  exc_code_e ex_exc_code;
  word_t ex_tval;

  assign is_load     = (ex_q.op.unit == UNIT_LOAD);
  assign is_store    = (ex_q.op.unit == UNIT_STORE);
  assign load_like   = is_load || csr_counter;
  assign ex_mem      = ex_q.valid && (is_load || is_store || csr_counter);
  assign agu_base_pc = (ex_q.op.unit == UNIT_BRANCH) || (ex_q.op.unit == UNIT_JAL);
  assign data_priv   = csr_i.mstatus_mprv ? csr_i.mstatus_mpp : csr_i.priv;

  dor_lsu #(
    .ItcmBytes(ItcmBytes),
    .DtcmBytes(DtcmBytes)
  ) u_lsu (
    .clk_i,
    .rst_ni,
    .req_valid_i     (dreq_valid),
    .req_ready_i     (dreq_ready_i),
    .rsp_valid_i     (wb_i.valid && wb_i.is_load && wb_data_avail_i),
    .base_i          (agu_base_pc ? pc_word : agu_a),
    .offset_i        (imm_word),
    .sum_o           (agu_sum),
    .add_err_o       (agu_err),
    .load_i          (load_like),
    .store_i         (is_store),
    .counter_i       (csr_counter),
    .counter_addr_i  (csr_counter_addr_i),
    .size_i          (csr_counter ? SIZE_WORD : ex_q.op.mem_size),
    .store_data_i    (agu_b.value),
    .priv_i          (data_priv),
    .pmpcfg_i        (csr_i.pmpcfg),
    .pmpaddr_i       (csr_i.pmpaddr),
    .flip_i          (ex_q.addr_flip),
    .flip_bit_i      (ex_q.addr_flip_bit),
    .addr_o          (mem_addr),
    .strb_o          (mem_strb),
    .wdata_o         (mem_wdata),
    .addr_err_o      (addr_err),
    .device_o        (mem_device),
    .fault_o         (lsu_fault),
    .fault_code_o    (lsu_fault_code),
    .rdata_i         (wb_rdata_i),
    .rdata_offset_i  (wb_i.addr_low),
    .rdata_size_i    (wb_i.mem_size),
    .rdata_unsigned_i(wb_i.load_unsigned),
    .load_result_o   (load_result_o)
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
  assign loads_busy = (LoadCntW + 1)'(mem_i.valid && mem_i.is_load) +
                      (LoadCntW + 1)'(wb_load_waiting_i) + (LoadCntW + 1)'(discard_i);
  assign load_slot_ok = loads_busy < (LoadCntW + 1)'(MaxLoads);

  // A flagged older instruction will be retried, so no device read may pass it
  assign hard_block = (mem_i.valid && mem_i.exc) || (wb_i.valid && wb_i.exc) ||
                      wb_load_err_i || halted_i || flush_i;
  assign flag_block = (mem_i.valid && mem_i.res_err) || (wb_i.valid && wb_i.res_err) || flag_seen_i;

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
      ex_npc = csr_i.mepc;
    end
  end

  assign ex_redirect_o = ex_advance && ex_jump && !ex_exc;
  assign ex_target_o   = ex_target;

  always_comb begin
    ex_done = !ex_mem || ex_fault || ex_issued_q || dreq_accept;
    if (ex_q.op.unit == UNIT_DIV) begin
      ex_done = div_done_q || div_done;
    end
  end

  assign ex_advance   = ex_q.valid && ex_done && !ex_dep_wait && !mem_hold_i && !kill_i;
  assign ex_advance_o = ex_advance;

  always_comb begin
    unique case (ex_q.op.unit)
      UNIT_ALU: ex_result = flip_bit(alu_result, alu_flip_i);
      UNIT_SHIFT: begin
        ex_result = flip_bit(shift_result, shift_flip_i);
      end
      UNIT_JAL, UNIT_JALR: ex_result = seq_sum;
      UNIT_CSR: ex_result = '{value: csr_rdata_i, residue: csr_rdata_res};
      UNIT_DIV: begin
        ex_result = flip_bit(div_done_q ? div_result_q : div_result, div_flip_i);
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

  // Entry for MEM
  always_comb begin
    mem_entry_o               = '0;
    mem_entry_o.valid         = 1'b1;
    mem_entry_o.tag           = ex_q.tag;
    mem_entry_o.pc            = ex_q.op.pc;
    mem_entry_o.npc           = ex_npc;
    mem_entry_o.cls           = ex_exc ? CLS_TRAP : ex_q.op.cls;
    mem_entry_o.rd            = ex_q.op.rd;
    mem_entry_o.rd_we         = ex_q.op.rd_we && !ex_exc;
    mem_entry_o.result        = ex_result;
    mem_entry_o.is_load       = load_like && !ex_exc;
    mem_entry_o.is_mul        = (ex_q.op.unit == UNIT_MUL);
    mem_entry_o.mem_size      = csr_counter ? SIZE_WORD : ex_q.op.mem_size;
    mem_entry_o.load_unsigned = ex_q.op.load_unsigned;
    mem_entry_o.addr_low      = csr_counter ? 2'b00 : mem_addr[1:0];
    mem_entry_o.store         = is_store && !ex_exc;
    mem_entry_o.dev_read      = load_like && (mem_device || csr_counter) && !ex_exc;
    mem_entry_o.serial        = ex_q.op.serial || ex_exc;
    mem_entry_o.sys_op        = ex_q.op.sys_op;
    mem_entry_o.csr_write     = ex_q.op.csr_write;
    mem_entry_o.csr_addr      = ex_q.op.csr_addr;
    mem_entry_o.csr_wdata     = csr_wdata;
    mem_entry_o.exc           = ex_exc;
    mem_entry_o.exc_code      = ex_exc ? ex_exc_code : EXC_NONE;
    mem_entry_o.tval          = ex_exc ? ex_tval : mem_addr;
    mem_entry_o.res_err       = ex_res_err;
  end

  // A load that has left on the data port and still owes its response
  assign load_live_o = ex_q.valid && ex_issued_q && load_like;

  // Stage register

  always_comb begin
    ex_d = ex_q;
    if (issue_i) begin
      ex_d = issue_entry_i;
    end else if (ex_advance || kill_i) begin
      ex_d.valid = 1'b0;
    end else if (ex_q.valid) begin
      // Keep the bypassed operands, since their producers are about to leave
      ex_d.rs1 = fwd_a;
      ex_d.rs2 = fwd_b;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_q          <= '0;
      ex_issued_q   <= 1'b0;
      div_started_q <= 1'b0;
      div_done_q    <= 1'b0;
      div_result_q  <= '0;
      div_err_q     <= 1'b0;
    end else begin
      ex_q          <= ex_d;
      ex_issued_q   <= !(ex_advance || kill_i) && (ex_issued_q || dreq_accept);
      div_started_q <= !(ex_advance || kill_i) && (div_started_q || div_start);
      if (ex_advance || kill_i) begin
        div_done_q <= 1'b0;
      end else if (div_done) begin
        div_done_q   <= 1'b1;
        div_result_q <= div_result;
        div_err_q    <= div_err;
      end
    end
  end

  // Fields of the later stages and CSRs that EX does not read
  logic unused_inputs;
  assign unused_inputs = ^{mem_i, wb_i, csr_i};

  assign ex_o          = ex_q;
  assign ex_ctrl_o     = '{issued: ex_issued_q, div_started: div_started_q, div_done: div_done_q};

  // Handshakes and invariants
  `DOR_ASSERT(DreqHeld,
              dreq_o.valid && !dreq_ready_i && !kill_i |=> dreq_o.valid || hard_block || flag_block)
  `DOR_ASSERT(MulResultReady, mem_i.valid && mem_i.is_mul |-> mul_out_valid)
  // A load or multiply in MEM has no result yet, so its consumer must wait in EX
  `DOR_ASSERT(NoLongBypassInEx, ex_q.valid && mem_long_hit |-> !ex_advance)
  `DOR_ASSERT(StoreNotFaulting, dreq_o.valid && dreq_o.write |-> !ex_fault)
  `DOR_ASSERT_KNOWN(DreqKnown, dreq_o.valid)
  // An address or store-data operand is never taken from a load in WB
  `DOR_ASSERT(AguNotFromLoad, ex_q.valid && ex_agu_unit && ex_advance |-> agu_wait_op == '0)
  `DOR_COVER(AguLoadWait, ex_q.valid && ex_agu_unit && wb_i.valid && wb_i.is_load && agu_dep_wait)
  `DOR_COVER(DivHeld, div_busy && ex_q.valid)

endmodule
