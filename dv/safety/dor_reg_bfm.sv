// Register-fabric driver for the unit testbenches
interface dor_reg_bfm
  import dor_pkg::*;
(
    input logic clk_i
);

  reg_req_t req;
  reg_rsp_t rsp;
  int       errors;

  initial begin
    req    = '0;
    errors = 0;
  end

  // Drives one request on a falling edge and checks the response one cycle later
  task automatic access (input logic write, input logic [RegAddrBits-1:0] addr, input word_t wdata,
                         input reg_src_e src, input logic [3:0] strb, output word_t rdata,
                         output logic err);
    @(negedge clk_i);
    req.valid = 1'b1;
    req.write = write;
    req.addr  = addr;
    req.wdata = wdata;
    req.strb  = strb;
    req.src   = src;
    @(negedge clk_i);
    req = '0;
    if (rsp.valid !== 1'b1) begin
      $error("register response missing one cycle after the request to 0x%0h", addr);
      errors++;
    end
    rdata = rsp.rdata;
    err   = rsp.err;
  endtask

  task automatic write(input logic [RegAddrBits-1:0] addr, input word_t wdata,
                       input reg_src_e src = REG_SRC_APB, input logic [3:0] strb = 4'hF);
    word_t rdata;
    logic  err;
    access (1'b1, addr, wdata, src, strb, rdata, err);
    if (err) begin
      $error("write to 0x%0h answered with an error", addr);
      errors++;
    end
  endtask

  task automatic read(input logic [RegAddrBits-1:0] addr, output word_t rdata,
                      input reg_src_e src = REG_SRC_CORE);
    logic err;
    access (1'b0, addr, '0, src, 4'hF, rdata, err);
    if (err) begin
      $error("read of 0x%0h answered with an error", addr);
      errors++;
    end
  endtask

  task automatic expect_read(input logic [RegAddrBits-1:0] addr, input word_t expected,
                             input word_t mask = '1);
    word_t rdata;
    read(addr, rdata);
    if ((rdata & mask) !== (expected & mask)) begin
      $error("read 0x%0h: got 0x%08h, expected 0x%08h (mask 0x%08h)", addr, rdata, expected, mask);
      errors++;
    end
  endtask

  task automatic expect_error(input logic write, input logic [RegAddrBits-1:0] addr);
    word_t rdata;
    logic  err;
    access (write, addr, '0, REG_SRC_APB, 4'hF, rdata, err);
    if (err !== 1'b1) begin
      $error("access to unmapped 0x%0h was not answered with an error", addr);
      errors++;
    end
  endtask

endinterface
