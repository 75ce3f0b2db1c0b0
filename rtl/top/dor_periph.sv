// Peripheral side of the top: APB subordinate, register bus and the device blocks behind it.
// Host accesses to the TCMs pass straight through to the top, and register accesses from the
// host and from the core's data side meet in the register bus. The safety manager, VIC, timer
// and system registers take their events from the core complex as plain inputs.
module dor_periph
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
  input logic core_rst_ni,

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

  // Host ports of the TCMs
  output tcm_req_t itcm_apb_req_o,
  input  logic     itcm_apb_ready_i,
  input  tcm_rsp_t itcm_apb_rsp_i,
  output tcm_req_t dtcm_apb_req_o,
  input  logic     dtcm_apb_ready_i,
  input  tcm_rsp_t dtcm_apb_rsp_i,

  // Register accesses of the core's data side
  input  reg_req_t data_reg_req_i,
  output logic     data_reg_ready_o,
  output reg_rsp_t data_reg_rsp_o,

  // Core complex events
  input retire_t                                   vret_i,
  input tag_event_t                                commit_i,
  input rewind_t                                   rewind_i,
  input logic                                      released_i,
  input logic       [dor_safety_pkg::SbCountW-1:0] released_pending_i,
  input logic                                      replay_active_i,
  input logic                                      retry_held_i,
  input logic                                      ckpt_valid_i,
  input logic                                      rollback_done_i,
  input logic                                      retry_start_i,
  input logic                                      recovery_busy_i,

  // Errors
  input  err_event_t [NumErrSrc-1:0] err_events_i,
  output err_event_t                 err_act_check_o,

  // Copy mismatches of the units in the top, registered there
  input logic [NumTmrUnits-1:0] tmr_unit_i,

  // Safety manager and system registers
  output logic     rollback_req_o,
  output logic     core_reset_req_o,
  output logic     ckpt_switch_hold_o,
  output logic     device_hold_o,
  output logic     safe_mode_o,
  output logic     fault_o,
  output inj_bus_t inj_o,
  output sys_cfg_t sys_cfg_o,

  // Interrupts
  input  logic     [NumExtIrq-1:0] irq_i,
  output irq_req_t                 irq_o,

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

  // Magnetorquer H-bridges
  output logic [NumMtqW-1:0][3:0] mtq_gate_o
);

  localparam int unsigned ItcmBytes = itcm_bytes(Build);
  localparam int unsigned DtcmBytes = dtcm_bytes(Build);
  localparam int unsigned NumGyro = num_gyros(Build);
  localparam int unsigned NumMtq = num_mtq(Build);

  // Copy mismatches of the triplicated registers, by unit
  logic                        tmr_apb;
  logic                        tmr_regbus;
  logic                        tmr_vic;
  logic                        tmr_timer;
  logic                        tmr_sys;
  logic                        tmr_safety;
  logic                        tmr_sensor;
  logic                        tmr_actuator;
  logic     [ NumTmrUnits-1:0] tmr_periph_d;
  logic     [ NumTmrUnits-1:0] tmr_periph;
  logic     [ NumTmrUnits-1:0] tmr_unit;

  // Time base of the timer
  logic     [       TimeW-1:0] timestamp;
  logic                        tick;

  // Buses
  reg_req_t                    apb_reg_req;
  logic                        apb_reg_ready;
  reg_rsp_t                    apb_reg_rsp;
  reg_req_t [NumDevBlocks-1:0] block_req;
  reg_rsp_t [NumDevBlocks-1:0] block_rsp;

  dor_apb_sub #(
    .ItcmBytes(ItcmBytes),
    .DtcmBytes(DtcmBytes)
  ) u_apb_sub (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pprot_i       (pprot_i),
    .prdata_o      (prdata_o),
    .pready_o      (pready_o),
    .pslverr_o     (pslverr_o),
    .itcm_req_o    (itcm_apb_req_o),
    .itcm_ready_i  (itcm_apb_ready_i),
    .itcm_rsp_i    (itcm_apb_rsp_i),
    .dtcm_req_o    (dtcm_apb_req_o),
    .dtcm_ready_i  (dtcm_apb_ready_i),
    .dtcm_rsp_i    (dtcm_apb_rsp_i),
    .reg_req_o     (apb_reg_req),
    .reg_ready_i   (apb_reg_ready),
    .reg_rsp_i     (apb_reg_rsp),
    .tmr_mismatch_o(tmr_apb)
  );

  dor_regbus u_regbus (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .data_req_i    (data_reg_req_i),
    .data_ready_o  (data_reg_ready_o),
    .data_rsp_o    (data_reg_rsp_o),
    .apb_req_i     (apb_reg_req),
    .apb_ready_o   (apb_reg_ready),
    .apb_rsp_o     (apb_reg_rsp),
    .block_req_o   (block_req),
    .block_rsp_i   (block_rsp),
    .tmr_mismatch_o(tmr_regbus)
  );

  // Interrupts
  logic [NumExtIrq-1:0] irq_sync;
  logic [   NumIrq-1:0] irq_sources;
  logic                 irq_sample;
  logic                 irq_frame;
  logic                 irq_actuator;
  logic                 irq_safety;
  logic                 irq_budget_hold;
  logic                 irq_mask;

  dor_sync_tmr #(
    .Width(NumExtIrq)
  ) u_irq_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (irq_i),
    .q_o   (irq_sync)
  );

  always_comb begin
    irq_sources                            = '0;
    irq_sources[0]                         = tick;
    irq_sources[1]                         = irq_sample;
    irq_sources[2]                         = irq_frame;
    irq_sources[3]                         = irq_actuator;
    irq_sources[4]                         = irq_safety;
    irq_sources[5]                         = err_events_i[ERR_AHB_STORE].valid;
    irq_sources[NumIrq-1:NumIrq-NumExtIrq] = irq_sync;
  end

  // Every source waits while replay entries remain, while an instruction's retries are under way
  // and while a rollback budget is in use. An interrupt entry in those windows would commit an
  // epoch of its own and give back the retry count or the rollback budget of a stuck unit.
  assign irq_mask = replay_active_i || retry_held_i || irq_budget_hold;

  dor_vic u_vic (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .reg_req_i     (block_req[DEV_VIC]),
    .reg_rsp_o     (block_rsp[DEV_VIC]),
    .src_i         (irq_sources),
    .vret_i        (vret_i),
    .release_i     (released_i),
    .rewind_i      (rewind_i),
    .mask_i        (irq_mask),
    .irq_o         (irq_o),
    .tmr_mismatch_o(tmr_vic)
  );

  dor_cycle_timer u_cycle_timer (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .reg_req_i     (block_req[DEV_TIMER]),
    .reg_rsp_o     (block_rsp[DEV_TIMER]),
    .tick_o        (tick),
    .time_o        (timestamp),
    .tmr_mismatch_o(tmr_timer)
  );

  // Safety manager and system registers. ERR_TMR_STUCK comes from the system registers here.
  logic                       core_reset_start;
  err_event_t                 tmr_stuck_event;
  err_event_t [NumErrSrc-1:0] safety_events;

  always_comb begin
    safety_events                = err_events_i;
    safety_events[ERR_TMR_STUCK] = tmr_stuck_event;
  end

  dor_safety_unit #(
    .Build(Build)
  ) u_safety_unit (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .reg_req_i         (block_req[DEV_SAFETY]),
    .reg_rsp_o         (block_rsp[DEV_SAFETY]),
    .err_i             (safety_events),
    .time_i            (timestamp),
    .tick_i            (tick),
    .ckpt_valid_i      (ckpt_valid_i),
    .commit_i          (commit_i),
    .rollback_done_i   (rollback_done_i),
    .released_pending_i(released_pending_i),
    .ahb_timeout_i     (sys_cfg_o.ahb_timeout),
    .rollback_req_o    (rollback_req_o),
    .core_reset_req_o  (core_reset_req_o),
    .safe_mode_o       (safe_mode_o),
    .inj_o             (inj_o),
    .fault_o           (fault_o),
    .irq_o             (irq_safety),
    .irq_hold_o        (irq_budget_hold),
    .rollback_pending_o(ckpt_switch_hold_o),
    .device_hold_o     (device_hold_o),
    .core_reset_start_o(core_reset_start),
    .tmr_mismatch_o    (tmr_safety)
  );

  dor_sys_regs #(
    .Build(Build)
  ) u_sys_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .reg_req_i      (block_req[DEV_SYS]),
    .reg_rsp_o      (block_rsp[DEV_SYS]),
    .retry_i        (retry_start_i),
    .rollback_i     (rollback_req_o),
    .core_reset_i   (core_reset_start),
    .epoch_commit_i (commit_i.valid),
    .safe_mode_i    (safe_mode_o),
    .core_in_reset_i(!core_rst_ni),
    .fault_i        (fault_o),
    .recovering_i   (recovery_busy_i),
    .sys_cfg_o      (sys_cfg_o),
    .tmr_mismatch_o (tmr_sys),
    .tmr_unit_i     (tmr_unit),
    .err_tmr_stuck_o(tmr_stuck_event)
  );

  // Periphery
  dor_sensor_unit #(
    .NumSpi (NumSpi),
    .NumGyro(NumGyro),
    .NumUart(NumUart)
  ) u_sensor_unit (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tick_i        (tick),
    .time_i        (timestamp),
    .reg_req_i     (block_req[DEV_SENSOR]),
    .reg_rsp_o     (block_rsp[DEV_SENSOR]),
    .spi_sclk_o    (spi_sclk_o),
    .spi_cs_no     (spi_cs_no),
    .spi_mosi_o    (spi_mosi_o),
    .spi_miso_i    (spi_miso_i),
    .uart_rx_i     (uart_rx_i),
    .inj_i         (inj_o.sensor),
    .irq_sample_o  (irq_sample),
    .irq_frame_o   (irq_frame),
    .tmr_mismatch_o(tmr_sensor)
  );

  dor_actuator_unit #(
    .NumWheel(NumWheel),
    .NumMtq  (NumMtq)
  ) u_actuator_unit (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .reg_req_i      (block_req[DEV_ACTUATOR]),
    .reg_rsp_o      (block_rsp[DEV_ACTUATOR]),
    .safe_mode_i    (safe_mode_o),
    .wheel_tx_o     (wheel_tx_o),
    .wheel_inhibit_o(wheel_inhibit_o),
    .mtq_gate_o     (mtq_gate_o),
    .err_o          (err_act_check_o),
    .irq_o          (irq_actuator),
    .tmr_mismatch_o (tmr_actuator)
  );

  // Mismatch reports of the units on this side, registered at their boundary like those of the
  // top. The system blocks span both sides, so their bit is joined after the registers.
  always_comb begin
    tmr_periph_d               = '0;
    tmr_periph_d[TMR_SYSTEM]   = tmr_apb || tmr_regbus || tmr_vic || tmr_timer || tmr_sys;
    tmr_periph_d[TMR_SENSOR]   = tmr_sensor;
    tmr_periph_d[TMR_ACTUATOR] = tmr_actuator;
    tmr_periph_d[TMR_SAFETY]   = tmr_safety;
  end

  dor_tmr_report u_tmr_report (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .unit_i(tmr_periph_d),
    .unit_o(tmr_periph)
  );

  assign tmr_unit = tmr_unit_i | tmr_periph;

endmodule
