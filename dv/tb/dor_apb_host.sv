// APB4 host driver with blocking read and write tasks
module dor_apb_host (
  input  logic        clk_i,
  output logic        psel_o,
  output logic        penable_o,
  output logic        pwrite_o,
  output logic [31:0] paddr_o,
  output logic [31:0] pwdata_o,
  output logic [3:0]  pstrb_o,
  output logic [2:0]  pprot_o,
  input  logic [31:0] prdata_i,
  input  logic        pready_i,
  input  logic        pslverr_i
);

  // Long enough for the TCM power-on clearing (8,192 cycles)
  int unsigned timeout_cycles = 20000;
  int unsigned transfers;
  int unsigned errors;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = 3'b010;
  end

  task automatic transfer(input logic write, input logic [31:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int unsigned waited = 0;
    @(posedge clk_i);
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= wdata;
    pstrb_o <= write ? strb : 4'b0000;
    @(posedge clk_i);
    penable_o <= 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
      if (waited > timeout_cycles) $fatal(1, "APB transfer to %08h never completed", addr);
    end while (!pready_i);
    rdata = prdata_i;
    err = pslverr_i;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    transfers++;
    if (err) errors++;
  endtask

  task automatic write(input logic [31:0] addr, input logic [31:0] data, output logic err);
    logic [31:0] unused;
    transfer(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic read(input logic [31:0] addr, output logic [31:0] data, output logic err);
    transfer(1'b0, addr, '0, 4'h0, data, err);
  endtask

endmodule
