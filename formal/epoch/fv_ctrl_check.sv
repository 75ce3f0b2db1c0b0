// Epoch controller properties: two unverified epochs at most, commits and releases only verified
`include "fv_epoch_prop.svh"

module fv_ctrl_check
  import dor_pkg::*;
  import dor_epoch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // verilator lint_off UNUSEDSIGNAL
  input retire_t    retire_i,
  input retire_t    vret_i,
  input release_t   release_o,
  input rewind_t    rewind_i,
  // verilator lint_on UNUSEDSIGNAL
  input logic       csr_ok_i,
  input logic       vcopy_ok_i,
  input tag_event_t commit_o,
  input err_event_t err_order_o,

  // Controller state
  input logic                 mode_q,
  input logic                 retire_counted,
  input logic [EpochCntW-1:0] count_q,
  input logic [          1:0] closed_count_q,
  input tag_t                 verify_next_q,
  input logic                 ctrl_verified_any_q
);

  // Last verified tag as seen on the verified stream. Only the next tag counts. Any other tag
  // is reported once and stops the stream until the rewind.
  logic verified_any_q;
  tag_t verified_last_q;
  logic verified_any;
  tag_t verified_last;
  logic committed_any_q;
  tag_t committed_last_q;
  logic vret_counted;
  logic order_error;
  logic order_stop_q;
  logic order_error_q;
  tag_t order_expected_q;
  tag_t order_received_q;

  assign vret_counted = vret_i.valid && !order_stop_q &&
      (vret_i.tag == verified_last_q + tag_t'(1));
  assign order_error = vret_i.valid && !order_stop_q && !vret_counted && !rewind_i.valid;
  assign verified_any = verified_any_q || vret_counted;
  assign verified_last = vret_counted ? vret_i.tag : verified_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verified_any_q <= 1'b0;
      verified_last_q <= ResetTag - tag_t'(1);
      committed_any_q <= 1'b0;
      committed_last_q <= '0;
      order_stop_q <= 1'b0;
      order_error_q <= 1'b0;
      order_expected_q <= '0;
      order_received_q <= '0;
    end else begin
      verified_any_q  <= verified_any;
      verified_last_q <= verified_last;
      order_stop_q <= (order_stop_q || order_error) && !rewind_i.valid;
      order_error_q <= order_error;
      order_expected_q <= verified_last_q + tag_t'(1);
      order_received_q <= vret_i.tag;
      // Releases with checkpointing off count too, or a commit after a long stretch without
      // epochs would be compared with a tag that has since wrapped around
      if (release_o.valid) begin
        committed_any_q  <= 1'b1;
        committed_last_q <= release_o.tag;
      end
      if (rewind_i.valid) begin
        verified_last_q <= rewind_i.tag - tag_t'(1);
      end
    end
  end

  // Unverified epochs: the closed ones and a non-empty open one
  logic [1:0] open_used;
  logic [2:0] unverified_epochs;

  assign open_used = 2'((count_q != '0) || retire_counted);
  assign unverified_epochs = 3'(closed_count_q) + 3'(open_used);

  // The controller's verify position follows the verified stream
  `FV_CHECK(CtrlVerifyNext_P, (ctrl_verified_any_q == verified_any_q) &&
            (!verified_any_q || (verify_next_q == verified_last_q + tag_t'(1))))

  // One ERR_LOCKSTEP event for the first bundle out of order, naming both tags
  `FV_CHECK(CtrlOrderEvent_P, (err_order_o.valid == order_error_q) && (!order_error_q ||
            ((err_order_o.detail[31:24] == 8'h31) &&
             (err_order_o.detail[12+:TagW] == order_expected_q) &&
             (err_order_o.detail[0+:TagW] == order_received_q))))

  `FV_CHECK(CtrlTwoEpochs_P, !mode_q || (unverified_epochs <= 3'd2))

  // A commit names a verified instruction, later than the previous commit or release
  `FV_CHECK(CtrlCommitVerified_P, !commit_o.valid ||
            (csr_ok_i && vcopy_ok_i && verified_any && tag_ge(verified_last, commit_o.tag)))
  `FV_CHECK(CtrlCommitAdvances_P, !(commit_o.valid && committed_any_q) ||
            !tag_ge(committed_last_q, commit_o.tag))

  // Stores and log entries are released by a commit, or by verification with checkpointing off.
  // A commit without a log mark is a late one and names the newest verified tag.
  `FV_CHECK(CtrlReleaseVerified_P, !release_o.valid ||
            (csr_ok_i && verified_any && tag_ge(verified_last, release_o.tag)))
  `FV_CHECK(CtrlReleaseAtCommit_P, !release_o.valid || (release_o.epoch ?
            (commit_o.valid && (commit_o.tag == release_o.tag)) :
            (!mode_q || (commit_o.valid && (commit_o.tag == release_o.tag) &&
                         (commit_o.tag == verified_last)))))
  // With checkpointing off the verified copy has no say in the release
  `FV_CHECK(CtrlOffReleaseFree_P, mode_q || !(verified_any && csr_ok_i && !rewind_i.valid) ||
            release_o.valid)
  `FV_CHECK(CtrlCommitReleases_P, !commit_o.valid ||
            (release_o.valid && (release_o.tag == commit_o.tag)))

endmodule
