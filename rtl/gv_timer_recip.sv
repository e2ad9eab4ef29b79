// Reciprocal of TIMER for the catch-up divide, recomputed when TIMER is written.
// With l = ceil(log2 TIMER) and m = ceil(2^(16+l) / TIMER), every age below
// 2^16 gives floor(age / TIMER) = (age * m) >> (16 + l) exactly. The quotient
// m is found by restoring division, one bit per cycle, and rounded up at the
// end. A new computation starts after reset and on every i_start.
module gv_timer_recip
  import gv_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_start,
    input  tick_t        i_timer,
    output logic  [31:0] o_recip,
    output logic         o_busy
);

  // Result format: multiplier in [16:0], shift l in [21:17]
  localparam int MUL_W = TICK_W + 1;
  localparam int SHIFT_W = 5;
  localparam int REM_W = TICK_W + 1;
  localparam int COUNT_W = 5;

  logic                pending_r;
  logic                busy_r;
  logic                busy_nxt;
  logic  [COUNT_W-1:0] count_r;
  logic  [COUNT_W-1:0] count_nxt;
  tick_t               divisor_r;
  logic  [SHIFT_W-1:0] shift_r;
  logic  [  REM_W-1:0] rem_r;
  logic  [  REM_W-1:0] rem_nxt;
  logic  [  MUL_W-1:0] quot_r;
  logic  [  MUL_W-1:0] quot_nxt;
  logic  [       31:0] recip_r;
  logic  [       31:0] recip_nxt;

  logic                load;
  tick_t               timer_less;
  logic  [SHIFT_W-1:0] load_shift;
  logic  [  REM_W-1:0] load_rem;
  logic  [  REM_W-1:0] doubled;
  logic                fits;
  logic  [  MUL_W-1:0] rounded;

  // Shift is the bit length of TIMER - 1
  assign load = i_start || pending_r;
  assign timer_less = i_timer - 1'b1;
  always_comb begin
    load_shift = '0;
    for (int bit_index = 0; bit_index < TICK_W; bit_index++) begin
      if (timer_less[bit_index]) load_shift = SHIFT_W'(bit_index + 1);
    end
  end

  // First quotient bit is always one because TIMER <= 2^l
  assign load_rem = (REM_W'(1) << load_shift) - REM_W'(i_timer);

  // Restoring division step
  assign doubled = {rem_r[REM_W-2:0], 1'b0};
  assign fits = (doubled >= REM_W'(divisor_r));
  assign rounded = quot_r + MUL_W'(rem_r != '0);

  always_comb begin
    busy_nxt  = busy_r;
    count_nxt = count_r;
    rem_nxt   = rem_r;
    quot_nxt  = quot_r;
    recip_nxt = recip_r;
    if (load) begin
      busy_nxt  = 1'b1;
      count_nxt = COUNT_W'(TICK_W);
      rem_nxt   = load_rem;
      quot_nxt  = MUL_W'(1);
    end else if (busy_r && (count_r != '0)) begin
      count_nxt = count_r - 1'b1;
      rem_nxt   = fits ? (doubled - REM_W'(divisor_r)) : doubled;
      quot_nxt  = {quot_r[MUL_W-2:0], fits};
    end else if (busy_r) begin
      busy_nxt  = 1'b0;
      recip_nxt = 32'({shift_r, rounded});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b1;
      busy_r    <= 1'b0;
      count_r   <= '0;
      recip_r   <= '0;
    end else begin
      pending_r <= 1'b0;
      busy_r    <= busy_nxt;
      count_r   <= count_nxt;
      recip_r   <= recip_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      divisor_r <= i_timer;
      shift_r   <= load_shift;
    end
    rem_r  <= rem_nxt;
    quot_r <= quot_nxt;
  end

  assign o_recip = recip_r;
  assign o_busy  = busy_r || pending_r;

`ifndef SYNTHESIS
  a_timer_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> (i_timer != '0));

  // Remainder stays below the divisor, so the quotient fits 17 bits
  a_rem_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r && !load && (divisor_r != '0) |-> (rem_r < REM_W'(divisor_r)));

  // A finished multiplier has its top bit set and the shift is at most 16
  a_result_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      busy_r
  ) |-> o_recip[MUL_W-1] && (o_recip[MUL_W+:SHIFT_W] <= 5'(TICK_W)) &&
      (o_recip[31:MUL_W+SHIFT_W] == '0));
`endif

endmodule
