// Reference model interface for the testbench
package dor_iss_pkg;

  localparam int unsigned RecWords = 16;
  typedef int unsigned rec_t[RecWords];

  // Record words and flags
  localparam int unsigned RecFlags     = 0;
  localparam int unsigned RecPc        = 1;
  localparam int unsigned RecNpc       = 2;
  localparam int unsigned RecInsn      = 3;
  localparam int unsigned RecRdValue   = 4;
  localparam int unsigned RecStoreAddr = 5;
  localparam int unsigned RecStoreData = 6;
  localparam int unsigned RecStoreStrb = 7;
  localparam int unsigned RecLoadAddr  = 8;
  localparam int unsigned RecCause     = 9;
  localparam int unsigned RecTval      = 10;

  localparam int unsigned FlagRdWe       = 1;
  localparam int unsigned FlagStore      = 2;
  localparam int unsigned FlagLoad       = 3;
  localparam int unsigned FlagDevRead    = 4;
  localparam int unsigned FlagTrap       = 5;
  localparam int unsigned FlagIrq        = 6;
  localparam int unsigned FlagSerial     = 7;
  localparam int unsigned FlagDevMissing = 8;
  localparam int unsigned FlagIrqMasked  = 9;

  import "DPI-C" function int dor_iss_dpi_init(input int small_build);
  import "DPI-C" function int dor_iss_dpi_load_hex(input string path, input int unsigned base);
  import "DPI-C" function int dor_iss_dpi_mem_write(input int unsigned addr,
                                                    input int unsigned word);
  import "DPI-C" function int unsigned dor_iss_dpi_mem_read(input int unsigned addr);
  import "DPI-C" function void dor_iss_dpi_reset();
  import "DPI-C" function void dor_iss_dpi_push_dev(input int unsigned value);
  import "DPI-C" function void dor_iss_dpi_set_irq(input int unsigned id);
  import "DPI-C" function void dor_iss_dpi_set_load_fault();
  import "DPI-C" function void dor_iss_dpi_step(input int unsigned tag,
                                                output int unsigned words[RecWords]);
  import "DPI-C" function int dor_iss_dpi_commit(input int unsigned tag);
  import "DPI-C" function int dor_iss_dpi_rollback();
  import "DPI-C" function int dor_iss_dpi_pending();
  import "DPI-C" function int unsigned dor_iss_dpi_reg(input int index);
  import "DPI-C" function int unsigned dor_iss_dpi_pc();

  function automatic int unsigned rec_cls(rec_t rec);
    return (rec[RecFlags] >> 12) & 4'hF;
  endfunction

  function automatic int unsigned rec_rd(rec_t rec);
    return (rec[RecFlags] >> 16) & 5'h1F;
  endfunction

  function automatic bit rec_flag(rec_t rec, int unsigned flag);
    return rec[RecFlags][flag];
  endfunction

endpackage
