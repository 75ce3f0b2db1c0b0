// Single-port SRAM wrapper: PDK macro in synthesis, behavioural model in simulation
`include "dor_assert.svh"

module dor_sram_wrap #(
  parameter  int unsigned Depth = 4096,
  parameter  int unsigned Width = 8,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             en_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

`ifdef SYNTHESIS
  // Recommended delay setting of the macro family
  localparam logic MacroDelay = 1'b1;

  if (Depth == 8192 && Width == 32) begin : g_8192x32
    RM_IHPSG13_1P_8192x32_c4 u_macro (
      .A_CLK (clk_i),
      .A_MEN (en_i),
      .A_WEN (we_i),
      .A_REN (!we_i),
      .A_ADDR(addr_i),
      .A_DIN (wdata_i),
      .A_DLY (MacroDelay),
      .A_DOUT(rdata_o)
    );
  end else if (Depth == 4096 && Width == 8) begin : g_4096x8
    // BIST port unused: tied off with BIST disabled
    RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
      .A_CLK      (clk_i),
      .A_MEN      (en_i),
      .A_WEN      (we_i),
      .A_REN      (!we_i),
      .A_ADDR     (addr_i),
      .A_DIN      (wdata_i),
      .A_DLY      (MacroDelay),
      .A_DOUT     (rdata_o),
      .A_BM       ({Width{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR({AddrW{1'b0}}),
      .A_BIST_DIN ({Width{1'b0}}),
      .A_BIST_BM  ({Width{1'b0}})
    );
  end else begin : g_unsupported
    $error("dor_sram_wrap: no SG13G2 macro of this geometry");
  end
`else
  dor_sram_model #(
    .Depth(Depth),
    .Width(Width)
  ) u_model (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (en_i),
    .we_i   (we_i),
    .addr_i (addr_i),
    .wdata_i(wdata_i),
    .rdata_o(rdata_o)
  );
`endif

  `DOR_ASSERT(a_write_data_known, en_i && we_i |-> !$isunknown(wdata_i))

endmodule
