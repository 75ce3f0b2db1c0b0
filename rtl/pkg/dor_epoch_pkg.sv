// Types and helpers of the epoch unit
package dor_epoch_pkg;

  import dor_pkg::*;

  localparam int unsigned SbIdxW = $clog2(SbDepth);
  localparam int unsigned SbPtrW = SbIdxW + 1;
  localparam int unsigned LogIdxW = $clog2(LogDepth);
  localparam int unsigned LogPtrW = LogIdxW + 1;
  localparam int unsigned WordAddrW = XLEN - 2;
  localparam int unsigned NumLanes = XLEN / 8;
  localparam int unsigned NumLoadSlots = 2;
  localparam int unsigned EpochCntW = $clog2(EpochLen) + 1;
  localparam int unsigned NumEpochs = 2;

  // The core's first tag after reset
  localparam tag_t ResetTag = '0;

  // Retires that can still reach WB once stall_o is seen (EX, MEM, WB) plus one spare
  localparam int unsigned StallMargin = 4;

  // Where a request goes
  typedef enum logic [2:0] {
    TGT_ITCM = 3'd0,
    TGT_DTCM = 3'd1,
    TGT_REG  = 3'd2,
    TGT_AHB  = 3'd3,
    TGT_NONE = 3'd4
  } target_e;

  function automatic target_e region_target(region_e region);
    target_e target;
    unique case (region)
      REGION_ITCM: target = TGT_ITCM;
      REGION_DTCM: target = TGT_DTCM;
      REGION_DEV: target = TGT_REG;
      REGION_AHB_MEM, REGION_AHB_DEV: target = TGT_AHB;
      default: target = TGT_NONE;
    endcase
    return target;
  endfunction

  // Wrapping tag order: a is at or after b within half the tag space
  function automatic logic tag_ge(tag_t a, tag_t b);
    tag_t diff;
    diff = a - b;
    return ~diff[TagW-1];
  endfunction

  // Byte lanes that a request of this size touches
  function automatic logic [NumLanes-1:0] size_strb(size_e size, logic [1:0] offset);
    logic [NumLanes-1:0] strb;
    unique case (size)
      SIZE_BYTE: strb = 4'b0001 << offset;
      SIZE_HALF: strb = 4'b0011 << {offset[1], 1'b0};
      default:   strb = 4'b1111;
    endcase
    return strb;
  endfunction

  // Buffered store as the store buffer keeps it, apart from the data word
  typedef struct packed {
    logic [WordAddrW-1:0] waddr;
    logic [1:0]           offset;
    logic [NumLanes-1:0]  strb;
    size_e                size;
    target_e              target;
    logic                 device;
    tag_t                 tag;
  } sb_meta_t;

  // Store entering the buffer
  typedef struct packed {
    logic     valid;
    sb_meta_t meta;
    word_t    wdata;
  } sb_push_t;

  // Released store leaving the buffer
  typedef struct packed {
    logic                valid;
    target_e             target;
    word_t               addr;
    size_e               size;
    logic [NumLanes-1:0] strb;
    word_t               wdata;
  } sb_drain_t;

  // Released store in the output stage, its word still encoded
  typedef struct packed {
    target_e             target;
    word_t               addr;
    size_e               size;
    logic [NumLanes-1:0] strb;
    word_t               wdata;
    logic [TcmEccW-1:0]  check;
  } sb_stage_t;

  // Youngest buffered bytes of a load's word, two cycles after a lookup that found any
  typedef struct packed {
    logic                valid;
    logic [NumLanes-1:0] mask;
    word_t               data;
    logic                err;
  } sb_fwd_t;

  // Release of stores and log entries up to a tag; at an epoch commit the log
  // also gets its pointer at the end of the committed epoch
  typedef struct packed {
    logic               valid;
    tag_t               tag;
    logic               epoch;
    logic [LogPtrW-1:0] log_ptr;
  } release_t;

  // Device read result appended to the replay log
  typedef struct packed {
    logic  valid;
    word_t addr;
    word_t data;
    logic  err;
    tag_t  tag;
  } log_entry_t;

  typedef struct packed {
    logic  valid;
    word_t addr;
  } log_take_t;

  // Logged value handed to a re-executed device load
  typedef struct packed {
    word_t data;
    logic  err;
    logic  ok;
  } log_replay_t;

endpackage
