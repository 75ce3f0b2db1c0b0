// DR-01: device stores and loads on the register fabric, verification two to six cycles behind
module fv_dr01
  import dor_pkg::*;
  import dor_epoch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Core choices: a register instruction, or a device store or load
  input logic       issue_i,
  input logic       issue_memory_i,
  input logic       issue_store_i,
  input logic [1:0] issue_word_i,
  input logic [3:0] issue_data_i,

  // Lockstep choices inside the lag window
  input logic match_i,
  input logic verify_i,

  input logic [3:0] reg_rdata_i,
  input logic       ckpt_enable_i,
  input logic [4:0] sb_watermark_i
);

  localparam int unsigned MinLag = 2;
  localparam int unsigned MaxLag = 6;
  localparam int unsigned Bound = 12;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned AgeW = 3;

  typedef logic [QueueW-1:0] queue_idx_t;

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Unit under test
  dreq_t      dreq;
  logic       dreq_ready;
  drsp_t      drsp;
  kill_t      kill;
  retire_t    retire;
  tag_event_t match;
  retire_t    vret;
  rewind_t    rewind;
  sys_cfg_t   cfg;
  logic       all_verified;
  logic       drained;
  logic       stall;
  tag_event_t commit;
  logic       ckpt_valid;
  logic       loads_idle;
  logic       replay_active;
  logic [SbPtrW-1:0] released_pending;
  tcm_req_t   itcm_load_req;
  tcm_req_t   dtcm_load_req;
  tcm_req_t   itcm_drain_req;
  tcm_req_t   dtcm_drain_req;
  reg_req_t   reg_req;
  reg_rsp_t   reg_rsp;
  ahb_req_t   ahb_req;
  err_event_t err_replay;
  err_event_t err_log_parity;
  err_event_t err_sb_uncommit;
  err_event_t err_sb_commit;

  dor_epoch_unit u_epoch_unit (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .dreq_i            (dreq),
    .dreq_ready_o      (dreq_ready),
    .drsp_o            (drsp),
    .kill_i            (kill),
    .retire_i          (retire),
    .sync_wait_i       (1'b0),
    .match_i           (match),
    .vret_i            (vret),
    .csr_ok_i          (1'b1),
    .vcopy_ok_i        (1'b1),
    .rewind_i          (rewind),
    .core_reset_req_i  (1'b0),
    .ckpt_switch_hold_i  (1'b0),
    .device_hold_i       (1'b0),
    .cfg_i             (cfg),
    .all_verified_o    (all_verified),
    .drained_o         (drained),
    .stall_o           (stall),
    .commit_o          (commit),
    .commit_ready_o    (),
    .ckpt_valid_o      (ckpt_valid),
    .loads_idle_o      (loads_idle),
    .replay_active_o   (replay_active),
    .released_pending_o(released_pending),
    .itcm_load_req_o   (itcm_load_req),
    .itcm_load_ready_i (1'b1),
    .itcm_load_rsp_i   ('0),
    .dtcm_load_req_o   (dtcm_load_req),
    .dtcm_load_ready_i (1'b1),
    .dtcm_load_rsp_i   ('0),
    .itcm_drain_req_o  (itcm_drain_req),
    .itcm_drain_ready_i(1'b1),
    .dtcm_drain_req_o  (dtcm_drain_req),
    .dtcm_drain_ready_i(1'b1),
    .reg_req_o         (reg_req),
    .reg_ready_i       (1'b1),
    .reg_rsp_i         (reg_rsp),
    .ahb_req_o         (ahb_req),
    .ahb_ready_i       (1'b1),
    .ahb_rsp_i         ('0),
    .err_replay_o      (err_replay),
    .err_log_parity_o  (err_log_parity),
    .err_sb_uncommit_o (err_sb_uncommit),
    .err_sb_commit_o   (err_sb_commit),
    .err_order_o       ()
  );

  always_comb begin
    cfg = '0;
    cfg.ckpt_enable = ckpt_enable_i;
    cfg.sb_watermark = sb_watermark_i;
    kill = '0;
    rewind = '0;
  end

  // Register fabric answers every request one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp.valid <= reg_req.valid;
      reg_rsp.rdata <= word_t'(reg_rdata_i);
      reg_rsp.err <= 1'b0;
    end
  end

  // Core: one memory instruction at a time, stores retire after acceptance, loads on response
  typedef enum logic [1:0] {
    CORE_IDLE = 2'd0,
    CORE_REQUEST = 2'd1,
    CORE_LOAD = 2'd2,
    CORE_STORE = 2'd3
  } core_state_e;

  core_state_e core_state_q;
  tag_t        tag_q;
  dreq_t       request_q;
  logic        start;
  logic        register_insn;

  assign start = (core_state_q == CORE_IDLE) && issue_i && !stall;
  assign register_insn = start && !issue_memory_i;

  always_comb begin
    dreq = request_q;
    dreq.valid = (core_state_q == CORE_REQUEST);

    retire = '0;
    retire.tag = tag_q;
    retire.valid = register_insn || (core_state_q == CORE_STORE) ||
        ((core_state_q == CORE_LOAD) && drsp.valid);
    retire.store = (core_state_q == CORE_STORE);
    retire.dev_read = (core_state_q == CORE_LOAD);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_state_q <= CORE_IDLE;
      tag_q <= ResetTag;
      request_q <= '0;
    end else begin
      unique case (core_state_q)
        CORE_IDLE: begin
          if (start && issue_memory_i) begin
            core_state_q <= CORE_REQUEST;
            request_q <= '0;
            request_q.write <= issue_store_i;
            request_q.addr <= DevBase + word_t'({issue_word_i, 2'b00});
            request_q.size <= SIZE_WORD;
            request_q.strb <= '1;
            request_q.wdata <= word_t'(issue_data_i);
            request_q.tag <= tag_q;
            request_q.addr_ok <= 1'b1;
          end
        end
        CORE_REQUEST: begin
          if (dreq_ready) begin
            core_state_q <= request_q.write ? CORE_STORE : CORE_LOAD;
          end
        end
        default: begin
          if (retire.valid) begin
            core_state_q <= CORE_IDLE;
          end
        end
      endcase
      if (retire.valid) begin
        tag_q <= tag_q + tag_t'(1);
      end
    end
  end

  // Lockstep: matches and verification arrive MinLag to MaxLag cycles late, in order
  logic [AgeW-1:0] cycle_q;
  tag_t       [QueueDepth-1:0] match_tag_q;
  logic [QueueDepth-1:0][AgeW-1:0] match_time_q;
  logic [QueueW:0] match_rd_q;
  logic [QueueW:0] match_wr_q;
  logic [QueueDepth-1:0][AgeW-1:0] retire_time_q;
  tag_t verify_tag_q;
  logic [AgeW-1:0] match_age;
  logic [AgeW-1:0] verify_age;
  logic match_go;
  logic verify_go;

  assign match_age = cycle_q - match_time_q[match_rd_q[QueueW-1:0]];
  assign match_go = (match_rd_q != match_wr_q) && (match_age >= AgeW'(MinLag)) &&
      (match_i || (match_age >= AgeW'(MaxLag)));
  assign verify_age = cycle_q - retire_time_q[verify_tag_q[QueueW-1:0]];
  assign verify_go = (verify_tag_q != tag_q) && (verify_age >= AgeW'(MinLag)) &&
      (verify_i || (verify_age >= AgeW'(MaxLag)));

  always_comb begin
    match.valid = match_go;
    match.tag = match_tag_q[match_rd_q[QueueW-1:0]];
    vret = '0;
    vret.valid = verify_go;
    vret.tag = verify_tag_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      match_tag_q <= '0;
      match_time_q <= '0;
      match_rd_q <= '0;
      match_wr_q <= '0;
      retire_time_q <= '0;
      verify_tag_q <= ResetTag;
    end else begin
      cycle_q <= cycle_q + AgeW'(1);
      if (dreq.valid && dreq_ready) begin
        match_tag_q[match_wr_q[QueueW-1:0]] <= dreq.tag;
        match_time_q[match_wr_q[QueueW-1:0]] <= cycle_q;
        match_wr_q <= match_wr_q + 1'b1;
      end
      if (match_go) begin
        match_rd_q <= match_rd_q + 1'b1;
      end
      if (retire.valid) begin
        retire_time_q[tag_q[QueueW-1:0]] <= cycle_q;
      end
      if (verify_go) begin
        verify_tag_q <= verify_tag_q + tag_t'(1);
      end
    end
  end

  // Configuration held from reset
  logic       ckpt_enable_q;
  logic [4:0] sb_watermark_q;

  always_ff @(posedge clk_i) begin
    ckpt_enable_q  <= ckpt_enable_i;
    sb_watermark_q <= sb_watermark_i;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (sb_watermark_i < 5'(SbDepth));
    assume (!started_q || (ckpt_enable_i == ckpt_enable_q));
    assume (!started_q || (sb_watermark_i == sb_watermark_q));
  end

  // Property
  fv_dr01_check #(
    .Bound     (Bound),
    .MaxLag    (MaxLag),
    .MeasureLag(1'b0)
  ) u_dr01_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .dreq_i            (dreq),
    .retire_i          (retire),
    .vret_i            (vret),
    .reg_req_o         (reg_req),
    .ahb_req_o         (ahb_req),
    .dreq_ready_o      (dreq_ready),
    .kill_i            (kill),
    .rewind_i          (rewind),
    .csr_ok_i          (1'b1),
    .vcopy_ok_i        (1'b1),
    .reg_ready_i       (1'b1),
    .ahb_ready_i       (1'b1),
    .itcm_drain_ready_i(1'b1),
    .dtcm_drain_ready_i(1'b1),
    .replay_active_o   (replay_active),
    .loads_idle_o      (loads_idle),
    .ahb_idle_i        (1'b1),
    .device_load_i     (u_epoch_unit.u_data_router.req_device)
  );

endmodule
