// Verified copy and epoch checkpoint
`include "dor_assert.svh"

// We keep two SECDED-protected copies of the architectural state. The verified copy follows
// every verified retire bundle and feeds a retry; the epoch checkpoint takes the whole verified
// copy at each commit and feeds a rollback. Check bits are only ever encoded from data that
// comes from outside the copies and are copied otherwise, so an upset that slips into the
// checkpoint with a commit arrives as a correctable error, which a repair stage writes back
// within two cycles. A walker decodes one entry of each copy per cycle to find what the
// per-entry XOR cannot see, and a bad verified copy holds the commit until the next reload.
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
  input  logic     src_settle_i,
  input  logic     restore_valid_i,
  input  logic     reload_i,
  input  logic     restoring_i,
  output restore_t restore_o,
  output logic     src_bad_o,
  output tag_t     ckpt_tag_o,
  output logic     ckpt_repairing_o,
  output logic     ckpt_lost_o,

  input ckpt_inj_t inj_i,

  input  logic       retry_found_i,
  input  logic       rollback_active_i,
  output logic       vcopy_bad_o,
  output err_event_t vcopy_err_o,
  output err_event_t walk_err_o,
  output logic       close_req_o,
  output logic       tmr_mismatch_o
);

  localparam int unsigned RegIdxW = $clog2(NumCkptRegs);
  localparam int unsigned RegBitW = $clog2(RWordW);
  localparam int unsigned CountW = 64;
  localparam int unsigned CountWords = CountW / XLEN;
  localparam int unsigned RetrySampleDelay = Stagger + 1;

  // Copy mismatches of the triplicated registers
  logic vcopy_count_mismatch;
  logic vcopy_bad_mismatch;
  logic reported_mismatch;
  logic src_bad_mismatch;
  logic ckpt_lost_mismatch;
  logic walk_valid_mismatch;

  typedef logic [NumEntries-1:0] entry_mask_t;
  typedef logic [EntryIdxW-1:0] entry_idx_t;

  typedef struct packed {
    logic [NumCkptRegs-1:0][RWordW-1:0]      regs;
    logic [NumCkptRegs-1:0][EntryCheckW-1:0] regs_check;
    word_t                                   pc;
    tag_t                                    tag;         // first tag after this state
    entry_check_t                            pc_check;
    logic [CsrPadW-1:0]                      csr;
    logic [CsrWords-1:0][EntryCheckW-1:0]    csr_check;
  } copy_t;

  // The verified copy keeps minstret in a triplicated register, so the count step may sit
  // between the copies. Its stored CSR words start above the count.
  typedef struct packed {
    logic [NumCkptRegs-1:0][RWordW-1:0]      regs;
    logic [NumCkptRegs-1:0][EntryCheckW-1:0] regs_check;
    word_t                                   pc;
    tag_t                                    tag;
    entry_check_t                            pc_check;
    logic [CsrPadW-1:CountW]                 csr;
    logic [CsrWords-1:0][EntryCheckW-1:0]    csr_check;
  } vcopy_t;

  // Reset state: registers zero, the reset vector, machine mode
  function automatic copy_t reset_copy();
    copy_t copy;
    csr_state_t csr;
    copy = '0;
    csr = '0;
    csr.priv = PRIV_M;
    csr.mstatus_mpp = PRIV_M;
    copy.pc = ResetVector;
    copy.pc_check = entry_encode({tag_t'(0), ResetVector});
    copy.csr = csr_pad(csr);
    for (int w = 0; w < CsrWords; w++) begin
      copy.csr_check[w] = entry_encode(EntryW'(copy.csr[w*XLEN+:XLEN]));
    end
    return copy;
  endfunction

  function automatic vcopy_t vcopy_store(copy_t copy);
    vcopy_t stored;
    stored.regs = copy.regs;
    stored.regs_check = copy.regs_check;
    stored.pc = copy.pc;
    stored.tag = copy.tag;
    stored.pc_check = copy.pc_check;
    stored.csr = copy.csr[CsrPadW-1:CountW];
    stored.csr_check = copy.csr_check;
    return stored;
  endfunction

  function automatic copy_t vcopy_view(vcopy_t stored, logic [CountW-1:0] count);
    copy_t copy;
    copy.regs = stored.regs;
    copy.regs_check = stored.regs_check;
    copy.pc = stored.pc;
    copy.tag = stored.tag;
    copy.pc_check = stored.pc_check;
    copy.csr = {stored.csr, count};
    copy.csr_check = stored.csr_check;
    return copy;
  endfunction

  // One entry as a codeword
  function automatic entry_t read_entry(copy_t copy, entry_idx_t index);
    entry_t entry;
    entry = '0;
    if (32'(index) < NumCkptRegs) begin
      entry.data  = EntryW'(copy.regs[index[RegIdxW-1:0]]);
      entry.check = copy.regs_check[index[RegIdxW-1:0]];
    end else if (32'(index) == EntryPc) begin
      entry.data  = {copy.tag, copy.pc};
      entry.check = copy.pc_check;
    end else begin
      for (int w = 0; w < CsrWords; w++) begin
        if (32'(index) == EntryCsr0 + w) begin
          entry.data  = EntryW'(copy.csr[w*XLEN+:XLEN]);
          entry.check = copy.csr_check[w];
        end
      end
    end
    return entry;
  endfunction

  function automatic copy_t write_entry(copy_t copy, entry_idx_t index, entry_t entry);
    copy_t result;
    result = copy;
    if (32'(index) < NumCkptRegs) begin
      for (int r = 0; r < NumCkptRegs; r++) begin
        if (32'(index) == r) begin
          result.regs[r] = entry.data[RWordW-1:0];
          result.regs_check[r] = entry.check;
        end
      end
    end else if (32'(index) == EntryPc) begin
      {result.tag, result.pc} = entry.data;
      result.pc_check = entry.check;
    end else begin
      for (int w = 0; w < CsrWords; w++) begin
        if (32'(index) == EntryCsr0 + w) begin
          result.csr[w*XLEN+:XLEN] = entry.data[XLEN-1:0];
          result.csr_check[w] = entry.check;
        end
      end
    end
    return result;
  endfunction

  // Per-entry XOR, odd for any single error
  function automatic entry_mask_t entries_odd(copy_t copy);
    entry_mask_t odd;
    for (int r = 0; r < NumCkptRegs; r++) begin
      odd[r] = ^{copy.regs[r], copy.regs_check[r]};
    end
    odd[EntryPc] = ^{copy.pc, copy.tag, copy.pc_check};
    for (int w = 0; w < CsrWords; w++) begin
      odd[EntryCsr0+w] = ^{copy.csr[w*XLEN+:XLEN], copy.csr_check[w]};
    end
    return odd;
  endfunction

  function automatic logic copy_bad(copy_t copy);
    return |entries_odd(copy);
  endfunction

  function automatic entry_mask_t entry_decode(entry_idx_t index);
    entry_mask_t decoded;
    for (int e = 0; e < NumEntries; e++) begin
      decoded[e] = 32'(index) == e;
    end
    return decoded;
  endfunction

  function automatic entry_mask_t lowest_mask(entry_mask_t mask);
    entry_mask_t first;
    logic seen;
    seen = 1'b0;
    for (int e = 0; e < NumEntries; e++) begin
      first[e] = mask[e] && !seen;
      seen = seen || mask[e];
    end
    return first;
  endfunction

  function automatic entry_idx_t lowest(entry_mask_t mask);
    entry_idx_t index;
    index = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (mask[e]) begin
        index = entry_idx_t'(e);
      end
    end
    return index;
  endfunction

  // Planted flip of one stored bit
  function automatic copy_t flip(copy_t copy, logic [5:0] entry, logic [4:0] bit_index);
    copy_t result;
    result = copy;
    if (32'(entry) < NumCkptRegs) begin
      for (int r = 0; r < NumCkptRegs; r++) begin
        if (32'(entry) == r) begin
          result.regs[r][RegBitW'(bit_index)] = !copy.regs[r][RegBitW'(bit_index)];
        end
      end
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

  vcopy_t vcopy_q;
  copy_t ckpt_q;
  copy_t ckpt_d;
  logic [CountW-1:0] count_q;
  copy_t vcopy;

  assign vcopy = vcopy_view(vcopy_q, count_q);

  // Verified copy update
  copy_t vcopy_next;
  copy_t vcopy_d;
  logic vinj;
  logic cinj;
  logic [CountW-1:0] count_step;

  assign vinj = inj_i.valid && inj_i.bit_index[InjCopyBit];
  assign cinj = inj_i.valid && !inj_i.bit_index[InjCopyBit];
  // Each bit of the count step toggles under an AND of the bits below it. Written out this way
  // synthesis builds every AND as a balanced tree instead of one carry chain through 64 bits.
  for (genvar j = 0; j < CountW; j++) begin : g_count_step
    if (j == 0) begin : g_lowest
      assign count_step[j] = !count_q[j];
    end else begin : g_upper
      assign count_step[j] = count_q[j] ^ (&count_q[j-1:0]);
    end
  end

  always_comb begin
    vcopy_next = vcopy;

    if (reload_i) begin
      vcopy_next = ckpt_q;
    end else if (vret_i.valid) begin
      if (vret_i.rd_we) begin
        for (int r = 0; r < NumCkptRegs; r++) begin
          if (32'(vret_i.rd) == r + 1) begin
            vcopy_next.regs[r] = vret_i.wdata;
            vcopy_next.regs_check[r] = entry_encode(EntryW'(vret_i.wdata));
          end
        end
      end
      vcopy_next.pc = vret_i.npc;
      vcopy_next.tag = vret_i.tag + tag_t'(1);
      vcopy_next.pc_check = entry_encode({vret_i.tag + tag_t'(1), vret_i.npc});

      // CSRs change only at serializing bundles; the count follows every other one. The count
      // words are encoded from the voted count, which a single upset cannot disturb.
      if (vret_i.serial) begin
        vcopy_next.csr = csr_pad(csr_i);
        for (int w = 0; w < CsrWords; w++) begin
          vcopy_next.csr_check[w] = entry_encode(EntryW'(vcopy_next.csr[w*XLEN+:XLEN]));
        end
      end else if (!is_entry(vret_i.cls)) begin
        vcopy_next.csr[CountW-1:0] = count_step;
        for (int w = 0; w < CountWords; w++) begin
          vcopy_next.csr_check[w] = entry_encode(EntryW'(count_step[w*XLEN+:XLEN]));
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

  dor_tmr_reg #(
    .Width     (CountW),
    .ResetValue('0)
  ) u_vcopy_count (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (vcopy_d.csr[CountW-1:0]),
    .q_o   (count_q),
    .mismatch_o(vcopy_count_mismatch)
  );

  // Repair pick
  entry_mask_t ckpt_odd;
  entry_mask_t repair_busy;
  entry_mask_t repair_candidates;
  entry_mask_t repaired_q;
  entry_mask_t repair_entry_mask;
  logic ckpt_bad_now;
  logic repair_valid_q;
  entry_idx_t repair_entry_q;
  logic repair_again_q;
  logic ckpt_repairing_q;

  assign ckpt_odd = entries_odd(ckpt_q);
  assign ckpt_bad_now = |ckpt_odd;

  // The repair entry goes by mask, since its six-bit index reaches past the last entry
  assign repair_entry_mask = entry_decode(repair_entry_q);
  assign repair_busy = repair_valid_q ? repair_entry_mask : '0;
  assign repair_candidates = ckpt_odd & ~repair_busy;

  entry_idx_t  repair_pick;
  entry_mask_t repair_pick_mask;

  assign repair_pick = lowest(repair_candidates);
  assign repair_pick_mask = lowest_mask(repair_candidates);

  // Repair write. The pick is registered, so the decoder sees an entry that has been stable
  // for a whole cycle; a decode in the cycle of an upset could settle on a wrong check bit.
  entry_t repair_word;
  entry_check_t repair_syndrome;
  entry_fix_t repair_fix;
  entry_t repair_fixed;
  logic repair_correct;
  logic repair_lost;
  logic repair_write;
  logic repair_event;

  assign repair_word = read_entry(ckpt_q, repair_entry_q);
  assign repair_syndrome = entry_syndrome(repair_word);
  assign repair_fix = entry_locate(repair_syndrome);
  assign repair_fixed.data = repair_word.data ^ repair_fix.data_flip;
  assign repair_fixed.check = repair_word.check ^ repair_fix.check_flip;

  // An entry is repaired once per checkpoint; odd again after its own write, it is lost
  assign repair_correct = repair_valid_q && repair_fix.single && !repair_again_q;
  assign repair_lost = repair_valid_q &&
                       (repair_fix.uncorrectable || (repair_fix.single && repair_again_q));
  assign repair_event = repair_correct && !restoring_i;
  assign repair_write = repair_event && !commit_i.valid;

  // Epoch checkpoint takes the verified copy as of the commit tag
  logic  commit_now;
  logic  commit_late;
  copy_t ckpt_held;

  assign commit_now  = commit_i.valid && vret_i.valid && (vret_i.tag == commit_i.tag);
  assign commit_late = commit_i.valid && !commit_now;

  always_comb begin
    ckpt_held = ckpt_q;
    if (repair_write) begin
      ckpt_held = write_entry(ckpt_q, repair_entry_q, repair_fixed);
    end
  end

  always_comb begin
    ckpt_d = ckpt_held;
    if (commit_now) begin
      ckpt_d = vcopy_next;
    end else if (commit_late) begin
      ckpt_d = vcopy;
    end
    if (cinj) begin
      ckpt_d = flip(ckpt_d, inj_i.entry, inj_i.bit_index[4:0]);
    end
  end

  // Whole-copy checks
  entry_mask_t vcopy_odd;
  logic vcopy_bad_now;
  logic ckpt_lost;
  logic src_bad_q;
  logic src_bad_now;

  assign vcopy_odd = entries_odd(vcopy);
  assign vcopy_bad_now = |vcopy_odd;
  assign src_bad_now = src_ckpt_i ? (ckpt_bad_now || ckpt_lost) : vcopy_bad_now;

  copy_t restore_src;

  assign restore_src     = src_ckpt_i ? ckpt_q : vcopy;
  assign restore_o.valid = restore_valid_i;
  assign restore_o.regs  = restore_src.regs;
  assign restore_o.csr   = csr_state_t'(restore_src.csr[CsrBits-1:0]);
  assign restore_o.pc    = restore_src.pc;
  assign restore_o.tag   = restore_src.tag;

  // Walker. A nonzero even syndrome in the checkpoint is decoded once more in the next cycle
  // before the entry is given up, because the first decode may have caught a single upset
  // halfway through the syndrome tree.
  entry_idx_t walk_q;
  logic walk_confirm_q;
  entry_check_t vwalk_syndrome;
  entry_check_t cwalk_syndrome;
  logic vwalk_bad;
  logic cwalk_even;
  logic walk_stay;
  logic walk_lost;

  assign vwalk_syndrome = entry_syndrome(read_entry(vcopy, walk_q));
  assign cwalk_syndrome = entry_syndrome(read_entry(ckpt_q, walk_q));
  assign vwalk_bad = |vwalk_syndrome;
  assign cwalk_even = entry_even_error(cwalk_syndrome);
  assign walk_stay = cwalk_even && !walk_confirm_q;
  assign walk_lost = cwalk_even && walk_confirm_q;

  // Lost checkpoint and the walker's report
  logic  set_lost;
  logic  lost_event;
  logic  walk_event;
  word_t walk_detail;

  assign set_lost   = walk_lost || repair_lost;
  assign lost_event = set_lost && !ckpt_lost && !commit_i.valid;
  assign walk_event = lost_event || repair_event;

  always_comb begin
    walk_detail = WalkDetailCorrected | word_t'(repair_entry_q);
    if (lost_event) begin
      walk_detail = WalkDetailLost | (walk_lost ? word_t'(walk_q) : word_t'(repair_entry_q));
    end
  end

  // Bad verified copy. The flag holds the commit until the reload, because a commit taken after
  // the bad entry is written again would capture a copy younger than its epoch. The report
  // follows the flag rather than what set it, so a flag set with a good copy is reported and
  // rolled back too. The retry's restore check reports on its own and only sets the flag.
  // Nothing is reported while a rollback runs, since its reload repairs the copy anyway and a
  // second rollback-class event would turn it into a core reset. A flag that the rollback has
  // not cleared is reported once it ends.
  //
  // The copy is also sampled in the cycle after a reload and after the checker's restore in a
  // retry. An upset of the source in the restore window reaches both cores and is written over
  // by the first verified retire, so this sample is the last chance to see it.
  logic vcopy_bad_q;
  logic reported_q;
  logic found_q;
  word_t found_detail_q;
  logic found_parity_q;
  logic reload_q;
  logic [RetrySampleDelay-1:0] retry_load_q;
  logic found_walk;
  logic found_commit;
  logic found_sample;
  logic found_new;
  logic report_kept;
  word_t found_detail;

  assign found_walk = vwalk_bad && !reload_i;
  assign found_commit = vcopy_bad_now && commit_ready_i && !reload_i;
  assign found_sample = vcopy_bad_now && (reload_q || retry_load_q[RetrySampleDelay-1]);
  assign found_new = (found_walk || found_commit || found_sample) && !vcopy_bad_q && !retry_found_i;

  always_comb begin
    if (found_sample) begin
      found_detail = VcopyDetailRestore | word_t'(lowest(vcopy_odd));
    end else if (found_commit) begin
      found_detail = VcopyDetailCommit | word_t'(lowest(vcopy_odd));
    end else begin
      found_detail = word_t'(walk_q);
    end
  end

  always_comb begin
    vcopy_err_o.valid  = vcopy_bad_q && !reported_q && !rollback_active_i;
    vcopy_err_o.detail = VcopyDetailFlag;
    vcopy_err_o.parity = err_parity(VcopyDetailFlag);
    if (found_q) begin
      vcopy_err_o.detail = found_detail_q;
      vcopy_err_o.parity = found_parity_q;
    end
  end

  assign report_kept = vcopy_bad_q && (reported_q || vcopy_err_o.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vcopy_q <= vcopy_store(reset_copy());
      ckpt_q <= reset_copy();
      found_q <= 1'b0;
      found_detail_q <= '0;
      found_parity_q <= 1'b0;
      reload_q <= 1'b0;
      retry_load_q <= '0;
      walk_q <= '0;
      walk_confirm_q <= 1'b0;
      repair_valid_q <= 1'b0;
      repair_entry_q <= '0;
      repair_again_q <= 1'b0;
      repaired_q <= '0;
      ckpt_repairing_q <= 1'b0;
    end else begin
      vcopy_q <= vcopy_store(vcopy_d);
      ckpt_q <= ckpt_d;

      // walk
      walk_confirm_q <= walk_stay;
      if (!walk_stay) begin
        if (32'(walk_q) == NumEntries - 1) begin
          walk_q <= '0;
        end else begin
          walk_q <= walk_q + entry_idx_t'(1);
        end
      end

      // repair
      repair_valid_q <= |repair_candidates;
      repair_entry_q <= repair_pick;
      repair_again_q <= |(repaired_q & repair_pick_mask) && !commit_i.valid;
      if (commit_i.valid) begin
        repaired_q <= '0;
      end else if (repair_write) begin
        repaired_q <= repaired_q | repair_entry_mask;
      end
      ckpt_repairing_q <= ckpt_bad_now;

      // bad verified copy
      reload_q <= reload_i;
      retry_load_q <= {retry_load_q[RetrySampleDelay-2:0], restore_valid_i && !src_ckpt_i};
      if (reload_i) begin
        found_q <= 1'b0;
      end else if (found_new) begin
        found_q <= 1'b1;
        found_detail_q <= found_detail;
        found_parity_q <= err_parity(found_detail);
      end
    end
  end

  // The bad-copy flag raises a rollback-class event and holds the commit, and the report flag
  // keeps that event to one, so both are triplicated. The found flag only picks the detail.
  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_vcopy_bad (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .en_i(1'b1),
    .d_i(!reload_i && (vcopy_bad_q || found_walk || found_commit || found_sample || retry_found_i)),
    .q_o(vcopy_bad_q),
    .mismatch_o(vcopy_bad_mismatch)
  );

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_reported (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (!reload_i && (retry_found_i || report_kept)),
    .q_o   (reported_q),
    .mismatch_o(reported_mismatch)
  );

  // The restore's source check, the lost flag and the walker's report valid bit decide a
  // recovery or a reset on their own, so they are triplicated. The source check is sticky
  // over the settle cycle, so an upset seen at the end of the check cycle is not lost. The
  // walker index and the repair pick only choose an entry, and an upset of either makes a
  // clean entry decode clean.
  logic  walk_valid;
  word_t walk_detail_q;
  logic  walk_parity_q;

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_src_bad (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (src_bad_now || (src_settle_i && src_bad_q)),
    .q_o   (src_bad_q),
    .mismatch_o(src_bad_mismatch)
  );

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_ckpt_lost (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (!commit_i.valid && (ckpt_lost || set_lost)),
    .q_o   (ckpt_lost),
    .mismatch_o(ckpt_lost_mismatch)
  );

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_walk_valid (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .d_i   (walk_event),
    .q_o   (walk_valid),
    .mismatch_o(walk_valid_mismatch)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_detail_q <= '0;
      walk_parity_q <= 1'b0;
    end else begin
      walk_detail_q <= walk_detail;
      walk_parity_q <= err_parity(walk_detail);
    end
  end

  logic unused;
  assign unused = ^{vret_i.pc, vret_i.store, vret_i.dev_read, vret_i.cause, vret_i.tval,
                    vret_i.irq_id, vret_i.res_err, restore_src.regs_check, restore_src.pc_check,
                    restore_src.csr[CsrPadW-1:CsrBits], restore_src.csr_check,
                    repair_word.data[EntryW-1:RWordW]};

  assign vcopy_ok_o = !vcopy_bad_q && !vcopy_bad_now;
  assign vcopy_bad_o = vcopy_bad_q;
  assign src_bad_o = src_bad_q;
  assign ckpt_tag_o = ckpt_q.tag;
  assign ckpt_repairing_o = ckpt_repairing_q;
  assign ckpt_lost_o = ckpt_lost;
  assign walk_err_o.valid = walk_valid;
  assign walk_err_o.detail = walk_detail_q;
  assign walk_err_o.parity = walk_parity_q;
  assign close_req_o = ckpt_lost;

  assign tmr_mismatch_o = |{vcopy_count_mismatch, vcopy_bad_mismatch, reported_mismatch,
                            src_bad_mismatch, ckpt_lost_mismatch, walk_valid_mismatch};

  // The commit captures exactly the state of its last instruction
  `DOR_ASSERT(CommitAligned, commit_late |-> (vcopy_q.tag == commit_i.tag + tag_t'(1)))
  `DOR_ASSERT(CommitCopyGood, commit_i.valid |-> vcopy_ok_o)
  `DOR_ASSERT(HeldUntilReload, vcopy_bad_q && !reload_i |=> vcopy_bad_q)
  `DOR_ASSERT(OneReportPerFlag, vcopy_err_o.valid |=> !vcopy_err_o.valid)
  `DOR_COVER(CoverCommitHeld, found_commit && !vcopy_bad_q)
  `DOR_ASSERT(NoWriteWhileRestoring, restore_valid_i |-> !vret_i.valid && !commit_i.valid)
  `DOR_ASSERT_KNOWN(SrcBadKnown, src_bad_o)

  // Check bits travel with their data
  `DOR_ASSERT(
      CheckCopied,
      commit_late && !cinj |-> (ckpt_d.regs_check == vcopy.regs_check) && (ckpt_d.pc_check == vcopy.pc_check) && (ckpt_d.csr_check == vcopy.csr_check))
  `DOR_ASSERT(RepairOnOddEntry, repair_write |-> |(ckpt_odd & repair_entry_mask))
  `DOR_ASSERT(RepairOncePerCheckpoint, repair_write |-> !(|(repaired_q & repair_entry_mask)))
  `DOR_ASSERT(NoRepairWhileRestoring, restoring_i |-> !repair_write)
  `DOR_ASSERT(LostRefusesRestore, ckpt_lost && src_ckpt_i |=> src_bad_o)
  `DOR_COVER(CoverRepair, repair_write)
  `DOR_COVER(CoverRepairCommit, repair_event && commit_i.valid)
  `DOR_COVER(CoverWalkerConfirm, walk_confirm_q)
  `DOR_COVER(CoverRestoreSample, found_sample)

endmodule
