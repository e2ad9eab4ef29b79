// Grant allowance max(ALLOW_MIN, (rc * GRANT_BYTES) >> 20), two cycles
module gv_allowance
  import gv_pkg::*;
(
    input  logic          i_clk,
    input  rate_t         i_rc,
    input  logic   [15:0] i_grant_bytes,
    input  allow_t        i_allow_min,
    output allow_t        o_allowance
);

  localparam int RATE_LOW_W = RATE_W - 16;

  // Partial products
  logic [31:0] high_product_r;
  logic [RATE_LOW_W+15:0] low_product_r;
  allow_t allow_min_r;

  always_ff @(posedge i_clk) begin
    high_product_r <= i_rc[RATE_W-1:RATE_LOW_W] * i_grant_bytes;
    low_product_r <= i_rc[RATE_LOW_W-1:0] * i_grant_bytes;
    allow_min_r <= i_allow_min;
  end

  // Sum and floor. The sum is (rc * GRANT_BYTES) >> 4, so the allowance is its bits 31:16.
  logic [31:0] scaled;
  allow_t allowance_nxt;
  allow_t allowance_r;
  logic unused;

  assign scaled = high_product_r + 32'(low_product_r >> RATE_LOW_W);
  assign allowance_nxt = (scaled[31:16] < allow_min_r) ? allow_min_r : scaled[31:16];
  assign unused = ^scaled[15:0];

  always_ff @(posedge i_clk) begin
    allowance_r <= allowance_nxt;
  end

  assign o_allowance = allowance_r;

endmodule
