// Sweep rule of the register file: QP_COUNT * SWEEP_INTERVAL <= 3 * 2^(13 + TB_SHIFT). We form
// the product by shift and add, one QP_COUNT bit per cycle from the top, while the APB write
// waits. The limit is below 2^25 and the partial sums only grow, so a 25-bit accumulator with a
// sticky overflow is enough. o_done and o_pass come QP_STEPS + 1 cycles after i_start.
module gv_reg_sweep_rule
  import gv_pkg::*;
#(
    localparam int QP_STEPS = QPN_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                i_start,
    input  logic [QP_STEPS-1:0] i_qp_count,
    input  logic [        23:0] i_interval,
    input  logic [         3:0] i_tb_shift,
    output logic                o_done,
    output logic                o_pass
);

  localparam int ACC_W = 25;
  localparam int WIDE_W = ACC_W + 2;
  localparam int LIMIT_SHIFT = 13;
  localparam int STEP_W = ceil_log2(QP_STEPS + 1);

  // Operands, held while the write waits
  logic [QP_STEPS-1:0] qp_r;
  logic [23:0] interval_r;
  logic [3:0] shift_r;

  // Accumulator and step count
  logic [ACC_W-1:0] acc_r;
  logic over_r;
  logic [STEP_W-1:0] steps_r;
  logic running_r;
  logic [WIDE_W-1:0] wide;
  logic [ACC_W-1:0] limit;

  assign wide = WIDE_W'({acc_r, 1'b0}) + (qp_r[QP_STEPS-1] ? WIDE_W'(interval_r) : '0);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      qp_r <= i_qp_count;
      interval_r <= i_interval;
      shift_r <= i_tb_shift;
      acc_r <= '0;
      over_r <= 1'b0;
    end else if (steps_r != '0) begin
      qp_r   <= qp_r << 1;
      acc_r  <= wide[ACC_W-1:0];
      over_r <= over_r || (wide[WIDE_W-1:ACC_W] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r   <= '0;
      running_r <= 1'b0;
    end else if (i_start) begin
      steps_r   <= STEP_W'(QP_STEPS);
      running_r <= 1'b1;
    end else if (steps_r != '0) begin
      steps_r <= steps_r - 1'b1;
    end else begin
      running_r <= 1'b0;
    end
  end

  // Result against 3 * 2^(13 + TB_SHIFT)
  assign limit  = ACC_W'(3) << (LIMIT_SHIFT + 32'(shift_r));
  assign o_done = running_r && (steps_r == '0);
  assign o_pass = !over_r && (acc_r <= limit);

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_done_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##(QP_STEPS+1) o_done);
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> 32'(i_tb_shift) <= TB_SHIFT_MAX);
`endif

endmodule
