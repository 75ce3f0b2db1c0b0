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

`endif
