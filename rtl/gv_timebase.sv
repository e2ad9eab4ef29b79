// Free-running cycle counter that stamps events with tick, fraction and order.
// The stamp is the cycle count scaled by 2^(16 - TB_SHIFT), so its upper half
// is the tick and its lower half carries the cycles within the tick. Both
// outputs are registered and describe the current cycle count.
module gv_timebase
  import gv_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic   [3:0] i_tb_shift,
    output stamp_t       o_stamp,
    output seq_t         o_seq
);

  localparam int CYCLE_W = TICK_W + TB_SHIFT_MAX;
  localparam int SCALED_W = CYCLE_W + FRAC_W;

  logic [CYCLE_W-1:0] cycle_r;
  logic [CYCLE_W-1:0] cycle_nxt;
  logic [SCALED_W-1:0] scaled_nxt;
  stamp_t stamp_r;

  assign cycle_nxt  = cycle_r + 1'b1;
  assign scaled_nxt = {cycle_nxt, FRAC_W'(0)} >> i_tb_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
      stamp_r <= '0;
    end else begin
      cycle_r <= cycle_nxt;
      stamp_r <= stamp_t'(scaled_nxt[TICK_W+FRAC_W-1:0]);
    end
  end

  assign o_stamp = stamp_r;

  // Bits above the stamp wrap away
  logic scaled_unused;
  assign scaled_unused = ^scaled_nxt[SCALED_W-1:TICK_W+FRAC_W];
  assign o_seq = cycle_r[SEQ_W-1:0];

`ifndef SYNTHESIS
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_tb_shift) <= TB_SHIFT_MAX);

  // Each cycle adds 2^(16 - shift) to the stamp while the shift is steady. The
  // stamp register lags the shift by one cycle, so the check needs two steady cycles.
  a_stamp_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
      i_tb_shift
  ) && $past(
      $stable(i_tb_shift)
  ) && $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) |-> (o_stamp - $past(
      o_stamp
  )) == (32'(1) << (FRAC_W - 32'(i_tb_shift))));
`endif

endmodule
