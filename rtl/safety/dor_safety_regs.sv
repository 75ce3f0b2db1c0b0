// SAFETY block register decoder: configuration, lock, keys and read-back.
// We hold every software setting of the safety manager here so that the write-once
// LOCK bit guards all of them in one place. Command registers (kick, done, fire,
// clear, key) turn into one-cycle strobes towards the units that own the state.
`include "dor_assert.svh"

module dor_safety_regs
  import dor_pkg::*;
  import dor_build_pkg::*;
  import dor_safety_pkg::*;
#(
  parameter build_e Build = DefaultBuild
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  input  reg_req_t reg_req_i,
  output reg_rsp_t reg_rsp_o,

  // Ladder and collector status
  input esc_state_e                                  state_i,
  input logic                                        await_commit_i,
  input logic                                        in_window_i,
  input class_event_t                                class_event_i,
  input logic         [NumErrSrc-1:0]                sticky_i,
  input logic         [NumErrSrc-1:0]                pending_i,
  input logic         [NumErrSrc-1:0][ErrCountW-1:0] count_i,

  // Watchdog, deadline monitor and log status
  input word_t                         wdog_count_i,
  input word_t                         dl_misses_i,
  input word_t                         dl_cycles_i,
  input word_t                         dl_last_i,
  input logic       [FaultLogIdxW-1:0] log_write_index_i,
  input logic       [  FaultLogIdxW:0] log_fill_i,
  input word_t                         log_wraps_i,
  input word_t                         log_lost_i,
  input log_entry_t                    log_entry_i,

  // Configuration and strobes
  output err_class_e [   NumErrSrc-1:0] class_o,
  output logic       [   NumErrSrc-1:0] sticky_clear_o,
  output logic       [ DrainBoundW-1:0] drain_bound_o,
  output word_t                         reboot_window_o,
  output logic                          safe_release_o,
  output wdog_cfg_t                     wdog_cfg_o,
  output logic                          kick_o,
  output logic                          kick_key_ok_o,
  output logic                          dl_enable_o,
  output logic                          dl_done_o,
  output logic                          inj_enable_o,
  output inj_sel_t                      inj_sel_o,
  output logic                          inj_fire_o,
  output logic                          inj_event_o,
  output word_t                         inj_event_detail_o,
  output logic                          log_clear_o,
  output logic       [FaultLogIdxW-1:0] log_rd_index_o,
  output logic                          fault_o,
  output logic                          irq_o,
  output logic                          tmr_mismatch_o
);

  localparam int unsigned SrcIdxLsb = 2;
  localparam int unsigned SrcIdxW = 6;
  localparam int unsigned LogWordW = 2;
  localparam int unsigned LogIdxLsb = 4;
  localparam logic [3:0] AllBytes = 4'hF;
  localparam int unsigned StateW = $bits(esc_state_e);

  // Copy mismatches of the triplicated registers
  logic lock_mismatch;
  logic classes_mismatch;
  logic ladder_mismatch;
  logic wdog_mismatch;
  logic inject_mismatch;
  logic notify_mismatch;
  logic summary_mismatch;
  logic rsp_mismatch;

  assign tmr_mismatch_o = |{lock_mismatch, classes_mismatch, ladder_mismatch, wdog_mismatch,
                            inject_mismatch, notify_mismatch, summary_mismatch, rsp_mismatch};

  // Register access
  reg_off_t offset;
  logic     wr_en;
  word_t    wr_bits;

  assign offset  = reg_req_i.addr[RegOffW-1:0];
  assign wr_en   = reg_req_i.valid && reg_req_i.write;
  assign wr_bits = strb_merge('0, reg_req_i.wdata, reg_req_i.strb);

  function automatic logic hit(reg_off_t target, reg_off_t off);
    return off == target;
  endfunction

  // Array windows: class and count registers per source, log entries
  logic                class_sel;
  logic                count_sel;
  logic                log_sel;
  logic [ SrcIdxW-1:0] src_index;
  logic                src_in_range;
  logic [LogWordW-1:0] log_word;

  assign src_index = offset[SrcIdxLsb+:SrcIdxW];
  assign src_in_range = (src_index < SrcIdxW'(NumErrSrc));
  assign class_sel = (offset[RegOffW-1:8] == SafClassBase[RegOffW-1:8]) && src_in_range;
  assign count_sel = (offset[RegOffW-1:8] == SafCountBase[RegOffW-1:8]) && src_in_range;
  assign log_sel      = (offset[RegOffW-1:LogIdxLsb+FaultLogIdxW] ==
                         SafLogBase[RegOffW-1:LogIdxLsb+FaultLogIdxW]);
  assign log_word = offset[SrcIdxLsb+:LogWordW];

  assign log_rd_index_o = offset[LogIdxLsb+:FaultLogIdxW];

  // Settings
  //
  // Every setting that software writes, the lock and the first half of the release key sit in
  // triplicated registers, one per group. Each copy loads its part of settings_d every cycle,
  // which is the voted value unless a write changes it, so an upset copy is outvoted at once
  // and rewritten at the next edge.
  typedef struct packed {
    logic locked;
    logic key_armed;
  } lock_t;

  typedef struct packed {
    logic [DrainBoundW-1:0] drain_bound;
    word_t                  reboot_window;
  } ladder_t;

  typedef struct packed {
    logic     enable;
    inj_sel_t sel;
  } inject_t;

  typedef struct packed {
    logic [NumErrSrc-1:0] irq_enable;
    logic                 dl_enable;
  } notify_t;

  typedef struct packed {
    lock_t                      lock;
    err_class_e [NumErrSrc-1:0] classes;
    ladder_t                    ladder;
    wdog_cfg_t                  wdog;
    inject_t                    inject;
    notify_t                    notify;
  } settings_t;

  function automatic settings_t settings_reset();
    settings_t reset_value;
    reset_value = '0;
    for (int s = 0; s < NumErrSrc; s++) begin
      reset_value.classes[s] = err_min_class(err_src_e'(s));
    end
    reset_value.ladder.drain_bound = DrainBoundReset;
    reset_value.ladder.reboot_window = RebootWindowReset;
    reset_value.wdog.window = WdogWindowReset;
    reset_value.wdog.timeout = WdogTimeoutReset;
    return reset_value;
  endfunction

  localparam settings_t SettingsReset = settings_reset();

  settings_t                    settings_q;
  settings_t                    settings_d;
  lock_t                        lock_q;
  err_class_e [  NumErrSrc-1:0] class_q;
  ladder_t                      ladder_q;
  wdog_cfg_t                    wdog_cfg_q;
  inject_t                      inject_q;
  notify_t                      notify_q;
  logic                         locked_q;
  logic                         key_armed_q;
  logic       [DrainBoundW-1:0] drain_bound_q;
  word_t                        reboot_window_q;
  logic                         inj_enable_q;
  inj_sel_t                     inj_sel_q;
  logic       [  NumErrSrc-1:0] irq_enable_q;
  logic                         dl_enable_q;

  assign settings_q = '{
          lock: lock_q,
          classes: class_q,
          ladder: ladder_q,
          wdog: wdog_cfg_q,
          inject: inject_q,
          notify: notify_q
      };

  assign locked_q = lock_q.locked;
  assign key_armed_q = lock_q.key_armed;
  assign drain_bound_q = ladder_q.drain_bound;
  assign reboot_window_q = ladder_q.reboot_window;
  assign inj_enable_q = inject_q.enable;
  assign inj_sel_q = inject_q.sel;
  assign irq_enable_q = notify_q.irq_enable;
  assign dl_enable_q = notify_q.dl_enable;

  logic  cfg_wr;
  logic  key_wr;
  logic  key_full;
  word_t drain_wdata;
  word_t irq_wdata;

  assign cfg_wr      = wr_en && !locked_q;
  assign key_full    = (reg_req_i.strb == AllBytes);
  assign key_wr      = wr_en && hit(SafKeyOff, offset) && (reg_req_i.src == REG_SRC_APB);
  assign drain_wdata = strb_merge(word_t'(drain_bound_q), reg_req_i.wdata, reg_req_i.strb);
  assign irq_wdata   = strb_merge(word_t'(irq_enable_q), reg_req_i.wdata, reg_req_i.strb);

  always_comb begin
    settings_d = settings_q;

    // Lock, write once
    if (wr_en && hit(SafLockOff, offset) && wr_bits[0]) begin
      settings_d.lock.locked = 1'b1;
    end

    // Keyed release from the host: two consecutive key writes
    if (key_wr) begin
      settings_d.lock.key_armed = key_full && (reg_req_i.wdata == SafeKeyFirst);
    end

    // Locked configuration
    if (cfg_wr) begin
      for (int s = 0; s < NumErrSrc; s++) begin
        if (class_sel && reg_req_i.strb[0] && src_index == SrcIdxW'(s)) begin
          settings_d.classes[s] = class_clamp(err_src_e'(s), reg_req_i.wdata[2:0]);
        end
      end
      if (hit(SafDrainBoundOff, offset)) begin
        settings_d.ladder.drain_bound = drain_wdata[DrainBoundW-1:0];
      end
      if (hit(SafRebootWinOff, offset)) begin
        settings_d.ladder.reboot_window =
            strb_merge(reboot_window_q, reg_req_i.wdata, reg_req_i.strb);
      end
      if (hit(SafWdogCtrlOff, offset) && reg_req_i.strb[0]) begin
        settings_d.wdog.enable = reg_req_i.wdata[0];
      end
      if (hit(SafWdogWindowOff, offset)) begin
        settings_d.wdog.window = strb_merge(wdog_cfg_q.window, reg_req_i.wdata, reg_req_i.strb);
      end
      if (hit(SafWdogTimeoutOff, offset)) begin
        settings_d.wdog.timeout = strb_merge(wdog_cfg_q.timeout, reg_req_i.wdata, reg_req_i.strb);
      end
      if (hit(SafInjEnableOff, offset) && reg_req_i.strb[0]) begin
        settings_d.inject.enable = reg_req_i.wdata[0];
      end
    end

    // Unlocked configuration
    if (wr_en) begin
      if (hit(SafIrqEnableOff, offset)) begin
        settings_d.notify.irq_enable = irq_wdata[NumErrSrc-1:0];
      end
      if (hit(SafDlCtrlOff, offset) && reg_req_i.strb[0]) begin
        settings_d.notify.dl_enable = reg_req_i.wdata[0];
      end
      if (hit(SafInjSelOff, offset)) begin
        settings_d.inject.sel =
            inj_sel_t'(strb_merge(word_t'(inj_sel_q), reg_req_i.wdata, reg_req_i.strb));
      end
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(lock_t)),
    .ResetValue(SettingsReset.lock)
  ) u_lock (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (settings_d.lock),
    .q_o       (lock_q),
    .mismatch_o(lock_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(class_q)),
    .ResetValue(SettingsReset.classes)
  ) u_classes (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (settings_d.classes),
    .q_o       (class_q),
    .mismatch_o(classes_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(ladder_t)),
    .ResetValue(SettingsReset.ladder)
  ) u_ladder (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (settings_d.ladder),
    .q_o       (ladder_q),
    .mismatch_o(ladder_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(wdog_cfg_t)),
    .ResetValue(SettingsReset.wdog)
  ) u_wdog (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (settings_d.wdog),
    .q_o       (wdog_cfg_q),
    .mismatch_o(wdog_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(inject_t)),
    .ResetValue(SettingsReset.inject)
  ) u_inject (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (settings_d.inject),
    .q_o       (inject_q),
    .mismatch_o(inject_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(notify_t)),
    .ResetValue(SettingsReset.notify)
  ) u_notify (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (settings_d.notify),
    .q_o       (notify_q),
    .mismatch_o(notify_mismatch)
  );

  assign safe_release_o = key_wr && key_full && key_armed_q && (reg_req_i.wdata == SafeKeySecond);

  // Strobes
  assign sticky_clear_o = (wr_en && hit(SafStickyOff, offset)) ? wr_bits[NumErrSrc-1:0] : '0;
  assign kick_o = wr_en && hit(SafWdogKickOff, offset);
  assign kick_key_ok_o = key_full && (reg_req_i.wdata == WdogKickKey);
  assign dl_done_o = wr_en && hit(SafDlDoneOff, offset) && wr_bits[0];
  assign inj_fire_o = wr_en && hit(SafInjFireOff, offset) && wr_bits[0];
  assign inj_event_o = wr_en && hit(SafInjEventOff, offset);
  assign inj_event_detail_o = wr_bits;
  assign log_clear_o = wr_en && hit(SafLogClearOff, offset) && wr_bits[0];

  // Fault summary and interrupt, triplicated because both leave the block as pins or requests
  typedef struct packed {
    logic fault;
    logic irq;
  } summary_t;

  summary_t summary_q;
  summary_t summary_d;
  logic     fault_q;
  logic     fault_clear;
  logic     fault_set;

  assign fault_clear = wr_en && hit(SafStatusOff, offset) && wr_bits[StatFaultBit];
  assign fault_set       = (class_event_i.valid && class_event_i.cls >= ECLS_ROLLBACK) ||
                           (state_i == ESC_SAFE);
  assign summary_d.fault = fault_set || (fault_q && !fault_clear);
  assign summary_d.irq = |(sticky_i & irq_enable_q);

  dor_tmr_reg #(
    .Width     ($bits(summary_t)),
    .ResetValue('0)
  ) u_summary (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (summary_d),
    .q_o       (summary_q),
    .mismatch_o(summary_mismatch)
  );

  assign fault_q = summary_q.fault;
  assign fault_o = summary_q.fault;
  assign irq_o   = summary_q.irq;

  // Read mux
  word_t status;
  word_t log_data;
  word_t rd_data;
  logic  rd_err;

  always_comb begin
    status                       = '0;
    status[StatSafeBit]          = (state_i == ESC_SAFE);
    status[StatResetBit]         = (state_i == ESC_DRAIN) || (state_i == ESC_HOLD);
    status[StatRollbackBit]      = (state_i == ESC_ROLLBACK);
    status[StatAwaitBit]         = await_commit_i;
    status[StatWindowBit]        = in_window_i;
    status[StatLockedBit]        = locked_q;
    status[StatFaultBit]         = fault_q;
    status[StatWdogOnlyBit]      = (Build == BUILD_SMALL);
    status[StatStateLsb+:StateW] = state_i;
    status[StatKeyArmedBit]      = key_armed_q;
  end

  word_t log_info;
  assign log_info = {
    log_entry_i.seq,
    log_entry_i.detail_bad,
    |log_entry_i.double_err,
    3'b0,
    log_entry_i.cls,
    3'b0,
    log_entry_i.src
  };

  always_comb begin
    unique case (log_word)
      2'd0:    log_data = log_info;
      2'd1:    log_data = log_entry_i.detail;
      2'd2:    log_data = log_entry_i.stamp;
      default: log_data = word_t'(log_entry_i.double_err);
    endcase
  end

  always_comb begin
    rd_data = '0;
    rd_err  = 1'b0;
    if (class_sel || count_sel) begin
      for (int s = 0; s < NumErrSrc; s++) begin
        if (src_index == SrcIdxW'(s)) begin
          rd_data = class_sel ? word_t'(class_q[s]) : word_t'(count_i[s]);
        end
      end
    end else if (log_sel) begin
      rd_data = log_data;
    end else begin
      unique case (offset)
        SafStatusOff:      rd_data = status;
        SafLockOff:        rd_data = word_t'(locked_q);
        SafStickyOff:      rd_data = word_t'(sticky_i);
        SafPendingOff:     rd_data = word_t'(pending_i);
        SafIrqEnableOff:   rd_data = word_t'(irq_enable_q);
        SafKeyOff:         rd_data = '0;
        SafDrainBoundOff:  rd_data = word_t'(drain_bound_q);
        SafRebootWinOff:   rd_data = reboot_window_q;
        SafWdogCtrlOff:    rd_data = word_t'(wdog_cfg_q.enable);
        SafWdogWindowOff:  rd_data = wdog_cfg_q.window;
        SafWdogTimeoutOff: rd_data = wdog_cfg_q.timeout;
        SafWdogKickOff:    rd_data = '0;
        SafWdogCountOff:   rd_data = wdog_count_i;
        SafDlCtrlOff:      rd_data = word_t'(dl_enable_q);
        SafDlDoneOff:      rd_data = '0;
        SafDlMissesOff:    rd_data = dl_misses_i;
        SafDlCyclesOff:    rd_data = dl_cycles_i;
        SafDlLastOff:      rd_data = dl_last_i;
        SafInjEnableOff:   rd_data = word_t'(inj_enable_q);
        SafInjSelOff:      rd_data = word_t'(inj_sel_q);
        SafInjFireOff:     rd_data = '0;
        SafInjEventOff:    rd_data = '0;
        SafLogIndexOff:    rd_data = word_t'(log_write_index_i);
        SafLogFillOff:     rd_data = word_t'(log_fill_i);
        SafLogWrapsOff:    rd_data = log_wraps_i;
        SafLogLostOff:     rd_data = log_lost_i;
        SafLogClearOff:    rd_data = '0;
        default:           rd_err = 1'b1;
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

  assign class_o         = class_q;
  assign drain_bound_o   = drain_bound_q;
  assign reboot_window_o = reboot_window_q;
  assign wdog_cfg_o      = wdog_cfg_q;
  assign dl_enable_o     = dl_enable_q;
  assign inj_enable_o    = inj_enable_q;
  assign inj_sel_o       = inj_sel_q;

  logic unused_bits;
  assign unused_bits = ^{reg_req_i.addr[RegAddrBits-1:RegOffW], reg_req_i.addr[1:0],
                         wr_bits[XLEN-1:NumErrSrc], drain_wdata[XLEN-1:DrainBoundW],
                         irq_wdata[XLEN-1:NumErrSrc]};

  `DOR_ASSERT(RspFollowsReq, reg_req_i.valid |=> reg_rsp_o.valid)
  `DOR_ASSERT(RspOnlyAfterReq, !reg_req_i.valid |=> !reg_rsp_o.valid)
  `DOR_ASSERT(LockIsSticky, locked_q |=> locked_q)
  `DOR_ASSERT(LockedConfigStill, locked_q |=> $stable(class_q) && $stable(wdog_cfg_q) && $stable
                                 (reboot_window_q) && $stable(drain_bound_q) && $stable
                                 (inj_enable_q))
  `DOR_ASSERT(ReleaseOnlyFromHost, safe_release_o |-> reg_req_i.src == REG_SRC_APB)
  `DOR_ASSERT_KNOWN(ReqValidKnown, reg_req_i.valid)

endmodule
