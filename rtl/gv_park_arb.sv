// Park queues of the three lookup slots and the single park port to the miss
// unit. The oldest head goes first, and only once no older event of its QP is
// still in another compare stage, so every QP's list is built in acceptance
// order. The queues are searched by QPN every cycle: a lookup whose QP has an
// event waiting here parks behind it, and a line whose QP has one is not
// evicted.
module gv_park_arb
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter  int SLOTS   = 3,
    parameter  int DEPTH   = 4,
    parameter  int QUERIES = 4,
    localparam int FREE_W  = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic  [SLOTS-1:0]             i_push,
    input  park_t [SLOTS-1:0]             i_park,
    output logic  [SLOTS-1:0][FREE_W-1:0] o_free,

    input  qpn_t [QUERIES-1:0] i_query_qpn,
    output logic [QUERIES-1:0] o_query_hit,

    // Fill handshake of the miss unit
    input logic i_fill_valid,
    input logic i_fill_ready,
    input qpn_t i_fill_qpn,

    // Events in the compare stages
    input order_view_t [SLOTS-1:0] i_compare_views,

    // Park port of the miss unit
    output logic              o_park_valid,
    input  logic              i_park_ready,
    output logic              o_park_lane,
    output logic              o_park_resident,
    output logic              o_park_sweep,
    output qpn_t              o_park_qpn,
    output logic [PARK_W-1:0] o_park_ev
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PTR_W = $clog2(DEPTH);

  park_t [SLOTS-1:0][DEPTH-1:0] queue_r;
  logic [SLOTS-1:0][DEPTH-1:0] valid_r;
  logic [SLOTS-1:0][COUNT_W-1:0] count_r;
  logic [SLOTS-1:0] pop;
  logic holding_r;
  logic [SLOTS-1:0] held_r;

  // Oldest head, from the order of every pair of heads. Heads of different
  // queues come from different ports, so their keys never match.
  logic [SLOTS-1:0] oldest;
  logic [SLOTS-1:0] blocked;
  logic eligible;
  logic [SLOTS-1:0] chosen;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      oldest[slot] = valid_r[slot][0];
      for (int other = 0; other < SLOTS; other++) begin
        if ((other != slot) && valid_r[other][0]
            && !key_older(queue_r[slot][0].key, queue_r[other][0].key)) begin
          oldest[slot] = 1'b0;
        end
      end
    end
  end

  // Each head waits for older events of its QP in the other compare stages
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      blocked[slot] = 1'b0;
      for (int view = 0; view < SLOTS; view++) begin
        if ((view != slot) && i_compare_views[view].valid
            && (i_compare_views[view].qpn == queue_r[slot][0].qpn)
            && key_older(i_compare_views[view].key, queue_r[slot][0].key)) begin
          blocked[slot] = 1'b1;
        end
      end
    end
  end

  assign eligible = |(oldest & ~blocked);
  assign chosen = holding_r ? held_r : oldest;
  assign o_park_valid = holding_r || eligible;

  always_comb begin
    o_park_lane = 1'b0;
    o_park_resident = 1'b0;
    o_park_sweep = 1'b0;
    o_park_qpn = '0;
    o_park_ev = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (chosen[slot]) begin
        o_park_lane |= queue_r[slot][0].lane;
        o_park_resident |= queue_r[slot][0].resident;
        o_park_sweep |= queue_r[slot][0].sweep;
        o_park_qpn |= queue_r[slot][0].qpn;
        o_park_ev |= queue_r[slot][0].ev;
      end
    end
    pop = chosen & {SLOTS{o_park_valid && i_park_ready}};
  end

  // Entries parked before their QP's fill installed still say not resident.
  // We mark them at the fill handshake, else one that reaches the miss unit
  // after the QP's list has drained would start a second fetch.
  park_t [SLOTS-1:0][DEPTH-1:0] queue_now;
  park_t [SLOTS-1:0] park_now;
  logic fill_done;

  assign fill_done = i_fill_valid && i_fill_ready;

  always_comb begin
    queue_now = queue_r;
    park_now  = i_park;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (fill_done && (queue_r[slot][entry].qpn == i_fill_qpn)) begin
          queue_now[slot][entry].resident = 1'b1;
        end
      end
      if (fill_done && (i_park[slot].qpn == i_fill_qpn)) park_now[slot].resident = 1'b1;
    end
  end

  // Queues, head at index 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      count_r <= '0;
      holding_r <= 1'b0;
      held_r <= '0;
    end else begin
      holding_r <= o_park_valid && !i_park_ready;
      held_r <= chosen;
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [DEPTH-1:0] valid_nxt;
        valid_nxt = valid_r[slot];
        if (pop[slot]) valid_nxt = valid_nxt >> 1;
        if (i_push[slot]) valid_nxt[PTR_W'(count_r[slot]-COUNT_W'(pop[slot]))] = 1'b1;
        valid_r[slot] <= valid_nxt;
        count_r[slot] <= count_r[slot] + COUNT_W'(i_push[slot]) - COUNT_W'(pop[slot]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (pop[slot]) begin
        for (int entry = 0; entry < DEPTH - 1; entry++) begin
          queue_r[slot][entry] <= queue_now[slot][entry+1];
        end
      end else begin
        queue_r[slot] <= queue_now[slot];
      end
      if (i_push[slot]) queue_r[slot][PTR_W'(count_r[slot]-COUNT_W'(pop[slot]))] <= park_now[slot];
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_free[slot] = FREE_W'(DEPTH) - FREE_W'(count_r[slot]);
    end
  end

  // QPN search
  always_comb begin
    for (int query = 0; query < QUERIES; query++) begin
      o_query_hit[query] = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int entry = 0; entry < DEPTH; entry++) begin
          if (valid_r[slot][entry] && (queue_r[slot][entry].qpn == i_query_qpn[query])) begin
            o_query_hit[query] = 1'b1;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_check
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_push[slot] |-> (32'(count_r[slot]) < DEPTH) || pop[slot])
    else $error("park queue %0d overflow", slot);

    // Each queue keeps acceptance order
    a_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_push[slot] && (count_r[slot] != '0)
        |-> key_older(
        queue_r[slot][PTR_W'(count_r[slot]-1'b1)].key, i_park[slot].key
    ));
  end

  a_resident_after_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_park_valid && fill_done && (o_park_qpn == i_fill_qpn) |=>
      !o_park_valid || (o_park_qpn != $past(
      o_park_qpn
  )) || o_park_resident)
  else $error("parked event of QPN %0h not resident after its fill", o_park_qpn);

  // The heads' keys never match and lie within half the wrap, so exactly
  // one head is the oldest
  logic [SLOTS-1:0] head_valid;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_head
    assign head_valid[slot] = valid_r[slot][0];
  end

  a_one_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(oldest) || (head_valid == '0));

  a_park_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_park_valid && !i_park_ready |=> o_park_valid && $stable(
      o_park_qpn
  ) && $stable(
      o_park_ev
  ));
`endif

endmodule
