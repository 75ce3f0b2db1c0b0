// Cover point of an error found in the epoch checkpoint, the shadow of the verified copy
module dor_cov_checkpoint (
  input logic clk_i,
  input logic rst_ni,
  input logic repair_write,
  input logic lost_event
);

  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  ShadowParity_C: cover property (repair_write || lost_event);

endmodule
