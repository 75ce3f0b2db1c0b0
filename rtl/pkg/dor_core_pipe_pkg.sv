// Pipeline types private to the core
package dor_core_pipe_pkg;

  import dor_pkg::*;
  import dor_core_pkg::*;

  localparam int unsigned InsnW = 32;
  localparam int unsigned ParcelW = 16;
  localparam int unsigned CsrAddrW = 12;
  localparam int unsigned ExcCodeW = 4;
  localparam int unsigned ShamtW = $clog2(XLEN);

  // Which datapath produces the result
  typedef enum logic [3:0] {
    UNIT_ALU    = 4'd0,
    UNIT_SHIFT  = 4'd1,
    UNIT_MUL    = 4'd2,
    UNIT_DIV    = 4'd3,
    UNIT_LOAD   = 4'd4,
    UNIT_STORE  = 4'd5,
    UNIT_BRANCH = 4'd6,
    UNIT_JAL    = 4'd7,
    UNIT_JALR   = 4'd8,
    UNIT_CSR    = 4'd9,
    UNIT_SYSTEM = 4'd10
  } unit_e;

  typedef enum logic [2:0] {
    SYS_NONE   = 3'd0,
    SYS_ECALL  = 3'd1,
    SYS_EBREAK = 3'd2,
    SYS_MRET   = 3'd3,
    SYS_WFI    = 3'd4,
    SYS_FENCE  = 3'd5,
    SYS_FENCEI = 3'd6
  } sys_op_e;

  // funct3[1:0] of the CSR instructions
  typedef enum logic [1:0] {
    CSR_NONE = 2'd0,
    CSR_RW   = 2'd1,
    CSR_RS   = 2'd2,
    CSR_RC   = 2'd3
  } csr_op_e;

  typedef enum logic [ExcCodeW-1:0] {
    EXC_NONE           = 4'd0,
    EXC_FETCH_FAULT    = 4'd1,
    EXC_ILLEGAL        = 4'd2,
    EXC_BREAK          = 4'd3,
    EXC_LOAD_MISALIGN  = 4'd4,
    EXC_LOAD_FAULT     = 4'd5,
    EXC_STORE_MISALIGN = 4'd6,
    EXC_STORE_FAULT    = 4'd7,
    EXC_ECALL_U        = 4'd8,
    EXC_ECALL_M        = 4'd11
  } exc_code_e;

  typedef enum logic [1:0] {
    ACCESS_LOAD  = 2'd0,
    ACCESS_STORE = 2'd1,
    ACCESS_FETCH = 2'd2
  } access_e;

  // CSR addresses
  localparam logic [CsrAddrW-1:0] CsrMstatus = 12'h300;
  localparam logic [CsrAddrW-1:0] CsrMisa = 12'h301;
  localparam logic [CsrAddrW-1:0] CsrMie = 12'h304;
  localparam logic [CsrAddrW-1:0] CsrMtvec = 12'h305;
  localparam logic [CsrAddrW-1:0] CsrMcounteren = 12'h306;
  localparam logic [CsrAddrW-1:0] CsrMscratch = 12'h340;
  localparam logic [CsrAddrW-1:0] CsrMepc = 12'h341;
  localparam logic [CsrAddrW-1:0] CsrMcause = 12'h342;
  localparam logic [CsrAddrW-1:0] CsrMtval = 12'h343;
  localparam logic [CsrAddrW-1:0] CsrPmpcfg0 = 12'h3A0;
  localparam logic [CsrAddrW-1:0] CsrPmpcfg1 = 12'h3A1;
  localparam logic [CsrAddrW-1:0] CsrPmpaddr0 = 12'h3B0;
  localparam logic [CsrAddrW-1:0] CsrMcycle = 12'hB00;
  localparam logic [CsrAddrW-1:0] CsrMinstret = 12'hB02;
  localparam logic [CsrAddrW-1:0] CsrMcycleh = 12'hB80;
  localparam logic [CsrAddrW-1:0] CsrMinstreth = 12'hB82;
  localparam logic [CsrAddrW-1:0] CsrCycle = 12'hC00;
  localparam logic [CsrAddrW-1:0] CsrTime = 12'hC01;
  localparam logic [CsrAddrW-1:0] CsrInstret = 12'hC02;
  localparam logic [CsrAddrW-1:0] CsrCycleh = 12'hC80;
  localparam logic [CsrAddrW-1:0] CsrTimeh = 12'hC81;
  localparam logic [CsrAddrW-1:0] CsrInstreth = 12'hC82;
  localparam logic [CsrAddrW-1:0] CsrMvendorid = 12'hF11;
  localparam logic [CsrAddrW-1:0] CsrMhartid = 12'hF14;

  // CSR fields
  localparam int unsigned MstatusMieBit = 3;
  localparam int unsigned MstatusMpieBit = 7;
  localparam int unsigned MstatusMppLsb = 11;
  localparam int unsigned MstatusMprvBit = 17;
  localparam int unsigned MieMeieBit = 11;
  localparam int unsigned McounterenW = 3;
  localparam word_t MisaValue = 32'h4010_1104;  // RV32 I M C U
  localparam word_t IrqCauseBase = 32'd16;

  // PMP configuration byte
  localparam int unsigned PmpReadBit = 0;
  localparam int unsigned PmpWriteBit = 1;
  localparam int unsigned PmpExecBit = 2;
  localparam int unsigned PmpModeLsb = 3;
  localparam int unsigned PmpLockBit = 7;
  localparam logic [7:0] PmpCfgMask = 8'h9F;
  localparam int unsigned PmpCfgPerCsr = 4;

  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } pmp_mode_e;

  // One decoded instruction, as it leaves decode
  typedef struct packed {
    word_t               pc;
    logic                compressed;
    logic [InsnW-1:0]    insn;
    unit_e               unit;
    insn_class_e         cls;
    alu_op_e             alu_op;
    shift_op_e           shift_op;
    mul_op_e             mul_op;
    div_op_e             div_op;
    branch_op_e          branch_op;
    logic                opa_pc;
    logic                opb_imm;
    word_t               imm;
    reg_addr_t           rs1;
    reg_addr_t           rs2;
    reg_addr_t           rd;
    logic                use_rs1;
    logic                use_rs2;
    logic                rd_we;
    size_e               mem_size;
    logic                load_unsigned;
    csr_op_e             csr_op;
    logic                csr_imm;
    logic                csr_write;
    logic [CsrAddrW-1:0] csr_addr;
    sys_op_e             sys_op;
    logic                serial;
    logic                exc;
    exc_code_e           exc_code;
    word_t               tval;
  } decoded_t;

  // EX stage register
  typedef struct packed {
    logic       valid;
    decoded_t   op;
    tag_t       tag;
    rword_t     rs1;
    rword_t     rs2;
    res_t       imm_res;
    res_t       pc_res;
    logic       addr_flip;
    logic [5:0] addr_flip_bit;
  } ex_stage_t;

  // MEM and WB stage registers
  typedef struct packed {
    logic                valid;
    tag_t                tag;
    word_t               pc;
    word_t               npc;
    insn_class_e         cls;
    reg_addr_t           rd;
    logic                rd_we;
    rword_t              result;
    logic                is_load;
    logic                is_mul;
    size_e               mem_size;
    logic                load_unsigned;
    logic [1:0]          addr_low;
    logic                store;
    logic                dev_read;
    logic                serial;
    sys_op_e             sys_op;
    logic                csr_write;
    logic [CsrAddrW-1:0] csr_addr;
    word_t               csr_wdata;
    logic                exc;
    exc_code_e           exc_code;
    word_t               tval;
    logic                res_err;
  } late_stage_t;

  // Loads in flight between the data port and WB
  localparam int unsigned MaxLoads = 2;
  localparam int unsigned LoadCntW = 2;

  // Control flops of EX that the lockstep signature covers
  typedef struct packed {
    logic issued;
    logic div_started;
    logic div_done;
  } ex_ctrl_t;

  // Pending result upsets of fault injection, one slot per unit
  localparam int unsigned InjUnits = 5;
  localparam int unsigned InjBitW = 6;

  typedef enum logic [2:0] {
    PEND_ALU   = 3'd0,
    PEND_SHIFT = 3'd1,
    PEND_MUL   = 3'd2,
    PEND_DIV   = 3'd3,
    PEND_ADDR  = 3'd4
  } inj_slot_e;

  // Interrupt entry that issue hands to writeback
  typedef struct packed {
    logic              take;
    tag_t              tag;
    word_t             pc;
    word_t             cause;
    logic [IrqIdW-1:0] id;
  } irq_entry_t;

  // A pending upset of the next result of one unit
  typedef struct packed {
    logic               pending;
    logic [InjBitW-1:0] index;
  } result_flip_t;

  function automatic rword_t flip_bit(rword_t word, result_flip_t flip);
    return word ^ ((flip.pending && (32'(flip.index) < RWordW)) ? (RWordW'(1) << flip.index) : '0);
  endfunction

endpackage
