// Shared types of Doric-DCLS: widths, memory map, core ports, events
package dor_pkg;

  // Widths
  localparam int unsigned XLEN = 32;
  localparam int unsigned ResW = 2;
  localparam int unsigned RWordW = XLEN + ResW;
  localparam int unsigned NumRegs = 32;
  localparam int unsigned RegAddrW = 5;
  localparam int unsigned TagW = 10;
  localparam int unsigned EpochLen = 128;
  localparam int unsigned SbDepth = 16;
  localparam int unsigned LogDepth = 32;
  localparam int unsigned NumPmp = 8;
  localparam int unsigned NumIrq = 32;
  localparam int unsigned NumExtIrq = 16;
  localparam int unsigned IrqIdW = 5;
  localparam logic [NumIrq-1:0] IrqReserved = 32'h0000_FFC0;  // VIC sources 6 to 15
  localparam int unsigned TcmWordW = 39;
  localparam int unsigned TcmEccW = 7;
  localparam int unsigned TimeW = 32;

  typedef logic [XLEN-1:0] word_t;
  typedef logic [ResW-1:0] res_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [RegAddrW-1:0] reg_addr_t;

  // A register value with its residue mod 3; residue code 2'b11 is illegal
  typedef struct packed {
    word_t value;
    res_t  residue;
  } rword_t;

  // Memory map
  localparam word_t ItcmBase = 32'h0000_0000;
  localparam word_t DtcmBase = 32'h1000_0000;
  localparam word_t DevBase = 32'h2000_0000;
  localparam word_t DevSize = 32'h0001_0000;
  localparam word_t AhbMemBase = 32'h4000_0000;
  localparam word_t AhbDevBase = 32'h8000_0000;
  localparam word_t ResetVector = ItcmBase;

  // Device register blocks, 4 KiB each from DevBase
  localparam int unsigned DevBlockW = 12;
  typedef enum logic [3:0] {
    DEV_SYS      = 4'h0,
    DEV_SAFETY   = 4'h1,
    DEV_VIC      = 4'h2,
    DEV_TIMER    = 4'h3,
    DEV_SENSOR   = 4'h4,
    DEV_ACTUATOR = 4'h5
  } dev_block_e;
  localparam int unsigned NumDevBlocks = 6;

  typedef enum logic [2:0] {
    REGION_ITCM    = 3'd0,
    REGION_DTCM    = 3'd1,
    REGION_DEV     = 3'd2,
    REGION_AHB_MEM = 3'd3,
    REGION_AHB_DEV = 3'd4,
    REGION_NONE    = 3'd5
  } region_e;

  // Region of a byte address; TCM sizes come from the build
  function automatic region_e addr_region(word_t addr, int unsigned itcm_bytes,
                                          int unsigned dtcm_bytes);
    region_e region;
    region = REGION_NONE;
    unique case (addr[31:28])
      4'h0: if (addr < word_t'(itcm_bytes)) region = REGION_ITCM;
      4'h1: if (word_t'(addr[27:0]) < word_t'(dtcm_bytes)) region = REGION_DTCM;
      4'h2: if (word_t'(addr[27:0]) < DevSize) region = REGION_DEV;
      4'h4, 4'h5, 4'h6, 4'h7: region = REGION_AHB_MEM;
      4'h8, 4'h9, 4'hA, 4'hB, 4'hC, 4'hD, 4'hE, 4'hF: region = REGION_AHB_DEV;
      default: region = REGION_NONE;
    endcase
    return region;
  endfunction

  // Device regions are side-effecting: their reads are logged and compare-gated
  function automatic logic region_is_device(region_e region);
    return (region == REGION_DEV) || (region == REGION_AHB_DEV);
  endfunction

  // Mod-3 residue of a word; 4 = 1 (mod 3), so the base-4 digits are summed and folded
  function automatic res_t residue32(word_t value);
    logic [5:0] sum;
    logic [3:0] fold;
    logic [2:0] fold2;
    sum = '0;
    for (int i = 0; i < XLEN / 2; i++) begin
      sum = sum + 6'(value[2*i+:2]);
    end
    fold  = 4'(sum[1:0]) + 4'(sum[3:2]) + 4'(sum[5:4]);
    fold2 = 3'(fold[1:0]) + 3'(fold[3:2]);
    if (fold2 >= 3'd3) begin
      fold2 = fold2 - 3'd3;
    end
    return res_t'(fold2);
  endfunction

  // Core fetch port: word-aligned reads, in-order responses
  typedef struct packed {
    logic  valid;
    word_t addr;
  } fetch_req_t;

  typedef struct packed {
    logic  valid;
    word_t data;
    logic  err;      // access fault: the instruction traps when it reaches decode
    logic  ecc_err;  // uncorrectable: never executed, held until flushed
  } fetch_rsp_t;

  // Core data port
  typedef enum logic [1:0] {
    SIZE_BYTE = 2'd0,
    SIZE_HALF = 2'd1,
    SIZE_WORD = 2'd2
  } size_e;

  typedef struct packed {
    logic       valid;
    logic       write;
    word_t      addr;     // byte address, naturally aligned
    size_e      size;
    logic [3:0] strb;     // byte lanes of the word at addr[31:2]
    word_t      wdata;    // already shifted to its byte lanes
    tag_t       tag;
    logic       addr_ok;  // operand and address residue checks passed
  } dreq_t;

  typedef struct packed {
    logic  valid;
    word_t rdata;    // whole word; the core aligns and extends
    logic  err;      // access fault, precise
    logic  ecc_err;  // uncorrectable: never retired, held until flushed
  } drsp_t;

  // Requests issued by the core with tag >= tag that have not retired are void
  typedef struct packed {
    logic valid;
    tag_t tag;
  } kill_t;

  // Retire bundle
  typedef enum logic [3:0] {
    CLS_ALU    = 4'd0,
    CLS_MUL    = 4'd1,
    CLS_DIV    = 4'd2,
    CLS_LOAD   = 4'd3,
    CLS_STORE  = 4'd4,
    CLS_BRANCH = 4'd5,
    CLS_JUMP   = 4'd6,
    CLS_CSR    = 4'd7,
    CLS_SYSTEM = 4'd8,   // ecall, ebreak, mret, wfi
    CLS_FENCE  = 4'd9,
    CLS_FENCEI = 4'd10,
    CLS_TRAP   = 4'd11,  // exception entry
    CLS_IRQ    = 4'd12   // interrupt entry
  } insn_class_e;

  typedef struct packed {
    logic              valid;
    tag_t              tag;
    word_t             pc;
    word_t             npc;
    insn_class_e       cls;
    reg_addr_t         rd;
    logic              rd_we;
    rword_t            wdata;
    logic              store;
    logic              dev_read;  // took a value from a device region or a logged counter
    logic              serial;    // serializing: ends its epoch
    word_t             cause;     // mcause written by a trap or interrupt entry
    word_t             tval;
    logic [IrqIdW-1:0] irq_id;
    logic              res_err;   // residue error flagged before writeback
  } retire_t;

  // Architectural CSR state, as captured by the checkpoint
  typedef enum logic [1:0] {
    PRIV_U = 2'b00,
    PRIV_M = 2'b11
  } priv_e;

  typedef struct packed {
    priv_e                   priv;
    logic                    mstatus_mie;
    logic                    mstatus_mpie;
    priv_e                   mstatus_mpp;
    logic                    mstatus_mprv;
    logic                    mie_meie;
    word_t                   mtvec;
    word_t                   mscratch;
    word_t                   mepc;
    word_t                   mcause;
    word_t                   mtval;
    logic [2:0]              mcounteren;
    logic [NumPmp-1:0][7:0]  pmpcfg;
    logic [NumPmp-1:0][31:0] pmpaddr;
    logic [63:0]             minstret;
  } csr_state_t;

  // Restore bus from the checkpoint; data is held still while valid reaches the checker
  typedef struct packed {
    logic                           valid;
    logic [NumRegs-1:1][RWordW-1:0] regs;
    csr_state_t                     csr;
    word_t                          pc;
    tag_t                           tag;    // tag of the first instruction after restart
  } restore_t;

  // Interrupt request as gated by the VIC
  typedef struct packed {
    logic              valid;
    logic [IrqIdW-1:0] id;
  } irq_req_t;

  // Fault injection into a core
  typedef enum logic [2:0] {
    INJ_NONE    = 3'd0,
    INJ_ALU     = 3'd1,
    INJ_SHIFT   = 3'd2,
    INJ_MUL     = 3'd3,
    INJ_DIV     = 3'd4,
    INJ_ADDR    = 3'd5,
    INJ_REGFILE = 3'd6
  } inj_unit_e;

  typedef struct packed {
    logic       valid;      // one-cycle request: flip a bit of the next result of unit
    inj_unit_e  unit;
    logic [5:0] bit_index;  // 0..33 over value and residue
    reg_addr_t  reg_index;  // register entry for INJ_REGFILE
  } core_inj_t;


  // Every input the fabric drives into the main core except the restore data and injection;
  // the lockstep delays this bundle by two cycles for the checker
  typedef struct packed {
    logic       fetch_ready;
    fetch_rsp_t fetch_rsp;
    logic       dreq_ready;
    drsp_t      drsp;
    logic       stall;
    logic       flush;
    logic       restore_valid;
    logic       restart;
    irq_req_t   irq;
    logic       all_verified;
    logic       drained;
  } core_in_t;

  // Every output of a core that the lockstep compares or forwards
  typedef struct packed {
    fetch_req_t fetch_req;
    dreq_t      dreq;
    kill_t      kill;
    retire_t    retire;
    csr_state_t csr;
    logic       sync_wait;
  } core_out_t;

  // Verified tag stream and epoch events
  typedef struct packed {
    logic valid;
    tag_t tag;
  } tag_event_t;

  // Register fabric: one request a cycle, response one cycle later
  localparam int unsigned RegAddrBits = 16;
  typedef enum logic [1:0] {
    REG_SRC_CORE  = 2'd0,  // core device load
    REG_SRC_DRAIN = 2'd1,  // released store
    REG_SRC_APB   = 2'd2
  } reg_src_e;

  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic [RegAddrBits-1:0] addr;   // byte offset into the device region
    word_t                  wdata;
    logic [3:0]             strb;
    reg_src_e               src;
  } reg_req_t;

  typedef struct packed {
    logic  valid;
    word_t rdata;
    logic  err;
  } reg_rsp_t;

  // TCM port: reads answer exactly TcmLatency cycles after the grant
  localparam int unsigned TcmLatency = 2;

  typedef struct packed {
    logic       valid;
    logic       write;
    word_t      addr;   // byte address inside the TCM
    logic [3:0] strb;
    word_t      wdata;
  } tcm_req_t;

  typedef struct packed {
    logic  valid;
    word_t rdata;
    logic  ecc_err;  // uncorrectable
  } tcm_rsp_t;


  // Counter CSRs are read as logged device loads of the timer block
  localparam word_t TimerBlockBase = DevBase + 32'h0000_3000;
  localparam word_t CntCycleLoAddr = TimerBlockBase + 32'h00;
  localparam word_t CntCycleHiAddr = TimerBlockBase + 32'h04;
  localparam word_t CntTimeLoAddr = TimerBlockBase + 32'h08;
  localparam word_t CntTimeHiAddr = TimerBlockBase + 32'h0C;

  // AHB-Lite manager request from the data path; every transfer gets one response
  typedef struct packed {
    logic  valid;
    logic  write;
    word_t addr;
    size_e size;
    word_t wdata;  // in its byte lanes
  } ahb_req_t;

  typedef struct packed {
    logic  valid;
    word_t rdata;
    logic  err;    // error response or data-phase timeout
  } ahb_rsp_t;

  // Retry and rollback rewind of the epoch controller, store buffer and log
  typedef struct packed {
    logic valid;
    logic rollback;  // 0: retry to tag, 1: rollback to the oldest unverified epoch
    tag_t tag;       // first tag to be executed again
  } rewind_t;

  // SYS.AHB_TIMEOUT, in cycles of one data phase
  localparam int unsigned AhbTimeoutW = 16;

  // Configuration from the system register block
  typedef struct packed {
    logic core_run;  // the core complex leaves reset once the host sets this
    logic ckpt_enable;
    logic [4:0] sb_watermark;
    logic [15:0] itcm_scrub_period;
    logic [15:0] dtcm_scrub_period;
    logic [AhbTimeoutW-1:0] ahb_timeout;
  } sys_cfg_t;

  // Units whose triplicated registers report copy mismatches to the system registers
  typedef enum logic [3:0] {
    TMR_CORE_MAIN    = 4'd0,
    TMR_CORE_CHECKER = 4'd1,
    TMR_RECOVERY     = 4'd2,  // lockstep comparator, checkpoint, retry, rollback
    TMR_EPOCH        = 4'd3,
    TMR_ITCM         = 4'd4,
    TMR_DTCM         = 4'd5,
    TMR_SYSTEM       = 4'd6,  // buses, TCM error merge, VIC, timer, system registers
    TMR_SENSOR       = 4'd7,
    TMR_ACTUATOR     = 4'd8,
    TMR_SAFETY       = 4'd9
  } tmr_unit_e;
  localparam int unsigned NumTmrUnits = 10;

  // Injection requests from the safety manager, one-cycle pulses
  typedef struct packed {
    logic       valid;
    logic [5:0] bit_index;
  } bit_inj_t;

  typedef struct packed {
    logic       valid;
    logic [5:0] entry;      // 0..30 register x1..x31, 31 pc, 32.. CSR words
    logic [5:0] bit_index;
  } ckpt_inj_t;

  typedef struct packed {
    logic       valid;
    logic [2:0] channel;
    logic [5:0] bit_index;
  } sensor_inj_t;

  typedef struct packed {
    core_inj_t   core_main;
    core_inj_t   core_checker;
    bit_inj_t    comparator;    // flips a bit of the checker's compared retire data
    bit_inj_t    itcm;          // flips a bit of the next ITCM write
    bit_inj_t    dtcm;
    ckpt_inj_t   ckpt;
    sensor_inj_t sensor;
  } inj_bus_t;

  // Error events
  typedef enum logic [2:0] {
    ECLS_LOG      = 3'd0,
    ECLS_RETRY    = 3'd1,
    ECLS_ROLLBACK = 3'd2,
    ECLS_RESET    = 3'd3,
    ECLS_SAFE     = 3'd4
  } err_class_e;

  typedef enum logic [4:0] {
    ERR_RESIDUE       = 5'd0,   // residue flag, handled by retry
    ERR_RETRY_LIMIT   = 5'd1,   // third flag on one instruction
    ERR_LOCKSTEP      = 5'd2,   // request, retire or CSR mismatch
    ERR_VCOPY_PARITY  = 5'd3,   // verified copy parity
    ERR_CKPT_WALK     = 5'd4,   // epoch checkpoint parity found by the walker
    ERR_CKPT_RESTORE  = 5'd5,   // epoch checkpoint parity during a restore
    ERR_ITCM_UE_FETCH = 5'd6,
    ERR_DTCM_UE_LOAD  = 5'd7,
    ERR_TCM_CE        = 5'd8,   // corrected and rewritten
    ERR_SCRUB_UE      = 5'd9,
    ERR_REPLAY_DIV    = 5'd10,  // replay address divergence
    ERR_LOG_PARITY    = 5'd11,
    ERR_SB_UNCOMMIT   = 5'd12,  // store-buffer check error in an unverified entry
    ERR_SB_COMMIT     = 5'd13,  // store-buffer check error in a released entry
    ERR_WDOG          = 5'd14,
    ERR_DEADLINE      = 5'd15,
    ERR_AHB_STORE     = 5'd16,  // error response to a released store
    ERR_AHB_TIMEOUT   = 5'd17,
    ERR_STORE_DROP    = 5'd18,  // released stores dropped by a core reset
    ERR_ACT_CHECK     = 5'd19,  // actuator command check bits
    ERR_ROLLBACK_FAIL = 5'd20,  // rollback-class error before the first commit after rollback
    ERR_INJECT        = 5'd21,  // software-requested test event
    ERR_TMR_STUCK     = 5'd22   // a triplicated register copy does not follow the vote
  } err_src_e;
  localparam int unsigned NumErrSrc = 23;

  // The parity is even over the detail, so an all-zero event is consistent
  typedef struct packed {
    logic  valid;
    word_t detail;  // PC or address
    logic  parity;
  } err_event_t;

  function automatic logic err_parity(word_t detail);
    return ^detail;
  endfunction

  // Hardwired minimum class of each source
  function automatic err_class_e err_min_class(err_src_e src);
    unique case (src)
      ERR_RESIDUE: return ECLS_RETRY;
      ERR_RETRY_LIMIT,
      ERR_LOCKSTEP,
      ERR_VCOPY_PARITY,
      ERR_ITCM_UE_FETCH,
      ERR_DTCM_UE_LOAD,
      ERR_SB_UNCOMMIT:
      return ECLS_ROLLBACK;
      ERR_CKPT_RESTORE, ERR_REPLAY_DIV, ERR_LOG_PARITY, ERR_SB_COMMIT, ERR_WDOG, ERR_ROLLBACK_FAIL:
      return ECLS_RESET;
      default: return ECLS_LOG;
    endcase
  endfunction

endpackage
