// Upset of one flop copy from a unit testbench
`ifndef DOR_TB_FLIP_SVH
`define DOR_TB_FLIP_SVH

// COPY takes one flipped bit at a falling edge and keeps it until the next rising edge loads it
// again. WORD is the testbench's own 256-bit scratch word.
`define DOR_TB_FLIP_COPY(COPY, WORD) \
        begin \
          WORD = 256'(COPY) ^ (256'(1) << ($urandom() % $bits(COPY))); \
          force COPY = WORD; \
          #0.1; \
          release COPY; \
        end

// One random bit of the copy that SELECT picks (0, 1 or 2) in the triplicated register INST,
// at a falling edge. The voted value must not move, and after the next rising edge the three
// copies must agree again. VOTED is a second 256-bit scratch word of the testbench.
`define DOR_TB_UPSET_VOTED(INST, SELECT, WORD, VOTED, WHAT) \
        begin \
          VOTED = 256'(INST.q_o); \
          case (SELECT) \
            0: `DOR_TB_FLIP_COPY(INST.copy_a_q, WORD) \
            1: `DOR_TB_FLIP_COPY(INST.copy_b_q, WORD) \
            default: `DOR_TB_FLIP_COPY(INST.copy_c_q, WORD) \
          endcase \
          if (256'(INST.q_o) !== VOTED) fail($sformatf("%s: voted value moved", WHAT)); \
          @(posedge clk); \
          #1ps; \
          if (INST.copy_a_q !== INST.copy_b_q || INST.copy_b_q !== INST.copy_c_q) begin \
            fail($sformatf("%s: upset copy not rewritten", WHAT)); \
          end \
        end

`endif
