// Physical memory protection check of one naturally aligned access of up to four bytes
// We match the word address against all eight regions in parallel and let the lowest-numbered
// match decide. M mode is bound only by locked regions, and U mode is refused where nothing
// matches. An access of four bytes or less never straddles a four-byte granule, so the word
// address alone decides the match.
`include "dor_assert.svh"

module dor_pmp (
  // for the assertions only
  input  logic                                                                clk_i,
  input  logic                                                                rst_ni,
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

  // Reference verdict, skipped while an input is unknown
`ifndef SYNTHESIS
  // A NAPOT region can span all 2^34 bytes, so the bounds take one more bit than pmpaddr shifted
  localparam int unsigned BoundW = XLEN + 3;
  localparam int unsigned GranuleBytes = 4;

  logic inputs_known;
  logic [NumPmp-1:0] region_hit;
  logic first_found;
  logic first_locked;
  logic first_permits;
  logic permission_binds;

  assign inputs_known = !$isunknown({addr_i, access_i, priv_i, pmpcfg_i, pmpaddr_i});

  // Bounds of each region in bytes
  always_comb begin
    region_hit = '0;
    for (int i = 0; i < NumPmp; i++) begin
      logic [BoundW-1:0] base;
      logic [BoundW-1:0] top;
      logic [BoundW-1:0] napot_size;

      napot_size = BoundW'({pmpaddr_i[i] ^ (pmpaddr_i[i] + 1'b1), 2'b11}) + 1'b1;
      base = '0;
      top = '0;
      unique case (pmp_mode_e'(pmpcfg_i[i][PmpModeLsb+:2]))
        PMP_TOR: begin
          base = (i == 0) ? '0 : BoundW'({pmpaddr_i[(i==0)?0 : i-1], 2'b00});
          top  = BoundW'({pmpaddr_i[i], 2'b00});
        end
        PMP_NA4: begin
          base = BoundW'({pmpaddr_i[i], 2'b00});
          top  = base + BoundW'(GranuleBytes);
        end
        PMP_NAPOT: begin
          base = BoundW'({pmpaddr_i[i], 2'b00}) & ~(napot_size - 1'b1);
          top  = base + napot_size;
        end
        default: ;
      endcase
      region_hit[i] = (BoundW'(addr_i) >= base) && (BoundW'(addr_i) < top);
    end
  end

  // The lowest-numbered hit
  always_comb begin
    first_found   = 1'b0;
    first_locked  = 1'b0;
    first_permits = 1'b0;
    for (int i = NumPmp - 1; i >= 0; i--) begin
      if (region_hit[i]) begin
        first_found  = 1'b1;
        first_locked = pmpcfg_i[i][PmpLockBit];
        unique case (access_i)
          ACCESS_LOAD:  first_permits = pmpcfg_i[i][PmpReadBit];
          ACCESS_STORE: first_permits = pmpcfg_i[i][PmpWriteBit];
          default:      first_permits = pmpcfg_i[i][PmpExecBit];
        endcase
      end
    end
  end

  assign permission_binds = first_found && ((priv_i != PRIV_M) || first_locked);

  `DOR_ASSERT(VerdictKnown, inputs_known |-> !$isunknown(allow_o))
  `DOR_ASSERT(UnmatchedByMode, inputs_known && !first_found |-> allow_o == (priv_i == PRIV_M))
  `DOR_ASSERT(MatchedByPermission, inputs_known && permission_binds |-> allow_o == first_permits)
  `DOR_ASSERT(MachineUnlockedPasses,
              inputs_known && (priv_i == PRIV_M) && !first_locked |-> allow_o)
`endif

endmodule
