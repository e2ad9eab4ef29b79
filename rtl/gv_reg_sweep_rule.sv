// Sweep rule of the register file: QP_COUNT * SWEEP_INTERVAL <= 3 * 2^(13 + TB_SHIFT).
// The candidate values are taken with i_load and o_pass is valid two cycles later.
// The 19 x 24 product is split into 16-bit halves over two stages, and the limit
// stays below 2^25, so a middle partial sum of 2^9 or more fails outright.
module gv_reg_sweep_rule
  import gv_pkg::*;
(
    input logic i_clk,

    input  logic           i_load,
    input  logic [QPN_W:0] i_qp_count,
    input  logic [   23:0] i_interval,
    input  logic [    3:0] i_tb_shift,
    output logic           o_pass
);

  localparam int LIMIT_W = 25;
  localparam int LIMIT_SHIFT = 13;
  localparam int HALF_W = 16;

  logic [QPN_W:0] qp_r;
  logic [23:0] interval_r;
  logic [LIMIT_W-1:0] limit_r;

  logic [31:0] prod_low_r;
  logic [18:0] prod_qp_high_r;
  logic [23:0] prod_interval_high_r;
  logic prod_top_r;
  logic [LIMIT_W-1:0] limit_keep_r;

  logic [32:0] headroom_r;
  logic [24:0] prod_mid_r;
  logic prod_top_keep_r;

  // Candidates
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      qp_r <= i_qp_count;
      interval_r <= i_interval;
      limit_r <= LIMIT_W'(3) << (LIMIT_SHIFT + 32'(i_tb_shift));
    end
  end

  // Partial products
  always_ff @(posedge i_clk) begin
    prod_low_r <= 32'(qp_r[HALF_W-1:0]) * 32'(interval_r[HALF_W-1:0]);
    prod_qp_high_r <= 19'(qp_r[QPN_W:HALF_W]) * 19'(interval_r[HALF_W-1:0]);
    prod_interval_high_r <= 24'(qp_r[HALF_W-1:0]) * 24'(interval_r[23:HALF_W]);
    prod_top_r <= (qp_r[QPN_W:HALF_W] != '0) && (interval_r[23:HALF_W] != '0);
    limit_keep_r <= limit_r;
  end

  // Headroom below the limit and the middle sum
  always_ff @(posedge i_clk) begin
    headroom_r <= {8'b0, limit_keep_r} - {1'b0, prod_low_r};
    prod_mid_r <= 25'(prod_qp_high_r) + 25'(prod_interval_high_r);
    prod_top_keep_r <= prod_top_r;
  end

  // Only the sign and the bits at 2^16 and above decide the rule
  logic headroom_unused;
  assign headroom_unused = ^{headroom_r[31:25], headroom_r[15:0]};

  assign o_pass = !prod_top_keep_r && !headroom_r[32] && (prod_mid_r[24:9] == '0) &&
      (prod_mid_r[8:0] <= headroom_r[24:16]);

endmodule
