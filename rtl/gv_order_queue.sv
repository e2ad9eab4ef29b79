// Ordering queue for events parked behind a miss. Every miss slot owns one list in a shared event
// store, and an append links a new entry behind the list's tail. Once the slot's context is
// installed (i_go), the list hands its head, one entry at a time, to the replay stream of that
// event's lane. Each lane has RESERVE entries of its own and the two lanes share the rest.
module gv_order_queue
  import gv_pkg::*;
#(
    parameter int PARK_W = $bits(tev_t),
    parameter int LISTS = EVENT_MSHRS + SWEEP_SLOTS,
    parameter int ENTRIES = 256,
    parameter int RESERVE = 64,
    parameter int OUT_DEPTH = 4,
    localparam int LIST_W = $clog2(LISTS),
    localparam int ENTRY_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Append to a list
    input  logic              i_append_valid,
    input  logic              i_append_lane,
    input  logic [LIST_W-1:0] i_append_list,
    input  logic              i_append_new,
    input  logic [PARK_W-1:0] i_append_ev,
    output logic [       1:0] o_share_ok,

    // Start replay of lists
    input logic [LISTS-1:0] i_go,

    // Replay streams
    output logic [1:0]             o_rpl_valid,
    input  logic [1:0]             i_rpl_ready,
    output logic [1:0][PARK_W-1:0] o_rpl_ev,

    // Lists drained
    output logic [LISTS-1:0] o_done,
    output logic             o_empty
);

  localparam int LANES = 2;
  localparam int COUNT_W = $clog2(ENTRIES + 1);
  localparam int OUT_W = $clog2(OUT_DEPTH + 3);
  localparam int FIFO_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int SHARED = ENTRIES - 2 * RESERVE;
  localparam int OUT_FIFO_W = LIST_W + PARK_W;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [LIST_W-1:0] list_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [OUT_W-1:0] out_count_t;

  // First set bit at or after a start index, wrapping
  function automatic list_t first_from(logic [LISTS-1:0] request, list_t start);
    logic [LISTS-1:0] upper;
    list_t result;
    logic found;
    for (int i = 0; i < LISTS; i++) upper[i] = request[i] && (i >= int'(start));
    result = '0;
    found  = 1'b0;
    for (int i = 0; i < LISTS; i++) begin
      if (upper[i] && !found) begin
        result = list_t'(i);
        found  = 1'b1;
      end
    end
    for (int i = 0; i < LISTS; i++) begin
      if (request[i] && !found) begin
        result = list_t'(i);
        found  = 1'b1;
      end
    end
    return result;
  endfunction

  // Store state
  count_t fresh_r;
  count_t used_r[LANES];
  logic [ENTRIES-1:0] entry_lane_r;

  // List state
  entry_t head_r[LISTS];
  entry_t tail_r[LISTS];
  count_t count_r[LISTS];
  logic [LISTS-1:0] head_lane_r;
  logic [LISTS-1:0] go_r;
  out_count_t out_r[LISTS];
  logic [LISTS-1:0] out_lane_r;
  list_t pick_ptr_r;

  // Replay pipeline
  logic s1_valid_r;
  list_t s1_list_r;
  entry_t s1_entry_r;
  logic s1_lane_r;
  logic s1_more_r;
  logic s2_valid_r;
  list_t s2_list_r;
  logic s2_lane_r;
  logic s2_more_r;

  // Free list
  logic free_push;
  logic free_pop;
  entry_t free_rdata;
  logic free_full;
  logic free_empty;
  logic [COUNT_W-1:0] free_count;
  logic fresh_left;
  entry_t alloc_entry;

  // Store RAMs
  logic [PARK_W-1:0] payload_rdata;
  entry_t link_rdata;
  logic link_we;

  // Lane output FIFOs
  logic [LANES-1:0] out_push;
  logic [LANES-1:0] out_pop;
  logic [LANES-1:0] out_full;
  logic [LANES-1:0] out_empty;
  logic [LANES-1:0][OUT_FIFO_W-1:0] out_rdata;
  logic [FIFO_COUNT_W-1:0] out_count[LANES];
  logic [LANES-1:0] credit;

  // Pick
  logic [LISTS-1:0] eligible;
  logic pick_valid;
  list_t pick_list;
  logic pick_lane;
  logic pick_more;

  // Append
  logic append_to_empty;
  logic [LISTS-1:0] pop_hit;

  // Shares
  count_t over[LANES];
  count_t shared_used;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      over[l] = (used_r[l] > count_t'(RESERVE)) ? used_r[l] - count_t'(RESERVE) : '0;
    end
    shared_used = over[0] + over[1];
    for (int l = 0; l < LANES; l++) begin
      o_share_ok[l] = (used_r[l] < count_t'(RESERVE)) || (shared_used < count_t'(SHARED));
    end
  end

  // Entry allocation
  assign fresh_left = (fresh_r != count_t'(ENTRIES));
  assign alloc_entry = fresh_left ? entry_t'(fresh_r) : free_rdata;
  assign free_pop = i_append_valid && !fresh_left;
  assign free_push = s1_valid_r;

  gv_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_free_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (free_push),
      .i_wdata(s1_entry_r),
      .o_full (free_full),
      .i_pop  (free_pop),
      .o_rdata(free_rdata),
      .o_empty(free_empty),
      .o_count(free_count)
  );

  // Replay credit per lane
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      credit[l] = (32'(out_count[l]) + 32'(s1_valid_r && (s1_lane_r == 1'(l))) +
                   32'(s2_valid_r && (s2_lane_r == 1'(l)))) < OUT_DEPTH;
    end
  end

  // Pick a list head
  always_comb begin
    for (int s = 0; s < LISTS; s++) begin
      eligible[s] = go_r[s] && (count_r[s] != '0) &&
          !(s1_valid_r && (s1_list_r == list_t'(s))) &&
          !(s2_valid_r && (s2_list_r == list_t'(s))) &&
          ((out_r[s] == '0) || (out_lane_r[s] == head_lane_r[s])) &&
          credit[head_lane_r[s]];
    end
    pick_valid = |eligible;
    pick_list = first_from(eligible, pick_ptr_r);
    pick_lane = head_lane_r[pick_list];
    pick_more = (count_r[pick_list] > count_t'(1));
    pop_hit = '0;
    pop_hit[pick_list] = pick_valid;
  end

  // The popped head may be the last entry, so an append in the same cycle starts a fresh head
  assign append_to_empty = (count_r[i_append_list] == '0) ||
      ((count_r[i_append_list] == count_t'(1)) && pop_hit[i_append_list]);
  assign link_we = i_append_valid && !append_to_empty;

  gv_ram_1r1w #(
      .WIDTH(PARK_W),
      .DEPTH(ENTRIES)
  ) u_payload_ram (
      .i_clk  (i_clk),
      .i_we   (i_append_valid),
      .i_waddr(alloc_entry),
      .i_wdata(i_append_ev),
      .i_re   (s1_valid_r),
      .i_raddr(s1_entry_r),
      .o_rdata(payload_rdata)
  );

  gv_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_link_ram (
      .i_clk  (i_clk),
      .i_we   (link_we),
      .i_waddr(tail_r[i_append_list]),
      .i_wdata(alloc_entry),
      .i_re   (s1_valid_r),
      .i_raddr(s1_entry_r),
      .o_rdata(link_rdata)
  );

  // Lists drained
  always_comb begin
    for (int s = 0; s < LISTS; s++) begin
      o_done[s] = go_r[s] && (count_r[s] == '0) && (out_r[s] == '0) &&
          !(i_append_valid && (i_append_list == list_t'(s)));
    end
  end

  // Store and list state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
      for (int l = 0; l < LANES; l++) used_r[l] <= '0;
      for (int s = 0; s < LISTS; s++) begin
        count_r[s] <= '0;
        out_r[s]   <= '0;
      end
      head_lane_r <= '0;
      out_lane_r <= '0;
      go_r <= '0;
      pick_ptr_r <= '0;
    end else begin
      if (i_append_valid && fresh_left) fresh_r <= fresh_r + 1'b1;

      for (int l = 0; l < LANES; l++) begin
        used_r[l] <= used_r[l] + count_t'(i_append_valid && (i_append_lane == 1'(l)))
            - count_t'(s1_valid_r && (s1_lane_r == 1'(l)));
      end

      for (int s = 0; s < LISTS; s++) begin
        count_r[s] <= count_r[s] + count_t'(i_append_valid && (i_append_list == list_t'(s)))
            - count_t'(pop_hit[s]);
        out_r[s] <= out_r[s] + out_count_t'(pop_hit[s])
            - out_count_t'(out_pop[0] && (out_rdata[0][OUT_FIFO_W-1-:LIST_W] == list_t'(s)))
            - out_count_t'(out_pop[1] && (out_rdata[1][OUT_FIFO_W-1-:LIST_W] == list_t'(s)));
        if (i_go[s]) go_r[s] <= 1'b1;
        else if (o_done[s]) go_r[s] <= 1'b0;
      end

      if (pick_valid) begin
        out_lane_r[pick_list] <= pick_lane;
        pick_ptr_r <= (pick_list == list_t'(LISTS - 1)) ? '0 : pick_list + 1'b1;
      end

      // Head advance after a pop, then an append to an empty list
      if (s2_valid_r && s2_more_r) head_lane_r[s2_list_r] <= entry_lane_r[link_rdata];
      if (i_append_valid && append_to_empty) head_lane_r[i_append_list] <= i_append_lane;
    end
  end

  // Pointers and entry lanes
  always_ff @(posedge i_clk) begin
    if (s2_valid_r && s2_more_r) head_r[s2_list_r] <= link_rdata;
    if (i_append_valid) begin
      entry_lane_r[alloc_entry] <= i_append_lane;
      tail_r[i_append_list] <= alloc_entry;
      if (append_to_empty) head_r[i_append_list] <= alloc_entry;
    end
  end

  // Replay pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= pick_valid;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_list_r  <= pick_list;
    s1_entry_r <= head_r[pick_list];
    s1_lane_r  <= pick_lane;
    s1_more_r  <= pick_more;
    s2_list_r  <= s1_list_r;
    s2_lane_r  <= s1_lane_r;
    s2_more_r  <= s1_more_r;
  end

  // Replay streams
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign out_push[l] = s2_valid_r && (s2_lane_r == 1'(l));
    assign out_pop[l]  = !out_empty[l] && i_rpl_ready[l];

    gv_fifo #(
        .WIDTH(OUT_FIFO_W),
        .DEPTH(OUT_DEPTH)
    ) u_out_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (out_push[l]),
        .i_wdata({s2_list_r, payload_rdata}),
        .o_full (out_full[l]),
        .i_pop  (out_pop[l]),
        .o_rdata(out_rdata[l]),
        .o_empty(out_empty[l]),
        .o_count(out_count[l])
    );

    assign o_rpl_valid[l] = !out_empty[l];
    assign o_rpl_ev[l] = out_rdata[l][PARK_W-1:0];
  end

  assign o_empty = (used_r[0] == '0) && (used_r[1] == '0) && !s2_valid_r && (&out_empty);

`ifndef SYNTHESIS
  // Shadow state for the checks below: which entries are linked, and a serial number per list
  // that every append takes and every replay must present in order
  logic [ENTRIES-1:0] linked_q;
  logic [15:0] append_serial_q[LISTS];
  logic [15:0] replay_serial_q[LISTS];
  logic [15:0] entry_serial_q[ENTRIES];
  logic [15:0] s1_serial_q;
  logic [15:0] s2_serial_q;
  logic [31:0] listed_total;
  logic [31:0] pending_q[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_q <= '0;
      for (int s = 0; s < LISTS; s++) begin
        append_serial_q[s] <= '0;
        replay_serial_q[s] <= '0;
      end
    end else begin
      if (i_append_valid) begin
        linked_q[alloc_entry] <= 1'b1;
        entry_serial_q[alloc_entry] <= append_serial_q[i_append_list];
        append_serial_q[i_append_list] <= append_serial_q[i_append_list] + 1'b1;
      end
      if (s1_valid_r) linked_q[s1_entry_r] <= 1'b0;
      if (s2_valid_r) replay_serial_q[s2_list_r] <= replay_serial_q[s2_list_r] + 1'b1;
    end
    if (!i_rst_n) begin
      for (int l = 0; l < LANES; l++) pending_q[l] <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        pending_q[l] <= pending_q[l] + 32'(i_append_valid && (i_append_lane == 1'(l)))
            - 32'(out_pop[l]);
      end
    end
    s1_serial_q <= entry_serial_q[head_r[pick_list]];
    s2_serial_q <= s1_serial_q;
  end

  always_comb begin
    listed_total = 32'(s1_valid_r);
    for (int s = 0; s < LISTS; s++) listed_total += 32'(count_r[s]);
  end

  // Appends
  a_append_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid |-> o_share_ok[i_append_lane]);
  a_append_new_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid && i_append_new |->
      (count_r[i_append_list] == '0) && !go_r[i_append_list] && (out_r[i_append_list] == '0));
  a_append_old_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid && !i_append_new |->
      (count_r[i_append_list] != '0) || go_r[i_append_list] || (out_r[i_append_list] != '0));
  a_append_list_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid |-> (int'(i_append_list) < LISTS));

  // Free list and linked lists
  a_alloc_not_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid |-> !linked_q[alloc_entry]);
  a_release_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> linked_q[s1_entry_r]);
  a_free_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_push |-> !free_full);
  a_free_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_pop |-> !free_empty);
  a_head_single_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_more_r && i_append_valid |->
      !((i_append_list == s2_list_r) && append_to_empty));

  // Occupancy counters
  a_store_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(used_r[0]) + 32'(used_r[1]) + ENTRIES - 32'(fresh_r) + 32'(free_count) == ENTRIES);
  a_lists_match_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      listed_total == 32'(used_r[0]) + 32'(used_r[1]));
  a_linked_match_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      linked_q
  ) == 32'(used_r[0]) + 32'(used_r[1]));
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (out_push & out_full) == '0);

  // Order and nothing lost: replays present serials in append order, and a list only drains
  // once everything appended to it has been replayed
  a_replay_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r |-> s2_serial_q == replay_serial_q[s2_list_r]);
  for (genvar s = 0; s < LISTS; s++) begin : g_list_check
    a_done_all_replayed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_done[s] |-> append_serial_q[s] == replay_serial_q[s]);
  end
  a_one_list_per_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rpl_valid == 2'b11 |->
      out_rdata[0][OUT_FIFO_W-1-:LIST_W] != out_rdata[1][OUT_FIFO_W-1-:LIST_W]);

  // Each lane keeps its reserve, counted from what it parked and has not yet taken back
  for (genvar l = 0; l < LANES; l++) begin : g_reserve_check
    a_reserve_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pending_q[l] < RESERVE |-> o_share_ok[l]);
    a_replay_after_go :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rpl_valid[l] |-> go_r[out_rdata[l][OUT_FIFO_W-1-:LIST_W]]);
  end
  a_empty_nothing_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_empty |-> (pending_q[0] == 0) && (pending_q[1] == 0));

  // Replay handshakes
  for (genvar l = 0; l < LANES; l++) begin : g_rpl_check
    a_rpl_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rpl_valid[l] && !i_rpl_ready[l] |=> o_rpl_valid[l] && $stable(
        o_rpl_ev[l]
    ));
  end
`endif

endmodule
