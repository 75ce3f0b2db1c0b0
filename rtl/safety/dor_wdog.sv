// Windowed watchdog: a keyed kick must land between the window opening and the
// timeout. We count cycles from the last kick and raise ERR_WDOG on an early kick,
// a kick with the wrong key, or a timeout, then start counting again. The count
// is held at zero while the core complex is in reset so a reboot gets a full period.
`include "dor_assert.svh"

module dor_wdog
  import dor_pkg::*;
  import dor_safety_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  wdog_cfg_t  cfg_i,
  input  logic       kick_i,
  input  logic       kick_key_ok_i,
  input  logic       core_reset_i,
  output word_t      count_o,
  output err_event_t err_o,
  output logic       tmr_mismatch_o
);

  // Cause code in the top bits of the event detail
  localparam int unsigned CauseW = 2;
  localparam logic [CauseW-1:0] CauseEarly = 2'd1;
  localparam logic [CauseW-1:0] CauseLate = 2'd2;
  localparam logic [CauseW-1:0] CauseBadKey = 2'd3;

  word_t count_q;
  logic  active;
  logic  expired;
  logic  kicked;
  logic  early;
  logic  bad_key;

  assign active  = cfg_i.enable && !core_reset_i;
  assign expired = active && (count_q >= cfg_i.timeout);
  assign kicked  = active && kick_i;
  assign bad_key = kicked && !kick_key_ok_i;
  assign early   = kicked && kick_key_ok_i && (count_q < cfg_i.window);

  // Count and event valid bit
  typedef struct packed {
    word_t count;
    logic  err_valid;
  } control_t;

  control_t control_q;
  control_t control_d;

  always_comb begin
    control_d.count = count_q + 1'b1;
    if (!active || kicked || expired) begin
      control_d.count = '0;
    end
    control_d.err_valid = expired || early || bad_key;
  end

  // Triplicated, because an upset of the count moves the timeout and an upset of the valid bit
  // raises ERR_WDOG, and either ends in a core reset
  dor_tmr_reg #(
    .Width     ($bits(control_t)),
    .ResetValue('0)
  ) u_count (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (control_d),
    .q_o       (control_q),
    .mismatch_o(tmr_mismatch_o)
  );

  assign count_q = control_q.count;

  // Event detail, covered by its parity
  logic  [CauseW-1:0] cause;
  word_t              detail_q;
  logic               parity_q;

  always_comb begin
    cause = CauseBadKey;
    if (expired) begin
      cause = CauseLate;
    end else if (early) begin
      cause = CauseEarly;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detail_q <= '0;
      parity_q <= 1'b0;
    end else begin
      detail_q <= {cause, count_q[XLEN-CauseW-1:0]};
      parity_q <= err_parity({cause, count_q[XLEN-CauseW-1:0]});
    end
  end

  assign err_o.valid  = control_q.err_valid;
  assign err_o.detail = detail_q;
  assign err_o.parity = parity_q;
  assign count_o      = count_q;

  `DOR_ASSERT(QuietWhenDisabled, !cfg_i.enable |=> !err_o.valid)
  `DOR_ASSERT(CountHeldInReset, core_reset_i |=> count_o == '0)
  `DOR_ASSERT(
      GoodKickQuiet,
      kicked && kick_key_ok_i && count_q >= cfg_i.window && count_q < cfg_i.timeout |=> !err_o.valid)
  `DOR_ASSERT_KNOWN(KickKnown, kick_i)

endmodule
