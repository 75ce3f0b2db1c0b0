// Verified copy and epoch checkpoint
`include "dor_assert.svh"

// We keep two parity-protected copies of the architectural state. The verified copy
// follows every verified retire bundle and feeds a retry; the epoch checkpoint takes the
// whole verified copy at each commit and feeds a rollback. A background walker checks
// one entry of each copy per cycle, and a restore checks the whole source the cycle before.
// The whole verified copy is also checked every cycle: a bad copy holds the commit, and once
// it has held one, or the walker or a retry has found it bad, the hold stays until the reload.
module dor_checkpoint
  import dor_pkg::*;
  import dor_recovery_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  retire_t    vret_i,
  input  csr_state_t csr_i,
  input  tag_event_t commit_i,
  input  logic       commit_ready_i,
  output logic       vcopy_ok_o,

  input  logic     src_ckpt_i,
  input  logic     restore_valid_i,
  input  logic     reload_i,
  output restore_t restore_o,
  output logic     src_bad_o,
  output tag_t     ckpt_tag_o,

  input ckpt_inj_t inj_i,

  input  logic       retry_found_i,
  input  logic       rollback_active_i,
  output logic       vcopy_bad_o,
  output err_event_t vcopy_err_o,
  output err_event_t walk_err_o,
  output logic       close_req_o
);

  localparam int unsigned RegIdxW = $clog2(NumCkptRegs);
  localparam int unsigned RegBitW = $clog2(RWordW);

  typedef struct packed {
    logic [NumCkptRegs-1:0][RWordW-1:0] regs;
    logic [NumCkptRegs-1:0]             regs_par;
    word_t                              pc;
    tag_t                               tag;       // first tag after this state
    logic                               pc_par;
    logic [CsrPadW-1:0]                 csr;
    logic [CsrWords-1:0]                csr_par;
  } copy_t;

  copy_t vcopy_q;
  copy_t vcopy_d;
  copy_t ckpt_q;
  copy_t ckpt_d;

  // Reset state: registers zero, the reset vector, machine mode
  function automatic copy_t reset_copy();
    copy_t copy;
    csr_state_t csr;
    copy = '0;
    csr = '0;
    csr.priv = PRIV_M;
    csr.mstatus_mpp = PRIV_M;
    copy.pc = ResetVector;
    copy.pc_par = ^{ResetVector, tag_t'(0)};
    copy.csr = csr_pad(csr);
    copy.csr_par = csr_parity(csr);
    return copy;
  endfunction

  function automatic logic entry_bad(copy_t copy, logic [EntryIdxW-1:0] index);
    logic bad;
    bad = 1'b0;
    if (32'(index) < NumCkptRegs) begin
      bad = ^{copy.regs[index[RegIdxW-1:0]], copy.regs_par[index[RegIdxW-1:0]]};
    end else if (32'(index) == EntryPc) begin
      bad = ^{copy.pc, copy.tag, copy.pc_par};
    end else if (32'(index) < NumEntries) begin
      for (int w = 0; w < CsrWords; w++) begin
        if (32'(index) == EntryCsr0 + w) begin
          bad = ^{copy.csr[w*XLEN+:XLEN], copy.csr_par[w]};
        end
      end
    end
    return bad;
  endfunction

  function automatic logic [NumEntries-1:0] entries_bad(copy_t copy);
    logic [NumEntries-1:0] bad;
    for (int r = 0; r < NumCkptRegs; r++) begin
      bad[r] = ^{copy.regs[r], copy.regs_par[r]};
    end
    bad[EntryPc] = ^{copy.pc, copy.tag, copy.pc_par};
    for (int w = 0; w < CsrWords; w++) begin
      bad[EntryCsr0+w] = ^{copy.csr[w*XLEN+:XLEN], copy.csr_par[w]};
    end
    return bad;
  endfunction

  function automatic logic copy_bad(copy_t copy);
    return |entries_bad(copy);
  endfunction

  // Planted flip of one stored bit
  function automatic copy_t flip(copy_t copy, logic [5:0] entry, logic [4:0] bit_index);
    copy_t result;
    logic [RegIdxW-1:0] reg_index;
    result = copy;
    reg_index = entry[RegIdxW-1:0];
    if (32'(entry) < NumCkptRegs) begin
      result.regs[reg_index][RegBitW'(bit_index)] = !copy.regs[reg_index][RegBitW'(bit_index)];
    end else if (32'(entry) == EntryPc) begin
      result.pc[bit_index] = !copy.pc[bit_index];
    end else if (32'(entry) < NumEntries) begin
      for (int w = 0; w < CsrWords; w++) begin
        if (32'(entry) == EntryCsr0 + w) begin
          result.csr[w*XLEN+32'(bit_index)] = !copy.csr[w*XLEN+32'(bit_index)];
        end
      end
    end
    return result;
  endfunction

  // Verified copy update
  copy_t vcopy_next;
  logic vinj;
  logic cinj;
  csr_state_t csr_next;
  csr_state_t csr_held;
  logic [CsrPadW-1:0] csr_delta;

  assign vinj = inj_i.valid && inj_i.bit_index[InjCopyBit];
  assign cinj = inj_i.valid && !inj_i.bit_index[InjCopyBit];
  assign csr_held = csr_state_t'(vcopy_q.csr[CsrBits-1:0]);

  always_comb begin
    vcopy_next = vcopy_q;
    csr_next   = csr_held;
    csr_delta  = '0;

    if (reload_i) begin
      vcopy_next = ckpt_q;
    end else if (vret_i.valid) begin
      if (vret_i.rd_we && (vret_i.rd != '0)) begin
        vcopy_next.regs[vret_i.rd-reg_addr_t'(1)] = vret_i.wdata;
        vcopy_next.regs_par[vret_i.rd-reg_addr_t'(1)] = ^vret_i.wdata;
      end
      vcopy_next.pc = vret_i.npc;
      vcopy_next.tag = vret_i.tag + tag_t'(1);
      vcopy_next.pc_par = ^{vret_i.npc, vret_i.tag + tag_t'(1)};

      // CSRs change only at serializing bundles; the count follows every other one. A count
      // step updates each word's parity by the bits that changed, so an upset already in the
      // copy keeps its bad parity until the walker finds it.
      if (vret_i.serial) begin
        csr_next = csr_i;
        vcopy_next.csr = csr_pad(csr_next);
        vcopy_next.csr_par = csr_parity(csr_next);
      end else if (!is_entry(vret_i.cls)) begin
        csr_next.minstret = csr_held.minstret + 64'(1);
        vcopy_next.csr = csr_pad(csr_next);
        csr_delta = vcopy_q.csr ^ vcopy_next.csr;
        for (int w = 0; w < CsrWords; w++) begin
          vcopy_next.csr_par[w] = vcopy_q.csr_par[w] ^ (^csr_delta[w*XLEN+:XLEN]);
        end
      end
    end
  end

  // A planted flip models an upset of the stored copy, so a commit in the same cycle takes
  // the value without it
  always_comb begin
    vcopy_d = vcopy_next;
    if (vinj) begin
      vcopy_d = flip(vcopy_next, inj_i.entry, inj_i.bit_index[4:0]);
    end
  end

  // Epoch checkpoint takes the verified copy as of the commit tag
  logic commit_now;
  logic commit_late;

  assign commit_now  = commit_i.valid && vret_i.valid && (vret_i.tag == commit_i.tag);
  assign commit_late = commit_i.valid && !commit_now;

  always_comb begin
    ckpt_d = ckpt_q;
    if (commit_now) begin
      ckpt_d = vcopy_next;
    end else if (commit_late) begin
      ckpt_d = vcopy_q;
    end
    if (cinj) begin
      ckpt_d = flip(ckpt_d, inj_i.entry, inj_i.bit_index[4:0]);
    end
  end

  // Whole-copy checks. The restore registers the one of its source.
  logic [NumEntries-1:0] vcopy_entries_bad;
  logic vcopy_bad_now;
  logic ckpt_bad_now;
  logic src_bad_q;

  assign vcopy_entries_bad = entries_bad(vcopy_q);
  assign vcopy_bad_now = |vcopy_entries_bad;
  assign ckpt_bad_now = copy_bad(ckpt_q);

  copy_t restore_src;

  assign restore_src     = src_ckpt_i ? ckpt_q : vcopy_q;
  assign restore_o.valid = restore_valid_i;
  assign restore_o.regs  = restore_src.regs;
  assign restore_o.csr   = csr_state_t'(restore_src.csr[CsrBits-1:0]);
  assign restore_o.pc    = restore_src.pc;
  assign restore_o.tag   = restore_src.tag;

  // Walker
  logic [EntryIdxW-1:0] walk_q;
  logic vwalk_bad;
  logic cwalk_bad;
  logic close_q;
  word_t walk_detail_q;
  logic walk_parity_q;

  assign vwalk_bad = entry_bad(vcopy_q, walk_q);
  assign cwalk_bad = entry_bad(ckpt_q, walk_q);

  // Bad verified copy. The flag holds the commit until the reload, because a commit taken after
  // the bad entry is written again would capture a copy younger than its epoch. The report
  // follows the flag rather than what set it, so an upset of the flag itself is reported and
  // rolled back too. The retry's restore check reports on its own and only sets the flag.
  // Nothing is reported while a rollback runs, since its reload repairs the copy anyway and a
  // second rollback-class event would turn it into a core reset. A flag that the rollback has
  // not cleared is reported once it ends.
  logic vcopy_bad_q;
  logic reported_q;
  logic found_q;
  logic found_commit_q;
  logic [EntryIdxW-1:0] found_entry_q;
  logic found_parity_q;
  logic found_walk;
  logic found_commit;
  logic found_new;
  logic report_kept;
  logic [EntryIdxW-1:0] first_bad;

  assign found_walk = vwalk_bad && !reload_i;
  assign found_commit = vcopy_bad_now && commit_ready_i && !reload_i;
  assign found_new = (found_walk || found_commit) && !vcopy_bad_q && !retry_found_i;

  always_comb begin
    first_bad = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (vcopy_entries_bad[e]) begin
        first_bad = EntryIdxW'(e);
      end
    end
  end

  always_comb begin
    vcopy_err_o.valid  = vcopy_bad_q && !reported_q && !rollback_active_i;
    vcopy_err_o.detail = VcopyDetailFlag;
    vcopy_err_o.parity = err_parity(VcopyDetailFlag);
    if (found_q) begin
      vcopy_err_o.detail = (found_commit_q ? VcopyDetailCommit : '0) | word_t'(found_entry_q);
      vcopy_err_o.parity = found_parity_q;
    end
  end

  // An upset of reported_q alone clears in the next cycle
  assign report_kept = vcopy_bad_q && (reported_q || vcopy_err_o.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vcopy_q <= reset_copy();
      ckpt_q <= reset_copy();
      vcopy_bad_q <= 1'b0;
      reported_q <= 1'b0;
      found_q <= 1'b0;
      found_commit_q <= 1'b0;
      found_entry_q <= '0;
      found_parity_q <= 1'b0;
      walk_q <= '0;
      close_q <= 1'b0;
      walk_detail_q <= '0;
      walk_parity_q <= 1'b0;
    end else begin
      vcopy_q <= vcopy_d;
      ckpt_q  <= ckpt_d;

      if (32'(walk_q) == NumEntries - 1) begin
        walk_q <= '0;
      end else begin
        walk_q <= walk_q + EntryIdxW'(1);
      end

      // a reloaded verified copy is checked again by the walker before it is used
      if (reload_i) begin
        vcopy_bad_q <= 1'b0;
      end else if (found_walk || found_commit || retry_found_i) begin
        vcopy_bad_q <= 1'b1;
      end
      reported_q <= !reload_i && (retry_found_i || report_kept);
      if (reload_i) begin
        found_q <= 1'b0;
      end else if (found_new) begin
        found_q <= 1'b1;
        found_commit_q <= found_commit;
        found_entry_q <= found_commit ? first_bad : walk_q;
        found_parity_q <= err_parity(
            found_commit ? VcopyDetailCommit | word_t'(first_bad) : word_t'(walk_q)
        );
      end

      walk_detail_q <= word_t'(walk_q);
      walk_parity_q <= err_parity(word_t'(walk_q));

      if (commit_i.valid) begin
        close_q <= 1'b0;
      end else if (cwalk_bad) begin
        close_q <= 1'b1;
      end
    end
  end

  // The restore's source check and the walker's report valid bit decide a recovery or a
  // reset on their own, so they are triplicated. The walker index only picks the next entry
  // to check, and an upset of it skips or repeats one entry of the walk.
  logic walk_valid;

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_src_bad (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (src_ckpt_i ? ckpt_bad_now : vcopy_bad_now),
    .q_o   (src_bad_q)
  );

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_walk_valid (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (cwalk_bad),
    .q_o   (walk_valid)
  );

  logic unused;
  assign unused = ^{vret_i.pc, vret_i.store, vret_i.dev_read, vret_i.cause, vret_i.tval,
                    vret_i.irq_id, vret_i.res_err, restore_src.regs_par, restore_src.pc_par,
                    restore_src.csr[CsrPadW-1:CsrBits], restore_src.csr_par};

  assign vcopy_ok_o = !vcopy_bad_q && !vcopy_bad_now;
  assign vcopy_bad_o = vcopy_bad_q;
  assign src_bad_o = src_bad_q;
  assign ckpt_tag_o = ckpt_q.tag;
  assign walk_err_o.valid = walk_valid;
  assign walk_err_o.detail = walk_detail_q;
  assign walk_err_o.parity = walk_parity_q;
  assign close_req_o = close_q;

  // The commit captures exactly the state of its last instruction
  `DOR_ASSERT(CommitAligned, commit_late |-> (vcopy_q.tag == commit_i.tag + tag_t'(1)))
  `DOR_ASSERT(CommitCopyGood, commit_i.valid |-> vcopy_ok_o)
  `DOR_ASSERT(HeldUntilReload, vcopy_bad_q && !reload_i |=> vcopy_bad_q)
  `DOR_ASSERT(OneReportPerFlag, vcopy_err_o.valid |=> !vcopy_err_o.valid)
  `DOR_COVER(CoverCommitHeld, found_commit && !vcopy_bad_q)
  `DOR_ASSERT(NoWriteWhileRestoring, restore_valid_i |-> !vret_i.valid && !commit_i.valid)
  `DOR_ASSERT_KNOWN(SrcBadKnown, src_bad_o)
  `DOR_COVER(CoverWalkerHit, cwalk_bad)

endmodule
