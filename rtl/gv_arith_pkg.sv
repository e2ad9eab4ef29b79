// Adds and compares as prefix trees, for paths where a ripple chain is too slow
package gv_arith_pkg;

  // Operands are zero-extended to ARITH_W bits, and callers keep the bits they need. Synthesis
  // drops the tree's columns above them, because nothing reads those.
  localparam int ARITH_W = 64;

  typedef logic [ARITH_W-1:0] arith_t;

  typedef struct packed {
    arith_t sum;
    arith_t carry;
  } carry_save_t;

  // a + b + carry_in, with the carries from a Kogge-Stone tree. A plain add maps to a ripple
  // chain of about 45 ps a bit, and this takes about six gate levels at any width.
  function automatic arith_t fast_add(arith_t a, arith_t b, logic carry_in);
    arith_t generate_bits;
    arith_t propagate_bits;
    arith_t group_generate;
    arith_t group_propagate;
    generate_bits = a & b;
    propagate_bits = a ^ b;
    group_generate = generate_bits;
    group_generate[0] = generate_bits[0] || (propagate_bits[0] && carry_in);
    group_propagate = propagate_bits;

    // Going down from the top, each column still reads the level before
    for (int span = 1; span < ARITH_W; span = span * 2) begin
      for (int column = ARITH_W - 1; column >= span; column--) begin
        group_generate[column] = group_generate[column]
            || (group_propagate[column] && group_generate[column-span]);
        group_propagate[column] = group_propagate[column] && group_propagate[column-span];
      end
    end

    return propagate_bits ^ {group_generate[ARITH_W-2:0], carry_in};
  endfunction

  function automatic arith_t fast_subtract(arith_t a, arith_t b);
    return fast_add(a, ~b, 1'b1);
  endfunction

  // Three operands to two, one full adder per column
  function automatic carry_save_t add_three(arith_t a, arith_t b, arith_t c);
    carry_save_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // a >= b, unsigned, from a compare tree over pairs of bit groups
  function automatic logic at_least(arith_t a, arith_t b);
    arith_t greater;
    arith_t equal;
    greater = a & ~b;
    equal   = ~(a ^ b);
    for (int span = 1; span < ARITH_W; span = span * 2) begin
      for (int low = 0; low + span < ARITH_W; low = low + 2 * span) begin
        greater[low] = greater[low+span] || (equal[low+span] && greater[low]);
        equal[low]   = equal[low+span] && equal[low];
      end
    end
    return greater[0] || equal[0];
  endfunction

endpackage
