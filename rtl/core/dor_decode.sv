// Instruction decoder
// We decode one expanded 32-bit instruction into the control word that EX consumes. Anything we
// do not recognise becomes an illegal-instruction trap, and a fetch fault on either parcel
// overrides the decode. Every trap and every system instruction is marked serializing.
`include "dor_assert.svh"

module dor_decode (
  // for the assertions only
  input  logic                                                         clk_i,
  input  logic                                                         rst_ni,
  input  dor_pkg::word_t                                               pc_i,
  input  logic                        [  dor_core_pipe_pkg::InsnW-1:0] insn_i,
  input  logic                        [dor_core_pipe_pkg::ParcelW-1:0] parcel_i,
  input  logic                                                         compressed_i,
  input  logic                                                         rvc_illegal_i,
  input  logic                                                         fetch_fault_i,
  input  dor_pkg::word_t                                               fetch_fault_addr_i,
  input  dor_pkg::priv_e                                               priv_i,
  output dor_core_pipe_pkg::decoded_t                                  decoded_o
);

  import dor_pkg::*;
  import dor_core_pkg::*;
  import dor_core_pipe_pkg::*;

  // Major opcodes
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpAuipc = 7'b0010111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpMisc = 7'b0001111;
  localparam logic [6:0] OpSystem = 7'b1110011;

  localparam logic [6:0] Funct7Base = 7'b0000000;
  localparam logic [6:0] Funct7Alt = 7'b0100000;
  localparam logic [6:0] Funct7Mul = 7'b0000001;

  localparam logic [InsnW-1:0] InsnEcall = 32'h0000_0073;
  localparam logic [InsnW-1:0] InsnEbreak = 32'h0010_0073;
  localparam logic [InsnW-1:0] InsnMret = 32'h3020_0073;
  localparam logic [InsnW-1:0] InsnWfi = 32'h1050_0073;

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  word_t imm_i;
  word_t imm_s;
  word_t imm_b;
  word_t imm_u;
  word_t imm_j;
  logic illegal;
  decoded_t d;

  assign opcode = insn_i[6:0];
  assign funct3 = insn_i[14:12];
  assign funct7 = insn_i[31:25];

  assign imm_i  = {{20{insn_i[31]}}, insn_i[31:20]};
  assign imm_s  = {{20{insn_i[31]}}, insn_i[31:25], insn_i[11:7]};
  assign imm_b  = {{19{insn_i[31]}}, insn_i[31], insn_i[7], insn_i[30:25], insn_i[11:8], 1'b0};
  assign imm_u  = {insn_i[31:12], 12'd0};
  assign imm_j  = {{11{insn_i[31]}}, insn_i[31], insn_i[19:12], insn_i[20], insn_i[30:21], 1'b0};

  always_comb begin
    d               = '0;
    illegal         = 1'b0;
    d.pc            = pc_i;
    d.compressed    = compressed_i;
    d.insn          = compressed_i ? {16'd0, parcel_i} : insn_i;
    d.unit          = UNIT_ALU;
    d.cls           = CLS_ALU;
    d.alu_op        = ALU_ADD;
    d.shift_op      = SHIFT_SLL;
    d.mul_op        = mul_op_e'({^funct3[1:0], funct3[1:0]});
    d.div_op        = div_op_e'({^funct3[1:0], funct3[1:0]});
    d.branch_op     = branch_op_e'(funct3);
    d.rs1           = insn_i[19:15];
    d.rs2           = insn_i[24:20];
    d.rd            = insn_i[11:7];
    d.mem_size      = size_e'(funct3[1:0]);
    d.load_unsigned = funct3[2];
    d.csr_addr      = insn_i[31:20];
    d.sys_op        = SYS_NONE;
    d.exc_code      = EXC_NONE;

    unique case (opcode)
      OpLui: begin
        d.alu_op  = ALU_PASS_B;
        d.opb_imm = 1'b1;
        d.imm     = imm_u;
        d.rd_we   = 1'b1;
      end

      OpAuipc: begin
        d.opa_pc  = 1'b1;
        d.opb_imm = 1'b1;
        d.imm     = imm_u;
        d.rd_we   = 1'b1;
      end

      OpJal: begin
        d.unit  = UNIT_JAL;
        d.cls   = CLS_JUMP;
        d.imm   = imm_j;
        d.rd_we = 1'b1;
      end

      OpJalr: begin
        d.unit    = UNIT_JALR;
        d.cls     = CLS_JUMP;
        d.imm     = imm_i;
        d.use_rs1 = 1'b1;
        d.rd_we   = 1'b1;
        illegal   = (funct3 != 3'b000);
      end

      OpBranch: begin
        d.unit    = UNIT_BRANCH;
        d.cls     = CLS_BRANCH;
        d.alu_op  = ALU_SUB;
        d.imm     = imm_b;
        d.use_rs1 = 1'b1;
        d.use_rs2 = 1'b1;
        illegal   = (funct3 == 3'b010) || (funct3 == 3'b011);
      end

      OpLoad: begin
        d.unit    = UNIT_LOAD;
        d.cls     = CLS_LOAD;
        d.imm     = imm_i;
        d.use_rs1 = 1'b1;
        d.rd_we   = 1'b1;
        illegal   = (funct3 == 3'b011) || (funct3 == 3'b110) || (funct3 == 3'b111);
      end

      OpStore: begin
        d.unit    = UNIT_STORE;
        d.cls     = CLS_STORE;
        d.imm     = imm_s;
        d.use_rs1 = 1'b1;
        d.use_rs2 = 1'b1;
        illegal   = funct3[2] || (funct3 == 3'b011);
      end

      OpImm: begin
        d.opb_imm = 1'b1;
        d.imm     = imm_i;
        d.use_rs1 = 1'b1;
        d.rd_we   = 1'b1;
        unique case (funct3)
          3'b000: d.alu_op = ALU_ADD;
          3'b010: d.alu_op = ALU_SLT;
          3'b011: d.alu_op = ALU_SLTU;
          3'b100: d.alu_op = ALU_XOR;
          3'b110: d.alu_op = ALU_OR;
          3'b111: d.alu_op = ALU_AND;
          3'b001: begin
            d.unit  = UNIT_SHIFT;
            illegal = (funct7 != Funct7Base);
          end
          default: begin
            d.unit     = UNIT_SHIFT;
            d.shift_op = (funct7 == Funct7Alt) ? SHIFT_SRA : SHIFT_SRL;
            illegal    = (funct7 != Funct7Base) && (funct7 != Funct7Alt);
          end
        endcase
      end

      OpReg: begin
        d.use_rs1 = 1'b1;
        d.use_rs2 = 1'b1;
        d.rd_we   = 1'b1;
        if (funct7 == Funct7Mul) begin
          d.unit = funct3[2] ? UNIT_DIV : UNIT_MUL;
          d.cls  = funct3[2] ? CLS_DIV : CLS_MUL;
        end else begin
          illegal = (funct7 != Funct7Base) &&
                    !((funct7 == Funct7Alt) && ((funct3 == 3'b000) || (funct3 == 3'b101)));
          unique case (funct3)
            3'b000: d.alu_op = (funct7 == Funct7Alt) ? ALU_SUB : ALU_ADD;
            3'b010: d.alu_op = ALU_SLT;
            3'b011: d.alu_op = ALU_SLTU;
            3'b100: d.alu_op = ALU_XOR;
            3'b110: d.alu_op = ALU_OR;
            3'b111: d.alu_op = ALU_AND;
            3'b001: d.unit = UNIT_SHIFT;
            default: begin
              d.unit     = UNIT_SHIFT;
              d.shift_op = (funct7 == Funct7Alt) ? SHIFT_SRA : SHIFT_SRL;
            end
          endcase
        end
      end

      OpMisc: begin
        d.unit   = UNIT_SYSTEM;
        d.serial = 1'b1;
        if (funct3 == 3'b000) begin
          d.cls    = CLS_FENCE;
          d.sys_op = SYS_FENCE;
        end else begin
          d.cls    = CLS_FENCEI;
          d.sys_op = SYS_FENCEI;
          illegal  = (funct3 != 3'b001);
        end
      end

      OpSystem: begin
        d.serial = 1'b1;
        if (funct3 == 3'b000) begin
          d.unit = UNIT_SYSTEM;
          d.cls  = CLS_SYSTEM;
          if (insn_i == InsnEcall) begin
            d.sys_op = SYS_ECALL;
          end else if (insn_i == InsnEbreak) begin
            d.sys_op = SYS_EBREAK;
          end else if ((insn_i == InsnMret) && (priv_i == PRIV_M)) begin
            d.sys_op = SYS_MRET;
          end else if ((insn_i == InsnWfi) && (priv_i == PRIV_M)) begin
            d.sys_op = SYS_WFI;
          end else begin
            illegal = 1'b1;
          end
        end else begin
          d.unit      = UNIT_CSR;
          d.cls       = CLS_CSR;
          d.csr_op    = csr_op_e'(funct3[1:0]);
          d.csr_imm   = funct3[2];
          d.use_rs1   = !funct3[2];
          d.imm       = {27'd0, insn_i[19:15]};
          d.csr_write = (funct3[1:0] == CSR_RW) || (insn_i[19:15] != '0);
          d.rd_we     = 1'b1;
          illegal     = (funct3 == 3'b100);
        end
      end

      default: illegal = 1'b1;
    endcase

    // Traps found in decode
    if (fetch_fault_i) begin
      d.exc      = 1'b1;
      d.exc_code = EXC_FETCH_FAULT;
      d.tval     = fetch_fault_addr_i;
    end else if (illegal || rvc_illegal_i) begin
      d.exc      = 1'b1;
      d.exc_code = EXC_ILLEGAL;
      d.tval     = d.insn;
    end else if (d.sys_op == SYS_ECALL) begin
      d.exc      = 1'b1;
      d.exc_code = (priv_i == PRIV_M) ? EXC_ECALL_M : EXC_ECALL_U;
    end else if (d.sys_op == SYS_EBREAK) begin
      d.exc      = 1'b1;
      d.exc_code = EXC_BREAK;
      d.tval     = pc_i;
    end

    if (d.exc) begin
      d.unit    = UNIT_SYSTEM;
      d.cls     = CLS_TRAP;
      d.serial  = 1'b1;
      d.rd_we   = 1'b0;
      d.use_rs1 = 1'b0;
      d.use_rs2 = 1'b0;
      d.sys_op  = SYS_NONE;
      d.csr_op  = CSR_NONE;
    end

    if (d.rd == '0) begin
      d.rd_we = 1'b0;
    end
    if (!d.use_rs1) begin
      d.rs1 = '0;
    end
    if (!d.use_rs2) begin
      d.rs2 = '0;
    end
  end

  assign decoded_o = d;

  // Invariants, skipped while an input is unknown (an empty fetch slot)
`ifndef SYNTHESIS
  localparam int unsigned NumWorkKinds = 10;

  logic insn_known;
  logic [NumWorkKinds-1:0] selected;
  logic serial_system;
  logic trap_quiet;
  logic illegal_entry;
  logic form_kept;

  assign insn_known = !$isunknown(
      {insn_i, parcel_i, compressed_i, fetch_fault_i, rvc_illegal_i, priv_i}
  );

  // Where the instruction goes, one bit per kind of work
  assign selected = {
    decoded_o.exc && (decoded_o.cls == CLS_TRAP),
    (decoded_o.unit == UNIT_SYSTEM) && (decoded_o.sys_op != SYS_NONE) &&
        (decoded_o.cls inside {CLS_SYSTEM, CLS_FENCE, CLS_FENCEI}),
    (decoded_o.unit == UNIT_CSR) && (decoded_o.cls == CLS_CSR),
    (decoded_o.unit inside {UNIT_JAL, UNIT_JALR}) && (decoded_o.cls == CLS_JUMP),
    (decoded_o.unit == UNIT_BRANCH) && (decoded_o.cls == CLS_BRANCH),
    (decoded_o.unit == UNIT_STORE) && (decoded_o.cls == CLS_STORE),
    (decoded_o.unit == UNIT_LOAD) && (decoded_o.cls == CLS_LOAD),
    (decoded_o.unit == UNIT_DIV) && (decoded_o.cls == CLS_DIV),
    (decoded_o.unit == UNIT_MUL) && (decoded_o.cls == CLS_MUL),
    (decoded_o.unit inside {UNIT_ALU, UNIT_SHIFT}) && (decoded_o.cls == CLS_ALU)
  };

  assign serial_system = (decoded_o.unit == UNIT_SYSTEM) && decoded_o.serial;
  assign trap_quiet = !decoded_o.rd_we && !decoded_o.use_rs1 && !decoded_o.use_rs2 &&
                      (decoded_o.sys_op == SYS_NONE) && (decoded_o.csr_op == CSR_NONE);
  assign illegal_entry = (decoded_o.exc_code == EXC_ILLEGAL) && (decoded_o.tval == decoded_o.insn);
  assign form_kept = (decoded_o.mul_op[MulDivFormW-1:0] == funct3[1:0]) &&
                     (decoded_o.div_op[MulDivFormW-1:0] == funct3[1:0]);

  // One destination
  `DOR_ASSERT(OneUnit, insn_known |-> $onehot(selected))
  `DOR_ASSERT(CsrOpInCsr,
              insn_known |-> (decoded_o.csr_op != CSR_NONE) == (decoded_o.unit == UNIT_CSR))
  `DOR_ASSERT(SysOpInSystem, insn_known && (decoded_o.sys_op != SYS_NONE) |-> serial_system)

  // Traps
  `DOR_ASSERT(TrapCodeMatchesFlag, insn_known |-> decoded_o.exc == (decoded_o.exc_code != EXC_NONE))
  `DOR_ASSERT(FetchFaultFirst,
              insn_known && fetch_fault_i |-> decoded_o.exc_code == EXC_FETCH_FAULT)
  `DOR_ASSERT(IllegalTraps,
              insn_known && !fetch_fault_i && (illegal || rvc_illegal_i) |-> illegal_entry)
  `DOR_ASSERT(TrapIsSerialSystem, insn_known && decoded_o.exc |-> serial_system)
  `DOR_ASSERT(TrapHasNoEffect, insn_known && decoded_o.exc |-> trap_quiet)
  `DOR_ASSERT(EcallEbreakTrap, insn_known |-> !(decoded_o.sys_op inside {SYS_ECALL, SYS_EBREAK}))

  // Register fields
  `DOR_ASSERT(NoWriteToZero, insn_known && decoded_o.rd_we |-> decoded_o.rd != '0)
  `DOR_ASSERT(UnusedRs1IsZero, insn_known && !decoded_o.use_rs1 |-> decoded_o.rs1 == '0)
  `DOR_ASSERT(UnusedRs2IsZero, insn_known && !decoded_o.use_rs2 |-> decoded_o.rs2 == '0)

  // Operation codes leave with even parity and one of their listed values
  `DOR_ASSERT(AluCodeEven, insn_known |-> !(^decoded_o.alu_op))
  `DOR_ASSERT(ShiftCodeLegal,
              insn_known |-> decoded_o.shift_op inside {SHIFT_SLL, SHIFT_SRL, SHIFT_SRA})
  `DOR_ASSERT(MulCodeEven, insn_known |-> !(^decoded_o.mul_op))
  `DOR_ASSERT(DivCodeEven, insn_known |-> !(^decoded_o.div_op))
  `DOR_ASSERT(MulDivFormKept, insn_known |-> form_kept)
`endif

endmodule
