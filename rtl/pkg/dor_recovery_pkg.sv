// Types and functions shared by the lockstep comparator and the recovery unit
package dor_recovery_pkg;

  import dor_pkg::*;
  import dor_mem_pkg::DataColumn;

  // Checkpoint layout: x1..x31, then the PC with its tag, then the CSR words
  localparam int unsigned NumCkptRegs = NumRegs - 1;
  localparam int unsigned CsrBits = $bits(csr_state_t);
  localparam int unsigned CsrWords = (CsrBits + XLEN - 1) / XLEN;
  localparam int unsigned CsrPadW = CsrWords * XLEN;
  localparam int unsigned EntryPc = NumCkptRegs;
  localparam int unsigned EntryCsr0 = EntryPc + 1;
  localparam int unsigned NumEntries = EntryCsr0 + CsrWords;
  localparam int unsigned EntryIdxW = $clog2(NumEntries);

  // Cores run this many cycles apart
  localparam int unsigned Stagger = 2;

  // Injection: bit 5 of the bit index picks the verified copy, bits 4:0 the bit
  localparam int unsigned InjCopyBit = 5;

  // ERR_VCOPY_PARITY detail: the walker gives the bare entry, a ready commit this bit and the
  // lowest bad entry, the retry's restore check this bit and the flagged tag, and a hold flag
  // found set with no bad entry seen gives this value alone
  localparam word_t VcopyDetailCommit = 32'h0001_0000;
  localparam word_t VcopyDetailRetry = 32'h0002_0000;
  localparam word_t VcopyDetailFlag = 32'h0004_0000;
  // A copy found bad in the cycle after a reload or after the checker's restore
  localparam word_t VcopyDetailRestore = 32'h0008_0000;

  // ERR_CKPT_WALK detail: a corrected entry, or an entry that cannot be corrected
  localparam word_t WalkDetailCorrected = 32'h0001_0000;
  localparam word_t WalkDetailLost = 32'h0002_0000;

  // ERR_CKPT_RESTORE detail for a repair still pending at the end of the wait
  localparam word_t RestoreDetailRepair = 32'h0004_0000;

  // a is older than b, for tags that are less than half the tag space apart
  function automatic logic tag_older(tag_t a, tag_t b);
    tag_t diff;
    diff = b - a;
    return (diff != '0) && !diff[TagW-1];
  endfunction

  function automatic logic tag_at_or_after(tag_t a, tag_t b);
    return !tag_older(a, b);
  endfunction

  function automatic logic [CsrPadW-1:0] csr_pad(csr_state_t csr);
    return CsrPadW'(csr);
  endfunction

  // Checkpoint entry code: a (49,42) Hsiao code. Registers take the low 34 columns and CSR
  // words the low 32, which are the TCM's, so a CSR word is a TCM codeword. Every column has
  // odd weight, so the XOR of a whole entry equals the XOR of its syndrome.
  localparam int unsigned EntryW = XLEN + TagW;
  localparam int unsigned EntryCheckW = 7;

  typedef logic [EntryCheckW-1:0] entry_check_t;

  typedef struct packed {
    entry_check_t      check;
    logic [EntryW-1:0] data;
  } entry_t;

  // Columns 32 to 34 are the weight-3 codes the TCM leaves free, 35 to 41 weight-5 codes
  // verilog_format: off
  localparam entry_check_t [EntryW-1:XLEN] EntryColumnHigh = '{
    7'h4f, 7'h3e, 7'h3d, 7'h3b, 7'h37, 7'h2f, 7'h1f,
    7'h70, 7'h0b, 7'h07
  };
  // verilog_format: on

  function automatic entry_check_t entry_column(int unsigned bit_index);
    return (bit_index < XLEN) ? DataColumn[bit_index] : EntryColumnHigh[bit_index];
  endfunction

  function automatic entry_check_t entry_encode(logic [EntryW-1:0] data);
    entry_check_t check;
    check = '0;
    for (int unsigned j = 0; j < EntryW; j++) begin
      if (data[j]) begin
        check ^= entry_column(j);
      end
    end
    return check;
  endfunction

  function automatic entry_check_t entry_syndrome(entry_t entry);
    return entry.check ^ entry_encode(entry.data);
  endfunction

  // Bit named by a single-error syndrome: data bits first, then the check bits
  typedef struct packed {
    logic              single;
    logic              uncorrectable;
    logic [EntryW-1:0] data_flip;
    entry_check_t      check_flip;
  } entry_fix_t;

  function automatic entry_fix_t entry_locate(entry_check_t syndrome);
    entry_fix_t fix;
    fix = '0;
    for (int unsigned j = 0; j < EntryW; j++) begin
      fix.data_flip[j] = (syndrome == entry_column(j));
    end
    for (int unsigned c = 0; c < EntryCheckW; c++) begin
      fix.check_flip[c] = (syndrome == entry_check_t'(1 << c));
    end
    fix.single = (|fix.data_flip) || (|fix.check_flip);
    fix.uncorrectable = (|syndrome) && !fix.single;
    return fix;
  endfunction

  // The walker's finding in an entry that the whole-entry XOR misses
  function automatic logic entry_even_error(entry_check_t syndrome);
    return (|syndrome) && !(^syndrome);
  endfunction

  // Serializing bundles carry new CSR state into the verified copy
  function automatic logic is_entry(insn_class_e cls);
    return (cls == CLS_TRAP) || (cls == CLS_IRQ);
  endfunction

endpackage
