// Data router of the epoch unit. Core loads take one of two slots and are answered in request
// order, TCM loads leaving in their request cycle and memory loads merging the youngest buffered
// bytes. Device loads wait in their slot for their match, for every older instruction to be
// verified and for older device stores to leave, then replay a logged value or read the device.
// While a verified interrupt entry waits for its release they wait too, so the handler's first
// reads are never logged in a stretch that a rollback can undo. A rewind voids every AHB memory
// load, which the core gets a dummy word for at once, so recovery never waits for AHB memory.
`include "dor_assert.svh"

module dor_data_router
  import dor_pkg::*;
  import dor_epoch_pkg::*;
#(
  parameter int unsigned ItcmBytes = 65536,
  parameter int unsigned DtcmBytes = 65536
) (
  input logic clk_i,
  input logic rst_ni,

  input  dreq_t      dreq_i,
  output logic       dreq_ready_o,
  output drsp_t      drsp_o,
  input  kill_t      kill_i,
  input  logic       rewind_i,
  input  tag_event_t match_i,
  input  tag_t       verify_next_i,
  input  logic       entry_open_i,
  input  logic       device_hold_i,

  output sb_push_t                  sb_push_o,
  input  logic                      sb_full_i,
  output logic                      sb_lookup_valid_o,
  output logic      [WordAddrW-1:0] sb_lookup_waddr_o,
  input  logic                      sb_fwd_wait_i,
  input  sb_fwd_t                   sb_fwd_i,
  input  sb_drain_t                 sb_drain_i,
  output logic                      sb_drain_accept_o,
  input  logic      [  SbDepth-1:0] sb_device_i,
  input  logic      [  SbDepth-1:0] sb_device_unreleased_i,
  input  logic      [  SbDepth-1:0] sb_leave_i,

  output log_entry_t  log_append_o,
  output log_take_t   log_take_o,
  input  log_replay_t log_replay_i,
  input  logic        log_replay_active_i,
  input  logic        log_full_i,

  output tcm_req_t itcm_load_req_o,
  input  logic     itcm_load_ready_i,
  input  tcm_rsp_t itcm_load_rsp_i,
  output tcm_req_t dtcm_load_req_o,
  input  logic     dtcm_load_ready_i,
  input  tcm_rsp_t dtcm_load_rsp_i,
  output tcm_req_t itcm_drain_req_o,
  input  logic     itcm_drain_ready_i,
  output tcm_req_t dtcm_drain_req_o,
  input  logic     dtcm_drain_ready_i,
  output reg_req_t reg_req_o,
  input  logic     reg_ready_i,
  input  reg_rsp_t reg_rsp_i,
  output ahb_req_t ahb_req_o,
  input  logic     ahb_ready_i,
  input  ahb_rsp_t ahb_rsp_i,

  output logic loads_idle_o,
  output logic wait_commit_o,
  output logic tmr_mismatch_o
);

  localparam word_t TcmOffsetMask = 32'h0FFF_FFFF;

  typedef logic [$clog2(NumLoadSlots)-1:0] slot_idx_t;

  typedef enum logic [1:0] {
    SLOT_GATE  = 2'd0,
    SLOT_ISSUE = 2'd1,
    SLOT_BUSY  = 2'd2,
    SLOT_DONE  = 2'd3
  } slot_state_e;

  typedef struct packed {
    slot_state_e         state;
    target_e             target;
    logic                device;
    word_t               addr;
    size_e               size;
    tag_t                tag;
    logic                addr_ok;
    logic                matched;
    logic                young;
    logic [SbDepth-1:0]  older_dev;
    word_t               data;
    logic                err;
    logic                ecc_err;
    logic [NumLanes-1:0] fwd_mask;
    word_t               fwd_data;
    logic                fwd_err;
  } slot_t;

  // Request decode
  region_e req_region;
  target_e req_target;
  logic    req_device;
  logic    req_load;
  logic    req_store;
  logic    slot_free;
  logic    tcm_ready;
  logic    load_accept;
  logic    store_accept;
  logic    store_squash;
  logic    match_full;

  logic [NumLoadSlots-1:0] slot_valid_q, slot_valid_d;
  slot_t [NumLoadSlots-1:0] slot_q, slot_d;
  slot_idx_t alloc_q, alloc_d;
  slot_idx_t head_q, head_d;
  slot_idx_t other;

  assign req_region = addr_region(dreq_i.addr, ItcmBytes, DtcmBytes);
  assign req_target = region_target(req_region);
  assign req_device = region_is_device(req_region);
  assign req_load = dreq_i.valid && !dreq_i.write;
  assign req_store = dreq_i.valid && dreq_i.write;
  assign slot_free = !slot_valid_q[alloc_q];
  assign other = head_q + slot_idx_t'(1);

  always_comb begin
    unique case (req_target)
      TGT_ITCM: tcm_ready = itcm_load_ready_i;
      TGT_DTCM: tcm_ready = dtcm_load_ready_i;
      default:  tcm_ready = 1'b1;
    endcase
  end

  assign dreq_ready_o = !match_full && (dreq_i.write ? !sb_full_i : (slot_free && tcm_ready));
  assign load_accept  = req_load && dreq_ready_o;
  assign store_accept = req_store && dreq_ready_o;

  // TCM loads leave in the request cycle
  always_comb begin
    itcm_load_req_o = '0;
    itcm_load_req_o.valid = req_load && slot_free && (req_target == TGT_ITCM);
    itcm_load_req_o.addr = dreq_i.addr & TcmOffsetMask;
    itcm_load_req_o.strb = '1;
    dtcm_load_req_o = '0;
    dtcm_load_req_o.valid = req_load && slot_free && (req_target == TGT_DTCM);
    dtcm_load_req_o.addr = dreq_i.addr & TcmOffsetMask;
    dtcm_load_req_o.strb = '1;
  end

  // Stores into the buffer; a store killed in its own cycle is dropped
  assign store_squash = rewind_i || (kill_i.valid && tag_ge(dreq_i.tag, kill_i.tag));

  always_comb begin
    sb_push_o = '0;
    sb_push_o.valid = store_accept && !store_squash;
    sb_push_o.meta.waddr = dreq_i.addr[XLEN-1:2];
    sb_push_o.meta.offset = dreq_i.addr[1:0];
    sb_push_o.meta.strb = dreq_i.strb;
    sb_push_o.meta.size = dreq_i.size;
    sb_push_o.meta.target = req_target;
    sb_push_o.meta.device = req_device;
    sb_push_o.meta.tag = dreq_i.tag;
    sb_push_o.wdata = dreq_i.wdata;
  end

  // Forwarding lookup for memory loads
  logic      lookup;
  logic      lk_valid_q;
  slot_idx_t lk_slot_q;

  assign lookup = load_accept && !req_device &&
      ((req_target == TGT_ITCM) || (req_target == TGT_DTCM) || (req_target == TGT_AHB));
  assign sb_lookup_valid_o = lookup;
  assign sb_lookup_waddr_o = dreq_i.addr[XLEN-1:2];

  // Copy mismatches of the triplicated registers
  logic fwd_slot_mismatch;
  logic lk_valid_mismatch;
  logic lk_slot_mismatch;
  logic match_mismatch;
  logic issue_mismatch;
  logic slot_valid_mismatch;
  logic [NumLoadSlots-1:0] slot_mismatch;
  logic alloc_mismatch;
  logic head_mismatch;

  assign tmr_mismatch_o = |{fwd_slot_mismatch, lk_valid_mismatch, lk_slot_mismatch, match_mismatch,
                            issue_mismatch, slot_valid_mismatch, slot_mismatch, alloc_mismatch,
                            head_mismatch};

  // A load that found buffered bytes gets them one cycle later than the rest
  slot_idx_t fwd_slot_q;

  dor_tmr_reg #(
    .Width     ($bits(fwd_slot_q)),
    .ResetValue('0)
  ) u_fwd_slot (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (lk_slot_q),
    .q_o       (fwd_slot_q),
    .mismatch_o(fwd_slot_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(lk_valid_q)),
    .ResetValue(1'b0)
  ) u_lk_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (lookup),
    .q_o       (lk_valid_q),
    .mismatch_o(lk_valid_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(lk_slot_q)),
    .ResetValue('0)
  ) u_lk_slot (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (alloc_q),
    .q_o       (lk_slot_q),
    .mismatch_o(lk_slot_mismatch)
  );

  // Requests waiting for their compare
  logic      match_push;
  logic      match_device;
  logic      match_hit;
  slot_idx_t match_slot;

  assign match_push   = dreq_i.valid && dreq_ready_o && dreq_i.addr_ok;
  assign match_device = req_device && !dreq_i.write;

  dor_router_match u_match (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_i        (match_push),
    .push_tag_i    (dreq_i.tag),
    .push_slot_i   (alloc_q),
    .push_device_i (match_device),
    .push_dead_i   (store_squash),
    .kill_i        (kill_i),
    .rewind_i      (rewind_i),
    .match_i       (match_i),
    .full_o        (match_full),
    .hit_o         (match_hit),
    .slot_o        (match_slot),
    .tmr_mismatch_o(match_mismatch)
  );

  // Device load gate at the head slot
  // The head and issue views read only some slot fields
  // verilator lint_off UNUSEDSIGNAL
  slot_t head;
  // verilator lint_on UNUSEDSIGNAL
  logic  head_gate;
  logic  head_void;
  logic  gate_open;
  logic  replay_take;
  logic  gate_issue;
  logic  ahb_dead_pending;

  assign head = slot_q[head_q];
  assign head_gate = slot_valid_q[head_q] && (head.state == SLOT_GATE);
  assign head_void = rewind_i || (kill_i.valid && tag_ge(head.tag, kill_i.tag)) || !head.addr_ok;
  // An AHB device load behind a dead read stays in its slot, uncounted and voidable. So does
  // every device load while a rollback or core reset is on its way: recovery waits only for
  // reads that left before, and one leaving later would be answered to nobody.
  assign gate_open = head_gate && !head_void && head.matched && !entry_open_i && !device_hold_i &&
      (verify_next_i == head.tag) && (head.older_dev == '0) &&
      !((head.target == TGT_AHB) && ahb_dead_pending);
  assign replay_take = gate_open && log_replay_active_i;
  assign gate_issue = gate_open && !log_replay_active_i && !log_full_i;

  assign log_take_o.valid = replay_take;
  assign log_take_o.addr = head.addr;

  assign wait_commit_o = head_gate && !head_void &&
      (((head.older_dev & sb_device_unreleased_i) != '0) ||
       (!log_replay_active_i && log_full_i));

  // Issue to the register fabric and the AHB port; a load offered and not taken stays
  logic      issue_valid;
  slot_idx_t issue_slot;
  // verilator lint_off UNUSEDSIGNAL
  slot_t     issue;
  // verilator lint_on UNUSEDSIGNAL
  logic      issue_hold;
  slot_idx_t issue_hold_slot;
  logic      load_offer;
  logic      load_taken;
  logic      reg_done;
  slot_idx_t reg_done_slot;
  logic      ahb_done;
  slot_idx_t ahb_done_slot;

  always_comb begin
    issue_valid = 1'b0;
    issue_slot  = head_q;
    if (issue_hold) begin
      issue_valid = 1'b1;
      issue_slot  = issue_hold_slot;
    end else if (slot_valid_q[head_q] && (slot_q[head_q].state == SLOT_ISSUE)) begin
      issue_valid = 1'b1;
    end else if (slot_valid_q[other] && (slot_q[other].state == SLOT_ISSUE)) begin
      issue_valid = 1'b1;
      issue_slot  = other;
    end
  end
  assign issue = slot_q[issue_slot];

  dor_router_issue u_issue (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .issue_valid_i     (issue_valid),
    .issue_slot_i      (issue_slot),
    .issue_target_i    (issue.target),
    .issue_addr_i      (issue.addr),
    .issue_size_i      (issue.size),
    .issue_device_i    (issue.device),
    .issue_hold_o      (issue_hold),
    .issue_hold_slot_o (issue_hold_slot),
    .load_offer_o      (load_offer),
    .load_taken_o      (load_taken),
    .rewind_i          (rewind_i),
    .dead_pending_o    (ahb_dead_pending),
    .sb_drain_i        (sb_drain_i),
    .sb_drain_accept_o (sb_drain_accept_o),
    .itcm_drain_req_o  (itcm_drain_req_o),
    .itcm_drain_ready_i(itcm_drain_ready_i),
    .dtcm_drain_req_o  (dtcm_drain_req_o),
    .dtcm_drain_ready_i(dtcm_drain_ready_i),
    .reg_req_o         (reg_req_o),
    .reg_ready_i       (reg_ready_i),
    .reg_rsp_valid_i   (reg_rsp_i.valid),
    .ahb_req_o         (ahb_req_o),
    .ahb_ready_i       (ahb_ready_i),
    .ahb_rsp_valid_i   (ahb_rsp_i.valid),
    .reg_done_o        (reg_done),
    .reg_done_slot_o   (reg_done_slot),
    .ahb_done_o        (ahb_done),
    .ahb_done_slot_o   (ahb_done_slot),
    .tmr_mismatch_o    (issue_mismatch)
  );

  // Completions
  logic [NumLoadSlots-1:0] slot_busy;
  logic [NumLoadSlots-1:0] ahb_memory;

  always_comb begin
    for (int s = 0; s < NumLoadSlots; s++) begin
      slot_busy[s] = slot_valid_q[s] && (slot_q[s].state == SLOT_BUSY);
      ahb_memory[s] = slot_valid_q[s] && (slot_q[s].target == TGT_AHB) && !slot_q[s].device &&
          ((slot_q[s].state == SLOT_ISSUE) || (slot_q[s].state == SLOT_BUSY));
    end
  end

  logic  [NumLoadSlots-1:0] complete;
  word_t [NumLoadSlots-1:0] complete_data;
  logic  [NumLoadSlots-1:0] complete_err;
  logic  [NumLoadSlots-1:0] complete_ecc;

  function automatic slot_idx_t tcm_slot(logic [NumLoadSlots-1:0] valid,
                                         slot_t [NumLoadSlots-1:0] slots, slot_idx_t first,
                                         target_e target);
    slot_idx_t second;
    second = first + slot_idx_t'(1);
    if (valid[first] && (slots[first].state == SLOT_BUSY) && (slots[first].target == target)) begin
      return first;
    end
    return second;
  endfunction

  always_comb begin
    slot_idx_t itcm_slot;
    slot_idx_t dtcm_slot;
    complete = '0;
    complete_data = '0;
    complete_err = '0;
    complete_ecc = '0;
    itcm_slot = tcm_slot(slot_valid_q, slot_q, head_q, TGT_ITCM);
    dtcm_slot = tcm_slot(slot_valid_q, slot_q, head_q, TGT_DTCM);
    if (itcm_load_rsp_i.valid && slot_busy[itcm_slot] && (slot_q[itcm_slot].target == TGT_ITCM)) begin
      complete[itcm_slot] = 1'b1;
      complete_data[itcm_slot] = itcm_load_rsp_i.rdata;
      complete_ecc[itcm_slot] = itcm_load_rsp_i.ecc_err;
    end
    if (dtcm_load_rsp_i.valid && slot_busy[dtcm_slot] && (slot_q[dtcm_slot].target == TGT_DTCM)) begin
      complete[dtcm_slot] = 1'b1;
      complete_data[dtcm_slot] = dtcm_load_rsp_i.rdata;
      complete_ecc[dtcm_slot] = dtcm_load_rsp_i.ecc_err;
    end
    if (reg_done) begin
      complete[reg_done_slot] = 1'b1;
      complete_data[reg_done_slot] = reg_rsp_i.rdata;
      complete_err[reg_done_slot] = reg_rsp_i.err;
    end
    if (ahb_done) begin
      complete[ahb_done_slot] = 1'b1;
      complete_data[ahb_done_slot] = ahb_rsp_i.rdata;
      complete_err[ahb_done_slot] = ahb_rsp_i.err;
    end
  end

  // Device reads are logged when they complete, before the load retires
  logic [NumLoadSlots-1:0] log_candidate;
  always_comb begin
    log_append_o = '0;
    for (int s = 0; s < NumLoadSlots; s++) begin
      log_candidate[s] = complete[s] && slot_q[s].device;
      if (log_candidate[s]) begin
        log_append_o.valid = 1'b1;
        log_append_o.addr  = slot_q[s].addr;
        log_append_o.data  = complete_data[s];
        log_append_o.err   = complete_err[s];
        log_append_o.tag   = slot_q[s].tag;
      end
    end
  end

  // Response to the core from the head slot
  logic  deliver;
  word_t raw_data;
  logic  raw_err;
  logic  raw_ecc;

  assign deliver = slot_valid_q[head_q] && !head.young &&
      ((head.state == SLOT_DONE) || complete[head_q]);
  assign raw_data = complete[head_q] ? complete_data[head_q] : head.data;
  assign raw_err = complete[head_q] ? complete_err[head_q] : head.err;
  assign raw_ecc = complete[head_q] ? complete_ecc[head_q] : head.ecc_err;

  always_comb begin
    drsp_o = '0;
    drsp_o.valid = deliver;
    drsp_o.err = raw_err;
    drsp_o.ecc_err = raw_ecc || head.fwd_err;
    for (int l = 0; l < NumLanes; l++) begin
      drsp_o.rdata[8*l+:8] = head.fwd_mask[l] ? head.fwd_data[8*l+:8] : raw_data[8*l+:8];
    end
  end

  // Slot state
  always_comb begin
    slot_valid_d = slot_valid_q;
    slot_d = slot_q;
    alloc_d = alloc_q;
    head_d = head_q;

    for (int s = 0; s < NumLoadSlots; s++) begin
      slot_d[s].young = 1'b0;
      slot_d[s].older_dev = slot_q[s].older_dev & ~sb_leave_i;
      if (match_hit && match_slot == slot_idx_t'(s)) begin
        slot_d[s].matched = 1'b1;
      end

      // A device load that never left is answered with a dummy word
      if (slot_valid_q[s] && (slot_q[s].state == SLOT_GATE) &&
          (rewind_i || !slot_q[s].addr_ok ||
           (kill_i.valid && tag_ge(
              slot_q[s].tag, kill_i.tag
          )))) begin
        slot_d[s].state = SLOT_DONE;
        slot_d[s].data = '0;
        slot_d[s].err = 1'b0;
        slot_d[s].ecc_err = 1'b0;
      end

      if (complete[s]) begin
        slot_d[s].state = SLOT_DONE;
        slot_d[s].data = complete_data[s];
        slot_d[s].err = complete_err[s];
        slot_d[s].ecc_err = complete_ecc[s];
      end
    end

    // Gate outcome
    if (replay_take) begin
      slot_d[head_q].state = SLOT_DONE;
      slot_d[head_q].data = log_replay_i.data;
      slot_d[head_q].err = log_replay_i.err;
      slot_d[head_q].ecc_err = !log_replay_i.ok;
    end else if (gate_issue) begin
      slot_d[head_q].state = SLOT_ISSUE;
    end

    // Issued
    if (load_taken) begin
      slot_d[issue_slot].state = SLOT_BUSY;
    end

    // A rewind voids AHB memory loads, unless the answer comes in the rewind cycle
    for (int s = 0; s < NumLoadSlots; s++) begin
      if (rewind_i && ahb_memory[s] && !complete[s]) begin
        slot_d[s].state = SLOT_DONE;
        slot_d[s].data = '0;
        slot_d[s].err = 1'b0;
        slot_d[s].ecc_err = 1'b0;
      end
    end

    // Forwarded bytes arrive two cycles after the lookup, and the load stays young until then
    if (lk_valid_q && sb_fwd_wait_i) begin
      slot_d[lk_slot_q].young = 1'b1;
    end
    if (sb_fwd_i.valid) begin
      slot_d[fwd_slot_q].fwd_mask = sb_fwd_i.mask;
      slot_d[fwd_slot_q].fwd_data = sb_fwd_i.data;
      slot_d[fwd_slot_q].fwd_err  = sb_fwd_i.err;
    end

    if (deliver) begin
      slot_valid_d[head_q] = 1'b0;
      head_d = head_q + slot_idx_t'(1);
    end

    if (load_accept) begin
      slot_valid_d[alloc_q] = 1'b1;
      alloc_d = alloc_q + slot_idx_t'(1);
      slot_d[alloc_q] = '0;
      slot_d[alloc_q].target = req_target;
      slot_d[alloc_q].device = req_device;
      slot_d[alloc_q].addr = dreq_i.addr;
      slot_d[alloc_q].size = dreq_i.size;
      slot_d[alloc_q].tag = dreq_i.tag;
      slot_d[alloc_q].addr_ok = dreq_i.addr_ok;
      slot_d[alloc_q].young = 1'b1;
      slot_d[alloc_q].older_dev = sb_device_i & ~sb_leave_i;
      if (req_device) begin
        slot_d[alloc_q].state = SLOT_GATE;
      end else begin
        unique case (req_target)
          TGT_ITCM, TGT_DTCM: slot_d[alloc_q].state = SLOT_BUSY;
          TGT_AHB: slot_d[alloc_q].state = SLOT_ISSUE;
          default: begin
            slot_d[alloc_q].state = SLOT_DONE;
            slot_d[alloc_q].err   = 1'b1;
          end
        endcase
      end
    end
  end

  // A slot holds a device read from its completion to its delivery, and the slot state and
  // pointers decide which load gets which word. No check watches them, so every bit is voted.
  dor_tmr_reg #(
    .Width     ($bits(slot_valid_q)),
    .ResetValue('0)
  ) u_slot_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (slot_valid_d),
    .q_o       (slot_valid_q),
    .mismatch_o(slot_valid_mismatch)
  );

  for (genvar s = 0; s < NumLoadSlots; s++) begin : g_slot
    dor_tmr_reg #(
      .Width     ($bits(slot_t)),
      .ResetValue('0),
      .CheckKnown(1'b0)
    ) u_slot (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (slot_d[s]),
      .q_o       (slot_q[s]),
      .mismatch_o(slot_mismatch[s])
    );
  end

  dor_tmr_reg #(
    .Width     ($bits(alloc_q)),
    .ResetValue('0)
  ) u_alloc (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (alloc_d),
    .q_o       (alloc_q),
    .mismatch_o(alloc_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(head_q)),
    .ResetValue('0)
  ) u_head (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (head_d),
    .q_o       (head_q),
    .mismatch_o(head_mismatch)
  );

  // AHB memory loads are not counted
  always_comb begin
    loads_idle_o = 1'b1;
    for (int s = 0; s < NumLoadSlots; s++) begin
      if (slot_valid_q[s] && ((slot_q[s].state == SLOT_ISSUE) || (slot_q[s].state == SLOT_BUSY)) &&
          !ahb_memory[s]) begin
        loads_idle_o = 1'b0;
      end
    end
  end

  // Assertions
  `DOR_COVER(ReplayTaken_C, replay_take)
  `DOR_COVER(DeviceWaitsForCommit_C, wait_commit_o)
  `DOR_COVER(DeviceWaitsForEntry_C, head_gate && !head_void && head.matched && entry_open_i)
  `DOR_COVER(ForwardMerged_C, deliver && (head.fwd_mask != '0))
  logic issue_to_device;

  assign issue_to_device = load_offer && issue.device;

  `DOR_ASSERT(
      DeviceReadGated_A,
      issue_to_device |-> issue.matched && issue.addr_ok && (issue.older_dev == '0) && (verify_next_i == issue.tag))
  `DOR_ASSERT(NoLogAtOpenEntry_A, gate_open |-> !entry_open_i)
  `DOR_ASSERT(NoDeviceReadInHold_A, gate_open |-> !device_hold_i)
  `DOR_COVER(DeviceWaitsForHold_C, head_gate && !head_void && head.matched && device_hold_i)
  `DOR_ASSERT(DeviceReadAtHead_A, issue_to_device |-> (issue_slot == head_q))
  `DOR_ASSERT(AhbDeviceBehindDead_A,
              (issue_to_device && (issue.target == TGT_AHB) && !issue_hold) |-> !ahb_dead_pending)
  `DOR_COVER(AhbMemoryVoided_C, rewind_i && (ahb_memory != '0))
  `DOR_COVER(AhbDeviceWaitsForDead_C,
             head_gate && !head_void && (head.target == TGT_AHB) && ahb_dead_pending)
  `DOR_ASSERT(NoAppendInReplay_A, log_append_o.valid |-> !log_replay_active_i)
  `DOR_ASSERT(OneLogAppend_A, $onehot0(log_candidate))
  `DOR_ASSERT(CompleteBusy_A, (complete & ~slot_busy) == '0)
  `DOR_ASSERT_KNOWN(DrspValidKnown_A, drsp_o.valid)
  `DOR_ASSERT_KNOWN(ReadyKnown_A, dreq_ready_o)

endmodule
