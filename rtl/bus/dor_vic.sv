// Vectored interrupt controller: 32 sources with enable, a 3-bit priority and an
// edge or level type. We present the highest-priority enabled pending source to
// the core, lowest index first on a tie. An edge source stays pending until the
// verified retire bundle of its interrupt entry arrives. The entry becomes final at
// the next release of the epoch unit, and a rollback before that sets the source
// pending again, so the undone entry is taken again. A rise while the entry waits for
// that release, or a software set of the source, is kept in an again bit and pends the
// source once the entry is final.
// Both cores take the same request, so no compare sees an upset here, and all state,
// the software-written configuration included, is triplicated.
`include "dor_assert.svh"

module dor_vic
  import dor_pkg::*;
  import dor_safety_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  reg_req_t              reg_req_i,
  output reg_rsp_t              reg_rsp_o,
  input  logic     [NumIrq-1:0] src_i,
  input  retire_t               vret_i,
  input  logic                  release_i,
  input  rewind_t               rewind_i,
  input  logic                  mask_i,
  output irq_req_t              irq_o,
  output logic                  tmr_mismatch_o
);

  localparam int unsigned PrioW = 3;
  localparam int unsigned NumPrio = 1 << PrioW;
  localparam int unsigned PrioFieldW = 4;
  localparam int unsigned PrioPerWord = XLEN / PrioFieldW;

  localparam reg_off_t PendingOff = 12'h000;
  localparam reg_off_t PendSetOff = 12'h004;
  localparam reg_off_t PendClrOff = 12'h008;
  localparam reg_off_t EnableOff = 12'h00C;
  localparam reg_off_t TypeOff = 12'h010;
  localparam reg_off_t ActiveOff = 12'h014;
  localparam reg_off_t RawOff = 12'h018;
  localparam reg_off_t PrioBaseOff = 12'h020;

  localparam int unsigned ActiveValidBit = 31;
  localparam int unsigned ActiveMaskedBit = 30;

  typedef logic [NumIrq-1:0] irq_vec_t;
  typedef logic [PrioW-1:0] prio_t;

  // Copy mismatches of the triplicated registers
  logic enable_mismatch;
  logic edge_mismatch;
  logic prio_mismatch;
  logic state_mismatch;
  logic rsp_mismatch;

  assign tmr_mismatch_o = |{enable_mismatch, edge_mismatch, prio_mismatch, state_mismatch,
                            rsp_mismatch};

  // Register access
  reg_off_t       offset;
  logic           wr_en;
  word_t          wr_bits;
  logic           prio_sel;
  logic     [1:0] prio_word;

  assign offset    = reg_req_i.addr[RegOffW-1:0];
  assign wr_en     = reg_req_i.valid && reg_req_i.write;
  assign wr_bits   = strb_merge('0, reg_req_i.wdata, reg_req_i.strb);
  assign prio_sel  = (offset[RegOffW-1:4] == PrioBaseOff[RegOffW-1:4]);
  assign prio_word = offset[3:2];

  // Configuration, triplicated because an upset would last until software writes it again
  irq_vec_t              enable_q;
  irq_vec_t              enable_d;
  irq_vec_t              edge_q;
  irq_vec_t              edge_d;
  prio_t    [NumIrq-1:0] prio_q;
  prio_t    [NumIrq-1:0] prio_d;

  always_comb begin
    enable_d = enable_q;
    edge_d   = edge_q;
    prio_d   = prio_q;
    if (wr_en && offset == EnableOff) begin
      enable_d = strb_merge(enable_q, reg_req_i.wdata, reg_req_i.strb);
    end
    if (wr_en && offset == TypeOff) begin
      edge_d = strb_merge(edge_q, reg_req_i.wdata, reg_req_i.strb);
    end
    if (wr_en && prio_sel) begin
      for (int f = 0; f < PrioPerWord; f++) begin
        if (reg_req_i.strb[f/2]) begin
          prio_d[int'(prio_word)*PrioPerWord+f] = reg_req_i.wdata[f*PrioFieldW+:PrioW];
        end
      end
    end
  end

  dor_tmr_reg #(
    .Width     (NumIrq),
    .ResetValue('0)
  ) u_enable (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (enable_d),
    .q_o       (enable_q),
    .mismatch_o(enable_mismatch)
  );

  dor_tmr_reg #(
    .Width     (NumIrq),
    .ResetValue('1)
  ) u_edge (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (edge_d),
    .q_o       (edge_q),
    .mismatch_o(edge_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(prio_q)),
    .ResetValue('0)
  ) u_prio (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (prio_d),
    .q_o       (prio_q),
    .mismatch_o(prio_mismatch)
  );

  // Pending bits
  // New fields go on top, so the bit positions of the older ones stay where tests expect them
  typedef struct packed {
    irq_vec_t          again;
    irq_vec_t          redo;
    irq_vec_t          src_prev;
    irq_vec_t          pending;
    irq_vec_t          unconfirmed;
    logic              irq_valid;
    logic [IrqIdW-1:0] irq_id;
  } state_t;

  state_t                        state_q;
  state_t                        state_d;
  logic     [$bits(state_t)-1:0] state_bits;

  irq_vec_t                      sources;
  irq_vec_t                      src_prev_q;
  irq_vec_t                      pending_q;
  irq_vec_t                      pending_d;
  irq_vec_t                      rise;
  irq_vec_t                      set_bits;
  irq_vec_t                      clear_bits;
  irq_vec_t                      ack_bits;
  irq_vec_t                      effective_q;
  irq_vec_t                      effective_d;
  irq_vec_t                      unconfirmed_q;
  irq_vec_t                      unconfirmed_d;
  irq_vec_t                      undone_bits;
  irq_vec_t                      waiting;
  irq_vec_t                      confirm;
  irq_vec_t                      to_again;
  irq_vec_t                      set_write;
  irq_vec_t                      clr_write;
  irq_vec_t                      edge_request;
  irq_vec_t                      again_q;
  irq_vec_t                      again_d;
  irq_vec_t                      redo_q;
  irq_vec_t                      redo_d;
  logic                          rollback;

  // Reserved sources are cut off at every input, so no set, again or unconfirmed bit can hold one
  assign sources = src_i & ~IrqReserved;
  assign rise = sources & ~src_prev_q;

  always_comb begin
    ack_bits = '0;
    if (vret_i.valid && vret_i.cls == CLS_IRQ && !IrqReserved[vret_i.irq_id]) begin
      ack_bits[vret_i.irq_id] = 1'b1;
    end
  end

  // Entries verified since the last release. A release covers every entry verified up to
  // its own cycle, because it always carries the newest verified tag. An entry verified in
  // the cycle of a rollback is undone with the rest.
  assign rollback = rewind_i.valid && rewind_i.rollback;
  assign undone_bits = rollback ? unconfirmed_q : '0;

  always_comb begin
    unconfirmed_d = unconfirmed_q | ack_bits;
    if (release_i || rollback) begin
      unconfirmed_d = '0;
    end
  end

  // Second requests. An entry is outstanding from its acknowledge (even one a rollback refuses)
  // to the release that confirms it, and from a rollback that undoes it to its next
  // acknowledge. A rise or a PEND_SET bit of an edge source meanwhile is held apart, so the
  // next entry is taken only once this one can no longer be undone. A rollback that re-pends
  // a source already pending also holds the later request apart. A PEND_CLR ends a re-taken
  // entry, and a request in its cycle then pends the source as usual.
  assign set_write = (wr_en && offset == PendSetOff) ? wr_bits & ~IrqReserved : '0;
  assign clr_write = (wr_en && offset == PendClrOff) ? wr_bits : '0;
  assign edge_request = (rise | set_write) & edge_q;
  assign waiting = unconfirmed_q | ack_bits | (redo_q & ~clr_write);
  assign redo_d = ((redo_q & ~(rollback ? '0 : ack_bits)) | undone_bits) & ~clr_write & edge_d;
  assign confirm = release_i ? (unconfirmed_q | ack_bits) & ~redo_d : '0;
  assign to_again = edge_request & waiting & ~confirm;
  assign again_d = ((((again_q & ~confirm) | (undone_bits & pending_q)) & ~clr_write) | to_again) &
      edge_d;

  assign set_bits = (edge_request & ~to_again) | (set_write & ~edge_q) | undone_bits |
      (again_q & confirm);
  assign clear_bits = (rollback ? '0 : ack_bits) | clr_write;
  assign pending_d = (pending_q & ~clear_bits) | set_bits;
  assign effective_q = pending_q | (sources & ~edge_q);
  assign effective_d = pending_d | (sources & ~edge_d);

  assign src_prev_q = state_q.src_prev;
  assign pending_q = state_q.pending;
  assign unconfirmed_q = state_q.unconfirmed;
  assign again_q = state_q.again;
  assign redo_q = state_q.redo;

  // Selection by priority level, then lowest index
  irq_vec_t               request;
  irq_vec_t [NumPrio-1:0] level_hits;
  irq_vec_t               winners;
  logic                   any_request;
  logic     [ IrqIdW-1:0] winner_id;

  assign request     = effective_d & enable_d;
  assign any_request = |request;

  always_comb begin
    for (int p = 0; p < NumPrio; p++) begin
      for (int i = 0; i < NumIrq; i++) begin
        level_hits[p][i] = request[i] && (prio_d[i] == prio_t'(p));
      end
    end
  end

  always_comb begin
    winners = '0;
    for (int p = 0; p < NumPrio; p++) begin
      if (|level_hits[p]) begin
        winners = level_hits[p];
      end
    end
  end

  always_comb begin
    winner_id = '0;
    for (int i = NumIrq - 1; i >= 0; i--) begin
      if (winners[i]) begin
        winner_id = IrqIdW'(i);
      end
    end
  end

  logic              irq_valid_q;
  logic [IrqIdW-1:0] irq_id_q;

  assign irq_valid_q = state_q.irq_valid;
  assign irq_id_q    = state_q.irq_id;

  // Triplicated state
  always_comb begin
    state_d.src_prev    = sources;
    state_d.pending     = pending_d;
    state_d.unconfirmed = unconfirmed_d;
    state_d.again       = again_d;
    state_d.redo        = redo_d;
    state_d.irq_valid   = any_request;
    state_d.irq_id      = winner_id;
  end

  dor_tmr_reg #(
    .Width     ($bits(state_t)),
    .ResetValue('0)
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (state_d),
    .q_o       (state_bits),
    .mismatch_o(state_mismatch)
  );

  assign state_q = state_t'(state_bits);

  // Held off during replay so a handler never consumes a logged value
  assign irq_o.valid = irq_valid_q && !mask_i;
  assign irq_o.id    = irq_id_q;

  // Read mux
  word_t rd_data;
  logic  rd_err;

  always_comb begin
    rd_data = '0;
    rd_err  = 1'b0;
    if (prio_sel) begin
      for (int f = 0; f < PrioPerWord; f++) begin
        rd_data[f*PrioFieldW+:PrioW] = prio_q[int'(prio_word)*PrioPerWord+f];
      end
    end else begin
      unique case (offset)
        PendingOff: rd_data = effective_q;
        PendSetOff: rd_data = '0;
        PendClrOff: rd_data = '0;
        EnableOff:  rd_data = enable_q;
        TypeOff:    rd_data = edge_q;
        ActiveOff: begin
          rd_data[ActiveValidBit]  = irq_valid_q;
          rd_data[ActiveMaskedBit] = mask_i;
          rd_data[IrqIdW-1:0]      = irq_id_q;
        end
        RawOff:     rd_data = sources;
        default:    rd_err = 1'b1;
      endcase
    end
  end

  // Response one cycle after the request
  dor_reg_rsp u_reg_rsp (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (reg_req_i.valid),
    .write_i       (reg_req_i.write),
    .rdata_i       (rd_data),
    .err_i         (rd_err),
    .rsp_o         (reg_rsp_o),
    .tmr_mismatch_o(rsp_mismatch)
  );

  // Only the entry marker and the source number of a retire bundle matter here
  logic unused_bits;
  assign unused_bits = ^{reg_req_i.addr[RegAddrBits-1:RegOffW], reg_req_i.addr[1:0],
                         reg_req_i.src, vret_i, rewind_i.tag};

  `DOR_ASSERT(RspFollowsReq, reg_req_i.valid |=> reg_rsp_o.valid)
  `DOR_ASSERT(RspOnlyAfterReq, !reg_req_i.valid |=> !reg_rsp_o.valid)
  `DOR_ASSERT(IrqMasked, mask_i |-> !irq_o.valid)
  `DOR_ASSERT(IrqIsEnabled, irq_valid_q |-> enable_q[irq_id_q])
  `DOR_ASSERT(EdgeIrqIsPending, irq_valid_q && edge_q[irq_id_q] |-> pending_q[irq_id_q])
  `DOR_ASSERT(RollbackNotReleased, rollback |-> !release_i)
  `DOR_ASSERT(AgainOnlyEdge, (again_q & ~edge_q) == '0)
  `DOR_ASSERT(ReservedNeverPending,
              ((pending_q | again_q | redo_q | unconfirmed_q | src_prev_q) & IrqReserved) == '0)
  `DOR_ASSERT(ReservedNeverPresented, irq_valid_q |-> !IrqReserved[irq_id_q])

  // A rise or PEND_SET bit of an edge source always leaves it pending or with its again bit set
`ifndef SYNTHESIS
  irq_vec_t request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
    end else begin
      request_q <= edge_request & edge_d;
    end
  end

  `DOR_ASSERT(EdgeRequestKept, (request_q & ~(pending_q | again_q)) == '0)
`endif
  `DOR_COVER(AgainSet_C, to_again != '0)
  `DOR_COVER(AgainOverRollback_C, rollback && ((again_q & unconfirmed_q) != '0))
  `DOR_ASSERT_KNOWN(VretValidKnown, vret_i.valid)
  `DOR_ASSERT_KNOWN(RewindValidKnown, rewind_i.valid)
  `DOR_ASSERT_KNOWN(IrqKnown, irq_o)

endmodule
