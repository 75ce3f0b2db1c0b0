// Physical memory protection check of one naturally aligned access of up to four bytes
// We match the word address against all eight regions in parallel and let the lowest-numbered
// match decide. M mode is bound only by locked regions, and U mode is refused where nothing
// matches. An access of four bytes or less never straddles a four-byte granule, so the word
// address alone decides the match.
`include "dor_assert.svh"

module dor_pmp (
  input  dor_pkg::word_t                                                      addr_i,
  input  dor_core_pipe_pkg::access_e                                          access_i,
  input  dor_pkg::priv_e                                                      priv_i,
  input  logic                       [dor_pkg::NumPmp-1:0][              7:0] pmpcfg_i,
  input  logic                       [dor_pkg::NumPmp-1:0][dor_pkg::XLEN-1:0] pmpaddr_i,
  output logic                                                                allow_o
);

  import dor_pkg::*;
  import dor_core_pipe_pkg::*;

  logic [XLEN-1:0] word_addr;
  logic [NumPmp-1:0] match;
  logic [NumPmp-1:0] permit;
  logic [NumPmp-1:0][XLEN-1:0] napot_mask;

  // Granule address in the same units as pmpaddr
  assign word_addr = {2'b00, addr_i[XLEN-1:2]};

  always_comb begin
    for (int i = 0; i < NumPmp; i++) begin
      pmp_mode_e mode;
      logic [XLEN-1:0] lower;
      logic locked;
      logic perm_bit;

      mode = pmp_mode_e'(pmpcfg_i[i][PmpModeLsb+:2]);
      lower = (i == 0) ? '0 : pmpaddr_i[(i==0)?0 : i-1];
      locked = pmpcfg_i[i][PmpLockBit];

      // Trailing ones of pmpaddr plus the first zero are don't-care bits
      napot_mask[i] = pmpaddr_i[i] ^ (pmpaddr_i[i] + 1'b1);

      unique case (mode)
        PMP_TOR:   match[i] = (word_addr >= lower) && (word_addr < pmpaddr_i[i]);
        PMP_NA4:   match[i] = (word_addr == pmpaddr_i[i]);
        PMP_NAPOT: match[i] = ((word_addr | napot_mask[i]) == (pmpaddr_i[i] | napot_mask[i]));
        default:   match[i] = 1'b0;
      endcase

      unique case (access_i)
        ACCESS_LOAD:  perm_bit = pmpcfg_i[i][PmpReadBit];
        ACCESS_STORE: perm_bit = pmpcfg_i[i][PmpWriteBit];
        default:      perm_bit = pmpcfg_i[i][PmpExecBit];
      endcase
      permit[i] = ((priv_i == PRIV_M) && !locked) || perm_bit;
    end
  end

  // Lowest-numbered match wins
  always_comb begin
    allow_o = (priv_i == PRIV_M);
    for (int i = NumPmp - 1; i >= 0; i--) begin
      if (match[i]) begin
        allow_o = permit[i];
      end
    end
  end

  // No clock here, so the checks are immediate assertions, skipped while an input is unknown
`ifndef SYNTHESIS
  logic inputs_known;
  logic [NumPmp-1:0] locked_regions;

  assign inputs_known = !$isunknown({addr_i, access_i, priv_i, pmpcfg_i, pmpaddr_i});

  always_comb begin
    for (int i = 0; i < NumPmp; i++) begin
      locked_regions[i] = pmpcfg_i[i][PmpLockBit];
    end
  end

  always_comb begin
    if (inputs_known) begin
      assert (!$isunknown(allow_o))
      else $error("%m: verdict unknown");
      assert (!((pmpcfg_i == '0) && (priv_i == PRIV_M) && !allow_o))
      else $error("%m: M mode refused with every region off");
      assert (!((pmpcfg_i == '0) && (priv_i != PRIV_M) && allow_o))
      else $error("%m: U mode allowed with every region off");
      assert (!((match == '0) && (allow_o != (priv_i == PRIV_M))))
      else $error("%m: an access that matches no region is not decided by the mode");
      assert (!((priv_i == PRIV_M) && (locked_regions == '0) && !allow_o))
      else $error("%m: M mode refused without a locked region");
    end
  end
`endif

endmodule
