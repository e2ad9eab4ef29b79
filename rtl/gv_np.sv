// CNP request queue between lane F and the arbiter
module gv_np
  import gv_pkg::*;
#(
    localparam int COUNT_W = ceil_log2(CNP_QUEUE_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests from lane F
    input  logic i_push,
    input  qpn_t i_push_qpn,
    output logic o_full,

    // Queue head to the arbiter
    output logic o_req_valid,
    input  logic i_req_ready,
    output qpn_t o_req_qpn,

    output logic [COUNT_W-1:0] o_count
);

  logic pop;
  logic empty;
  logic fifo_full;
  logic [COUNT_W-1:0] count;

  // Request store
  gv_fifo #(
      .WIDTH($bits(qpn_t)),
      .DEPTH(CNP_QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_wdata(i_push_qpn),
      .o_full (fifo_full),
      .i_pop  (pop),
      .o_rdata(o_req_qpn),
      .o_empty(empty),
      .o_count(count)
  );

  // Lane F tests o_full in the cycle it pushes, so o_full comes from the
  // registered count alone. A pop in the same cycle does not make room.
  assign o_full = fifo_full;
  assign o_count = count;
  assign o_req_valid = !empty;
  assign pop = o_req_valid && i_req_ready;

`ifndef SYNTHESIS
  logic checked_q;
  logic [COUNT_W-1:0] count_expect_q;
  logic head_wait_q;
  qpn_t head_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_q   <= 1'b0;
      head_wait_q <= 1'b0;
    end else begin
      checked_q   <= 1'b1;
      head_wait_q <= o_req_valid && !i_req_ready;
    end
    count_expect_q <= o_count + COUNT_W'(i_push) - COUNT_W'(pop);
    head_q <= o_req_qpn;
  end

  // Queue bounds
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);
  a_full_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_full == (o_count == COUNT_W'(CNP_QUEUE_DEPTH)));
  a_count_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= COUNT_W'(CNP_QUEUE_DEPTH));
  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid == (o_count != '0));

  // Count follows pushes and pops
  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checked_q |-> o_count == count_expect_q);

  // Head held under backpressure
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   head_wait_q |-> o_req_valid && (o_req_qpn == head_q));
`endif

endmodule
