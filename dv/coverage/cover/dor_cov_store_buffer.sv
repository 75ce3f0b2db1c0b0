// Cover points of a full store buffer and of one drained empty again
module dor_cov_store_buffer (
  input logic clk_i,
  input logic rst_ni,
  input logic full_o,
  input logic empty_o
);

  logic was_empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_empty_q <= 1'b1;
    end else begin
      was_empty_q <= empty_o;
    end
  end

  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  SbFull_C: cover property (full_o);
  SbEmptied_C: cover property (empty_o && !was_empty_q);

endmodule
