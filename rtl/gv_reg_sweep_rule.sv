// Sweep rule of the register file: QP_COUNT * SWEEP_INTERVAL <= 3 * 2^(13 + TB_SHIFT).
// The candidates are taken with i_start, and o_done and o_pass come three cycles later while
// the APB write waits. One 19 by 12 multiplier forms the product from the low and then the high
// half of the interval. The limit stays below 2^25, so we subtract the low product from it and
// compare what is left, in units of 2^12, with the high product.
module gv_reg_sweep_rule
  import gv_pkg::*;
#(
    localparam int QP_W = QPN_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic            i_start,
    input  logic [QP_W-1:0] i_qp_count,
    input  logic [    23:0] i_interval,
    input  logic [     3:0] i_tb_shift,
    output logic            o_done,
    output logic            o_pass
);

  localparam int LIMIT_W = 25;
  localparam int LIMIT_SHIFT = 13;
  localparam int HALF_W = 12;
  localparam int PROD_W = QP_W + HALF_W;
  localparam int ROOM_W = PROD_W + 1;
  localparam int STEP_W = LIMIT_W - HALF_W;
  localparam int DONE_CYCLES = 3;

  logic [QP_W-1:0] qp_r;
  logic [23:0] interval_r;
  logic [LIMIT_W-1:0] limit_r;
  logic low_phase_r;
  logic [DONE_CYCLES-1:0] phase_r;

  logic [HALF_W-1:0] half;
  logic [PROD_W-1:0] product;
  logic [PROD_W-1:0] low_product_r;
  logic [PROD_W-1:0] high_product_r;
  logic [ROOM_W-1:0] room_r;

  // Candidates, held while the write waits
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      qp_r <= i_qp_count;
      interval_r <= i_interval;
      limit_r <= LIMIT_W'(3) << (LIMIT_SHIFT + 32'(i_tb_shift));
    end
    low_phase_r <= i_start;
  end

  // Low half in the first cycle, high half in the second
  assign half = low_phase_r ? interval_r[HALF_W-1:0] : interval_r[23:HALF_W];
  assign product = PROD_W'(qp_r) * PROD_W'(half);

  always_ff @(posedge i_clk) begin
    if (low_phase_r) low_product_r <= product;
    high_product_r <= product;
    room_r <= ROOM_W'(limit_r) - ROOM_W'(low_product_r);
  end

  // Result timing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= {phase_r[DONE_CYCLES-2:0], i_start};
    end
  end

  // Room left below the limit, against the high product
  logic room_unused;
  assign room_unused = ^{room_r[ROOM_W-2:LIMIT_W], room_r[HALF_W-1:0]};

  assign o_done = phase_r[DONE_CYCLES-1];
  assign o_pass = !room_r[ROOM_W-1] && (high_product_r[PROD_W-1:STEP_W] == '0) &&
      (high_product_r[STEP_W-1:0] <= room_r[LIMIT_W-1:HALF_W]);

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (phase_r == '0));
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_done_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##(DONE_CYCLES) o_done);
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> 32'(i_tb_shift) <= TB_SHIFT_MAX);
`endif

endmodule
