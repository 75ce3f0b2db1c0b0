// Majority of three copies of a reset, for nets that drive asynchronous resets
module dor_rst_vote (
  input  logic rst_a_ni,
  input  logic rst_b_ni,
  input  logic rst_c_ni,
  output logic rst_no
);

  // One NAND per pair of copies and a NAND of the three. The pair nets are kept, so synthesis
  // cannot fold one copy into the term of the other two. When two copies agree, their pair net
  // alone holds the output, and the third copy can switch without a pulse on the reset net.
  (* keep *)logic pair_ab_n;
  (* keep *)logic pair_ac_n;
  (* keep *)logic pair_bc_n;

  assign pair_ab_n = !(rst_a_ni && rst_b_ni);
  assign pair_ac_n = !(rst_a_ni && rst_c_ni);
  assign pair_bc_n = !(rst_b_ni && rst_c_ni);
  assign rst_no    = !(pair_ab_n && pair_ac_n && pair_bc_n);

endmodule
