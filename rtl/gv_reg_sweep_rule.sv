// Sweep rule of the register file: QP_COUNT * SWEEP_INTERVAL <= 3 * 2^(13 + TB_SHIFT). The
// product is formed a byte of the interval at a time, from the top, by one 19 by 8 multiplier.
// Each byte's product is registered and added in the next cycle, so o_done and o_pass come three
// cycles after i_start, while the APB write waits. A partial sum of 2^17 or more can only grow
// past the limit, which is below 2^25, so the sum is kept to 17 bits and a sticky flag.
module gv_reg_sweep_rule
  import gv_pkg::*;
#(
    localparam int QP_W = QPN_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // The operands must hold from i_start until o_done
    input  logic            i_start,
    input  logic [QP_W-1:0] i_qp_count,
    input  logic [    23:0] i_interval,
    input  logic [     3:0] i_tb_shift,
    output logic            o_done,
    output logic            o_pass
);

  localparam int DIGIT_W = 8;
  localparam int DIGITS = 3;
  localparam int PROD_W = QP_W + DIGIT_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int ACC_W = 25 - DIGIT_W;
  localparam int LIMIT_SHIFT = 13;

  // Steps after the start, one-hot
  logic [DIGITS-1:0] step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else begin
      step_r <= {step_r[DIGITS-2:0], i_start};
    end
  end

  // Byte products, the top byte in the start cycle. The byte is chosen by the step flops
  // alone, because i_start comes late from the write rules.
  logic [DIGIT_W-1:0] digit;
  logic [ PROD_W-1:0] product_r;

  always_comb begin
    digit = i_interval[23:16];
    if (step_r[0]) digit = i_interval[15:8];
    if (step_r[1]) digit = i_interval[7:0];
  end

  always_ff @(posedge i_clk) begin
    product_r <= PROD_W'(i_qp_count) * PROD_W'(digit);
  end

  // Partial sums
  logic [ACC_W-1:0] acc_r;
  logic             over_r;
  logic [SUM_W-1:0] sum;

  assign sum = (step_r[0] ? SUM_W'(0) : SUM_W'({acc_r, DIGIT_W'(0)})) + SUM_W'(product_r);

  always_ff @(posedge i_clk) begin
    acc_r  <= sum[ACC_W-1:0];
    over_r <= (sum[SUM_W-1:ACC_W] != '0) || (over_r && !step_r[0]);
  end

  // Against 3 * 2^t with t = 13 + TB_SHIFT: nothing at or above bit t + 2, and bits t + 1 and t
  // both set only with nothing below them. The masks are thermometers of TB_SHIFT.
  localparam int SHIFTS = TB_SHIFT_MAX + 1;

  logic [SHIFTS-1:0] shift_is;
  logic [SHIFTS-1:0] shift_above;
  logic [ SUM_W-1:0] low_mask;
  logic [ SUM_W-1:0] above_mask;

  always_comb begin
    for (int shift = 0; shift < SHIFTS; shift++) begin
      shift_is[shift] = (i_tb_shift == 4'(shift));
      shift_above[shift] = (i_tb_shift > 4'(shift));
    end
  end

  assign low_mask   = SUM_W'({shift_above, {LIMIT_SHIFT{1'b1}}});
  assign above_mask = ~SUM_W'({shift_above, {(LIMIT_SHIFT + 2) {1'b1}}});

  logic top_three;

  assign top_three = ((sum[LIMIT_SHIFT+:SHIFTS] & shift_is) != '0)
      && ((sum[LIMIT_SHIFT+1+:SHIFTS] & shift_is) != '0);
  assign o_done = step_r[DIGITS-1];
  assign o_pass = !over_r && ((sum & above_mask) == '0) && !(top_three && ((sum & low_mask) != '0));

`ifndef SYNTHESIS
  logic [QP_W+24+4-1:0] operands_q;

  always_ff @(posedge i_clk) begin
    operands_q <= {i_qp_count, i_interval, i_tb_shift};
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (step_r == '0));
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_done_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##(DIGITS) o_done);
  a_operands_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (step_r != '0) |-> {i_qp_count, i_interval, i_tb_shift} == operands_q);
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> 32'(i_tb_shift) <= TB_SHIFT_MAX);
`endif

endmodule
