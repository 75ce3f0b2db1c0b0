// Triplicated register for control state that no compare or check bit watches. Every copy
// loads the majority of the three each cycle it is not written, so a single upset is outvoted
// at once and rewritten at the next edge, and the state seen by the logic never changes.
`include "dor_assert.svh"

module dor_tmr_reg #(
  parameter int unsigned             Width      = 1,
  parameter logic        [Width-1:0] ResetValue = '0,
  // Cleared for registers that also carry data words, which can hold unknown bytes that
  // nothing reads
  parameter bit                      CheckKnown = 1'b1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             en_i,
  input  logic [Width-1:0] d_i,
  output logic [Width-1:0] q_o
);

  // Synthesis joins equal flops unless each copy is kept
  (* keep *)logic [Width-1:0] copy_a_q;
  (* keep *)logic [Width-1:0] copy_b_q;
  (* keep *)logic [Width-1:0] copy_c_q;
  logic [Width-1:0] voted;
  logic [Width-1:0] next;

  assign voted = (copy_a_q & copy_b_q) | (copy_a_q & copy_c_q) | (copy_b_q & copy_c_q);
  assign next  = en_i ? d_i : voted;
  assign q_o   = voted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_a_q <= ResetValue;
      copy_b_q <= ResetValue;
      copy_c_q <= ResetValue;
    end else begin
      copy_a_q <= next;
      copy_b_q <= next;
      copy_c_q <= next;
    end
  end

  if (CheckKnown) begin : g_known
    `DOR_ASSERT_KNOWN(VotedKnown_A, q_o)
  end

`ifdef FORMAL
  // Upsets lie outside the proofs, so the copies always hold the voted value. Induction needs
  // this to rule out states that no run reaches.
  always_comb begin
    if (rst_ni) begin
      assert ((copy_a_q == copy_b_q) && (copy_a_q == copy_c_q));
    end
  end
`endif

endmodule
