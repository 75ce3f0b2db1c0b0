// TCM internals: SECDED code, macro geometry and requester identifiers
package dor_mem_pkg;

  import dor_pkg::*;

  // SECDED (39,32) Hsiao code
  localparam int unsigned DataW = XLEN;
  localparam int unsigned CheckW = TcmEccW;

  typedef logic [CheckW-1:0] check_t;

  // Parity-check column of each data bit: 32 of the 35 weight-3 codes, chosen so
  // that every check bit covers 13 or 14 data bits. Check bit i has column 1 << i.
  // verilog_format: off
  localparam check_t [DataW-1:0] DataColumn = '{
    7'h68, 7'h58, 7'h38, 7'h64, 7'h54, 7'h34, 7'h4c, 7'h2c,
    7'h1c, 7'h62, 7'h52, 7'h32, 7'h4a, 7'h2a, 7'h1a, 7'h46,
    7'h26, 7'h16, 7'h0e, 7'h61, 7'h51, 7'h31, 7'h49, 7'h29,
    7'h19, 7'h45, 7'h25, 7'h15, 7'h0d, 7'h43, 7'h23, 7'h13
  };
  // verilog_format: on

  // Data bits covered by check bit row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t check_row_mask(int unsigned row);
    word_t mask;
    for (int unsigned j = 0; j < DataW; j++) begin
      mask[j] = DataColumn[j][row];
    end
    return mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Macro geometry: 8192x32 for data, 4096x8 for check bits
  localparam int unsigned DataMacroWords = 8192;
  localparam int unsigned DataMacroW = 32;
  localparam int unsigned CheckMacroWords = 4096;
  localparam int unsigned CheckMacroW = 8;

  // Stored word as the TCM sees it: check bits above data bits
  localparam int unsigned StoredW = DataW + CheckW;

  typedef struct packed {
    check_t check;
    word_t  data;
  } stored_word_t;

  // Who a TCM access belongs to
  typedef enum logic [2:0] {
    TCM_SRC_LOAD  = 3'd0,
    TCM_SRC_FETCH = 3'd1,
    TCM_SRC_DRAIN = 3'd2,
    TCM_SRC_APB   = 3'd3,
    TCM_SRC_SCRUB = 3'd4
  } tcm_src_e;

  // Check bits 0 and 1 flipped together give an even-weight syndrome, so a word
  // written with this mask always reads back as uncorrectable
  localparam check_t PoisonMask = 7'h03;

endpackage
