// Per-list flags of the ordering queue, kept in flops because the pick looks at every list in
// every cycle. A list is started by i_go, holds a head while it has unpicked entries, and has
// replays outstanding from its pick until its stream takes the last of them. It is done once it is
// started, holds nothing and has nothing outstanding.
module gv_order_lists #(
    parameter int LISTS = 72,
    parameter int OUT_DEPTH = 4,
    localparam int LIST_W = $clog2(LISTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [ LISTS-1:0] i_go,
    input logic              i_append_valid,
    input logic [LIST_W-1:0] i_append_list,

    // Append stage 1
    input  logic              i_a1_valid,
    input  logic [LIST_W-1:0] i_a1_list,
    input  logic              i_a1_lane,
    output logic              o_a1_link,

    // Replay stages and the pick
    input logic              i_s1_valid,
    input logic [LIST_W-1:0] i_s1_list,
    input logic              i_s1_last,
    input logic              i_s2_valid,
    input logic [LIST_W-1:0] i_s2_list,
    input logic              i_s2_more,
    input logic              i_s2_next_lane,
    input logic [ LISTS-1:0] i_grant,

    // Stream pops
    input logic [1:0]             i_pop,
    input logic [1:0][LIST_W-1:0] i_pop_list,
    input logic [1:0]             i_pop_last,

    output logic [LISTS-1:0] o_go,
    output logic [LISTS-1:0] o_has,
    output logic [LISTS-1:0] o_sel,
    output logic [LISTS-1:0] o_head_lane,
    output logic [LISTS-1:0] o_out_lane,
    output logic [LISTS-1:0] o_out_idle,
    output logic [LISTS-1:0] o_in_flight,
    output logic [LISTS-1:0] o_done,
    output logic [LISTS-1:0] o_drained
);

  localparam int LANES = 2;
  localparam int LOW_W = (LIST_W < 3) ? LIST_W : 3;
  localparam int LOWS = 1 << LOW_W;
  localparam int HIGHS = (LISTS + LOWS - 1) / LOWS;

  typedef logic [LIST_W-1:0] list_t;

  logic [LISTS-1:0] go_r;
  logic [LISTS-1:0] has_r;
  logic [LISTS-1:0] sel_r;
  logic [LISTS-1:0] head_lane_r;
  logic [LISTS-1:0] out_lane_r;
  logic [LISTS-1:0] out_busy_r;

  logic [LISTS-1:0] append_hit;
  logic [LISTS-1:0] a1_hit;
  logic [LISTS-1:0] s1_hit;
  logic [LISTS-1:0] s2_hit;
  logic [LANES-1:0][LISTS-1:0] pop_hit;
  logic [LISTS-1:0] out_cleared;
  logic [LISTS-1:0] first_hit;
  logic a1_first;

  // One-hot list decode in two halves, so the six decoders share short AND terms
  function automatic logic [LISTS-1:0] decode(logic valid, list_t list);
    logic [HIGHS-1:0] high;
    logic [ LOWS-1:0] low;
    logic [LISTS-1:0] hit;
    for (int h = 0; h < HIGHS; h++) high[h] = valid && ((int'(list) >> LOW_W) == h);
    for (int i = 0; i < LOWS; i++) low[i] = (int'(list[LOW_W-1:0]) == i);
    for (int s = 0; s < LISTS; s++) hit[s] = high[s/LOWS] && low[s%LOWS];
    return hit;
  endfunction

  always_comb begin
    append_hit = decode(i_append_valid, i_append_list);
    a1_hit = decode(i_a1_valid, i_a1_list);
    s1_hit = decode(i_s1_valid, i_s1_list);
    s2_hit = decode(i_s2_valid, i_s2_list);
    for (int l = 0; l < LANES; l++) pop_hit[l] = decode(i_pop[l], i_pop_list[l]);
    out_cleared = (pop_hit[0] & {LISTS{i_pop_last[0]}}) | (pop_hit[1] & {LISTS{i_pop_last[1]}});
  end

  // Link behind the tail, or become the head of an empty list
  assign first_hit = a1_hit & ~has_r;
  assign o_a1_link = |(a1_hit & has_r);
  assign a1_first  = i_a1_valid && !o_a1_link;

  always_comb begin
    for (int s = 0; s < LISTS; s++) begin
      o_out_idle[s] = !out_busy_r[s];
      o_drained[s] = go_r[s] && !has_r[s] && o_out_idle[s] && !a1_hit[s];
      o_done[s] = o_drained[s] && !append_hit[s];
    end
  end

  // Stage 1 of an append and stage 2 of a replay never change the same list in one cycle: an
  // advance means the list still has entries, and a first append means it has none.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_r <= '0;
      has_r <= '0;
      out_busy_r <= '0;
    end else begin
      for (int s = 0; s < LISTS; s++) begin
        if (i_go[s]) go_r[s] <= 1'b1;
        else if (o_done[s]) go_r[s] <= 1'b0;

        if (first_hit[s]) has_r[s] <= 1'b1;
        else if (s1_hit[s] && i_s1_last) has_r[s] <= 1'b0;

        // A pick in the cycle of the last pop keeps the list busy
        if (i_grant[s]) out_busy_r[s] <= 1'b1;
        else if (out_cleared[s]) out_busy_r[s] <= 1'b0;
      end
    end
  end

  // The head's RAM and lane are set with the head flag and the stream with the busy flag, and
  // are only looked at while those are set, so they need no reset
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < LISTS; s++) begin
      if (first_hit[s]) begin
        sel_r[s] <= 1'b1;
        head_lane_r[s] <= i_a1_lane;
      end else if (s2_hit[s] && i_s2_more) begin
        sel_r[s] <= 1'b0;
        head_lane_r[s] <= i_s2_next_lane;
      end
      if (i_grant[s]) out_lane_r[s] <= head_lane_r[s];
    end
  end

  assign o_go = go_r;
  assign o_has = has_r;
  assign o_sel = sel_r;
  assign o_head_lane = head_lane_r;
  assign o_out_lane = out_lane_r;
  assign o_in_flight = s1_hit | s2_hit;

`ifndef SYNTHESIS
  // Unpicked entries of every list, from the appends and the picks, and its replays outstanding,
  // from the picks and the pops
  logic [31:0] unpicked_q[LISTS];
  logic [31:0] outstanding_q[LISTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < LISTS; s++) begin
        unpicked_q[s] <= '0;
        outstanding_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < LISTS; s++) begin
        unpicked_q[s] <= unpicked_q[s] + 32'(a1_hit[s]) - 32'(i_grant[s]);
        outstanding_q[s] <= outstanding_q[s] + 32'(i_grant[s]) - 32'(pop_hit[0][s]) -
            32'(pop_hit[1][s]);
      end
    end
  end

  a_head_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(a1_first && i_s2_valid && i_s2_more && (i_a1_list == i_s2_list)));
  a_pick_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_grant));
  a_pop_own_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((pop_hit[0] & out_lane_r) | (pop_hit[1] & ~out_lane_r)) == '0);

  // A list holds a head while it has unpicked entries, up to the stage 1 of its last pick, and it
  // is busy exactly while it has replays outstanding, never more than one stream holds
  for (genvar s = 0; s < LISTS; s++) begin : g_head_check
    a_has_unpicked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (unpicked_q[s] != 0) |-> has_r[s]);
    a_has_only_unpicked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        has_r[s] |-> (unpicked_q[s] != 0) || s1_hit[s]);
    a_busy_outstanding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_busy_r[s] == (outstanding_q[s] != 0));
    a_outstanding_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_q[s] <= OUT_DEPTH);
  end
`endif

endmodule
