// Entry allocation and lane shares of the ordering queue. We hand out the entry that the replay
// releases in the same cycle, then a one-cycle spare, then fresh entries after reset, then the top
// of a free stack that is threaded through the queue's link RAM. The entries in use are counted
// per lane and in the shared part, and the two share flags are registered.
module gv_order_alloc #(
    parameter  int ENTRIES = 256,
    parameter  int RESERVE = 64,
    localparam int ENTRY_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Append and release
    input logic               i_append_valid,
    input logic               i_append_lane,
    input logic               i_release_valid,
    input logic               i_release_lane,
    input logic [ENTRY_W-1:0] i_release_entry,

    // Free stack in the link RAM
    input  logic [ENTRY_W-1:0] i_link_entry,
    output logic               o_push,
    output logic [ENTRY_W-1:0] o_push_entry,
    output logic [ENTRY_W-1:0] o_free_top,
    output logic               o_pop,

    output logic [ENTRY_W-1:0] o_alloc_entry,
    output logic [        1:0] o_share_ok,
    output logic               o_unused
);

  localparam int LANES = 2;
  localparam int SHARED = ENTRIES - 2 * RESERVE;
  localparam int FRESH_W = $clog2(ENTRIES + 1);
  localparam int USED_W = $clog2(ENTRIES - RESERVE + 1);
  localparam int SHARED_W = $clog2(SHARED + 2);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [USED_W-1:0] used_t;
  typedef logic [SHARED_W-1:0] shared_t;

  // Share counters. A lane never holds more than its reserve and the shared part.
  used_t used_r[LANES];
  shared_t shared_r;
  logic [LANES-1:0] below_r;
  logic room_r;

  // Free stack and the spare in front of it
  logic [FRESH_W-1:0] fresh_r;
  entry_t free_top_r;
  logic top_in_ram_r;
  logic spare_valid_r;
  entry_t spare_r;

  logic [LANES-1:0] grow;
  logic [LANES-1:0] shrink;
  logic [LANES-1:0] shared_grow;
  logic [LANES-1:0] shared_shrink;
  logic signed [2:0] shared_delta;
  entry_t free_top;
  logic fresh_left;
  logic spare_take;

  // Shares
  assign o_share_ok = below_r | {LANES{room_r}};
  assign o_unused   = (used_r[0] == '0) && (used_r[1] == '0);

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      grow[l] = i_append_valid && (i_append_lane == 1'(l)) &&
          !(i_release_valid && (i_release_lane == 1'(l)));
      shrink[l] = i_release_valid && (i_release_lane == 1'(l)) &&
          !(i_append_valid && (i_append_lane == 1'(l)));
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
        used_r[l] <= used_r[l] + used_t'(grow[l]) - used_t'(shrink[l]);
        if (grow[l]) below_r[l] <= (int'(used_r[l]) < RESERVE - 1);
        else if (shrink[l]) below_r[l] <= (int'(used_r[l]) <= RESERVE);
      end
      shared_r <= shared_r + shared_t'(shared_delta);
      case (shared_delta)
        3'sd2:   room_r <= (int'(shared_r) < SHARED - 2);
        3'sd1:   room_r <= (int'(shared_r) < SHARED - 1);
        -3'sd1:  room_r <= (int'(shared_r) < SHARED + 1);
        -3'sd2:  room_r <= (int'(shared_r) < SHARED + 2);
        default: room_r <= (int'(shared_r) < SHARED);
      endcase
    end
  end

  // Allocation order
  assign free_top   = top_in_ram_r ? i_link_entry : free_top_r;
  assign fresh_left = (fresh_r != FRESH_W'(ENTRIES));

  always_comb begin
    if (i_release_valid) o_alloc_entry = i_release_entry;
    else if (spare_valid_r) o_alloc_entry = spare_r;
    else if (fresh_left) o_alloc_entry = entry_t'(fresh_r);
    else o_alloc_entry = free_top;
  end

  assign spare_take = i_append_valid && !i_release_valid;
  assign o_push = spare_valid_r && !spare_take;
  assign o_pop = spare_take && !spare_valid_r && !fresh_left;
  assign o_push_entry = spare_r;
  assign o_free_top = free_top;

  // A released entry waits one cycle as the spare. That cycle never has a link write from append
  // stage 1, because the release found no append to take it, so the push has the write port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
      spare_valid_r <= 1'b0;
      top_in_ram_r <= 1'b0;
    end else begin
      if (spare_take && !spare_valid_r && fresh_left) fresh_r <= fresh_r + 1'b1;
      spare_valid_r <= i_release_valid && !i_append_valid;
      top_in_ram_r  <= o_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_release_valid && !i_append_valid) spare_r <= i_release_entry;
    if (!o_pop) free_top_r <= o_push ? spare_r : free_top;
  end

`ifndef SYNTHESIS
  // Shadow state: which entries are linked into a list or free
  logic [ENTRIES-1:0] linked_q;
  logic [ENTRIES-1:0] free_q;
  logic [31:0] free_count_q;
  logic [31:0] over[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_q <= '0;
      free_q <= '0;
      free_count_q <= '0;
    end else begin
      if (i_release_valid) begin
        linked_q[i_release_entry] <= 1'b0;
        if (!i_append_valid) free_q[i_release_entry] <= 1'b1;
      end
      if (i_append_valid) begin
        linked_q[o_alloc_entry] <= 1'b1;
        free_q[o_alloc_entry]   <= 1'b0;
      end
      free_count_q <= free_count_q + 32'(o_push) - 32'(o_pop);
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      over[l] = (int'(used_r[l]) > RESERVE) ? 32'(used_r[l]) - RESERVE : 0;
    end
  end

  // Shares follow the lane counts, and no lane holds more than its reserve and the shared part
  a_shared_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(shared_r) == over[0] + over[1]);
  for (genvar l = 0; l < LANES; l++) begin : g_share_check
    a_share_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_share_ok[l] == ((int'(used_r[l]) < RESERVE) || (int'(shared_r) < SHARED)));
    a_used_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(used_r[l]) <= ENTRIES - RESERVE);
  end

  // No entry is both free and linked, and the stack pops only free entries
  a_alloc_not_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid |-> !linked_q[o_alloc_entry] ||
      (i_release_valid && (o_alloc_entry == i_release_entry)));
  a_release_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> linked_q[i_release_entry]);
  a_free_not_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_q & linked_q) == '0);
  a_pop_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop |-> (free_count_q != 0) && free_q[free_top]);
  a_spare_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> free_q[spare_r]);
  a_push_top_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push |-> !top_in_ram_r);

  // The counts of used, spare, stacked and fresh entries add up to the store
  a_store_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(used_r[0]) + 32'(used_r[1]) + 32'(spare_valid_r) + free_count_q + ENTRIES -
      32'(fresh_r) == ENTRIES);
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      free_q
  ) == free_count_q + 32'(spare_valid_r));
  a_linked_match_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      linked_q
  ) == 32'(used_r[0]) + 32'(used_r[1]));
`endif

endmodule
