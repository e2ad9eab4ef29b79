// Ordering queue for events parked behind a miss. Every miss slot owns one list threaded through a
// link RAM over a shared payload RAM, and the free entries form a stack in the same link RAM.
// Once a slot's context is installed (i_go), a two-level round robin picks one list head per cycle,
// reads it and hands it to the replay stream of that event's lane. Each lane has RESERVE entries of
// its own and the two lanes share the rest.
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

    // Lists drained, and the same from registers only, before this cycle's append
    output logic [LISTS-1:0] o_done,
    output logic [LISTS-1:0] o_drained,
    output logic             o_empty
);

  localparam int LANES = 2;
  localparam int LINK_W = ENTRY_W + 1;
  localparam int ENDS_W = 2 * ENTRY_W;
  localparam int LIST_SPAN = 1 << LIST_W;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [LIST_W-1:0] list_t;

  typedef struct packed {
    logic   lane;
    entry_t entry;
  } link_t;

  // Ends of a list: the head that an append to the empty list set, and the tail
  typedef struct packed {
    entry_t head;
    entry_t tail;
  } ends_t;

  // Append stage 1
  logic a1_valid_r;
  list_t a1_list_r;
  logic a1_lane_r;
  entry_t a1_entry_r;
  logic a1_forward_r;
  ends_t a1_forward_ends_r;

  // Replay pipeline
  logic s1_valid_r;
  list_t s1_list_r;
  logic s1_lane_r;
  logic s1_sel_r;
  logic s1_tail_written_r;
  list_t s1_tail_list_r;
  entry_t s1_tail_entry_r;
  logic s2_valid_r;
  list_t s2_list_r;
  logic s2_lane_r;
  logic s2_more_r;
  logic s2_forward_r;
  link_t s2_forward_link_r;

  // Allocation
  logic release_valid;
  entry_t release_entry;
  entry_t alloc_entry;
  entry_t free_top;
  entry_t spare_entry;
  logic spare_push;
  logic free_pop;
  logic store_unused;

  // Append stage 1 decisions
  logic a1_link;
  ends_t a1_ends_old;
  ends_t a1_ends;

  // Replay decisions
  logic s1_tail_forward;
  entry_t s1_tail_entry;
  logic s1_tail;
  logic s1_behind;
  logic s1_last;
  link_t s2_next;
  logic s2_advance;

  // RAM ports
  entry_t head_a_rdata;
  ends_t append_ends_rdata;
  ends_t pick_ends_rdata;
  link_t link_rdata;
  logic link_we;
  entry_t link_waddr;
  link_t link_wdata;
  logic link_re;
  entry_t link_raddr;
  logic [PARK_W-1:0] payload_rdata;

  // List flags
  logic [LISTS-1:0] list_go;
  logic [LISTS-1:0] list_has;
  logic [LISTS-1:0] list_sel;
  logic [LISTS-1:0] list_head_lane;
  logic [LISTS-1:0] list_out_lane;
  logic [LISTS-1:0] list_out_idle;
  logic [LISTS-1:0] list_in_flight;

  // Pick
  logic [LISTS-1:0] grant;
  logic pick_valid;
  list_t pick_list;
  logic pick_lane;
  logic pick_sel;

  // Lane output FIFOs
  logic [LANES-1:0] out_push;
  logic [LANES-1:0] out_pop;
  logic [LANES-1:0] out_full;
  logic [LANES-1:0] out_empty;
  logic [LANES-1:0][OUT_DEPTH-1:0] out_fill;
  logic [LANES-1:0][LIST_W-1:0] out_list;
  logic [LANES-1:0] out_behind;
  logic [LANES-1:0] out_last;
  logic [LANES-1:0] credit;

  // Allocation and shares
  assign release_valid = s1_valid_r;
  assign release_entry = s1_sel_r ? pick_ends_rdata.head : head_a_rdata;

  gv_order_alloc #(
      .ENTRIES(ENTRIES),
      .RESERVE(RESERVE)
  ) u_alloc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_append_valid (i_append_valid),
      .i_append_lane  (i_append_lane),
      .i_release_valid(release_valid),
      .i_release_lane (s1_lane_r),
      .i_release_entry(release_entry),
      .i_link_entry   (link_rdata.entry),
      .o_push         (spare_push),
      .o_push_entry   (spare_entry),
      .o_free_top     (free_top),
      .o_pop          (free_pop),
      .o_alloc_entry  (alloc_entry),
      .o_share_ok     (o_share_ok),
      .o_unused       (store_unused)
  );

  // Append stage 0: payload write and read of the list's ends. The list RAMs cover the whole list
  // index range, so that an index left in a stage register from before the first reset is never
  // out of range.
  gv_ram_1r1w #(
      .WIDTH(PARK_W),
      .DEPTH(ENTRIES)
  ) u_payload_ram (
      .i_clk  (i_clk),
      .i_we   (i_append_valid),
      .i_waddr(alloc_entry),
      .i_wdata(i_append_ev),
      .i_re   (i_rst_n && s1_valid_r),
      .i_raddr(release_entry),
      .o_rdata(payload_rdata)
  );

  gv_ram_1r1w #(
      .WIDTH(ENDS_W),
      .DEPTH(LIST_SPAN)
  ) u_append_ends_ram (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && a1_valid_r),
      .i_waddr(a1_list_r),
      .i_wdata(a1_ends),
      .i_re   (i_append_valid),
      .i_raddr(i_append_list),
      .o_rdata(append_ends_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a1_valid_r <= 1'b0;
    end else begin
      a1_valid_r <= i_append_valid;
    end
  end

  // The ends written by stage 1 in the same cycle are not yet in the RAM, so they are forwarded
  always_ff @(posedge i_clk) begin
    if (i_append_valid) begin
      a1_list_r <= i_append_list;
      a1_lane_r <= i_append_lane;
      a1_entry_r <= alloc_entry;
      a1_forward_r <= a1_valid_r && (a1_list_r == i_append_list);
      a1_forward_ends_r <= a1_ends;
    end
  end

  // Append stage 1: link behind the tail, or become the head of an empty list. Both copies of the
  // ends take the new tail, and the head only changes for an empty list.
  always_comb begin
    a1_ends_old  = a1_forward_r ? a1_forward_ends_r : append_ends_rdata;
    a1_ends.head = a1_link ? a1_ends_old.head : a1_entry_r;
    a1_ends.tail = a1_entry_r;
  end

  // Link RAM: appends and free pushes write, replays and free pops read. Every RAM port is held
  // off during reset, when the stage registers may still hold anything.
  always_comb begin
    link_we = i_rst_n && (a1_link || spare_push);
    link_waddr = a1_link ? a1_ends_old.tail : spare_entry;
    link_wdata.lane = a1_link && a1_lane_r;
    link_wdata.entry = a1_link ? a1_entry_r : free_top;
    link_re = i_rst_n && (s1_valid_r || free_pop);
    link_raddr = s1_valid_r ? release_entry : free_top;
  end

  gv_ram_1r1w #(
      .WIDTH(LINK_W),
      .DEPTH(ENTRIES)
  ) u_link_ram (
      .i_clk  (i_clk),
      .i_we   (link_we),
      .i_waddr(link_waddr),
      .i_wdata(link_wdata),
      .i_re   (link_re),
      .i_raddr(link_raddr),
      .o_rdata(link_rdata)
  );

  // List flags
  gv_order_lists #(
      .LISTS    (LISTS),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_lists (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_go          (i_go),
      .i_append_valid(i_append_valid),
      .i_append_list (i_append_list),
      .i_a1_valid    (a1_valid_r),
      .i_a1_list     (a1_list_r),
      .i_a1_lane     (a1_lane_r),
      .o_a1_link     (a1_link),
      .i_s1_valid    (s1_valid_r),
      .i_s1_list     (s1_list_r),
      .i_s1_last     (s1_last),
      .i_s2_valid    (s2_valid_r),
      .i_s2_list     (s2_list_r),
      .i_s2_more     (s2_more_r),
      .i_s2_next_lane(s2_next.lane),
      .i_grant       (grant),
      .i_pop         (out_pop),
      .i_pop_list    (out_list),
      .i_pop_last    (out_last),
      .o_go          (list_go),
      .o_has         (list_has),
      .o_sel         (list_sel),
      .o_head_lane   (list_head_lane),
      .o_out_lane    (list_out_lane),
      .o_out_idle    (list_out_idle),
      .o_in_flight   (list_in_flight),
      .o_done        (o_done),
      .o_drained     (o_drained)
  );

  // Replay credit per lane: room in the stream for one more event after those in the pipeline.
  // The fill is a run of ones from slot 0, so no count is needed.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [1:0] piped;
      piped = 2'(s1_valid_r && (s1_lane_r == 1'(l))) + 2'(s2_valid_r && (s2_lane_r == 1'(l)));
      credit[l] = 1'b0;
      for (int k = 0; k < 3; k++) begin
        if ((int'(piped) == k) && (k < OUT_DEPTH))
          credit[l] = !out_fill[l][(OUT_DEPTH-1-k+OUT_DEPTH)%OUT_DEPTH];
      end
    end
  end

  gv_order_pick #(
      .LISTS(LISTS)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_go       (list_go),
      .i_has      (list_has),
      .i_in_flight(list_in_flight),
      .i_out_idle (list_out_idle),
      .i_out_lane (list_out_lane),
      .i_head_lane(list_head_lane),
      .i_sel      (list_sel),
      .i_credit   (credit),
      .o_grant    (grant),
      .o_valid    (pick_valid),
      .o_list     (pick_list),
      .o_lane     (pick_lane),
      .o_sel      (pick_sel)
  );

  // Head RAMs. Replays write the heads they advance to head RAM A. The second copy of the ends
  // gives the pick the head an append to an empty list set, and the tail.
  gv_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(LIST_SPAN)
  ) u_head_a_ram (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && s2_advance),
      .i_waddr(s2_list_r),
      .i_wdata(s2_next.entry),
      .i_re   (i_rst_n && pick_valid),
      .i_raddr(pick_list),
      .o_rdata(head_a_rdata)
  );

  gv_ram_1r1w #(
      .WIDTH(ENDS_W),
      .DEPTH(LIST_SPAN)
  ) u_pick_ends_ram (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && a1_valid_r),
      .i_waddr(a1_list_r),
      .i_wdata(a1_ends),
      .i_re   (i_rst_n && pick_valid),
      .i_raddr(pick_list),
      .o_rdata(pick_ends_rdata)
  );

  // Replay stage 1: the head entry is known, its payload and link are read. It was the last
  // unpicked entry when it is the tail. The tail that append stage 1 wrote in the pick cycle is not
  // in the RAM read, so that write is kept for one cycle and forwarded. An append linking behind
  // the head in this same cycle is not in the link read either, so its entry goes to stage 2.
  assign s1_tail_forward = s1_tail_written_r && (s1_tail_list_r == s1_list_r);
  assign s1_tail_entry = s1_tail_forward ? s1_tail_entry_r : pick_ends_rdata.tail;
  assign s1_tail = (release_entry == s1_tail_entry);
  assign s1_behind = a1_link && (a1_list_r == s1_list_r);
  assign s1_last = s1_tail && !s1_behind;

  // Replay stage 2: advance the head
  assign s2_next = s2_forward_r ? s2_forward_link_r : link_rdata;
  assign s2_advance = s2_valid_r && s2_more_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_tail_written_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= pick_valid;
      s1_tail_written_r <= a1_valid_r;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_list_r <= pick_list;
    s1_lane_r <= pick_lane;
    s1_sel_r <= pick_sel;
    s1_tail_list_r <= a1_list_r;
    s1_tail_entry_r <= a1_entry_r;
    s2_list_r <= s1_list_r;
    s2_lane_r <= s1_lane_r;
    s2_more_r <= !s1_last;
    s2_forward_r <= s1_tail && s1_behind;
    s2_forward_link_r.lane <= a1_lane_r;
    s2_forward_link_r.entry <= a1_entry_r;
  end

  // Replay streams. A pop takes the last outstanding event of its list unless another one is
  // behind it in the stream or still in the replay pipeline.
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign out_push[l] = s2_valid_r && (s2_lane_r == 1'(l));
    assign out_pop[l]  = !out_empty[l] && i_rpl_ready[l];

    gv_order_stream #(
        .PARK_W(PARK_W),
        .LIST_W(LIST_W),
        .DEPTH (OUT_DEPTH)
    ) u_stream (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_push       (out_push[l]),
        .i_push_list  (s2_list_r),
        .i_push_ev    (payload_rdata),
        .i_pop        (out_pop[l]),
        .o_valid      (o_rpl_valid[l]),
        .o_fill       (out_fill[l]),
        .o_list       (out_list[l]),
        .o_ev         (o_rpl_ev[l]),
        .o_list_behind(out_behind[l])
    );

    assign out_empty[l] = !o_rpl_valid[l];
    assign out_full[l] = out_fill[l][OUT_DEPTH-1];
    assign out_last[l] = !out_behind[l] && !(s1_valid_r && (s1_list_r == out_list[l])) &&
        !(s2_valid_r && (s2_list_r == out_list[l]));
  end

  assign o_empty = store_unused && !s2_valid_r && (&out_empty);

`ifndef SYNTHESIS
  // Shadow state for the checks below: the tail and the unpicked events of every list, and a
  // serial number per list that every append takes and every replay must present in order
  entry_t tail_q[LISTS];
  logic [15:0] append_serial_q[LISTS];
  logic [15:0] replay_serial_q[LISTS];
  logic [15:0] entry_serial_q[ENTRIES];
  logic [15:0] s2_serial_q;
  logic [31:0] listed_total;
  logic [31:0] pending_q[LANES];
  logic append_staged;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < LISTS; s++) begin
        append_serial_q[s] <= '0;
        replay_serial_q[s] <= '0;
      end
      for (int l = 0; l < LANES; l++) pending_q[l] <= '0;
    end else begin
      if (i_append_valid) begin
        entry_serial_q[alloc_entry] <= append_serial_q[i_append_list];
        append_serial_q[i_append_list] <= append_serial_q[i_append_list] + 1'b1;
      end
      if (a1_valid_r) tail_q[a1_list_r] <= a1_entry_r;
      if (s2_valid_r) replay_serial_q[s2_list_r] <= replay_serial_q[s2_list_r] + 1'b1;
      for (int l = 0; l < LANES; l++) begin
        pending_q[l] <= pending_q[l] + 32'(i_append_valid && (i_append_lane == 1'(l)))
            - 32'(out_pop[l]);
      end
    end
    s2_serial_q <= entry_serial_q[release_entry];
  end

  always_comb begin
    listed_total = 32'(a1_valid_r) + 32'(s1_valid_r);
    for (int s = 0; s < LISTS; s++) listed_total += u_lists.unpicked_q[s];
    append_staged = a1_valid_r && (a1_list_r == i_append_list);
  end

  // Appends
  a_append_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid |-> o_share_ok[i_append_lane]);
  a_append_new_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid && i_append_new |->
      !list_has[i_append_list] && !list_go[i_append_list] && list_out_idle[i_append_list] &&
      !append_staged);
  a_append_old_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid && !i_append_new |->
      list_has[i_append_list] || list_go[i_append_list] || !list_out_idle[i_append_list] ||
      append_staged);
  a_append_list_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid |-> (int'(i_append_list) < LISTS));

  // The link RAM never sees two reads or two writes in one cycle
  a_link_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(a1_link && spare_push));
  a_link_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s1_valid_r && free_pop));

  // Occupancy
  a_lists_match_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      listed_total == 32'(u_alloc.used_r[0]) + 32'(u_alloc.used_r[1]));
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (out_push & out_full) == '0);

  // The ends copies hold the tail of every list with a head, and stage 1 finds its last entry by
  // comparing with it
  for (genvar s = 0; s < LISTS; s++) begin : g_tail_check
    a_tail_linked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        list_has[s] |-> u_alloc.linked_q[tail_q[s]]);
  end
  a_last_is_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> s1_tail == (release_entry == tail_q[s1_list_r]));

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
      o_rpl_valid == 2'b11 |-> out_list[0] != out_list[1]);

  // Each lane keeps its reserve, counted from what it parked and has not yet taken back
  for (genvar l = 0; l < LANES; l++) begin : g_reserve_check
    a_reserve_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pending_q[l] < RESERVE |-> o_share_ok[l]);
    a_replay_after_go :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rpl_valid[l] |-> list_go[out_list[l]]);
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
