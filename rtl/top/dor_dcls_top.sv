// Doric-DCLS top: lockstep core complex, TCMs, epoch store buffer, safety
// manager and the sensor and actuator periphery on one clock.
`include "dor_assert.svh"

module dor_dcls_top
  import dor_pkg::*;
  import dor_build_pkg::*;
#(
  parameter build_e Build = DefaultBuild,
  localparam int unsigned NumSpi = num_spi(Build),
  localparam int unsigned NumUart = num_uart(Build),
  localparam int unsigned NumWheel = num_wheels(Build),
  localparam int unsigned NumMtqW = port_width(num_mtq(Build))
) (
  input logic clk_i,
  input logic rst_ni,

  // APB4 subordinate
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [31:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [ 3:0] pstrb_i,
  input  logic [ 2:0] pprot_i,
  output logic [31:0] prdata_o,
  output logic        pready_o,
  output logic        pslverr_o,

  // AHB-Lite manager
  output logic [31:0] haddr_o,
  output logic [ 1:0] htrans_o,
  output logic        hwrite_o,
  output logic [ 2:0] hsize_o,
  output logic [ 2:0] hburst_o,
  output logic [ 3:0] hprot_o,
  output logic        hmastlock_o,
  output logic [31:0] hwdata_o,
  input  logic [31:0] hrdata_i,
  input  logic        hready_i,
  input  logic        hresp_i,

  // SPI sensor channels
  output logic [NumSpi-1:0] spi_sclk_o,
  output logic [NumSpi-1:0] spi_cs_no,
  output logic [NumSpi-1:0] spi_mosi_o,
  input  logic [NumSpi-1:0] spi_miso_i,

  // Star-tracker UART receivers
  input logic [NumUart-1:0] uart_rx_i,

  // Reaction wheels
  output logic [NumWheel-1:0] wheel_tx_o,
  output logic [NumWheel-1:0] wheel_inhibit_o,

  // Magnetorquer H-bridges: high and low gate of leg A, then of leg B
  output logic [NumMtqW-1:0][3:0] mtq_gate_o,

  // External interrupts, VIC sources 16 to 31
  input logic [NumExtIrq-1:0] irq_i,

  // Status
  output logic safe_mode_o,
  output logic core_reset_o,
  output logic fault_o
);

  localparam int unsigned NumCores = num_cores(Build);
  localparam bit Lockstep = (NumCores > 1);
  localparam int unsigned StateSigW = 32;
  localparam int unsigned ItcmBytes = itcm_bytes(Build);
  localparam int unsigned DtcmBytes = dtcm_bytes(Build);

  // Resets
  sys_cfg_t sys_cfg;
  logic por_rst_n;
  logic core_rst_n;
  logic core_reset_req;
  logic core_hold;
  logic itcm_init_done;
  logic dtcm_init_done;

  // The core complex also stays in reset until both TCMs are initialized and the host has
  // loaded the image
  assign core_hold = core_reset_req || !sys_cfg.core_run || !itcm_init_done || !dtcm_init_done;

  // Copy mismatches of the triplicated registers, by unit
  logic                   tmr_main;
  logic                   tmr_checker;
  logic                   tmr_lockstep;
  logic                   tmr_recovery;
  logic                   tmr_epoch;
  logic                   tmr_itcm;
  logic                   tmr_dtcm;
  logic                   tmr_merge_ue_load;
  logic                   tmr_merge_ce;
  logic                   tmr_merge_scrub_ue;
  logic                   tmr_ahb;
  logic [NumTmrUnits-1:0] tmr_unit_d;
  logic [NumTmrUnits-1:0] tmr_unit;

  dor_rst_gen u_rst_gen (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .core_reset_req_i(core_hold),
    .por_rst_no      (por_rst_n),
    .core_rst_no     (core_rst_n)
  );

  // Core complex signals
  core_in_t                   main_in;
  core_out_t                  main_out;
  core_out_t                  checker_out;
  logic       [StateSigW-1:0] main_sig;
  logic       [StateSigW-1:0] checker_sig;
  restore_t                   restore;
  // The small build has no checker, so nothing reads its inputs or injection
  /* verilator lint_off UNUSEDSIGNAL */
  core_in_t                   checker_in;
  restore_t                   checker_restore;
  logic                       checker_rst_n;
  inj_bus_t                   inj;
  /* verilator lint_on UNUSEDSIGNAL */

  // Testbench-visible streams: verified retires, epoch commits and rewinds
  retire_t                    vret;
  tag_event_t                 commit;
  rewind_t                    rewind;

  tag_event_t                 match;
  tag_event_t                 flag;
  word_t                      flag_pc;
  logic                       csr_ok;
  err_event_t [NumErrSrc-1:0] err_events;
  err_event_t                 lockstep_mismatch;
  err_event_t                 epoch_order;

  // Main core
  dor_core #(
    .Build    (Build),
    .StateSigW(StateSigW)
  ) u_core_main (
    .clk_i         (clk_i),
    .rst_ni        (core_rst_n),
    .fetch_req_o   (main_out.fetch_req),
    .fetch_ready_i (main_in.fetch_ready),
    .fetch_rsp_i   (main_in.fetch_rsp),
    .dreq_o        (main_out.dreq),
    .dreq_ready_i  (main_in.dreq_ready),
    .drsp_i        (main_in.drsp),
    .kill_o        (main_out.kill),
    .retire_o      (main_out.retire),
    .csr_o         (main_out.csr),
    .sync_wait_o   (main_out.sync_wait),
    .stall_i       (main_in.stall),
    .flush_i       (main_in.flush),
    .restore_i     (restore),
    .restart_i     (main_in.restart),
    .irq_i         (main_in.irq),
    .all_verified_i(main_in.all_verified),
    .drained_i     (main_in.drained),
    .inj_i         (inj.core_main),
    .state_sig_o   (main_sig),
    .tmr_mismatch_o(tmr_main)
  );

  // Checker core, fed through the two-cycle delay line
  if (Lockstep) begin : gen_checker
    always_comb begin
      checker_restore       = restore;
      checker_restore.valid = checker_in.restore_valid;
    end

    dor_core #(
      .Build          (Build),
      .LockstepChecker(1'b1),
      .StateSigW      (StateSigW)
    ) u_core_checker (
      .clk_i         (clk_i),
      .rst_ni        (checker_rst_n),
      .fetch_req_o   (checker_out.fetch_req),
      .fetch_ready_i (checker_in.fetch_ready),
      .fetch_rsp_i   (checker_in.fetch_rsp),
      .dreq_o        (checker_out.dreq),
      .dreq_ready_i  (checker_in.dreq_ready),
      .drsp_i        (checker_in.drsp),
      .kill_o        (checker_out.kill),
      .retire_o      (checker_out.retire),
      .csr_o         (checker_out.csr),
      .sync_wait_o   (checker_out.sync_wait),
      .stall_i       (checker_in.stall),
      .flush_i       (checker_in.flush),
      .restore_i     (checker_restore),
      .restart_i     (checker_in.restart),
      .irq_i         (checker_in.irq),
      .all_verified_i(checker_in.all_verified),
      .drained_i     (checker_in.drained),
      .inj_i         (inj.core_checker),
      .state_sig_o   (checker_sig),
      .tmr_mismatch_o(tmr_checker)
    );
  end else begin : gen_no_checker
    assign checker_out     = '0;
    assign checker_restore = '0;
    assign checker_sig     = '0;
    assign tmr_checker     = 1'b0;
  end

  dor_lockstep #(
    .Lockstep (Lockstep),
    .StateSigW(StateSigW)
  ) u_lockstep (
    .clk_i         (clk_i),
    .rst_ni        (core_rst_n),
    .m_in_i        (main_in),
    .c_in_o        (checker_in),
    .c_rst_no      (checker_rst_n),
    .m_out_i       (main_out),
    .c_out_i       (checker_out),
    .inj_i         (inj.comparator),
    .restore_tag_i (restore.tag),
    .restore_pc_i  (restore.pc),
    .m_sig_i       (main_sig),
    .c_sig_i       (checker_sig),
    .vret_o        (vret),
    .match_o       (match),
    .flag_o        (flag),
    .flag_pc_o     (flag_pc),
    .csr_ok_o      (csr_ok),
    .mismatch_o    (lockstep_mismatch),
    .tmr_mismatch_o(tmr_lockstep)
  );

  // Epoch unit: store buffer, replay log and the data side of the main core
  logic           core_flush;
  logic           core_restart;
  logic           rollback_req;
  logic           rollback_done;
  logic           recovery_busy;
  logic           retry_start;
  logic           ckpt_close_req;
  logic           commit_ready;
  logic           vcopy_ok;
  logic           all_verified;
  logic           drained;
  logic           epoch_stall;
  logic           ckpt_valid;
  logic           loads_idle;
  logic           replay_active;
  logic           retry_held;
  logic           ckpt_switch_hold;
  logic           device_hold;
  logic           released;
  logic     [4:0] released_pending;
  tcm_req_t       itcm_load_req;
  logic           itcm_load_ready;
  tcm_rsp_t       itcm_load_rsp;
  tcm_req_t       dtcm_load_req;
  logic           dtcm_load_ready;
  tcm_rsp_t       dtcm_load_rsp;
  tcm_req_t       itcm_drain_req;
  logic           itcm_drain_ready;
  tcm_req_t       dtcm_drain_req;
  logic           dtcm_drain_ready;
  reg_req_t       data_reg_req;
  logic           data_reg_ready;
  reg_rsp_t       data_reg_rsp;
  ahb_req_t       ahb_req;
  logic           ahb_ready;
  ahb_rsp_t       ahb_rsp;
  logic           dreq_ready;
  drsp_t          drsp;

  dor_epoch_unit #(
    .ItcmBytes(ItcmBytes),
    .DtcmBytes(DtcmBytes)
  ) u_epoch_unit (
    .clk_i             (clk_i),
    .rst_ni            (core_rst_n),
    .dreq_i            (main_out.dreq),
    .dreq_ready_o      (dreq_ready),
    .drsp_o            (drsp),
    .kill_i            (main_out.kill),
    .retire_i          (main_out.retire),
    .sync_wait_i       (main_out.sync_wait),
    .close_req_i       (ckpt_close_req),
    .match_i           (match),
    .vret_i            (vret),
    .csr_ok_i          (csr_ok),
    .vcopy_ok_i        (vcopy_ok),
    .rewind_i          (rewind),
    .core_reset_req_i  (core_hold),
    .ckpt_switch_hold_i(ckpt_switch_hold),
    .device_hold_i     (device_hold),
    .cfg_i             (sys_cfg),
    .all_verified_o    (all_verified),
    .drained_o         (drained),
    .stall_o           (epoch_stall),
    .commit_o          (commit),
    .commit_ready_o    (commit_ready),
    .ckpt_valid_o      (ckpt_valid),
    .loads_idle_o      (loads_idle),
    .replay_active_o   (replay_active),
    .released_o        (released),
    .released_pending_o(released_pending),
    .itcm_load_req_o   (itcm_load_req),
    .itcm_load_ready_i (itcm_load_ready),
    .itcm_load_rsp_i   (itcm_load_rsp),
    .dtcm_load_req_o   (dtcm_load_req),
    .dtcm_load_ready_i (dtcm_load_ready),
    .dtcm_load_rsp_i   (dtcm_load_rsp),
    .itcm_drain_req_o  (itcm_drain_req),
    .itcm_drain_ready_i(itcm_drain_ready),
    .dtcm_drain_req_o  (dtcm_drain_req),
    .dtcm_drain_ready_i(dtcm_drain_ready),
    .reg_req_o         (data_reg_req),
    .reg_ready_i       (data_reg_ready),
    .reg_rsp_i         (data_reg_rsp),
    .ahb_req_o         (ahb_req),
    .ahb_ready_i       (ahb_ready),
    .ahb_rsp_i         (ahb_rsp),
    .err_replay_o      (err_events[ERR_REPLAY_DIV]),
    .err_log_parity_o  (err_events[ERR_LOG_PARITY]),
    .err_sb_uncommit_o (err_events[ERR_SB_UNCOMMIT]),
    .err_sb_commit_o   (err_events[ERR_SB_COMMIT]),
    .err_order_o       (epoch_order),
    .tmr_mismatch_o    (tmr_epoch)
  );

  // The comparator and the epoch unit's tag-order check share ERR_LOCKSTEP. In the large build
  // the comparator withholds a bundle with a moved tag, so the two never meet there. Should they
  // meet, the comparator's detail is kept, and both would cost the same rollback.
  assign err_events[ERR_LOCKSTEP] = lockstep_mismatch.valid ? lockstep_mismatch : epoch_order;

  // Recovery: checkpoint, retry and rollback

  dor_recovery_unit u_recovery_unit (
    .clk_i             (clk_i),
    .rst_ni            (core_rst_n),
    .vret_i            (vret),
    .flag_i            (flag),
    .flag_pc_i         (flag_pc),
    .commit_i          (commit),
    .commit_ready_i    (commit_ready),
    .ckpt_valid_i      (ckpt_valid),
    .loads_idle_i      (loads_idle),
    .ahb_timeout_i     (sys_cfg.ahb_timeout),
    .all_verified_i    (all_verified),
    .m_csr_i           (main_out.csr),
    .c_csr_i           (checker_out.csr),
    .rollback_req_i    (rollback_req),
    .inj_i             (inj.ckpt),
    .flush_o           (core_flush),
    .restore_o         (restore),
    .restart_o         (core_restart),
    .rewind_o          (rewind),
    .rollback_done_o   (rollback_done),
    .busy_o            (recovery_busy),
    .retry_held_o      (retry_held),
    .retry_start_o     (retry_start),
    .ckpt_close_req_o  (ckpt_close_req),
    .vcopy_ok_o        (vcopy_ok),
    .err_residue_o     (err_events[ERR_RESIDUE]),
    .err_retry_limit_o (err_events[ERR_RETRY_LIMIT]),
    .err_vcopy_parity_o(err_events[ERR_VCOPY_PARITY]),
    .err_ckpt_walk_o   (err_events[ERR_CKPT_WALK]),
    .err_ckpt_restore_o(err_events[ERR_CKPT_RESTORE]),
    .tmr_mismatch_o    (tmr_recovery)
  );

  // Main core inputs
  tcm_req_t fetch_req;
  logic     fetch_ready;
  tcm_rsp_t fetch_rsp;
  irq_req_t irq;

  always_comb begin
    fetch_req       = '0;
    fetch_req.valid = main_out.fetch_req.valid;
    fetch_req.addr  = main_out.fetch_req.addr;
  end

  // The core sends fetches that its PMP refuses, because the compare cannot gate the request in
  // time. We repeat the check here and hand the verdict to the ITCM, which registers it and keeps
  // a refused word from raising an error event.
  logic fetch_allow;

  dor_pmp u_fetch_pmp (
    .clk_i    (clk_i),
    .rst_ni   (core_rst_n),
    .addr_i   (main_out.fetch_req.addr),
    .access_i (dor_core_pipe_pkg::ACCESS_FETCH),
    .priv_i   (main_out.csr.priv),
    .pmpcfg_i (main_out.csr.pmpcfg),
    .pmpaddr_i(main_out.csr.pmpaddr),
    .allow_o  (fetch_allow)
  );

  always_comb begin
    main_in                   = '0;
    main_in.fetch_ready       = fetch_ready;
    main_in.fetch_rsp.valid   = fetch_rsp.valid;
    main_in.fetch_rsp.data    = fetch_rsp.rdata;
    main_in.fetch_rsp.ecc_err = fetch_rsp.ecc_err;
    main_in.dreq_ready        = dreq_ready;
    main_in.drsp              = drsp;
    main_in.stall             = epoch_stall;
    main_in.flush             = core_flush;
    main_in.restore_valid     = restore.valid;
    main_in.restart           = core_restart;
    main_in.irq               = irq;
    main_in.all_verified      = all_verified;
    main_in.drained           = drained;
  end

  // TCMs
  tcm_req_t   itcm_apb_req;
  logic       itcm_apb_ready;
  tcm_rsp_t   itcm_apb_rsp;
  tcm_req_t   dtcm_apb_req;
  logic       dtcm_apb_ready;
  tcm_rsp_t   dtcm_apb_rsp;
  logic       dtcm_fetch_ready_unused;
  tcm_rsp_t   dtcm_fetch_rsp_unused;
  err_event_t itcm_err_ue_load;
  err_event_t itcm_err_ce;
  err_event_t itcm_err_scrub_ue;
  err_event_t dtcm_err_ue_fetch_unused;
  err_event_t dtcm_err_ue_load;
  err_event_t dtcm_err_ce;
  err_event_t dtcm_err_scrub_ue;
  logic       scrub_hold;

  dor_tcm #(
    .Bytes   (ItcmBytes),
    .HasFetch(1'b1),
    .BaseAddr(ItcmBase)
  ) u_itcm (
    .clk_i         (clk_i),
    .rst_ni        (por_rst_n),
    .fetch_req_i   (fetch_req),
    .fetch_denied_i(!fetch_allow),
    .fetch_ready_o (fetch_ready),
    .fetch_rsp_o   (fetch_rsp),
    .load_req_i    (itcm_load_req),
    .load_ready_o  (itcm_load_ready),
    .load_rsp_o    (itcm_load_rsp),
    .drain_req_i   (itcm_drain_req),
    .drain_ready_o (itcm_drain_ready),
    .apb_req_i     (itcm_apb_req),
    .apb_ready_o   (itcm_apb_ready),
    .apb_rsp_o     (itcm_apb_rsp),
    .scrub_period_i(sys_cfg.itcm_scrub_period),
    .scrub_hold_i  (scrub_hold),
    .inj_i         (inj.itcm),
    .err_ue_fetch_o(err_events[ERR_ITCM_UE_FETCH]),
    .err_ue_load_o (itcm_err_ue_load),
    .err_ce_o      (itcm_err_ce),
    .err_scrub_ue_o(itcm_err_scrub_ue),
    .init_done_o   (itcm_init_done),
    .tmr_mismatch_o(tmr_itcm)
  );

  dor_tcm #(
    .Bytes   (DtcmBytes),
    .HasFetch(1'b0),
    .BaseAddr(DtcmBase)
  ) u_dtcm (
    .clk_i         (clk_i),
    .rst_ni        (por_rst_n),
    .fetch_req_i   ('0),
    .fetch_denied_i(1'b0),
    .fetch_ready_o (dtcm_fetch_ready_unused),
    .fetch_rsp_o   (dtcm_fetch_rsp_unused),
    .load_req_i    (dtcm_load_req),
    .load_ready_o  (dtcm_load_ready),
    .load_rsp_o    (dtcm_load_rsp),
    .drain_req_i   (dtcm_drain_req),
    .drain_ready_o (dtcm_drain_ready),
    .apb_req_i     (dtcm_apb_req),
    .apb_ready_o   (dtcm_apb_ready),
    .apb_rsp_o     (dtcm_apb_rsp),
    .scrub_period_i(sys_cfg.dtcm_scrub_period),
    .scrub_hold_i  (scrub_hold),
    .inj_i         (inj.dtcm),
    .err_ue_fetch_o(dtcm_err_ue_fetch_unused),
    .err_ue_load_o (dtcm_err_ue_load),
    .err_ce_o      (dtcm_err_ce),
    .err_scrub_ue_o(dtcm_err_scrub_ue),
    .init_done_o   (dtcm_init_done),
    .tmr_mismatch_o(tmr_dtcm)
  );

  // Both TCMs report through one source each. Events of one cycle queue and leave one a cycle,
  // and the scrubbers pause while any event waits.
  logic load_ue_backlog;
  logic ce_backlog;
  logic scrub_ue_backlog;

  dor_tcm_err_merge #(
    .Depth(1)
  ) u_merge_ue_load (
    .clk_i         (clk_i),
    .rst_ni        (por_rst_n),
    .itcm_i        (itcm_err_ue_load),
    .dtcm_i        (dtcm_err_ue_load),
    .event_o       (err_events[ERR_DTCM_UE_LOAD]),
    .backlog_o     (load_ue_backlog),
    .tmr_mismatch_o(tmr_merge_ue_load)
  );

  dor_tcm_err_merge u_merge_ce (
    .clk_i         (clk_i),
    .rst_ni        (por_rst_n),
    .itcm_i        (itcm_err_ce),
    .dtcm_i        (dtcm_err_ce),
    .event_o       (err_events[ERR_TCM_CE]),
    .backlog_o     (ce_backlog),
    .tmr_mismatch_o(tmr_merge_ce)
  );

  dor_tcm_err_merge u_merge_scrub_ue (
    .clk_i         (clk_i),
    .rst_ni        (por_rst_n),
    .itcm_i        (itcm_err_scrub_ue),
    .dtcm_i        (dtcm_err_scrub_ue),
    .event_o       (err_events[ERR_SCRUB_UE]),
    .backlog_o     (scrub_ue_backlog),
    .tmr_mismatch_o(tmr_merge_scrub_ue)
  );

  assign scrub_hold = load_ue_backlog || ce_backlog || scrub_ue_backlog;

  // One core load a cycle reaches only one TCM, so their load events never meet
  `DOR_ASSERT(LoadUeApart, !(itcm_err_ue_load.valid && dtcm_err_ue_load.valid), clk_i, por_rst_n)

  // Buses
  dor_ahb_mgr u_ahb_mgr (
    .clk_i           (clk_i),
    .rst_ni          (por_rst_n),
    .core_rst_ni     (core_rst_n),
    .core_reset_req_i(core_hold),
    .req_i           (ahb_req),
    .ready_o         (ahb_ready),
    .rsp_o           (ahb_rsp),
    .timeout_i       (sys_cfg.ahb_timeout),
    .haddr_o         (haddr_o),
    .htrans_o        (htrans_o),
    .hwrite_o        (hwrite_o),
    .hsize_o         (hsize_o),
    .hburst_o        (hburst_o),
    .hprot_o         (hprot_o),
    .hmastlock_o     (hmastlock_o),
    .hwdata_o        (hwdata_o),
    .hrdata_i        (hrdata_i),
    .hready_i        (hready_i),
    .hresp_i         (hresp_i),
    .err_store_o     (err_events[ERR_AHB_STORE]),
    .err_timeout_o   (err_events[ERR_AHB_TIMEOUT]),
    .tmr_mismatch_o  (tmr_ahb)
  );

  // Mismatch reports of the units on this side. Each unit's OR tree ends in a register here,
  // so no path runs from one unit into another. The system registers take it from there.
  logic tmr_system;

  assign tmr_system = tmr_ahb || tmr_merge_ue_load || tmr_merge_ce || tmr_merge_scrub_ue;

  always_comb begin
    tmr_unit_d                   = '0;
    tmr_unit_d[TMR_CORE_MAIN]    = tmr_main;
    tmr_unit_d[TMR_CORE_CHECKER] = tmr_checker;
    tmr_unit_d[TMR_RECOVERY]     = tmr_lockstep || tmr_recovery;
    tmr_unit_d[TMR_EPOCH]        = tmr_epoch;
    tmr_unit_d[TMR_ITCM]         = tmr_itcm;
    tmr_unit_d[TMR_DTCM]         = tmr_dtcm;
    tmr_unit_d[TMR_SYSTEM]       = tmr_system;
  end

  dor_tmr_report u_tmr_report (
    .clk_i (clk_i),
    .rst_ni(por_rst_n),
    .unit_i(tmr_unit_d),
    .unit_o(tmr_unit)
  );

  // Host bus, register blocks, interrupts, safety manager and periphery
  logic safe_mode;
  logic fault;

  dor_periph #(
    .Build(Build)
  ) u_periph (
    .clk_i             (clk_i),
    .rst_ni            (por_rst_n),
    .core_rst_ni       (core_rst_n),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pwrite_i          (pwrite_i),
    .paddr_i           (paddr_i),
    .pwdata_i          (pwdata_i),
    .pstrb_i           (pstrb_i),
    .pprot_i           (pprot_i),
    .prdata_o          (prdata_o),
    .pready_o          (pready_o),
    .pslverr_o         (pslverr_o),
    .itcm_apb_req_o    (itcm_apb_req),
    .itcm_apb_ready_i  (itcm_apb_ready),
    .itcm_apb_rsp_i    (itcm_apb_rsp),
    .dtcm_apb_req_o    (dtcm_apb_req),
    .dtcm_apb_ready_i  (dtcm_apb_ready),
    .dtcm_apb_rsp_i    (dtcm_apb_rsp),
    .data_reg_req_i    (data_reg_req),
    .data_reg_ready_o  (data_reg_ready),
    .data_reg_rsp_o    (data_reg_rsp),
    .vret_i            (vret),
    .commit_i          (commit),
    .rewind_i          (rewind),
    .released_i        (released),
    .released_pending_i(released_pending),
    .replay_active_i   (replay_active),
    .retry_held_i      (retry_held),
    .ckpt_valid_i      (ckpt_valid),
    .rollback_done_i   (rollback_done),
    .retry_start_i     (retry_start),
    .recovery_busy_i   (recovery_busy),
    .err_events_i      (err_events),
    .err_act_check_o   (err_events[ERR_ACT_CHECK]),
    .rollback_req_o    (rollback_req),
    .core_reset_req_o  (core_reset_req),
    .ckpt_switch_hold_o(ckpt_switch_hold),
    .device_hold_o     (device_hold),
    .safe_mode_o       (safe_mode),
    .fault_o           (fault),
    .inj_o             (inj),
    .sys_cfg_o         (sys_cfg),
    .irq_i             (irq_i),
    .irq_o             (irq),
    .spi_sclk_o        (spi_sclk_o),
    .spi_cs_no         (spi_cs_no),
    .spi_mosi_o        (spi_mosi_o),
    .spi_miso_i        (spi_miso_i),
    .uart_rx_i         (uart_rx_i),
    .wheel_tx_o        (wheel_tx_o),
    .wheel_inhibit_o   (wheel_inhibit_o),
    .mtq_gate_o        (mtq_gate_o),
    .tmr_unit_i        (tmr_unit)
  );

  // Sources raised inside the safety manager itself, and by the system registers
  assign err_events[ERR_WDOG]          = '0;
  assign err_events[ERR_DEADLINE]      = '0;
  assign err_events[ERR_STORE_DROP]    = '0;
  assign err_events[ERR_ROLLBACK_FAIL] = '0;
  assign err_events[ERR_INJECT]        = '0;
  assign err_events[ERR_TMR_STUCK]     = '0;

  // Status
  assign safe_mode_o                   = safe_mode;
  assign core_reset_o                  = !core_rst_n;
  assign fault_o                       = fault;

  `DOR_ASSERT_KNOWN(safe_mode_known, safe_mode_o, clk_i, por_rst_n)
  `DOR_ASSERT(inhibit_in_safe_mode, safe_mode_o |-> &wheel_inhibit_o, clk_i, por_rst_n)

endmodule
