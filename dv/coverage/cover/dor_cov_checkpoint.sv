// Cover point of a parity error in the epoch checkpoint, the shadow of the verified copy
module dor_cov_checkpoint (
  input logic clk_i,
  input logic rst_ni,
  input logic cwalk_bad,
  input logic restore_valid_i,
  input logic src_ckpt_i,
  input logic src_bad_o
);

  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  ShadowParity_C: cover property (cwalk_bad || (restore_valid_i && src_ckpt_i && src_bad_o));

endmodule
