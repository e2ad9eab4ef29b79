// Per-class ready lists. Released nodes are appended to their class's linked list, and a refill
// port moves list heads, one per cycle, into a small circular head buffer of flops per class that
// holds the arbiter payload. A buffered node is marked dead when it matches a tombstone, checked as it
// enters the buffer and against every tombstone inserted while it waits there. The arbiter sees
// the buffer heads and can pop a grant and a discard from different classes in the same cycle.
module gv_ready_lists
  import gv_pkg::*;
#(
    parameter  int NODES      = 4096,
    parameter  int HEAD_DEPTH = 4,
    localparam int NODE_BITS  = $clog2(NODES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Release from the wheel
    input logic                 i_push_valid,
    input tc_t                  i_push_tc,
    input logic [NODE_BITS-1:0] i_push_node,

    // Arbiter payload, written at insertion
    input logic                   i_payload_write,
    input logic   [NODE_BITS-1:0] i_payload_node,
    input qpn_t                   i_payload_qpn,
    input logic                   i_payload_incarnation,
    input allow_t                 i_payload_allowance,

    // Tombstones: inserts, and the check of a node entering a head buffer
    input  logic i_tomb_valid,
    input  qpn_t i_tomb_qpn,
    input  logic i_tomb_incarnation,
    output qpn_t o_check_qpn,
    output logic o_check_incarnation,
    input  logic i_check_hit,

    // Heads
    output logic   [TC_COUNT-1:0]                o_head_valid,
    output qpn_t   [TC_COUNT-1:0]                o_head_qpn,
    output logic   [TC_COUNT-1:0]                o_head_incarnation,
    output allow_t [TC_COUNT-1:0]                o_head_allowance,
    output logic   [TC_COUNT-1:0][NODE_BITS-1:0] o_head_tag,
    output logic   [TC_COUNT-1:0]                o_head_dead,
    output logic   [TC_COUNT-1:0]                o_backlog,

    // Pops
    input logic i_grant_pop,
    input tc_t  i_grant_tc,
    input logic i_discard_pop,
    input tc_t  i_discard_tc
);

  localparam int COUNT_W = NODE_BITS + 1;
  localparam int DEPTH_W = $clog2(HEAD_DEPTH + 1);
  localparam int SLOT_W = $clog2(HEAD_DEPTH);

  if (HEAD_DEPTH != (1 << SLOT_W)) begin : g_depth_check
    $error("HEAD_DEPTH must be a power of two");
  end

  typedef struct packed {
    qpn_t   qpn;
    logic   incarnation;
    allow_t allowance;
  } payload_t;

  typedef struct packed {
    logic                 dead;
    logic [NODE_BITS-1:0] tag;
    payload_t             payload;
  } head_entry_t;

  localparam int PAYLOAD_W = $bits(payload_t);

  // List state
  logic [TC_COUNT-1:0][NODE_BITS-1:0] list_head_r;
  logic [TC_COUNT-1:0][NODE_BITS-1:0] list_tail_r;
  logic [TC_COUNT-1:0][COUNT_W-1:0] list_count_r;

  // Head buffers
  head_entry_t [TC_COUNT-1:0][HEAD_DEPTH-1:0] buffer_r;
  logic [TC_COUNT-1:0][DEPTH_W-1:0] buffer_count_r;

  // Refill in flight
  logic refill_valid_r;
  tc_t refill_tc_r;
  logic [NODE_BITS-1:0] refill_node_r;
  logic refill_chase_r;

  logic [NODE_BITS-1:0] link_next;
  payload_t payload_rdata;

  // Refill choice: a class whose buffer is nearly empty first, then any class with room
  logic [TC_COUNT-1:0] needy;
  logic [TC_COUNT-1:0] urgent;
  logic [TC_COUNT-1:0] candidates;
  tc_t rotate_r;
  logic refill_valid;
  tc_t refill_tc;
  logic [NODE_BITS-1:0] refill_node;

  always_comb begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      logic [DEPTH_W:0] filled;
      filled = (DEPTH_W + 1)'(buffer_count_r[tc]) +
          (DEPTH_W + 1)'(refill_valid_r && (refill_tc_r == tc_t'(tc)));
      needy[tc] = (list_count_r[tc] != '0) && (filled < (DEPTH_W + 1)'(HEAD_DEPTH));
      urgent[tc] = needy[tc] && (filled < (DEPTH_W + 1)'(2));
    end
  end

  assign candidates = (urgent != '0) ? urgent : needy;

  always_comb begin
    refill_valid = 1'b0;
    refill_tc = '0;
    for (int step = TC_COUNT - 1; step >= 0; step--) begin
      tc_t tc;
      tc = rotate_r + tc_t'(step);
      if (candidates[tc]) begin
        refill_valid = 1'b1;
        refill_tc = tc;
      end
    end
  end

  // The list head of the class refilled last cycle is still on its way from the link RAM
  assign refill_node = (refill_chase_r && (refill_tc_r == refill_tc)) ? link_next
                                                                       : list_head_r[refill_tc];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotate_r <= '0;
    end else if (refill_valid) begin
      rotate_r <= refill_tc + 1'b1;
    end
  end

  // Link and payload arrays
  gv_ram_1r1w #(
      .WIDTH(NODE_BITS),
      .DEPTH(NODES)
  ) u_link (
      .i_clk  (i_clk),
      .i_we   (i_push_valid && (list_count_r[i_push_tc] != '0)),
      .i_waddr(list_tail_r[i_push_tc]),
      .i_wdata(i_push_node),
      .i_re   (refill_valid),
      .i_raddr(refill_node),
      .o_rdata(link_next)
  );

  gv_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(NODES)
  ) u_payload (
      .i_clk  (i_clk),
      .i_we   (i_payload_write),
      .i_waddr(i_payload_node),
      .i_wdata({i_payload_qpn, i_payload_incarnation, i_payload_allowance}),
      .i_re   (refill_valid),
      .i_raddr(refill_node),
      .o_rdata(payload_rdata)
  );

  // List update
  logic [TC_COUNT-1:0][NODE_BITS-1:0] list_head_nxt;
  logic [TC_COUNT-1:0][NODE_BITS-1:0] list_tail_nxt;
  logic [TC_COUNT-1:0][COUNT_W-1:0] list_count_nxt;
  logic refill_chase_nxt;

  always_comb begin
    list_head_nxt = list_head_r;
    list_tail_nxt = list_tail_r;
    list_count_nxt = list_count_r;
    refill_chase_nxt = 1'b0;

    // Head advanced by last cycle's refill
    if (refill_chase_r && !(refill_valid && (refill_tc == refill_tc_r))) begin
      list_head_nxt[refill_tc_r] = link_next;
    end

    for (int tc = 0; tc < TC_COUNT; tc++) begin
      logic push;
      logic take;
      push = i_push_valid && (i_push_tc == tc_t'(tc));
      take = refill_valid && (refill_tc == tc_t'(tc));
      list_count_nxt[tc] = list_count_r[tc] + COUNT_W'(push) - COUNT_W'(take);
      if (push) begin
        list_tail_nxt[tc] = i_push_node;
      end
      if (push && (list_count_r[tc] == '0 || (take && list_count_r[tc] == COUNT_W'(1)))) begin
        // New first node: the link read of a single-node list returns nothing useful
        list_head_nxt[tc] = i_push_node;
      end else if (take && (list_count_r[tc] != COUNT_W'(1))) begin
        refill_chase_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_count_r   <= '0;
      refill_valid_r <= 1'b0;
      refill_chase_r <= 1'b0;
    end else begin
      list_count_r   <= list_count_nxt;
      refill_valid_r <= refill_valid;
      refill_chase_r <= refill_chase_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    list_head_r <= list_head_nxt;
    list_tail_r <= list_tail_nxt;
    if (refill_valid) begin
      refill_tc_r   <= refill_tc;
      refill_node_r <= refill_node;
    end
  end

  // Head buffers: circular, so a pop only moves the read pointer
  logic [TC_COUNT-1:0] pop;
  logic [TC_COUNT-1:0][SLOT_W-1:0] read_slot_r;

  always_comb begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      pop[tc] = (i_grant_pop && (i_grant_tc == tc_t'(tc))) ||
          (i_discard_pop && (i_discard_tc == tc_t'(tc)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_count_r <= '0;
      read_slot_r <= '0;
    end else begin
      for (int tc = 0; tc < TC_COUNT; tc++) begin
        logic fill;
        fill = refill_valid_r && (refill_tc_r == tc_t'(tc));
        buffer_count_r[tc] <= buffer_count_r[tc] + DEPTH_W'(fill) - DEPTH_W'(pop[tc]);
        read_slot_r[tc] <= read_slot_r[tc] + SLOT_W'(pop[tc]);
      end
    end
  end

  // A tombstone inserted in the cycle of the check is compared here, the table has it later
  function automatic logic tomb_match(qpn_t qpn, logic incarnation);
    return i_tomb_valid && (qpn == i_tomb_qpn) && (incarnation == i_tomb_incarnation);
  endfunction

  assign o_check_qpn = payload_rdata.qpn;
  assign o_check_incarnation = payload_rdata.incarnation;

  logic fill_dead;

  assign fill_dead = i_check_hit || tomb_match(payload_rdata.qpn, payload_rdata.incarnation);

  always_ff @(posedge i_clk) begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      logic fill;
      logic [SLOT_W-1:0] write_slot;
      fill = refill_valid_r && (refill_tc_r == tc_t'(tc));
      write_slot = read_slot_r[tc] + SLOT_W'(buffer_count_r[tc]);
      for (int entry = 0; entry < HEAD_DEPTH; entry++) begin
        if (fill && (write_slot == SLOT_W'(entry))) begin
          buffer_r[tc][entry].dead <= fill_dead;
          buffer_r[tc][entry].tag <= refill_node_r;
          buffer_r[tc][entry].payload <= payload_rdata;
        end else if (tomb_match(
                buffer_r[tc][entry].payload.qpn, buffer_r[tc][entry].payload.incarnation
            )) begin
          buffer_r[tc][entry].dead <= 1'b1;
        end
      end
    end
  end

  // Outputs
  always_comb begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      head_entry_t head;
      head = buffer_r[tc][read_slot_r[tc]];
      o_head_valid[tc] = (buffer_count_r[tc] != '0);
      o_head_qpn[tc] = head.payload.qpn;
      o_head_incarnation[tc] = head.payload.incarnation;
      o_head_allowance[tc] = head.payload.allowance;
      o_head_tag[tc] = head.tag;
      o_head_dead[tc] = head.dead;
      o_backlog[tc] = o_head_valid[tc] || (list_count_r[tc] != '0) ||
          (refill_valid_r && (refill_tc_r == tc_t'(tc)));
    end
  end

`ifndef SYNTHESIS
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_grant_pop |-> o_head_valid[i_grant_tc]) and (i_discard_pop |-> o_head_valid[i_discard_tc]));

  a_pops_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_pop && i_discard_pop |-> i_grant_tc != i_discard_tc);

  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_push_valid, i_grant_pop, i_discard_pop, i_payload_write}
  ));

  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refill_valid_r |-> 32'(buffer_count_r[refill_tc_r]) < HEAD_DEPTH);

  for (genvar tc = 0; tc < TC_COUNT; tc++) begin : g_check
    a_buffer_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(buffer_count_r[tc]) <= HEAD_DEPTH);

    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(list_count_r[tc]) <= NODES);
  end
`endif

endmodule
