// Cover point of a store-buffer close that must wait for the verification of an older epoch
module dor_cov_epoch_ctrl (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       buffer_close,
  input logic       store,
  input logic [1:0] closed_count_q
);

  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  SbFullCloseLag_C: cover property (buffer_close && store && closed_count_q != 2'd0);

endmodule
