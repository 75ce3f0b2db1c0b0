// Miter of the actuator unit and its planted-bug copy
module fv_miter_actuator
  import dor_pkg::*;
  import dor_periph_pkg::*;
(
  input logic     clk_i,
  input logic     rst_ni,
  input reg_req_t reg_req_i,
  input logic     safe_mode_i
);

  localparam int unsigned NumWheel = 4;
  localparam int unsigned NumMtq = 3;
  localparam int unsigned NumCopies = 2;

  reg_rsp_t                                  reg_rsp     [NumCopies];
  logic       [NumWheel-1:0]                 wheel_tx    [NumCopies];
  logic       [NumWheel-1:0]                 inhibit     [NumCopies];
  logic       [  NumMtq-1:0][NumGates-1:0]   mtq_gate    [NumCopies];
  err_event_t                                err         [NumCopies];
  logic                                      irq         [NumCopies];

  dor_actuator_unit #(
    .NumWheel(NumWheel),
    .NumMtq  (NumMtq)
  ) u_gold (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .reg_req_i      (reg_req_i),
    .reg_rsp_o      (reg_rsp[0]),
    .safe_mode_i    (safe_mode_i),
    .wheel_tx_o     (wheel_tx[0]),
    .wheel_inhibit_o(inhibit[0]),
    .mtq_gate_o     (mtq_gate[0]),
    .err_o          (err[0]),
    .irq_o          (irq[0])
  );

  dor_actuator_unit_mutant #(
    .NumWheel(NumWheel),
    .NumMtq  (NumMtq)
  ) u_mutant (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .reg_req_i      (reg_req_i),
    .reg_rsp_o      (reg_rsp[1]),
    .safe_mode_i    (safe_mode_i),
    .wheel_tx_o     (wheel_tx[1]),
    .wheel_inhibit_o(inhibit[1]),
    .mtq_gate_o     (mtq_gate[1]),
    .err_o          (err[1]),
    .irq_o          (irq[1])
  );

  // Outputs agree once both copies have been reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assert (reg_rsp[0] == reg_rsp[1]);
      assert (wheel_tx[0] == wheel_tx[1]);
      assert (inhibit[0] == inhibit[1]);
      assert (mtq_gate[0] == mtq_gate[1]);
      assert (err[0] == err[1]);
      assert (irq[0] == irq[1]);
    end
  end

endmodule
