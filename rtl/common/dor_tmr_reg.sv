// Triplicated register for control state that no compare or check bit watches. Every copy
// loads the majority of the three each cycle it is not written, so a single upset is outvoted
// at once and rewritten at the next edge, and the state seen by the logic never changes.
// mismatch_o is high while the copies differ, which the system registers count per unit.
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
  output logic [Width-1:0] q_o,
  output logic             mismatch_o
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

  // Copies that differ
  logic [Width-1:0] differ;

  assign differ = (copy_a_q ^ copy_b_q) | (copy_a_q ^ copy_c_q);

  if (CheckKnown) begin : g_known
    assign mismatch_o = |differ;

    `DOR_ASSERT_KNOWN(VotedKnown_A, q_o)
    `DOR_ASSERT_KNOWN(MismatchKnown_A, mismatch_o)
  end else begin : g_known_bits
    // All three copies of a data word can hold the same unknown bits in four-state simulation,
    // and their XOR is then unknown. We report only known differences: the if takes its else
    // branch on an unknown condition, and synthesis sees the plain OR of the XORs.
    always_comb begin
      mismatch_o = 1'b0;
      if (|differ) begin
        mismatch_o = 1'b1;
      end
    end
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
