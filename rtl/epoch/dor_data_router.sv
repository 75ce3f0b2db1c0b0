// Data router of the epoch unit. Core loads take one of two slots and are answered in request
// order, TCM loads leaving in their request cycle and memory loads merging the youngest buffered
// bytes. Device loads wait in their slot for their match, for every older instruction to be
// verified and for older device stores to leave, then replay a logged value or read the device.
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

  output sb_push_t                  sb_push_o,
  input  logic                      sb_full_i,
  output logic                      sb_lookup_valid_o,
  output logic      [WordAddrW-1:0] sb_lookup_waddr_o,
  // verilator lint_off UNUSEDSIGNAL
  input  sb_fwd_t                   sb_fwd_i,
  // verilator lint_on UNUSEDSIGNAL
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
  output logic wait_commit_o
);

  localparam int unsigned AhbDepth = 4;
  localparam int unsigned AhbPtrW = $clog2(AhbDepth) + 1;
  localparam int unsigned MatchDepth = 8;
  localparam int unsigned MatchPtrW = $clog2(MatchDepth) + 1;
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

  typedef struct packed {
    logic      load;
    slot_idx_t slot;
  } ahb_tag_t;

  typedef struct packed {
    tag_t      tag;
    slot_idx_t slot;
    logic      device;
    logic      dead;
  } match_wait_t;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
      lk_slot_q  <= '0;
    end else begin
      lk_valid_q <= lookup;
      lk_slot_q  <= alloc_q;
    end
  end

  // Requests waiting for their compare. The match stream follows request
  // order, so we pair each match with the oldest waiting request. A tag alone
  // is not enough, because a killed request and its reissue share a tag and
  // the stale match can arrive after the reissue.
  logic [MatchPtrW-1:0] match_rd_q, match_rd_d;
  logic [MatchPtrW-2:0] match_next_idx;
  logic [MatchPtrW-1:0] match_wr_q, match_wr_d;
  match_wait_t [MatchDepth-1:0] match_fifo_q, match_fifo_d;
  logic        [MatchPtrW-1:0] match_count;
  logic                        match_push;
  logic                        match_first;
  logic                        match_second;
  logic                        match_hit;
  slot_idx_t                   match_slot;
  match_wait_t                 match_head;
  match_wait_t                 match_next;

  assign match_count = match_wr_q - match_rd_q;
  assign match_full = (match_count == MatchPtrW'(MatchDepth));
  assign match_push = dreq_i.valid && dreq_ready_o && dreq_i.addr_ok;
  assign match_head = match_fifo_q[match_rd_q[MatchPtrW-2:0]];
  assign match_next_idx = match_rd_q[MatchPtrW-2:0] + 1'b1;
  assign match_next = match_fifo_q[match_next_idx];

  // After a rewind every match is stale until the first new request is queued: the
  // checker's last request before its flush is compared before the restarted core can
  // issue again, so matches of the new requests always come after that push.
  logic match_stale_q;
  logic match_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_stale_q <= 1'b0;
    end else if (rewind_i) begin
      match_stale_q <= 1'b1;
    end else if (match_push) begin
      match_stale_q <= 1'b0;
    end
  end

  assign match_live = match_i.valid && !match_stale_q && !rewind_i;

  // A request whose compare failed never gets a match, so one entry may be skipped
  assign match_first = match_live && (match_count != '0) && (match_head.tag == match_i.tag);
  assign match_second = match_live && !match_first && (match_count > MatchPtrW'(1)) &&
      (match_next.tag == match_i.tag);
  assign match_hit = (match_first && match_head.device && !match_head.dead) ||
      (match_second && match_next.device && !match_next.dead);
  assign match_slot = match_first ? match_head.slot : match_next.slot;

  always_comb begin
    match_fifo_d = match_fifo_q;
    match_rd_d   = match_rd_q;
    match_wr_d   = match_wr_q;
    if (match_first) begin
      match_rd_d = match_rd_q + MatchPtrW'(1);
    end else if (match_second) begin
      match_rd_d = match_rd_q + MatchPtrW'(2);
    end

    // Killed requests keep their place until their match drains. A rewind empties the
    // queue, because the lockstep stops matching from the flagged tag.
    for (int i = 0; i < MatchDepth; i++) begin
      if (kill_i.valid && tag_ge(match_fifo_q[i].tag, kill_i.tag)) begin
        match_fifo_d[i].dead = 1'b1;
      end
    end
    if (rewind_i) begin
      match_rd_d = match_wr_q;
    end

    if (match_push) begin
      match_fifo_d[match_wr_q[MatchPtrW-2:0]].tag = dreq_i.tag;
      match_fifo_d[match_wr_q[MatchPtrW-2:0]].slot = alloc_q;
      match_fifo_d[match_wr_q[MatchPtrW-2:0]].device = req_device && !dreq_i.write;
      match_fifo_d[match_wr_q[MatchPtrW-2:0]].dead = store_squash;
      match_wr_d = match_wr_q + MatchPtrW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_fifo_q <= '0;
      match_rd_q   <= '0;
      match_wr_q   <= '0;
    end else begin
      match_fifo_q <= match_fifo_d;
      match_rd_q   <= match_rd_d;
      match_wr_q   <= match_wr_d;
    end
  end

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

  assign head = slot_q[head_q];
  assign head_gate = slot_valid_q[head_q] && (head.state == SLOT_GATE);
  assign head_void = rewind_i || (kill_i.valid && tag_ge(head.tag, kill_i.tag)) || !head.addr_ok;
  assign gate_open = head_gate && !head_void && head.matched &&
      (verify_next_i == head.tag) && (head.older_dev == '0);
  assign replay_take = gate_open && log_replay_active_i;
  assign gate_issue = gate_open && !log_replay_active_i && !log_full_i;

  assign log_take_o.valid = replay_take;
  assign log_take_o.addr = head.addr;

  assign wait_commit_o = head_gate && !head_void &&
      (((head.older_dev & sb_device_unreleased_i) != '0) ||
       (!log_replay_active_i && log_full_i));

  // Issue to the register fabric and the AHB port
  logic      issue_valid;
  slot_idx_t issue_slot;
  // verilator lint_off UNUSEDSIGNAL
  slot_t     issue;
  // verilator lint_on UNUSEDSIGNAL
  logic      ahb_full;
  logic      reg_load;
  logic      ahb_load;
  logic      reg_drain;
  logic      ahb_drain;
  logic      ahb_accept;
  logic ahb_hold_drain_q, ahb_hold_drain_d;
  logic reg_hold_drain_q, reg_hold_drain_d;
  logic issue_hold_q, issue_hold_d;
  slot_idx_t issue_hold_slot_q;

  always_comb begin
    issue_valid = 1'b0;
    issue_slot  = head_q;
    if (issue_hold_q) begin
      issue_valid = 1'b1;
      issue_slot  = issue_hold_slot_q;
    end else if (slot_valid_q[head_q] && (slot_q[head_q].state == SLOT_ISSUE)) begin
      issue_valid = 1'b1;
    end else if (slot_valid_q[other] && (slot_q[other].state == SLOT_ISSUE)) begin
      issue_valid = 1'b1;
      issue_slot  = other;
    end
  end
  assign issue = slot_q[issue_slot];

  logic [AhbPtrW-1:0] ahb_count_q;
  assign ahb_full  = (ahb_count_q == AhbPtrW'(AhbDepth));

  assign reg_load  = issue_valid && (issue.target == TGT_REG) && !reg_hold_drain_q;
  assign ahb_load  = issue_valid && (issue.target == TGT_AHB) && !ahb_full && !ahb_hold_drain_q;
  assign reg_drain = sb_drain_i.valid && (sb_drain_i.target == TGT_REG) && !reg_load;
  assign ahb_drain = sb_drain_i.valid && (sb_drain_i.target == TGT_AHB) && !ahb_load && !ahb_full;

  always_comb begin
    reg_req_o = '0;
    if (reg_load) begin
      reg_req_o.valid = 1'b1;
      reg_req_o.addr  = issue.addr[RegAddrBits-1:0];
      reg_req_o.strb  = size_strb(issue.size, issue.addr[1:0]);
      reg_req_o.src   = REG_SRC_CORE;
    end else if (reg_drain) begin
      reg_req_o.valid = 1'b1;
      reg_req_o.write = 1'b1;
      reg_req_o.addr  = sb_drain_i.addr[RegAddrBits-1:0];
      reg_req_o.wdata = sb_drain_i.wdata;
      reg_req_o.strb  = sb_drain_i.strb;
      reg_req_o.src   = REG_SRC_DRAIN;
    end
  end

  always_comb begin
    ahb_req_o = '0;
    if (ahb_load) begin
      ahb_req_o.valid = 1'b1;
      ahb_req_o.addr  = issue.addr;
      ahb_req_o.size  = issue.size;
    end else if (ahb_drain) begin
      ahb_req_o.valid = 1'b1;
      ahb_req_o.write = 1'b1;
      ahb_req_o.addr  = sb_drain_i.addr;
      ahb_req_o.size  = sb_drain_i.size;
      ahb_req_o.wdata = sb_drain_i.wdata;
    end
  end

  assign ahb_accept = ahb_req_o.valid && ahb_ready_i;

  // An offer stays on its port until it is taken
  assign reg_hold_drain_d = reg_drain && !reg_ready_i;
  assign ahb_hold_drain_d = ahb_drain && !ahb_ready_i;
  assign issue_hold_d = (reg_load && !reg_ready_i) || (ahb_load && !ahb_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_hold_drain_q <= 1'b0;
      ahb_hold_drain_q <= 1'b0;
      issue_hold_q <= 1'b0;
      issue_hold_slot_q <= '0;
    end else begin
      reg_hold_drain_q <= reg_hold_drain_d;
      ahb_hold_drain_q <= ahb_hold_drain_d;
      issue_hold_q <= issue_hold_d;
      issue_hold_slot_q <= issue_slot;
    end
  end

  // Drains to the TCMs
  always_comb begin
    itcm_drain_req_o = '0;
    itcm_drain_req_o.valid = sb_drain_i.valid && (sb_drain_i.target == TGT_ITCM);
    itcm_drain_req_o.write = 1'b1;
    itcm_drain_req_o.addr = {sb_drain_i.addr[XLEN-1:2], 2'b00} & TcmOffsetMask;
    itcm_drain_req_o.strb = sb_drain_i.strb;
    itcm_drain_req_o.wdata = sb_drain_i.wdata;
    dtcm_drain_req_o = itcm_drain_req_o;
    dtcm_drain_req_o.valid = sb_drain_i.valid && (sb_drain_i.target == TGT_DTCM);
  end

  // A store to no region was faulted by the core, so it is dropped here
  assign sb_drain_accept_o = (itcm_drain_req_o.valid && itcm_drain_ready_i) ||
      (dtcm_drain_req_o.valid && dtcm_drain_ready_i) ||
      (reg_drain && reg_ready_i) || (ahb_drain && ahb_ready_i) ||
      (sb_drain_i.valid && (sb_drain_i.target == TGT_NONE));

  // Order of AHB transfers for the responses
  ahb_tag_t [AhbDepth-1:0] ahb_fifo_q;
  logic     [ AhbPtrW-1:0] ahb_rd_q;
  logic     [ AhbPtrW-1:0] ahb_wr_q;
  ahb_tag_t                ahb_first;

  assign ahb_count_q = ahb_wr_q - ahb_rd_q;

  // Responses to requests made before a reset of this unit are ignored
  logic ahb_rsp_valid;
  assign ahb_rsp_valid = ahb_rsp_i.valid && (ahb_count_q != '0);
  assign ahb_first = ahb_fifo_q[ahb_rd_q[AhbPtrW-2:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahb_fifo_q <= '0;
      ahb_rd_q   <= '0;
      ahb_wr_q   <= '0;
    end else begin
      if (ahb_accept) begin
        ahb_fifo_q[ahb_wr_q[AhbPtrW-2:0]].load <= ahb_load;
        ahb_fifo_q[ahb_wr_q[AhbPtrW-2:0]].slot <= issue_slot;
        ahb_wr_q <= ahb_wr_q + AhbPtrW'(1);
      end
      if (ahb_rsp_valid) begin
        ahb_rd_q <= ahb_rd_q + AhbPtrW'(1);
      end
    end
  end

  // Register fabric answers one cycle after the request
  logic      reg_pend_q;
  slot_idx_t reg_pend_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_pend_q <= 1'b0;
      reg_pend_slot_q <= '0;
    end else begin
      reg_pend_q <= reg_load && reg_ready_i;
      reg_pend_slot_q <= issue_slot;
    end
  end

  // Completions
  logic [NumLoadSlots-1:0] slot_busy;

  always_comb begin
    for (int s = 0; s < NumLoadSlots; s++) begin
      slot_busy[s] = slot_valid_q[s] && (slot_q[s].state == SLOT_BUSY);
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
    if (reg_pend_q && reg_rsp_i.valid) begin
      complete[reg_pend_slot_q] = 1'b1;
      complete_data[reg_pend_slot_q] = reg_rsp_i.rdata;
      complete_err[reg_pend_slot_q] = reg_rsp_i.err;
    end
    if (ahb_rsp_valid && ahb_first.load) begin
      complete[ahb_first.slot] = 1'b1;
      complete_data[ahb_first.slot] = ahb_rsp_i.rdata;
      complete_err[ahb_first.slot] = ahb_rsp_i.err;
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
    if ((reg_load && reg_ready_i) || (ahb_load && ahb_ready_i)) begin
      slot_d[issue_slot].state = SLOT_BUSY;
    end

    // Forwarded bytes arrive one cycle after the lookup
    if (lk_valid_q) begin
      slot_d[lk_slot_q].fwd_mask = sb_fwd_i.mask;
      slot_d[lk_slot_q].fwd_data = sb_fwd_i.data;
      slot_d[lk_slot_q].fwd_err  = sb_fwd_i.err;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_q <= '0;
      alloc_q <= '0;
      head_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      slot_q <= slot_d;
      alloc_q <= alloc_d;
      head_q <= head_d;
    end
  end

  always_comb begin
    loads_idle_o = 1'b1;
    for (int s = 0; s < NumLoadSlots; s++) begin
      if (slot_valid_q[s] && ((slot_q[s].state == SLOT_ISSUE) || (slot_q[s].state == SLOT_BUSY))) begin
        loads_idle_o = 1'b0;
      end
    end
  end

  // Assertions
  `DOR_COVER(StaleMatch_C, match_first && match_head.dead)
  `DOR_COVER(ReplayTaken_C, replay_take)
  `DOR_COVER(DeviceWaitsForCommit_C, wait_commit_o)
  `DOR_COVER(ForwardMerged_C, deliver && (head.fwd_mask != '0))
  `DOR_COVER(DrainHeldOnPort_C, reg_hold_drain_q || ahb_hold_drain_q)
  logic issue_to_device;

  assign issue_to_device = (reg_load || ahb_load) && issue.device;

  `DOR_ASSERT(
      DeviceReadGated_A,
      issue_to_device |-> issue.matched && issue.addr_ok && (issue.older_dev == '0) && (verify_next_i == issue.tag))
  `DOR_ASSERT(DeviceReadAtHead_A, issue_to_device |-> (issue_slot == head_q))
  `DOR_ASSERT(NoAppendInReplay_A, log_append_o.valid |-> !log_replay_active_i)
  `DOR_ASSERT(OneLogAppend_A, $onehot0(log_candidate))
  `DOR_ASSERT(MatchFifoBounded_A, match_count <= MatchPtrW'(MatchDepth))
  `DOR_ASSERT(MatchExpected_A, match_live |-> (match_count != '0))
  `DOR_ASSERT(AhbFifoBounded_A, ahb_count_q <= AhbPtrW'(AhbDepth))
  `DOR_ASSERT(RegRspOnTime_A, reg_pend_q |-> reg_rsp_i.valid)
  `DOR_ASSERT(CompleteBusy_A, (complete & ~slot_busy) == '0)
  `DOR_ASSERT(RegOfferHeld_A, (reg_req_o.valid && !reg_ready_i) |=> reg_req_o.valid)
  `DOR_ASSERT(AhbOfferHeld_A, (ahb_req_o.valid && !ahb_ready_i) |=> $stable(ahb_req_o))
  `DOR_ASSERT_KNOWN(DrspValidKnown_A, drsp_o.valid)
  `DOR_ASSERT_KNOWN(ReadyKnown_A, dreq_ready_o)

endmodule
