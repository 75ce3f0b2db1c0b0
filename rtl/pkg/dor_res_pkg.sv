// Mod-3 residue arithmetic on two-bit residues
package dor_res_pkg;

  import dor_pkg::res_t;

  localparam res_t ResZero = 2'd0;
  localparam res_t ResOne = 2'd1;
  localparam res_t ResTwo = 2'd2;
  localparam res_t ResIllegal = 2'b11;

  // Reduce a base-4 digit, so 3 becomes 0
  function automatic res_t res_of_digit(logic [1:0] digit);
    return {digit[1] & ~digit[0], digit[0] & ~digit[1]};
  endfunction

  function automatic res_t res_add(res_t lhs, res_t rhs);
    logic [2:0] sum;
    sum = 3'(lhs) + 3'(rhs);
    if (sum >= 3'd3) begin
      sum = sum - 3'd3;
    end
    return res_t'(sum);
  endfunction

  // Swapping the two bits maps 1 to 2 and 2 to 1
  function automatic res_t res_neg(res_t value);
    return {value[0], value[1]};
  endfunction

  function automatic res_t res_sub(res_t lhs, res_t rhs);
    return res_add(lhs, res_neg(rhs));
  endfunction

  function automatic res_t res_mul(res_t lhs, res_t rhs);
    if ((lhs == ResZero) || (rhs == ResZero)) begin
      return ResZero;
    end
    return (lhs == rhs) ? ResOne : ResTwo;
  endfunction

  // 2^k mod 3 from the parity of k
  function automatic res_t res_pow2(logic odd);
    return odd ? ResTwo : ResOne;
  endfunction

  function automatic res_t res_of_bit(logic value);
    return {1'b0, value};
  endfunction

endpackage
