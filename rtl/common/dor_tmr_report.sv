// Boundary register of the copy mismatch reports of the units, one bit per unit
module dor_tmr_report
  import dor_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [NumTmrUnits-1:0] unit_i,
  output logic [NumTmrUnits-1:0] unit_o
);

  logic [NumTmrUnits-1:0] unit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_q <= '0;
    end else begin
      unit_q <= unit_i;
    end
  end

  assign unit_o = unit_q;

endmodule
