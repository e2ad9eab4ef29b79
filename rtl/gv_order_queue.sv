// Ordering queue for events parked behind a miss. Every miss slot owns one list threaded through a
// link RAM over a shared payload RAM, and the free entries form one more list in the same link RAM.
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
  localparam int COUNT_W = $clog2(ENTRIES + 1);
  localparam int OUT_W = $clog2(OUT_DEPTH + 3);
  localparam int FIFO_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int SHARED = ENTRIES - 2 * RESERVE;
  localparam int OUT_FIFO_W = LIST_W + PARK_W;
  localparam int LINK_W = ENTRY_W + 1;
  localparam int GROUP = 8;
  localparam int GROUPS = (LISTS + GROUP - 1) / GROUP;
  localparam int PADDED = GROUPS * GROUP;
  localparam int PICK_W = 16;
  localparam int LIST_SPAN = 1 << LIST_W;

  if (GROUPS > PICK_W) begin : g_group_limit
    $error("gv_order_queue picks from at most %0d groups of lists", PICK_W);
  end

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [LIST_W-1:0] list_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [OUT_W-1:0] out_count_t;
  typedef logic [PICK_W-1:0] pick_vec_t;

  typedef struct packed {
    logic   lane;
    entry_t entry;
  } link_t;

  // Lowest set bit, one-hot, with a reduction per bit so the depth grows with log2 of the width
  function automatic pick_vec_t lowest_set(pick_vec_t request);
    pick_vec_t below;
    for (int i = 0; i < PICK_W; i++) below[i] = |(request & ((PICK_W'(1) << i) - PICK_W'(1)));
    return request & ~below;
  endfunction

  // Bits strictly above a one-hot position, the next round-robin mask
  function automatic pick_vec_t above_set(pick_vec_t onehot);
    pick_vec_t above;
    for (int i = 0; i < PICK_W; i++) above[i] = |(onehot & ((PICK_W'(1) << i) - PICK_W'(1)));
    return above;
  endfunction

  // Masked request first, the whole request when nothing is left above the last grant
  function automatic pick_vec_t round_robin(pick_vec_t request, pick_vec_t mask);
    pick_vec_t masked;
    masked = request & mask;
    return lowest_set((masked != '0) ? masked : request);
  endfunction

  // Allocation counters and share flags
  count_t fresh_r;
  count_t used_r[LANES];
  count_t shared_r;
  logic [LANES-1:0] below_r;
  logic room_r;

  // Free list: a stack threaded through the link RAM, and one spare entry in front of it
  entry_t free_top_r;
  logic top_in_ram_r;
  logic spare_valid_r;
  entry_t spare_r;

  // List state
  logic [LISTS-1:0] go_r;
  logic [LISTS-1:0] has_r;
  logic [LISTS-1:0] sel_r;
  logic [LISTS-1:0] head_lane_r;
  logic [LISTS-1:0] out_lane_r;
  out_count_t out_r[LISTS];
  logic [ENTRIES-1:0] is_tail_r;

  // Pick pointers
  logic [GROUPS-1:0][GROUP-1:0] member_mask_r;
  logic [GROUPS-1:0] group_mask_r;

  // Append stage 1
  logic a1_valid_r;
  list_t a1_list_r;
  logic a1_lane_r;
  entry_t a1_entry_r;
  logic a1_forward_r;
  entry_t a1_forward_entry_r;

  // Replay pipeline
  logic s1_valid_r;
  list_t s1_list_r;
  logic s1_lane_r;
  logic s1_sel_r;
  logic s2_valid_r;
  list_t s2_list_r;
  logic s2_lane_r;
  logic s2_more_r;
  logic s2_forward_r;
  link_t s2_forward_link_r;

  // Allocation
  logic release_valid;
  entry_t release_entry;
  entry_t free_top;
  logic fresh_left;
  entry_t alloc_entry;
  logic free_pop;
  logic spare_push;
  logic spare_take;

  // Append stage 1 decisions
  logic [LISTS-1:0] a1_hit;
  logic a1_link;
  logic a1_first;
  entry_t a1_tail;

  // Replay decisions
  logic [LISTS-1:0] s1_hit;
  logic [LISTS-1:0] s2_hit;
  logic s1_tail;
  logic s1_behind;
  logic s1_last;
  link_t s2_next;
  logic s2_advance;

  // RAM ports
  entry_t head_a_rdata;
  entry_t head_b_rdata;
  entry_t tail_rdata;
  link_t link_rdata;
  logic link_we;
  entry_t link_waddr;
  link_t link_wdata;
  logic link_re;
  entry_t link_raddr;
  logic [PARK_W-1:0] payload_rdata;

  // Lane output FIFOs
  logic [LANES-1:0] out_push;
  logic [LANES-1:0] out_pop;
  logic [LANES-1:0] out_full;
  logic [LANES-1:0] out_empty;
  logic [LANES-1:0][OUT_FIFO_W-1:0] out_rdata;
  logic [FIFO_COUNT_W-1:0] out_count[LANES];
  list_t out_list[LANES];
  logic [LANES-1:0][LISTS-1:0] out_pop_hit;
  logic [LISTS-1:0] out_taken;
  logic [LANES-1:0] credit;

  // Pick
  logic [PADDED-1:0] eligible;
  logic [GROUPS-1:0] group_request;
  pick_vec_t group_grant;
  logic [GROUPS-1:0][GROUP-1:0] member_grant;
  logic [PADDED-1:0] grant;
  logic pick_valid;
  list_t pick_list;
  logic pick_lane;
  logic pick_sel;

  // Lane counts
  logic [LANES-1:0] grow;
  logic [LANES-1:0] shrink;
  logic [LANES-1:0] shared_grow;
  logic [LANES-1:0] shared_shrink;
  logic signed [2:0] shared_delta;
  logic [LISTS-1:0] append_hit;

  // Shares
  assign o_share_ok = below_r | {LANES{room_r}};

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      grow[l] = i_append_valid && (i_append_lane == 1'(l)) && !(s1_valid_r && (s1_lane_r == 1'(l)));
      shrink[l] = s1_valid_r && (s1_lane_r == 1'(l)) && !(i_append_valid && (i_append_lane == 1'(l)));
      shared_grow[l] = grow[l] && (int'(used_r[l]) >= RESERVE);
      shared_shrink[l] = shrink[l] && (int'(used_r[l]) > RESERVE);
    end
    shared_delta = 3'(shared_grow[0]) + 3'(shared_grow[1]) - 3'(shared_shrink[0]) -
        3'(shared_shrink[1]);
  end

  // The flags compare the old counts with constants and only select on this cycle's changes, so
  // the append valid never goes through an adder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < LANES; l++) used_r[l] <= '0;
      shared_r <= '0;
      below_r  <= {LANES{RESERVE > 0}};
      room_r   <= (SHARED > 0);
    end else begin
      for (int l = 0; l < LANES; l++) begin
        used_r[l] <= used_r[l] + count_t'(grow[l]) - count_t'(shrink[l]);
        if (grow[l]) below_r[l] <= (int'(used_r[l]) < RESERVE - 1);
        else if (shrink[l]) below_r[l] <= (int'(used_r[l]) <= RESERVE);
      end
      shared_r <= shared_r + count_t'(shared_delta);
      case (shared_delta)
        3'sd2:   room_r <= (int'(shared_r) < SHARED - 2);
        3'sd1:   room_r <= (int'(shared_r) < SHARED - 1);
        -3'sd1:  room_r <= (int'(shared_r) < SHARED + 1);
        -3'sd2:  room_r <= (int'(shared_r) < SHARED + 2);
        default: room_r <= (int'(shared_r) < SHARED);
      endcase
    end
  end

  // Entry allocation: the entry the replay releases this cycle, then the spare, then fresh
  // entries after reset, then the top of the free stack
  assign release_valid = s1_valid_r;
  assign release_entry = s1_sel_r ? head_b_rdata : head_a_rdata;
  assign free_top = top_in_ram_r ? link_rdata.entry : free_top_r;
  assign fresh_left = (fresh_r != count_t'(ENTRIES));

  always_comb begin
    if (release_valid) alloc_entry = release_entry;
    else if (spare_valid_r) alloc_entry = spare_r;
    else if (fresh_left) alloc_entry = entry_t'(fresh_r);
    else alloc_entry = free_top;
  end

  assign spare_take = i_append_valid && !release_valid;
  assign spare_push = spare_valid_r && !spare_take;
  assign free_pop   = spare_take && !spare_valid_r && !fresh_left;

  // A released entry waits one cycle as the spare. That cycle never has a link write from append
  // stage 1, because the release found no append to take it, so the push has the write port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
      spare_valid_r <= 1'b0;
      top_in_ram_r <= 1'b0;
    end else begin
      if (spare_take && !spare_valid_r && fresh_left) fresh_r <= fresh_r + 1'b1;
      spare_valid_r <= release_valid && !i_append_valid;
      top_in_ram_r  <= free_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_valid && !i_append_valid) spare_r <= release_entry;
    if (!free_pop) free_top_r <= spare_push ? spare_r : free_top;
  end

  // Append stage 0: payload write and tail read. The list RAMs cover the whole list index range,
  // so that an index left in a stage register from before the first reset is never out of range.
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
      .WIDTH(ENTRY_W),
      .DEPTH(LIST_SPAN)
  ) u_tail_ram (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && a1_valid_r),
      .i_waddr(a1_list_r),
      .i_wdata(a1_entry_r),
      .i_re   (i_append_valid),
      .i_raddr(i_append_list),
      .o_rdata(tail_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a1_valid_r <= 1'b0;
    end else begin
      a1_valid_r <= i_append_valid;
    end
  end

  // The tail written by stage 1 in the same cycle is not yet in the RAM, so it is forwarded
  always_ff @(posedge i_clk) begin
    if (i_append_valid) begin
      a1_list_r <= i_append_list;
      a1_lane_r <= i_append_lane;
      a1_entry_r <= alloc_entry;
      a1_forward_r <= a1_valid_r && (a1_list_r == i_append_list);
      a1_forward_entry_r <= a1_entry_r;
    end
  end

  // Append stage 1: link behind the tail, or become the head of an empty list
  always_comb begin
    for (int s = 0; s < LISTS; s++) a1_hit[s] = a1_valid_r && (a1_list_r == list_t'(s));
  end

  assign a1_link  = |(a1_hit & has_r);
  assign a1_first = a1_valid_r && !a1_link;
  assign a1_tail  = a1_forward_r ? a1_forward_entry_r : tail_rdata;

  always_ff @(posedge i_clk) begin
    if (a1_valid_r) is_tail_r[a1_entry_r] <= 1'b1;
    if (a1_link) is_tail_r[a1_tail] <= 1'b0;
  end

  // Link RAM: appends and free pushes write, replays and free pops read. Every RAM port is held
  // off during reset, when the stage registers may still hold anything.
  always_comb begin
    link_we = i_rst_n && (a1_link || spare_push);
    link_waddr = a1_link ? a1_tail : spare_r;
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

  // Replay credit per lane
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      credit[l] = (32'(out_count[l]) + 32'(s1_valid_r && (s1_lane_r == 1'(l))) +
                   32'(s2_valid_r && (s2_lane_r == 1'(l)))) < OUT_DEPTH;
    end
  end

  // Eligible lists: started, holding unpicked entries, not in the replay pipeline, and with
  // nothing outstanding on the other stream
  always_comb begin
    eligible = '0;
    for (int s = 0; s < LISTS; s++) begin
      s1_hit[s] = s1_valid_r && (s1_list_r == list_t'(s));
      s2_hit[s] = s2_valid_r && (s2_list_r == list_t'(s));
      eligible[s] = go_r[s] && has_r[s] && !s1_hit[s] && !s2_hit[s] &&
          ((out_r[s] == '0) || (out_lane_r[s] == head_lane_r[s])) && credit[head_lane_r[s]];
    end
  end

  // Two-level pick: round robin inside each group of eight lists, and over the groups
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_request[g] = |eligible[g*GROUP+:GROUP];
      member_grant[g] =
          GROUP'(round_robin(PICK_W'(eligible[g*GROUP+:GROUP]), PICK_W'(member_mask_r[g])));
    end
    group_grant = round_robin(PICK_W'(group_request), PICK_W'(group_mask_r));
    for (int g = 0; g < GROUPS; g++) begin
      grant[g*GROUP+:GROUP] = member_grant[g] & {GROUP{group_grant[g]}};
    end
    pick_valid = |group_request;
    pick_list  = '0;
    for (int b = 0; b < LIST_W; b++) begin
      logic [PADDED-1:0] bit_set;
      for (int i = 0; i < PADDED; i++) bit_set[i] = ((i >> b) & 1) == 1;
      pick_list[b] = |(grant & bit_set);
    end
    pick_lane = |(grant[LISTS-1:0] & head_lane_r);
    pick_sel  = |(grant[LISTS-1:0] & sel_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      member_mask_r <= '0;
      group_mask_r  <= '0;
    end else if (pick_valid) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (group_grant[g]) member_mask_r[g] <= GROUP'(above_set(PICK_W'(member_grant[g])));
      end
      group_mask_r <= GROUPS'(above_set(group_grant));
    end
  end

  // Head RAMs: A holds heads that a replay advanced, B heads that an append to an empty list set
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
      .WIDTH(ENTRY_W),
      .DEPTH(LIST_SPAN)
  ) u_head_b_ram (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && a1_first),
      .i_waddr(a1_list_r),
      .i_wdata(a1_entry_r),
      .i_re   (i_rst_n && pick_valid),
      .i_raddr(pick_list),
      .o_rdata(head_b_rdata)
  );

  // Replay stage 1: the head entry is known, its payload and link are read. An append linking
  // behind it in this same cycle is not in the link read, so its entry is forwarded to stage 2.
  assign s1_tail = is_tail_r[release_entry];
  assign s1_behind = a1_link && (a1_list_r == s1_list_r);
  assign s1_last = s1_tail && !s1_behind;

  // Replay stage 2: advance the head
  assign s2_next = s2_forward_r ? s2_forward_link_r : link_rdata;
  assign s2_advance = s2_valid_r && s2_more_r;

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
    s1_list_r <= pick_list;
    s1_lane_r <= pick_lane;
    s1_sel_r <= pick_sel;
    s2_list_r <= s1_list_r;
    s2_lane_r <= s1_lane_r;
    s2_more_r <= !s1_last;
    s2_forward_r <= s1_tail && s1_behind;
    s2_forward_link_r.lane <= a1_lane_r;
    s2_forward_link_r.entry <= a1_entry_r;
  end

  // List state
  always_comb begin
    for (int s = 0; s < LISTS; s++) append_hit[s] = i_append_valid && (i_append_list == list_t'(s));
    for (int l = 0; l < LANES; l++) begin
      out_list[l] = out_rdata[l][OUT_FIFO_W-1-:LIST_W];
      for (int s = 0; s < LISTS; s++) out_pop_hit[l][s] = out_pop[l] && (out_list[l] == list_t'(s));
    end
    // A list only moves to the other stream once nothing is outstanding, so only pops from the
    // stream of its last pick count against it
    out_taken = (out_pop_hit[1] & out_lane_r) | (out_pop_hit[0] & ~out_lane_r);
  end

  always_comb begin
    for (int s = 0; s < LISTS; s++) begin
      o_drained[s] = go_r[s] && !has_r[s] && (out_r[s] == '0) && !a1_hit[s];
      o_done[s] = o_drained[s] && !append_hit[s];
    end
  end

  // Stage 1 of an append and stage 2 of a replay never change the same list in one cycle: an
  // advance means the list still has entries, and a first append means it has none.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_r <= '0;
      has_r <= '0;
      sel_r <= '0;
      head_lane_r <= '0;
      out_lane_r <= '0;
      for (int s = 0; s < LISTS; s++) out_r[s] <= '0;
    end else begin
      for (int s = 0; s < LISTS; s++) begin
        if (i_go[s]) go_r[s] <= 1'b1;
        else if (o_done[s]) go_r[s] <= 1'b0;

        if (a1_hit[s] && a1_first) has_r[s] <= 1'b1;
        else if (s1_hit[s] && s1_last) has_r[s] <= 1'b0;

        if (a1_hit[s] && a1_first) begin
          sel_r[s] <= 1'b1;
          head_lane_r[s] <= a1_lane_r;
        end else if (s2_hit[s] && s2_more_r) begin
          sel_r[s] <= 1'b0;
          head_lane_r[s] <= s2_next.lane;
        end

        out_r[s] <= out_r[s] + out_count_t'(grant[s]) - out_count_t'(out_taken[s]);
        if (grant[s]) out_lane_r[s] <= head_lane_r[s];
      end
    end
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
  // Shadow state for the checks below: which entries are linked or free, the unpicked events of
  // every list, and a serial number per list that every append takes and every replay must
  // present in order
  logic [ENTRIES-1:0] linked_q;
  logic [ENTRIES-1:0] free_q;
  logic [31:0] free_count_q;
  logic [31:0] unpicked_q[LISTS];
  entry_t tail_q[LISTS];
  logic [15:0] append_serial_q[LISTS];
  logic [15:0] replay_serial_q[LISTS];
  logic [15:0] entry_serial_q[ENTRIES];
  logic [15:0] s2_serial_q;
  logic [31:0] listed_total;
  logic [31:0] pending_q[LANES];
  logic [31:0] over[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_q <= '0;
      free_q <= '0;
      free_count_q <= '0;
      for (int s = 0; s < LISTS; s++) begin
        unpicked_q[s] <= '0;
        append_serial_q[s] <= '0;
        replay_serial_q[s] <= '0;
      end
      for (int l = 0; l < LANES; l++) pending_q[l] <= '0;
    end else begin
      if (release_valid) begin
        linked_q[release_entry] <= 1'b0;
        if (!i_append_valid) free_q[release_entry] <= 1'b1;
      end
      if (i_append_valid) begin
        linked_q[alloc_entry] <= 1'b1;
        free_q[alloc_entry] <= 1'b0;
        entry_serial_q[alloc_entry] <= append_serial_q[i_append_list];
        append_serial_q[i_append_list] <= append_serial_q[i_append_list] + 1'b1;
      end
      free_count_q <= free_count_q + 32'(spare_push) - 32'(free_pop);
      for (int s = 0; s < LISTS; s++) begin
        unpicked_q[s] <= unpicked_q[s] + 32'(a1_hit[s]) - 32'(grant[s]);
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
    for (int s = 0; s < LISTS; s++) listed_total += unpicked_q[s];
    for (int l = 0; l < LANES; l++) begin
      over[l] = (int'(used_r[l]) > RESERVE) ? 32'(used_r[l]) - RESERVE : 0;
    end
  end

  // Appends
  a_append_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid |-> o_share_ok[i_append_lane]);
  a_append_new_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid && i_append_new |->
      !has_r[i_append_list] && !go_r[i_append_list] && (out_r[i_append_list] == '0) &&
      !a1_hit[i_append_list]);
  a_append_old_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid && !i_append_new |->
      has_r[i_append_list] || go_r[i_append_list] || (out_r[i_append_list] != '0) ||
      a1_hit[i_append_list]);
  a_append_list_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid |-> (int'(i_append_list) < LISTS));

  // Shares follow the lane counts
  a_shared_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(shared_r) == over[0] + over[1]);
  for (genvar l = 0; l < LANES; l++) begin : g_share_check
    a_share_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_share_ok[l] == ((int'(used_r[l]) < RESERVE) || (int'(shared_r) < SHARED)));
  end

  // Free list and linked lists: no entry is both, the stack pops only free entries, and the link
  // RAM never sees two reads or two writes in one cycle
  a_alloc_not_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid |-> !linked_q[alloc_entry] ||
      (release_valid && (alloc_entry == release_entry)));
  a_release_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid |-> linked_q[release_entry]);
  a_free_not_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_q & linked_q) == '0);
  a_pop_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_pop |-> (free_count_q != 0) && free_q[free_top]);
  a_spare_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> free_q[spare_r]);
  a_push_top_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_push |-> !top_in_ram_r);
  a_link_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(a1_link && spare_push));
  a_link_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s1_valid_r && free_pop));
  a_head_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(a1_first && s2_advance && (a1_list_r == s2_list_r)));
  a_pick_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  // Occupancy counters
  a_store_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(used_r[0]) + 32'(used_r[1]) + 32'(spare_valid_r) + free_count_q + ENTRIES -
      32'(fresh_r) == ENTRIES);
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      free_q
  ) == free_count_q + 32'(spare_valid_r));
  a_lists_match_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      listed_total == 32'(used_r[0]) + 32'(used_r[1]));
  a_linked_match_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      linked_q
  ) == 32'(used_r[0]) + 32'(used_r[1]));
  a_pop_own_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((out_pop_hit[0] & out_lane_r) | (out_pop_hit[1] & ~out_lane_r)) == '0);
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (out_push & out_full) == '0);

  // A list holds a head while it has unpicked events, up to the stage 1 of its last pick, and the
  // tail flag marks its last entry
  for (genvar s = 0; s < LISTS; s++) begin : g_head_check
    a_has_unpicked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (unpicked_q[s] != 0) |-> has_r[s]);
    a_has_only_unpicked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        has_r[s] |-> (unpicked_q[s] != 0) || s1_hit[s]);
    a_tail_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        has_r[s] |-> is_tail_r[tail_q[s]] && linked_q[tail_q[s]]);
  end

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
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rpl_valid[l] |-> go_r[out_list[l]]);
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
