// Types and functions shared by the lockstep comparator and the recovery unit
package dor_recovery_pkg;

  import dor_pkg::*;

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

  function automatic logic [CsrWords-1:0] csr_parity(csr_state_t csr);
    logic [ CsrPadW-1:0] padded;
    logic [CsrWords-1:0] parity;
    padded = csr_pad(csr);
    for (int w = 0; w < CsrWords; w++) begin
      parity[w] = ^padded[w*XLEN+:XLEN];
    end
    return parity;
  endfunction

  // Serializing bundles carry new CSR state into the verified copy
  function automatic logic is_entry(insn_class_e cls);
    return (cls == CLS_TRAP) || (cls == CLS_IRQ);
  endfunction

endpackage
