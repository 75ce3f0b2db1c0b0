// Proof stand-in for the SRAM wrapper: a plain array with the macro's read timing
module dor_sram_wrap #(
  parameter  int unsigned Depth = 4096,
  parameter  int unsigned Width = 8,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic             rst_ni,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             en_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  // Contents and output register start unconstrained, as in silicon
  logic [Width-1:0] mem[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem[addr_i] <= wdata_i;
    end else if (en_i) begin
      rdata_q <= mem[addr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule
