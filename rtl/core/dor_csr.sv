// Machine-mode CSRs, trap entry and mret
// We hold the architectural CSR state of the core and apply at most one change per cycle: a
// restore, a trap or interrupt entry, an mret or a CSR write from the retiring instruction. The
// counter CSRs other than minstret live in the timer block, so here we only tell the pipeline
// which word to load for them; writes to mcycle are ignored.
`include "dor_assert.svh"

module dor_csr (
  input  logic                                                  clk_i,
  input  logic                                                  rst_ni,
  // read and legality check in EX
  input  logic                [dor_core_pipe_pkg::CsrAddrW-1:0] addr_i,
  input  logic                                                  access_write_i,
  output logic                                                  legal_o,
  output dor_pkg::word_t                                        rdata_o,
  output logic                                                  counter_o,
  output dor_pkg::word_t                                        counter_addr_o,
  // changes at retire
  input  logic                                                  write_i,
  input  logic                [dor_core_pipe_pkg::CsrAddrW-1:0] waddr_i,
  input  dor_pkg::word_t                                        wdata_i,
  input  logic                                                  trap_i,
  input  dor_pkg::word_t                                        trap_cause_i,
  input  dor_pkg::word_t                                        trap_tval_i,
  input  dor_pkg::word_t                                        trap_epc_i,
  input  logic                                                  mret_i,
  input  logic                                                  instret_i,
  input  logic                                                  restore_i,
  input  dor_pkg::csr_state_t                                   restore_csr_i,
  // trap vector of a cause
  input  dor_pkg::word_t                                        vector_cause_i,
  output dor_pkg::word_t                                        vector_o,
  output dor_pkg::csr_state_t                                   csr_o
);

  import dor_pkg::*;
  import dor_core_pipe_pkg::*;

  localparam int unsigned PrivLsb = 8;
  localparam int unsigned ReadOnlyLsb = 10;
  localparam logic [1:0] ReadOnly = 2'b11;
  localparam int unsigned HalfW = 32;
  localparam int unsigned MtvecModeBit = 0;
  localparam int unsigned MtvecResvBit = 1;

  csr_state_t state_q;
  csr_state_t state_d;

  logic exists;
  logic user_ok;
  logic [NumPmp-1:0] addr_locked;
  logic [2:0] pmp_index;
  logic cfg_high;

  assign pmp_index = addr_i[2:0];
  assign cfg_high  = addr_i[0];

  // Address decode
  always_comb begin
    exists         = 1'b1;
    rdata_o        = '0;
    counter_o      = 1'b0;
    counter_addr_o = CntCycleLoAddr;
    unique case (addr_i)
      CsrMstatus: begin
        rdata_o[MstatusMieBit]    = state_q.mstatus_mie;
        rdata_o[MstatusMpieBit]   = state_q.mstatus_mpie;
        rdata_o[MstatusMppLsb+:2] = state_q.mstatus_mpp;
        rdata_o[MstatusMprvBit]   = state_q.mstatus_mprv;
      end
      CsrMisa:                   rdata_o = MisaValue;
      CsrMie:                    rdata_o[MieMeieBit] = state_q.mie_meie;
      CsrMtvec:                  rdata_o = state_q.mtvec;
      CsrMcounteren:             rdata_o[McounterenW-1:0] = state_q.mcounteren;
      CsrMscratch:               rdata_o = state_q.mscratch;
      CsrMepc:                   rdata_o = state_q.mepc;
      CsrMcause:                 rdata_o = state_q.mcause;
      CsrMtval:                  rdata_o = state_q.mtval;
      CsrPmpcfg0:                rdata_o = state_q.pmpcfg[PmpCfgPerCsr-1:0];
      CsrPmpcfg1:                rdata_o = state_q.pmpcfg[NumPmp-1:PmpCfgPerCsr];
      CsrMinstret, CsrInstret:   rdata_o = state_q.minstret[HalfW-1:0];
      CsrMinstreth, CsrInstreth: rdata_o = state_q.minstret[2*HalfW-1:HalfW];
      CsrMcycle, CsrCycle: begin
        counter_o      = 1'b1;
        counter_addr_o = CntCycleLoAddr;
      end
      CsrMcycleh, CsrCycleh: begin
        counter_o      = 1'b1;
        counter_addr_o = CntCycleHiAddr;
      end
      CsrTime: begin
        counter_o      = 1'b1;
        counter_addr_o = CntTimeLoAddr;
      end
      CsrTimeh: begin
        counter_o      = 1'b1;
        counter_addr_o = CntTimeHiAddr;
      end
      default: begin
        if ((addr_i >= CsrPmpaddr0) && (addr_i < CsrPmpaddr0 + CsrAddrW'(NumPmp))) begin
          rdata_o = state_q.pmpaddr[pmp_index];
        end else if ((addr_i >= CsrMvendorid) && (addr_i <= CsrMhartid)) begin
          rdata_o = '0;
        end else begin
          exists = 1'b0;
        end
      end
    endcase
  end

  // U mode reaches only the counters that mcounteren opens
  always_comb begin
    user_ok = 1'b1;
    if ((addr_i[CsrAddrW-1:5] == CsrCycle[CsrAddrW-1:5]) ||
        (addr_i[CsrAddrW-1:5] == CsrCycleh[CsrAddrW-1:5])) begin
      user_ok = (addr_i[4:0] < 5'(McounterenW)) && state_q.mcounteren[addr_i[1:0]];
    end
  end

  assign legal_o = exists &&
                   (addr_i[PrivLsb+:2] <= state_q.priv) &&
                   ((state_q.priv == PRIV_M) || user_ok) &&
                   !(access_write_i && (addr_i[ReadOnlyLsb+:2] == ReadOnly));

  // pmpaddr i is frozen by its own lock or by a locked TOR region above it
  always_comb begin
    for (int i = 0; i < NumPmp; i++) begin
      addr_locked[i] = state_q.pmpcfg[i][PmpLockBit];
      if (i + 1 < NumPmp) begin
        addr_locked[i] = addr_locked[i] ||
                         (state_q.pmpcfg[(i + 1 < NumPmp) ? i + 1 : i][PmpLockBit] &&
                          (pmp_mode_e'(state_q.pmpcfg[(i + 1 < NumPmp) ? i + 1 : i][PmpModeLsb+:2])
                           == PMP_TOR));
      end
    end
  end

  // Trap vector
  always_comb begin
    vector_o = {state_q.mtvec[XLEN-1:2], 2'b00};
    if (vector_cause_i[XLEN-1] && state_q.mtvec[MtvecModeBit]) begin
      vector_o = vector_o + {vector_cause_i[XLEN-3:0], 2'b00};
    end
  end

  // Next state
  always_comb begin
    state_d = state_q;

    if (instret_i) begin
      state_d.minstret = state_q.minstret + 1'b1;
    end

    if (restore_i) begin
      state_d = restore_csr_i;
    end else if (trap_i) begin
      state_d.mepc         = trap_epc_i;
      state_d.mcause       = trap_cause_i;
      state_d.mtval        = trap_tval_i;
      state_d.mstatus_mpie = state_q.mstatus_mie;
      state_d.mstatus_mie  = 1'b0;
      state_d.mstatus_mpp  = state_q.priv;
      state_d.priv         = PRIV_M;
    end else if (mret_i) begin
      state_d.priv         = state_q.mstatus_mpp;
      state_d.mstatus_mie  = state_q.mstatus_mpie;
      state_d.mstatus_mpie = 1'b1;
      state_d.mstatus_mpp  = PRIV_U;
      if (state_q.mstatus_mpp != PRIV_M) begin
        state_d.mstatus_mprv = 1'b0;
      end
    end else if (write_i) begin
      unique case (waddr_i)
        CsrMstatus: begin
          state_d.mstatus_mie  = wdata_i[MstatusMieBit];
          state_d.mstatus_mpie = wdata_i[MstatusMpieBit];
          state_d.mstatus_mpp  = (wdata_i[MstatusMppLsb+:2] == PRIV_M) ? PRIV_M : PRIV_U;
          state_d.mstatus_mprv = wdata_i[MstatusMprvBit];
        end
        CsrMie:        state_d.mie_meie = wdata_i[MieMeieBit];
        CsrMtvec: begin
          state_d.mtvec               = wdata_i;
          state_d.mtvec[MtvecResvBit] = 1'b0;
        end
        CsrMcounteren: state_d.mcounteren = wdata_i[McounterenW-1:0];
        CsrMscratch:   state_d.mscratch = wdata_i;
        CsrMepc:       state_d.mepc = {wdata_i[XLEN-1:1], 1'b0};
        CsrMcause:     state_d.mcause = wdata_i;
        CsrMtval:      state_d.mtval = wdata_i;
        CsrPmpcfg0, CsrPmpcfg1: begin
          for (int i = 0; i < PmpCfgPerCsr; i++) begin
            if (!state_q.pmpcfg[(cfg_high?PmpCfgPerCsr : 0)+i][PmpLockBit]) begin
              state_d.pmpcfg[(cfg_high?PmpCfgPerCsr : 0)+i] = wdata_i[8*i+:8] & PmpCfgMask;
            end
          end
        end
        CsrMinstret:   state_d.minstret[HalfW-1:0] = wdata_i;
        CsrMinstreth:  state_d.minstret[2*HalfW-1:HalfW] = wdata_i;
        default: begin
          if ((waddr_i >= CsrPmpaddr0) && (waddr_i < CsrPmpaddr0 + CsrAddrW'(NumPmp)) &&
              !addr_locked[waddr_i[2:0]]) begin
            state_d.pmpaddr[waddr_i[2:0]] = wdata_i;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= '0;
      state_q.priv <= PRIV_M;
    end else begin
      state_q <= state_d;
    end
  end

  assign csr_o = state_q;

  `DOR_ASSERT(OneChangePerCycle, $onehot0({trap_i, mret_i, write_i}) || restore_i)
  `DOR_ASSERT(PrivLegal, (state_q.priv == PRIV_M) || (state_q.priv == PRIV_U))
  `DOR_ASSERT(MppLegal, (state_q.mstatus_mpp == PRIV_M) || (state_q.mstatus_mpp == PRIV_U))

endmodule
