// Small-build TCM testbench: 32 KiB, no fetch port
`timescale 1ns / 1ps

module tb_tcm_small;

  tb_tcm #(
    .Bytes   (32768),
    .HasFetch(1'b0)
  ) u_tb ();

endmodule
