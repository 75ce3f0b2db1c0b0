// Flop-based storage of the fault log: one write port, one asynchronous read port
`include "dor_assert.svh"

module dor_log_ram #(
  parameter  int unsigned Depth = 64,
  parameter  int unsigned Width = 32,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             we_i,
  input  logic [AddrW-1:0] waddr_i,
  input  logic [Width-1:0] wdata_i,
  input  logic [AddrW-1:0] raddr_i,
  output logic [Width-1:0] rdata_o
);

  // Contents are data, not control, and are left without reset like a macro
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  assign rdata_o = mem_q[raddr_i];

  // Synthesis builds an array from flops only below its memory limit
  `DOR_ASSERT_INIT(BelowMemoryLimit, Depth * Width < 4096)
  `DOR_ASSERT_KNOWN(WriteEnableKnown, we_i)
  `DOR_ASSERT(WriteAddressKnown, we_i |-> !$isunknown(waddr_i))

endmodule
