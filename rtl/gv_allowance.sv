// Grant allowance max(ALLOW_MIN, (rc * GRANT_BYTES) >> 20), two cycles after the rate
module gv_allowance
  import gv_pkg::*;
  import gv_arith_pkg::*;
(
    input  logic          i_clk,
    input  rate_t         i_rc,
    input  logic   [15:0] i_grant_bytes,
    input  allow_t        i_allow_min,
    output allow_t        o_allowance
);

  localparam int GRANT_W = 16;
  localparam int MULTIPLE_W = GRANT_W + 2;
  localparam int DIGITS = RATE_W / 2;
  localparam int PRODUCT_W = RATE_W + GRANT_W;

  typedef logic [MULTIPLE_W-1:0] multiple_t;

  // One and three times GRANT_BYTES, kept in the background
  multiple_t grant_single_r;
  multiple_t grant_triple_r;
  allow_t allow_min_r;

  always_ff @(posedge i_clk) begin
    grant_single_r <= MULTIPLE_W'(i_grant_bytes);
    grant_triple_r <= MULTIPLE_W'(i_grant_bytes) + (MULTIPLE_W'(i_grant_bytes) << 1);
    allow_min_r <= i_allow_min;
  end

  // Radix-4 rows: each pair of rate bits picks 0, 1, 2 or 3 times GRANT_BYTES
  function automatic multiple_t pick(logic [1:0] digit, multiple_t single, multiple_t triple);
    case (digit)
      2'd0: return '0;
      2'd1: return single;
      2'd2: return single << 1;
      default: return triple;
    endcase
  endfunction

  logic [PRODUCT_W-1:0] product;

  // Rows in carry-save form, then one prefix add
  always_comb begin
    carry_save_t partial;
    partial = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      arith_t row;
      row = ARITH_W'(pick(i_rc[2*digit+:2], grant_single_r, grant_triple_r)) << (2 * digit);
      partial = add_three(partial.sum, partial.carry, row);
    end
    product = PRODUCT_W'(fast_add(partial.sum, partial.carry, 1'b0));
  end

  // Scale and floor
  allow_t scaled_r;
  allow_t allowance_r;
  logic   unused;

  assign unused = ^product[PRODUCT_W-ALLOW_W-1:0];

  always_ff @(posedge i_clk) begin
    scaled_r <= product[PRODUCT_W-1-:ALLOW_W];
    allowance_r <= (scaled_r < allow_min_r) ? allow_min_r : scaled_r;
  end

  assign o_allowance = allowance_r;

`ifndef SYNTHESIS
  // The rows add up to the plain product once the triple has been loaded
  a_product_exact :
  assert property (@(posedge i_clk) (grant_triple_r == MULTIPLE_W'(3) * grant_single_r) |->
      (product == PRODUCT_W'(i_rc) * PRODUCT_W'(grant_single_r)));
`endif

endmodule
