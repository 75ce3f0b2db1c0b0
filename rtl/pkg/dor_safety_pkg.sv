// Safety manager and system register blocks: offsets, keys and internal types
package dor_safety_pkg;
  import dor_pkg::*;

  // Register blocks decode the low 12 bits of the device offset
  localparam int unsigned RegOffW = DevBlockW;
  typedef logic [RegOffW-1:0] reg_off_t;

  // SAFETY block
  localparam reg_off_t SafStatusOff = 12'h000;
  localparam reg_off_t SafLockOff = 12'h004;
  localparam reg_off_t SafStickyOff = 12'h008;
  localparam reg_off_t SafPendingOff = 12'h00C;
  localparam reg_off_t SafIrqEnableOff = 12'h010;
  localparam reg_off_t SafKeyOff = 12'h014;
  localparam reg_off_t SafDrainBoundOff = 12'h018;
  localparam reg_off_t SafRebootWinOff = 12'h01C;
  localparam reg_off_t SafWdogCtrlOff = 12'h030;
  localparam reg_off_t SafWdogWindowOff = 12'h034;
  localparam reg_off_t SafWdogTimeoutOff = 12'h038;
  localparam reg_off_t SafWdogKickOff = 12'h03C;
  localparam reg_off_t SafWdogCountOff = 12'h040;
  localparam reg_off_t SafDlCtrlOff = 12'h050;
  localparam reg_off_t SafDlDoneOff = 12'h054;
  localparam reg_off_t SafDlMissesOff = 12'h058;
  localparam reg_off_t SafDlCyclesOff = 12'h05C;
  localparam reg_off_t SafDlLastOff = 12'h060;
  localparam reg_off_t SafInjEnableOff = 12'h070;
  localparam reg_off_t SafInjSelOff = 12'h074;
  localparam reg_off_t SafInjFireOff = 12'h078;
  localparam reg_off_t SafInjEventOff = 12'h07C;
  localparam reg_off_t SafLogIndexOff = 12'h080;
  localparam reg_off_t SafLogFillOff = 12'h084;
  localparam reg_off_t SafLogWrapsOff = 12'h088;
  localparam reg_off_t SafLogLostOff = 12'h08C;
  localparam reg_off_t SafLogClearOff = 12'h090;
  localparam reg_off_t SafClassBase = 12'h100;
  localparam reg_off_t SafCountBase = 12'h200;
  localparam reg_off_t SafLogBase = 12'h800;

  // STATUS fields
  localparam int unsigned StatSafeBit = 0;
  localparam int unsigned StatResetBit = 1;
  localparam int unsigned StatRollbackBit = 2;
  localparam int unsigned StatAwaitBit = 3;
  localparam int unsigned StatWindowBit = 4;
  localparam int unsigned StatLockedBit = 5;
  localparam int unsigned StatFaultBit = 6;
  localparam int unsigned StatWdogOnlyBit = 7;
  localparam int unsigned StatStateLsb = 8;
  localparam int unsigned StatKeyArmedBit = 12;

  // Keys
  localparam word_t SafeKeyFirst = 32'h5AFE_C0DE;
  localparam word_t SafeKeySecond = 32'hC0DE_5AFE;
  localparam word_t WdogKickKey = 32'h4B1C_4B1C;

  // Reset values of the safety configuration
  localparam int unsigned DrainBoundW = 16;
  localparam logic [DrainBoundW-1:0] DrainBoundReset = 16'd256;
  localparam word_t RebootWindowReset = 32'h0100_0000;
  localparam word_t WdogWindowReset = 32'h0000_0000;
  localparam word_t WdogTimeoutReset = 32'h0100_0000;

  // Fault log
  localparam int unsigned FaultLogDepth = 64;
  localparam int unsigned FaultLogIdxW = 6;
  localparam int unsigned LogSeqW = 16;
  localparam int unsigned LogWordsPerEntry = 4;
  localparam int unsigned ErrCountW = 16;
  localparam int unsigned SrcCountW = $clog2(NumErrSrc + 1);

  // Released stores still waiting to drain (0..SbDepth)
  localparam int unsigned SbCountW = $clog2(SbDepth + 1);

  // Injection targets of INJ_SEL
  typedef enum logic [2:0] {
    INJ_TGT_CORE_MAIN    = 3'd0,
    INJ_TGT_CORE_CHECKER = 3'd1,
    INJ_TGT_COMPARATOR   = 3'd2,
    INJ_TGT_ITCM         = 3'd3,
    INJ_TGT_DTCM         = 3'd4,
    INJ_TGT_CKPT         = 3'd5,
    INJ_TGT_SENSOR       = 3'd6
  } inj_target_e;

  typedef struct packed {
    logic [9:0]  reserved_hi;
    logic [5:0]  index;         // register, checkpoint entry or sensor channel
    logic [1:0]  reserved_mid;
    logic [5:0]  bit_index;
    logic        reserved_lo;
    inj_unit_e   unit;
    logic        reserved_tgt;
    inj_target_e target;
  } inj_sel_t;

  // Ladder states, visible in STATUS
  typedef enum logic [2:0] {
    ESC_RUN      = 3'd0,
    ESC_ROLLBACK = 3'd1,
    ESC_DRAIN    = 3'd2,
    ESC_HOLD     = 3'd3,
    ESC_SAFE     = 3'd4
  } esc_state_e;

  // Highest class among the events of one cycle
  typedef struct packed {
    logic       valid;
    err_class_e cls;
  } class_event_t;

  // Fault log codewords, each an extended Hamming SECDED code with its check bits above the data.
  // The detail word holds the detail and its parity, the class word the class and the timestamp,
  // and the source word the source and the sequence number.
  localparam int unsigned LogDetailCheckW = 7;
  localparam int unsigned LogClassCheckW = 7;
  localparam int unsigned LogSourceCheckW = 6;

  typedef struct packed {
    logic [LogDetailCheckW-1:0] check;
    word_t                      detail;
    logic                       parity;
  } log_detail_word_t;

  typedef struct packed {
    logic [LogClassCheckW-1:0] check;
    err_class_e                cls;
    word_t                     stamp;
  } log_class_word_t;

  typedef struct packed {
    logic [LogSourceCheckW-1:0] check;
    err_src_e                   src;
    logic [LogSeqW-1:0]         seq;
  } log_source_word_t;

  localparam int unsigned LogDetailDataW = $bits(log_detail_word_t) - LogDetailCheckW;
  localparam int unsigned LogClassDataW = $bits(log_class_word_t) - LogClassCheckW;
  localparam int unsigned LogSourceDataW = $bits(log_source_word_t) - LogSourceCheckW;

  // One event on its way into the fault log
  typedef struct packed {
    logic             valid;
    err_src_e         src;
    log_detail_word_t detail_word;
    log_class_word_t  class_word;
  } log_event_t;

  // Words of an entry read with a double error, in the bit order of entry word 3
  typedef struct packed {
    logic class_word;
    logic detail_word;
    logic source_word;
  } log_double_t;

  // One entry as read, after correction
  typedef struct packed {
    err_src_e           src;
    err_class_e         cls;
    logic [LogSeqW-1:0] seq;
    logic               detail_bad;
    word_t              detail;
    word_t              stamp;
    log_double_t        double_err;
  } log_entry_t;

  typedef struct packed {
    logic  enable;
    word_t window;
    word_t timeout;
  } wdog_cfg_t;

  // Byte-lane merge of a register write
  function automatic word_t strb_merge(word_t old_value, word_t wdata, logic [3:0] strb);
    word_t merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // A class write may raise a source above its minimum but never below it
  function automatic err_class_e class_clamp(err_src_e src, logic [2:0] value);
    err_class_e floor_class;
    floor_class = err_min_class(src);
    if (value > 3'(ECLS_SAFE)) begin
      return ECLS_SAFE;
    end
    if (value < 3'(floor_class)) begin
      return floor_class;
    end
    return err_class_e'(value);
  endfunction

endpackage
