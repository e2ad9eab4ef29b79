// Reciprocal of TIMER for the catch-up divide, recomputed when TIMER is written.
// With l = ceil(log2 TIMER) and m = ceil(2^(16+l) / TIMER), every age below 2^16 gives
// floor(age / TIMER) = (age * m) >> (16 + l) exactly. We find m by restoring division, one bit
// per cycle, and round it up in the last cycle. A new computation starts in reset and on every
// i_start. The outputs keep the last finished pair of TIMER and reciprocal until the next one is
// ready, so the catch-up units never see a TIMER without its own reciprocal.
module gv_timer_recip
  import gv_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_start,
    input  tick_t        i_timer,
    output tick_t        o_timer,
    output logic  [31:0] o_recip,
    output logic         o_busy
);

  // Result format: multiplier in [16:0], shift l in [21:17]
  localparam int MUL_W = TICK_W + 1;
  localparam int SHIFT_W = 5;
  localparam int REM_W = TICK_W + 1;

  logic                busy_r;
  logic                busy_nxt;
  logic  [  REM_W-1:0] rem_r;
  logic  [  REM_W-1:0] rem_nxt;
  logic  [  MUL_W-1:0] quot_r;
  logic  [  MUL_W-1:0] quot_nxt;
  logic  [SHIFT_W-1:0] shift_r;
  logic                done;
  tick_t               timer_out_r;
  logic  [       31:0] recip_out_r;

  logic                load;
  tick_t               timer_less;
  tick_t               timer_mask;
  tick_t               load_rem;
  logic  [SHIFT_W-1:0] shift;
  logic  [  REM_W-1:0] doubled;
  logic  [    REM_W:0] difference;
  logic                fits;

  // Reset loads the division as well, so the reciprocal of the reset TIMER needs no start
  assign load = i_start || !i_rst_n;

  // The shift is the bit length of TIMER - 1, and the mask covers those bits
  assign timer_less = i_timer - 1'b1;

  always_comb begin
    shift = '0;
    for (int bit_index = 0; bit_index < TICK_W; bit_index++) begin
      if (timer_less[bit_index]) shift = SHIFT_W'(bit_index + 1);
    end
    timer_mask[TICK_W-1] = timer_less[TICK_W-1];
    for (int bit_index = TICK_W - 2; bit_index >= 0; bit_index--) begin
      timer_mask[bit_index] = timer_mask[bit_index+1] || timer_less[bit_index];
    end
  end

  assign load_rem = timer_mask & ~timer_less;

  // Restoring division step. TIMER must stay put until o_busy falls, which the register file
  // ensures because every write of TIMER restarts the division.
  assign doubled = {rem_r[REM_W-2:0], 1'b0};
  assign difference = {1'b0, doubled} - (REM_W + 1)'(i_timer);
  assign fits = !difference[REM_W];

  // The first quotient bit is always one because TIMER <= 2^l, which leaves 2^l - TIMER, the
  // complement of TIMER - 1 within the mask. The quotient starts as that one bit and the
  // division ends when it has reached the top.
  always_comb begin
    busy_nxt = busy_r;
    rem_nxt  = rem_r;
    quot_nxt = quot_r;
    if (load) begin
      busy_nxt = 1'b1;
      rem_nxt  = REM_W'(load_rem);
      quot_nxt = MUL_W'(1);
    end else if (busy_r && !quot_r[MUL_W-1]) begin
      rem_nxt  = fits ? difference[REM_W-1:0] : doubled;
      quot_nxt = {quot_r[MUL_W-2:0], fits};
    end else if (busy_r) begin
      busy_nxt = 1'b0;
      quot_nxt = quot_r + MUL_W'(rem_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b1;
    end else begin
      busy_r <= busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      shift_r <= shift;
    end
    rem_r  <= rem_nxt;
    quot_r <= quot_nxt;
  end

  // Finished pair, taken with the rounding step
  assign done = busy_r && !busy_nxt;

  always_ff @(posedge i_clk) begin
    if (done) begin
      timer_out_r <= i_timer;
      recip_out_r <= 32'({shift_r, quot_nxt});
    end
  end

  assign o_timer = timer_out_r;
  assign o_recip = recip_out_r;
  assign o_busy  = busy_r;

`ifndef SYNTHESIS
  a_timer_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> (i_timer != '0));

  a_timer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r && !load |-> $stable(i_timer));

  // Remainder stays below the divisor, so the quotient fits 17 bits
  a_rem_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r && !load |-> (rem_r < REM_W'(i_timer)));

  // A finished multiplier has its top bit set and the shift is at most 16
  a_result_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      o_busy
  ) |-> o_recip[MUL_W-1] && (o_recip[MUL_W+:SHIFT_W] <= 5'(TICK_W)) &&
      (o_recip[31:MUL_W+SHIFT_W] == '0));

  a_pair_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !done |=> $stable({o_timer, o_recip}));
`endif

endmodule
