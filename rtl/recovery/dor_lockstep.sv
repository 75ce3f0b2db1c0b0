// Staggered lockstep comparator
`include "dor_assert.svh"

// We delay every fabric input of the main core by two cycles for the checker and
// compare the main core's outputs, delayed by the same two cycles, with the
// checker's in one registered stage. A residue flag from either core suppresses
// compares from the flagged tag until the main core restarts, so it ends in a retry.
// A request mismatch is held until a flag explains it, and while it is held no
// instruction or request at or after its tag is verified or matched. A fetch has no tag of
// its own, so it is bound by the next issue tag, since every instruction built from its word
// issues later. A data mismatch that one core's failed address check explains becomes a
// flag itself once every older instruction is verified, because its own flagged retire
// may wait for the bus for ever.
// A difference of the cores' control-state signatures is bound the same way, but only
// for as long as it lasts, because many upsets of control state heal in a cycle.
// No compare watches the registers after it. The verified retire carries a parity bit
// tested where it leaves, and the small control registers and the suppression are
// triplicated.
module dor_lockstep
  import dor_pkg::*;
  import dor_recovery_pkg::*;
#(
  parameter bit          Lockstep      = 1'b1,
  parameter int unsigned ReqWaitCycles = 64,
  parameter int unsigned CsrSettle     = 2,
  parameter int unsigned StateSigW     = 32
) (
  input logic clk_i,
  input logic rst_ni,

  // Without a checker only the handshake and restart bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  core_in_t  m_in_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output core_in_t  c_in_o,
  output logic      c_rst_no,
  input  core_out_t m_out_i,
  input  core_out_t c_out_i,
  input  bit_inj_t  inj_i,

  // Verified position after a restore
  input tag_t  restore_tag_i,
  input word_t restore_pc_i,

  // Control-state signatures of the two cores
  input logic [StateSigW-1:0] m_sig_i,
  input logic [StateSigW-1:0] c_sig_i,

  output retire_t    vret_o,
  output tag_event_t match_o,
  output tag_event_t flag_o,
  output word_t      flag_pc_o,
  output logic       csr_ok_o,
  output err_event_t mismatch_o,
  output logic       tmr_mismatch_o
);

  localparam int unsigned WaitW = $clog2(ReqWaitCycles + 1);
  localparam word_t SigDetailBase = 32'h3000_0000;
  localparam int unsigned SettleW = $clog2(CsrSettle + 1);

  if (Lockstep) begin : gen_lockstep

    core_in_t  [Stagger-1:0]                in_q;
    core_out_t [Stagger-1:0]                out_q;
    logic      [Stagger-1:0][StateSigW-1:0] sig_q;
    logic      [Stagger-1:0]                crst_q;
    logic                                   cmp_en;
    core_out_t                              main_d;
    core_out_t                              chk;

    logic                                   inj_pend_q;
    logic                                   pend_valid_q;
    logic                                   pend_valid_d;
    logic                                   pend_take;
    logic                                   pend_fetch_q;
    tag_t                                   pend_tag_q;
    logic      [  WaitW-1:0]                pend_wait_q;
    word_t                                  pend_detail_q;
    logic                                   sig_pend_q;
    logic                                   sig_pend_d;
    tag_t                                   sig_tag_q;
    logic      [  WaitW-1:0]                sig_wait_q;
    word_t                                  sig_detail_q;

    retire_t                                vret_q;
    logic                                   vret_par_q;
    word_t                                  flag_pc_q;
    word_t                                  mismatch_detail_q;
    logic                                   mismatch_parity_q;
    word_t                                  verify_pc_q;

    // Input delay line and the checker's late reset release
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_q   <= '0;
        out_q  <= '0;
        sig_q  <= '0;
        crst_q <= '0;
      end else begin
        in_q   <= {in_q[Stagger-2:0], m_in_i};
        out_q  <= {out_q[Stagger-2:0], m_out_i};
        sig_q  <= {sig_q[Stagger-2:0], m_sig_i};
        crst_q <= {crst_q[Stagger-2:0], 1'b1};
      end
    end

    assign c_in_o   = in_q[Stagger-1];
    assign c_rst_no = crst_q[Stagger-1];
    assign main_d   = out_q[Stagger-1];

    // the checker leaves reset two cycles late, and compares start with it
    assign cmp_en   = crst_q[Stagger-1];

    // Planted comparator fault
    always_comb begin
      chk = c_out_i;
      if (inj_pend_q && chk.retire.valid) begin
        chk.retire.wdata = chk.retire.wdata ^ (rword_t'(1) << inj_i.bit_index);
      end
    end

    // Field compares
    logic fetch_diff;
    logic dreq_diff;
    logic ret_diff;
    logic ctrl_diff;
    logic csr_diff;
    logic sig_diff;
    retire_t ret_m;
    retire_t ret_c;

    always_comb begin
      ret_m = main_d.retire;
      ret_c = chk.retire;
      ret_m.res_err = 1'b0;
      ret_c.res_err = 1'b0;

      fetch_diff = (main_d.fetch_req.valid != chk.fetch_req.valid) ||
                   (chk.fetch_req.valid && (main_d.fetch_req.addr != chk.fetch_req.addr));

      dreq_diff = (main_d.dreq.valid != chk.dreq.valid) ||
                  (chk.dreq.valid && ((main_d.dreq.write != chk.dreq.write) ||
                                      (main_d.dreq.addr_ok != chk.dreq.addr_ok) ||
                                      (main_d.dreq.addr != chk.dreq.addr) ||
                                      (main_d.dreq.size != chk.dreq.size) ||
                                      (main_d.dreq.strb != chk.dreq.strb) ||
                                      (main_d.dreq.wdata != chk.dreq.wdata) ||
                                      (main_d.dreq.tag != chk.dreq.tag)));

      ret_diff = (ret_m.valid != ret_c.valid) || (ret_c.valid && (ret_m != ret_c));

      // the kill tag follows the issue point and means nothing without valid
      ctrl_diff = (main_d.kill.valid != chk.kill.valid) ||
                  (chk.kill.valid && (main_d.kill.tag != chk.kill.tag)) ||
                  (main_d.sync_wait != chk.sync_wait);
      csr_diff = main_d.csr != chk.csr;
      sig_diff = sig_q[Stagger-1] != c_sig_i;
    end

    // Triplicated control after the compare. The mismatch event's valid bit, the held request
    // and signature differences and the planted-fault flag each raise a rollback on their own,
    // so they live here too. The wide fields beside them are read only with these bits.
    typedef struct packed {
      logic               mismatch;
      logic               pend_valid;
      logic               pend_explained;
      tag_t               verify_next;
      logic               sig_pend;
      logic               inj_pend;
      logic               halted;
      logic               quiet;
      logic               csr_eq;
      logic [SettleW-1:0] settle;
      logic               sup_valid;
      tag_t               sup_tag;
      tag_event_t         match;
      tag_event_t         flag;
    } control_t;

    control_t                          control_q;
    control_t                          control_d;
    logic       [$bits(control_t)-1:0] control_bits;
    logic                              pend_explained_q;
    tag_t                              verify_next_q;
    logic                              halted_q;
    logic                              quiet_q;
    logic                              csr_eq_q;
    logic       [         SettleW-1:0] settle_q;
    logic                              sup_valid_q;
    tag_t                              sup_tag_q;
    tag_event_t                        match_q;
    tag_event_t                        flag_q;

    assign inj_pend_q       = control_q.inj_pend;
    assign pend_valid_q     = control_q.pend_valid;
    assign sig_pend_q       = control_q.sig_pend;
    assign pend_explained_q = control_q.pend_explained;
    assign verify_next_q    = control_q.verify_next;
    assign halted_q         = control_q.halted;
    assign quiet_q          = control_q.quiet;
    assign csr_eq_q         = control_q.csr_eq;
    assign settle_q         = control_q.settle;
    assign sup_valid_q      = control_q.sup_valid;
    assign sup_tag_q        = control_q.sup_tag;
    assign match_q          = control_q.match;
    assign flag_q           = control_q.flag;

    // The verified retire is too wide to triplicate. Its parity is tested as it leaves, and a
    // bad bundle is withheld and ends in a lockstep mismatch, so the rollback undoes it
    // before a commit can take it. While halted the register holds no retire, and a
    // mismatch then would meet the rollback already under way, so it only withholds.
    logic vret_bad;
    logic vret_lost;
    assign vret_bad  = ^{vret_q, vret_par_q};
    assign vret_lost = vret_bad && !halted_q;

    // Suppression after a flag
    logic  restart_now;
    logic  sup_valid;
    tag_t  sup_tag;
    logic  flag_main;
    logic  flag_chk;
    logic  flag_late;
    logic  flag_req;
    logic  req_explained;
    logic  older_verified;
    logic  sig_older_verified;
    logic  flag_now;
    tag_t  flag_tag;
    word_t flag_pc;

    function automatic logic covered(logic valid, tag_t start, tag_t tag);
      return valid && tag_at_or_after(tag, start);
    endfunction

    // compares resume at the main core's restart, before this cycle's flags are taken
    assign restart_now = m_in_i.restart;

    always_comb begin
      sup_valid = sup_valid_q && !restart_now;
      sup_tag = sup_tag_q;

      flag_main = m_out_i.retire.valid && m_out_i.retire.res_err &&
          !covered(sup_valid, sup_tag, m_out_i.retire.tag);
      flag_chk = chk.retire.valid && chk.retire.res_err &&
          !covered(sup_valid, sup_tag, chk.retire.tag);
      flag_late = main_d.retire.valid && main_d.retire.res_err &&
          !covered(sup_valid, sup_tag, main_d.retire.tag);

      // an explained hold is due once every older instruction is verified
      flag_req = pend_valid_q && pend_explained_q && (verify_next_q == pend_tag_q) &&
          !restart_now && !covered(sup_valid, sup_tag, pend_tag_q);

      flag_now = 1'b0;
      flag_tag = m_out_i.retire.tag;
      flag_pc = m_out_i.retire.pc;
      if (flag_main) begin
        flag_now = 1'b1;
      end
      if (flag_late && (!flag_now || tag_older(main_d.retire.tag, flag_tag))) begin
        flag_now = 1'b1;
        flag_tag = main_d.retire.tag;
        flag_pc  = main_d.retire.pc;
      end
      if (flag_chk && (!flag_now || tag_older(chk.retire.tag, flag_tag))) begin
        flag_now = 1'b1;
        flag_tag = chk.retire.tag;
        flag_pc  = chk.retire.pc;
      end

      // A flagged retire of the same tag wins, so one upset gives one flag with its PC either
      // way. The held instruction's PC is the next PC of the last verified retire.
      if (flag_req && (!flag_now || tag_older(pend_tag_q, flag_tag))) begin
        flag_now = 1'b1;
        flag_tag = pend_tag_q;
        flag_pc  = verify_pc_q;
      end
      if (halted_q && !restart_now) begin
        flag_now = 1'b0;
      end
      if (flag_now) begin
        sup_valid = 1'b1;
        sup_tag   = flag_tag;
      end
    end

    // Retire and request decisions
    logic  ret_any;
    logic  ret_skip;
    logic  verify;
    logic  ret_bad;
    logic  req_skip;
    logic  req_bad;
    logic  fetch_bad;
    logic  sig_bad;
    logic  sig_expire;
    logic  pend_hit_flag;
    logic  pend_expire;
    logic  match_ok;
    logic  csr_bad;
    logic  mismatch;
    word_t mismatch_detail;
    tag_t  req_tag;

    // Outside a kill the kill tag is the next issue tag plus one, in both cores
    tag_t  fetch_tag;
    tag_t  new_tag;
    tag_t  main_issue_tag;
    tag_t  chk_issue_tag;

    assign main_issue_tag = main_d.kill.tag - tag_t'(1);
    assign chk_issue_tag = chk.kill.tag - tag_t'(1);
    assign fetch_tag = tag_older(main_issue_tag, chk_issue_tag) ? main_issue_tag : chk_issue_tag;

    // Exactly one core's address check failed on the same request
    assign req_explained = main_d.dreq.valid && chk.dreq.valid &&
        (main_d.dreq.addr_ok != chk.dreq.addr_ok) && (main_d.dreq.tag == chk.dreq.tag) &&
        (main_d.dreq.write == chk.dreq.write) && (main_d.dreq.size == chk.dreq.size);

    // Until every older instruction is verified an older flag can still explain a held
    // difference, so its wait only counts from then
    assign older_verified = tag_at_or_after(verify_next_q, pend_tag_q);
    assign sig_older_verified = tag_at_or_after(verify_next_q, sig_tag_q);

    always_comb begin
      req_tag = chk.dreq.valid ? chk.dreq.tag : main_d.dreq.tag;
      ret_any = (main_d.retire.valid || chk.retire.valid) && cmp_en;

      // flagged bundles and the suppressed tags are never compared
      ret_skip = main_d.retire.res_err || chk.retire.res_err ||
          (main_d.retire.valid && covered(sup_valid, sup_tag, main_d.retire.tag)) ||
          (chk.retire.valid && covered(sup_valid, sup_tag, chk.retire.tag));

      // a held request mismatch is settled by its own retire
      pend_hit_flag = pend_valid_q && flag_now &&
          (pend_fetch_q || tag_at_or_after(pend_tag_q, flag_tag));
      pend_expire = pend_valid_q && (pend_wait_q == WaitW'(ReqWaitCycles));

      verify = 1'b0;
      ret_bad = 1'b0;
      if (ret_any && !ret_skip && !halted_q) begin
        if (ret_diff) begin
          ret_bad = 1'b1;
        end else if (pend_valid_q && tag_at_or_after(chk.retire.tag, pend_tag_q)) begin
          ret_bad = 1'b1;
        end else if (sig_pend_q && tag_at_or_after(chk.retire.tag, sig_tag_q)) begin
          ret_bad = 1'b1;
        end else begin
          verify = 1'b1;
        end
      end

      req_skip = !cmp_en || halted_q ||
          ((main_d.dreq.valid || chk.dreq.valid) && covered(sup_valid, sup_tag, req_tag));
      req_bad = dreq_diff && !req_skip;
      fetch_bad = fetch_diff && cmp_en && !halted_q && !quiet_q;
      sig_bad = sig_diff && cmp_en && !halted_q && !quiet_q;
      sig_expire = sig_pend_q && (sig_wait_q == WaitW'(ReqWaitCycles)) && !flag_now;

      // One match per accepted request; the epoch unit also waits for every older
      // instruction to be verified before a device read leaves. A held signature difference
      // does not withhold it: the difference may heal without a recovery, and a lost match
      // would leave the device read waiting for ever. A held request mismatch withholds the
      // requests at or after its tag. An older request can only follow a fetch hold, whose
      // tag was the next issue tag in the cycle of the fetch, and it must leave, or the
      // hold would wait for ever for its instruction to be verified.
      match_ok = chk.dreq.valid && c_in_o.dreq_ready && !dreq_diff && !req_skip &&
                 !(pend_valid_q && tag_at_or_after(chk.dreq.tag, pend_tag_q)) && chk.dreq.addr_ok;

      csr_bad = csr_diff && cmp_en && !halted_q && !quiet_q && !flag_now;

      mismatch = ret_bad || csr_bad || pend_expire || sig_expire ||
                 (ctrl_diff && cmp_en && !halted_q && !quiet_q && !flag_now);
      if (pend_hit_flag) begin
        mismatch = ret_bad && !ret_skip;
      end
      if (vret_lost) begin
        mismatch = 1'b1;
      end

      // a difference anywhere in the same cycle withholds the verification
      if (mismatch) begin
        verify = 1'b0;
      end
      mismatch_detail = main_d.retire.pc;
      if (vret_lost) begin
        mismatch_detail = vret_q.pc;
      end else if (!ret_bad && pend_expire) begin
        mismatch_detail = pend_detail_q;
      end else if (!ret_bad && sig_expire) begin
        mismatch_detail = sig_detail_q;
      end

      // a second request mismatch joins the held one, which keeps the older tag
      new_tag = req_tag;
      if (!req_bad || (fetch_bad && tag_older(fetch_tag, req_tag))) begin
        new_tag = fetch_tag;
      end
      if (pend_valid_q && tag_older(pend_tag_q, new_tag)) begin
        new_tag = pend_tag_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_fetch_q <= 1'b0;
        pend_tag_q <= '0;
        pend_wait_q <= '0;
        pend_detail_q <= '0;
        sig_tag_q <= '0;
        sig_wait_q <= '0;
        sig_detail_q <= '0;
        vret_q <= '0;
        vret_par_q <= 1'b0;
        flag_pc_q <= '0;
        mismatch_detail_q <= '0;
        mismatch_parity_q <= 1'b0;
        verify_pc_q <= ResetVector;
      end else begin
        // Held request mismatch. A held data mismatch is only settled by a flag at or
        // before its tag, even when a fetch mismatch joins it.
        if (pend_take) begin
          pend_fetch_q <= (pend_fetch_q || !pend_valid_q) && !req_bad;
          pend_tag_q   <= new_tag;
          if (!pend_valid_q) begin
            pend_detail_q <= req_bad ? main_d.dreq.addr : main_d.fetch_req.addr;
          end
        end
        if (!pend_valid_q) begin
          pend_wait_q <= '0;
        end else if (older_verified) begin
          pend_wait_q <= pend_wait_q + WaitW'(1);
        end

        // Held signature difference, dropped in the first cycle the signatures agree. The
        // detail is an unmapped address (0x3000_0000 plus the low half of the main core's
        // fetch address), so the log tells it from a request mismatch.
        if (sig_pend_d && !sig_pend_q) begin
          sig_tag_q <= fetch_tag;
          sig_detail_q <= SigDetailBase | {16'd0, main_d.fetch_req.addr[15:0]};
        end
        if (!sig_pend_q) begin
          sig_wait_q <= '0;
        end else if (sig_older_verified) begin
          sig_wait_q <= sig_wait_q + WaitW'(1);
        end

        vret_q <= '0;
        vret_par_q <= 1'b0;
        if (verify) begin
          vret_q <= chk.retire;
          vret_par_q <= ^chk.retire;
        end
        if (flag_now) begin
          flag_pc_q <= flag_pc;
        end
        if (m_in_i.restore_valid) begin
          verify_pc_q <= restore_pc_i;
        end else if (verify) begin
          verify_pc_q <= chk.retire.npc;
        end
        mismatch_detail_q <= mismatch_detail;
        mismatch_parity_q <= err_parity(mismatch_detail);
      end
    end

    assign pend_take = (req_bad || fetch_bad) && !restart_now && !pend_hit_flag && !mismatch;
    assign pend_valid_d = pend_take || (pend_valid_q && !restart_now && !pend_hit_flag && !mismatch);
    assign sig_pend_d = sig_bad && !restart_now && !mismatch && !flag_now;

    always_comb begin
      control_d = control_q;

      control_d.mismatch = mismatch;
      control_d.pend_valid = pend_valid_d;

      // An explained hold stays explained only while nothing else joins it
      if (!pend_valid_d) begin
        control_d.pend_explained = 1'b0;
      end else if (pend_take) begin
        control_d.pend_explained = req_bad && req_explained && !fetch_bad &&
            (!pend_valid_q || (pend_explained_q && (pend_tag_q == req_tag)));
      end

      if (m_in_i.restore_valid) begin
        control_d.verify_next = restore_tag_i;
      end else if (verify) begin
        control_d.verify_next = chk.retire.tag + tag_t'(1);
      end
      control_d.sig_pend = sig_pend_d;
      if (inj_i.valid) begin
        control_d.inj_pend = 1'b1;
      end else if (chk.retire.valid) begin
        control_d.inj_pend = 1'b0;
      end

      if (restart_now) begin
        control_d.halted = 1'b0;
      end else if (mismatch) begin
        control_d.halted = 1'b1;
      end

      // CSR, fetch and control compares rest from a flag until the checker restarts
      if (flag_now || mismatch) begin
        control_d.quiet = 1'b1;
      end else if (c_in_o.restart) begin
        control_d.quiet = 1'b0;
      end
      control_d.csr_eq = !csr_diff;

      // the capture of a serializing retire waits until its CSR state was compared
      if (verify && chk.retire.serial) begin
        control_d.settle = SettleW'(CsrSettle);
      end else if (settle_q != '0) begin
        control_d.settle = settle_q - SettleW'(1);
      end

      control_d.sup_valid   = sup_valid;
      control_d.sup_tag     = sup_tag;
      control_d.match.valid = match_ok;
      control_d.match.tag   = chk.dreq.tag;
      control_d.flag.valid  = flag_now;
      control_d.flag.tag    = flag_tag;
    end

    dor_tmr_reg #(
      .Width     ($bits(control_t)),
      .ResetValue('0)
    ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (control_d),
      .q_o       (control_bits),
      .mismatch_o(tmr_mismatch_o)
    );

    assign control_q = control_t'(control_bits);

    always_comb begin
      vret_o = vret_q;
      vret_o.valid = vret_q.valid && !vret_bad;
    end

    assign match_o = match_q;
    assign flag_o = flag_q;
    assign flag_pc_o = flag_pc_q;
    assign mismatch_o = '{
            valid: control_q.mismatch,
            detail: mismatch_detail_q,
            parity: mismatch_parity_q
        };
    assign csr_ok_o = cmp_en && !quiet_q && csr_eq_q && (settle_q == '0) && !halted_q;

    // Invariants
    `DOR_ASSERT(VretInOrder, vret_q.valid |-> !halted_q)
    `DOR_ASSERT(NoVerifyFlagged, verify |-> !chk.retire.res_err && !main_d.retire.res_err)
    `DOR_ASSERT(OneOutcome, !(vret_o.valid && mismatch_o.valid))
    `DOR_ASSERT(BadRetireWithheld, vret_bad |-> !vret_o.valid)
    `DOR_ASSERT(PendBounded, pend_valid_q |-> pend_wait_q <= WaitW'(ReqWaitCycles))
    `DOR_ASSERT(SigPendBounded, sig_pend_q |-> sig_wait_q <= WaitW'(ReqWaitCycles))
    `DOR_ASSERT_KNOWN(MismatchKnown, mismatch_o.valid)
    `DOR_ASSERT(VerifyInOrder, verify |-> chk.retire.tag == verify_next_q)
    `DOR_ASSERT(NoMatchAtHeld,
                match_o.valid |-> !(pend_valid_q && tag_at_or_after(match_o.tag, pend_tag_q)))
    `DOR_ASSERT(RequestFlagOnce, (flag_req && flag_now) |=> !flag_req)
    `DOR_ASSERT(ExplainedHeld, pend_explained_q |-> pend_valid_q && !pend_fetch_q)
    `DOR_COVER(CoverCheckerFlag, flag_chk && !flag_main)
    `DOR_COVER(CoverPendRetry, pend_hit_flag)
    `DOR_COVER(CoverRequestFlag, flag_req && !flag_main && !flag_chk && !flag_late)
    `DOR_COVER(CoverHoldPaused, pend_valid_q && !older_verified)

`ifndef SYNTHESIS
    // Every instruction issued after the held fetch has a tag at or after the hold's, until a
    // trap lowers the issue tag. Older requests are matched under a fetch hold, so this is
    // what keeps the wrong path's device reads in.
    logic fetch_hold_killed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetch_hold_killed_q <= 1'b0;
      end else begin
        fetch_hold_killed_q <= pend_valid_d && ((pend_valid_q && fetch_hold_killed_q) ||
                                                chk.kill.valid || main_d.kill.valid);
      end
    end

    `DOR_ASSERT(FetchHoldBelowIssue,
                (pend_valid_q && pend_fetch_q && !fetch_hold_killed_q && !chk.kill.valid) |->
                !tag_older(
                    chk_issue_tag, pend_tag_q
                ))
`endif

  end else begin : gen_single

    // Without a checker an unflagged retire is verified at once, up to the first flag. No
    // compare follows, so the verified retire carries a parity bit tested as it leaves, and
    // its valid bit and tag are triplicated with the flag, suppression and match. A bad bundle
    // is withheld and flagged as if its residue had failed, and the retry reloads the core
    // from the verified copy at its tag.
    typedef struct packed {
      logic       vret_valid;
      tag_t       vret_tag;
      logic       sup_valid;
      tag_t       sup_tag;
      tag_event_t flag;
      tag_event_t match;
    } control_t;

    control_t                        control_q;
    control_t                        control_d;
    logic     [$bits(control_t)-1:0] control_bits;

    retire_t                         vret_q;
    logic                            vret_par_q;
    retire_t                         ret_body;
    word_t                           flag_pc_q;
    logic                            sup_valid;
    logic                            ret_ok;
    logic                            ret_flag;
    logic                            vret_bad;
    logic                            vret_redo;
    logic                            flag_now;
    tag_t                            flag_tag;

    assign sup_valid = control_q.sup_valid && !m_in_i.restart;
    assign ret_flag = m_out_i.retire.valid && m_out_i.retire.res_err &&
                      !(sup_valid && tag_at_or_after(
        m_out_i.retire.tag, control_q.sup_tag
    ));
    assign ret_ok = m_out_i.retire.valid && !m_out_i.retire.res_err &&
                    !(sup_valid && tag_at_or_after(
        m_out_i.retire.tag, control_q.sup_tag
    ));

    // The valid bit and tag live in the triplicated register only
    always_comb begin
      ret_body       = m_out_i.retire;
      ret_body.valid = 1'b0;
      ret_body.tag   = '0;
    end

    // Bad verified retire, flagged ahead of the younger retire of the same cycle
    assign vret_bad  = ^{vret_q, vret_par_q};
    assign vret_redo = control_q.vret_valid && vret_bad;
    assign flag_now  = vret_redo || ret_flag;
    assign flag_tag  = vret_redo ? control_q.vret_tag : m_out_i.retire.tag;

    always_comb begin
      control_d            = control_q;
      control_d.vret_valid = ret_ok && !vret_redo;
      control_d.vret_tag   = m_out_i.retire.tag;
      control_d.sup_valid  = sup_valid;
      if (flag_now) begin
        control_d.sup_valid = 1'b1;
        control_d.sup_tag   = flag_tag;
      end
      control_d.flag.valid  = flag_now;
      control_d.flag.tag    = flag_tag;
      // Registered, so the match follows the request into the epoch unit by one cycle
      control_d.match.valid = m_out_i.dreq.valid && m_in_i.dreq_ready && m_out_i.dreq.addr_ok;
      control_d.match.tag   = m_out_i.dreq.tag;
    end

    dor_tmr_reg #(
      .Width     ($bits(control_t)),
      .ResetValue('0)
    ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (control_d),
      .q_o       (control_bits),
      .mismatch_o(tmr_mismatch_o)
    );

    assign control_q = control_t'(control_bits);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        vret_q <= '0;
        vret_par_q <= 1'b0;
        flag_pc_q <= '0;
      end else begin
        vret_q <= ret_ok ? ret_body : '0;
        vret_par_q <= ret_ok && ^ret_body;
        if (flag_now) begin
          flag_pc_q <= vret_redo ? vret_q.pc : m_out_i.retire.pc;
        end
      end
    end

    always_comb begin
      vret_o       = vret_q;
      vret_o.valid = control_q.vret_valid && !vret_bad;
      vret_o.tag   = control_q.vret_tag;
    end

    assign match_o = control_q.match;
    assign flag_o = control_q.flag;
    assign flag_pc_o = flag_pc_q;
    assign csr_ok_o = 1'b1;
    assign mismatch_o = '0;
    assign c_in_o = '0;
    assign c_rst_no = 1'b0;

    logic unused;
    assign unused = ^{c_out_i, inj_i, m_sig_i, c_sig_i, restore_tag_i, restore_pc_i, m_in_i.fetch_ready, m_in_i.fetch_rsp, m_in_i.dreq_ready,
                      m_in_i.drsp, m_in_i.stall, m_in_i.flush, m_in_i.irq, m_in_i.all_verified,
                      m_in_i.drained, m_out_i.fetch_req, m_out_i.kill, m_out_i.csr,
                      m_out_i.sync_wait, m_out_i.dreq.write, m_out_i.dreq.addr,
                      m_out_i.dreq.size, m_out_i.dreq.strb, m_out_i.dreq.wdata};

    `DOR_ASSERT(VretUnflagged, vret_o.valid |-> !vret_o.res_err)
    `DOR_ASSERT(BadRetireWithheld, vret_redo |-> !vret_o.valid)
    `DOR_ASSERT(BadRetireFlagged,
                vret_redo |=> flag_o.valid && (flag_o.tag == $past(control_q.vret_tag)))

  end

endmodule
