// Event counters of the register file: 32 bits each, wrapping, one read port.
// Strobes are registered once, so a counter moves the cycle after its event.
// CNT_USED marks the strobes that each source can raise, and the others are
// neither registered nor added.
module gv_reg_counters
  import gv_pkg::*;
#(
    parameter  int                                CNT_SRC   = 4,
    localparam int                                CNT_COUNT = $bits(cnt_ev_t),
    parameter  logic [CNT_SRC-1:0][CNT_COUNT-1:0] CNT_USED  = '1,
    localparam int                                INDEX_W   = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input cnt_ev_t i_cnt_ev[CNT_SRC],

    input  logic [INDEX_W-1:0] i_read_index,
    output logic [       31:0] o_read_value
);

  localparam int COUNT_W = 32;
  localparam int INC_W = ceil_log2(CNT_SRC + 1);

  cnt_ev_t [CNT_SRC-1:0] cnt_ev_r;
  logic [CNT_COUNT-1:0][COUNT_W-1:0] counter_r;
  logic [CNT_COUNT-1:0][COUNT_W-1:0] counter_nxt;
  logic [CNT_COUNT-1:0][INC_W-1:0] counter_inc;

  // Events per counter this cycle. The first cnt_ev_t field is counter 0, so
  // counter k takes bit CNT_COUNT-1-k of the struct.
  always_comb begin
    for (int index = 0; index < CNT_COUNT; index++) begin
      counter_inc[index] = '0;
      for (int source = 0; source < CNT_SRC; source++) begin
        counter_inc[index] = counter_inc[index] + INC_W'(cnt_ev_r[source][CNT_COUNT-1-index]);
      end
    end
  end

  // Count
  for (genvar index = 0; index < CNT_COUNT; index++) begin : g_counter
    assign counter_nxt[index] = counter_r[index] + COUNT_W'(counter_inc[index]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_ev_r  <= '0;
      counter_r <= '0;
    end else begin
      for (int source = 0; source < CNT_SRC; source++) begin
        cnt_ev_r[source] <= i_cnt_ev[source] & CNT_USED[source];
      end
      counter_r <= counter_nxt;
    end
  end

  // Read port, an AND-OR over the counters
  always_comb begin
    o_read_value = '0;
    for (int index = 0; index < CNT_COUNT; index++) begin
      if (i_read_index == INDEX_W'(index)) begin
        o_read_value = o_read_value | counter_r[index];
      end
    end
  end

`ifndef SYNTHESIS
  logic checked_q;
  logic [CNT_COUNT-1:0][COUNT_W-1:0] counter_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_q <= 1'b0;
    end else begin
      checked_q <= 1'b1;
    end
    counter_q <= counter_r;
  end

  // A source raises only the strobes it is declared with
  for (genvar source = 0; source < CNT_SRC; source++) begin : g_source_used
    a_source_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (i_cnt_ev[source] & ~CNT_USED[source]) == '0);
  end

  // Counters step by at most the number of sources
  for (genvar index = 0; index < CNT_COUNT; index++) begin : g_counter_step
    a_counter_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     checked_q |-> (counter_r[index] - counter_q[index]) <= 32'(CNT_SRC));
  end
`endif

endmodule
