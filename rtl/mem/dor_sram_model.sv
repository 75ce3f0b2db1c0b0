// Behavioural single-port SRAM for simulation, read data held until the next read
`include "dor_assert.svh"

module dor_sram_model #(
  parameter  int unsigned Depth = 4096,
  parameter  int unsigned Width = 8,
  localparam int unsigned AddrW = $clog2(Depth),
  localparam int unsigned BitW  = $clog2(Width)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             en_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] mem[Depth];
  logic [Width-1:0] rdata_q;

  // Plain always: the test tasks below write the array too
  always @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem[addr_i] <= wdata_i;
    end else if (en_i) begin
      rdata_q <= mem[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  // Random power-up contents from the run seed, or zero with +sram_zero
  initial begin
    bit zero;
    zero = $test$plusargs("sram_zero");
    for (int unsigned i = 0; i < Depth; i++) begin
      mem[i] = zero ? '0 : Width'({$urandom(), $urandom()});
    end
  end

  // Test access: the testbench reaches these by hierarchical name
  function automatic logic [Width-1:0] peek(logic [AddrW-1:0] address);
    return mem[address];
  endfunction

  task automatic poke(logic [AddrW-1:0] address, logic [Width-1:0] value);
    mem[address] = value;
  endtask

  task automatic flip_bit(logic [AddrW-1:0] address, logic [BitW-1:0] bit_index);
    mem[address][bit_index] = ~mem[address][bit_index];
  endtask

  `DOR_ASSERT_KNOWN(a_enable_known, en_i)
  `DOR_ASSERT(a_addr_known, en_i |-> !$isunknown(addr_i))

endmodule
