// Cut queue of lane F: an issue window of leaders and a backlog in acceptance
// order. A leader has no older entry of its QP in the queue, so the window holds
// one entry per QP and a QP with a pile of cuts never blocks the others. A
// backlog follower becomes a leader in the cycle after its QP's window entry
// issues, and the oldest backlog leader moves into the window whenever it has room.
// Every entry counts the cycles since its predecessor issued, which tells the
// cut path when it may chain on that cut.
module gv_cut_queue
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter int CUT_DEPTH = 16,
    parameter int LOOKAHEAD = 4,
    localparam int PICK_W = $clog2(LOOKAHEAD),
    localparam int FREE_W = $clog2(CUT_DEPTH + 1),
    localparam int WINDOW_W = $clog2(LOOKAHEAD + 1),
    localparam int VIEWS = LOOKAHEAD + CUT_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // From lane F
    input  logic                  i_push,
    input  fev_t                  i_push_ev,
    input  line_t                 i_push_line,
    input  firings_t              i_push_firings,
    input  since_t                i_push_since,
    input  logic                  i_push_pred_cut,
    output logic     [FREE_W-1:0] o_free,

    // Window
    output logic [LOOKAHEAD-1:0] o_window_valid,
    output logic [LOOKAHEAD-1:0] o_window_cmd,
    output qpn_t [LOOKAHEAD-1:0] o_window_qpn,
    output tick_t [LOOKAHEAD-1:0] o_window_tick,
    output seq_t [LOOKAHEAD-1:0] o_window_seq,
    output line_t [LOOKAHEAD-1:0] o_window_line,
    output logic [LOOKAHEAD-1:0] o_window_chain,
    output logic [LOOKAHEAD-1:0] o_window_last,
    output since_t [LOOKAHEAD-1:0] o_window_since,
    output logic [LOOKAHEAD-1:0] o_window_take,
    output firings_t [LOOKAHEAD-1:0] o_window_firings,
    input logic i_pop,
    input logic [PICK_W-1:0] i_pop_slot,

    // Views of every queued entry
    output cut_view_t  [VIEWS-1:0] o_cut_views,
    output line_view_t [VIEWS-1:0] o_queue_line_views
);

  // A command's arguments and full stamp wait in gv_cut_path, so an entry
  // keeps only what issue and the order checks need
  typedef struct packed {
    logic     valid;
    logic     follower;
    logic     cmd;
    qpn_t     qpn;
    tick_t    tick;
    seq_t     seq;
    line_t    line;
    firings_t firings;
    since_t   since;
    logic     pred_cut;
    logic     chain;
    logic     last;
    logic     take_result;
  } entry_t;

  // One cycle later: the distance to the predecessor grows, and with it the chain flags
  function automatic entry_t aged(entry_t entry);
    entry_t result;
    result = entry;
    if (entry.since != since_t'(SINCE_NONE)) result.since = entry.since + 1'b1;
    result.chain = entry.valid && !entry.cmd && entry.pred_cut
        && (entry.firings <= firings_t'(CHAIN_FIRINGS_MAX))
        && (result.since >= since_t'(chain_distance_min(entry.firings))) &&
        (result.since <= since_t'(CHAIN_DISTANCE_MAX));
    result.last = result.chain && (result.since == since_t'(CHAIN_DISTANCE_MAX));
    result.take_result = entry.valid && !entry.cmd && entry.pred_cut
        && (result.since == since_t'(FORWARD_DISTANCE));
    return result;
  endfunction

  function automatic logic is_command(fev_kind_e kind);
    return (kind != FEV_CE) && (kind != FEV_CNP);
  endfunction

  function automatic key_t entry_key(logic cmd, seq_t seq);
    key_t key;
    key.seq  = seq;
    key.rank = cmd ? RANK_CMD : RANK_RX;
    return key;
  endfunction

  function automatic cut_view_t cut_view(logic valid, line_t line, logic cmd, seq_t seq);
    cut_view_t view;
    view.valid = valid;
    view.line  = line;
    view.key   = entry_key(cmd, seq);
    return view;
  endfunction

  entry_t [LOOKAHEAD-1:0] window_r;
  entry_t [LOOKAHEAD-1:0] window_nxt;
  logic [WINDOW_W-1:0] window_count_r;
  entry_t [CUT_DEPTH-1:0] backlog_r;
  entry_t [CUT_DEPTH-1:0] backlog_nxt;
  entry_t [CUT_DEPTH-1:0] released;
  logic [FREE_W-1:0] backlog_count_r;
  logic issued_valid_r;
  logic issued_cut_r;
  line_t issued_line_r;

  // Release: the oldest follower of the line issued last cycle
  logic [CUT_DEPTH-1:0] release_hit;
  logic [CUT_DEPTH-1:0] release_sel;

  always_comb begin
    for (int slot = 0; slot < CUT_DEPTH; slot++) begin
      release_hit[slot] = issued_valid_r && backlog_r[slot].valid && backlog_r[slot].follower
          && (backlog_r[slot].line == issued_line_r);
    end
    release_sel = release_hit & ~(release_hit - 1'b1);
  end

  // Move: the oldest backlog leader enters the window when it has room,
  // counting this cycle's issue, so the window stays full under a steady issue
  logic [CUT_DEPTH-1:0] leader;
  logic [CUT_DEPTH-1:0] move_sel;
  logic [CUT_DEPTH-1:0] move_below;
  logic leader_waiting;
  logic window_room;
  logic move;
  entry_t moved;

  always_comb begin
    for (int slot = 0; slot < CUT_DEPTH; slot++) begin
      leader[slot] = backlog_r[slot].valid && (!backlog_r[slot].follower || release_sel[slot]);
    end
    move_sel = leader & ~(leader - 1'b1);
    move_below = move_sel - 1'b1;
    leader_waiting = |leader;
    window_room = (window_count_r < WINDOW_W'(LOOKAHEAD)) || i_pop;
    move = leader_waiting && window_room;
    moved = '0;
    for (int slot = 0; slot < CUT_DEPTH; slot++) begin
      if (move_sel[slot]) moved = moved | released[slot];
    end
    moved.follower = 1'b0;
  end

  // Push: a follower when its line is queued, which pins the line to its QP
  logic   push_match;
  logic   push_window;
  logic   push_backlog;
  entry_t pushed;

  always_comb begin
    push_match = 1'b0;
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      if (window_r[slot].valid && (window_r[slot].line == i_push_line)) push_match = 1'b1;
    end
    for (int slot = 0; slot < CUT_DEPTH; slot++) begin
      if (backlog_r[slot].valid && (backlog_r[slot].line == i_push_line)) push_match = 1'b1;
    end
    push_window = i_push && !push_match && !leader_waiting && window_room;
    push_backlog = i_push && !push_window;

    pushed = '0;
    pushed.valid = 1'b1;
    pushed.follower = push_match;
    pushed.cmd = is_command(i_push_ev.kind);
    pushed.firings = i_push_firings;
    pushed.since = push_match ? since_t'(SINCE_NONE) : i_push_since;
    pushed.pred_cut = i_push_pred_cut && !push_match;
    pushed.qpn = i_push_ev.qpn;
    pushed.tick = i_push_ev.stamp.tick;
    pushed.seq = i_push_ev.seq;
    pushed.line = i_push_line;
  end

  // Window next state
  logic [WINDOW_W-1:0] window_tail;

  assign window_tail = window_count_r - WINDOW_W'(i_pop);

  always_comb begin
    window_nxt = window_r;
    if (i_pop) begin
      for (int slot = 0; slot < LOOKAHEAD - 1; slot++) begin
        if (slot >= int'(i_pop_slot)) window_nxt[slot] = window_r[slot+1];
      end
      window_nxt[LOOKAHEAD-1] = '0;
    end
    if (move) begin
      window_nxt[window_tail[PICK_W-1:0]] = moved;
    end else if (push_window) begin
      window_nxt[window_tail[PICK_W-1:0]] = pushed;
    end
  end

  // Backlog next state
  logic [FREE_W-1:0] backlog_tail;

  assign backlog_tail = backlog_count_r - FREE_W'(move);

  always_comb begin
    released = backlog_r;
    for (int slot = 0; slot < CUT_DEPTH; slot++) begin
      if (release_sel[slot]) begin
        released[slot].follower = 1'b0;
        released[slot].since = since_t'(1);
        released[slot].pred_cut = issued_cut_r;
      end
    end
    backlog_nxt = released;
    if (move) begin
      for (int slot = 0; slot < CUT_DEPTH - 1; slot++) begin
        if (!move_below[slot]) backlog_nxt[slot] = released[slot+1];
      end
      backlog_nxt[CUT_DEPTH-1] = '0;
    end
    if (push_backlog) backlog_nxt[backlog_tail] = pushed;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
      window_count_r <= '0;
      backlog_r <= '0;
      backlog_count_r <= '0;
      issued_valid_r <= 1'b0;
      issued_cut_r <= 1'b0;
      issued_line_r <= '0;
    end else begin
      for (int slot = 0; slot < LOOKAHEAD; slot++) window_r[slot] <= aged(window_nxt[slot]);
      window_count_r <= window_tail + WINDOW_W'(move || push_window);
      for (int slot = 0; slot < CUT_DEPTH; slot++) backlog_r[slot] <= aged(backlog_nxt[slot]);
      backlog_count_r <= backlog_tail + FREE_W'(push_backlog);
      issued_valid_r <= i_pop;
      issued_cut_r <= !window_r[i_pop_slot].cmd;
      issued_line_r <= window_r[i_pop_slot].line;
    end
  end

  logic unused_arguments;
  assign unused_arguments = ^i_push_ev.arg;

  // Every push may land in the backlog, so only its room is credited
  assign o_free = FREE_W'(CUT_DEPTH) - backlog_count_r;

  // Window and views
  always_comb begin
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      o_window_valid[slot] = window_r[slot].valid;
      o_window_cmd[slot] = window_r[slot].cmd;
      o_window_qpn[slot] = window_r[slot].qpn;
      o_window_tick[slot] = window_r[slot].tick;
      o_window_seq[slot] = window_r[slot].seq;
      o_window_line[slot] = window_r[slot].line;
      o_window_chain[slot] = window_r[slot].valid && window_r[slot].chain;
      o_window_last[slot] = window_r[slot].valid && window_r[slot].last;
      o_window_since[slot] = window_r[slot].since;
      o_window_take[slot] = window_r[slot].valid && window_r[slot].take_result;
      o_window_firings[slot] = window_r[slot].firings;
    end
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      o_cut_views[slot] = cut_view(window_r[slot].valid, window_r[slot].line, window_r[slot].cmd,
                                   window_r[slot].seq);
      o_queue_line_views[slot] =
          line_view(window_r[slot].valid, window_r[slot].line, 1'b1, window_r[slot].cmd);
    end
    for (int slot = 0; slot < CUT_DEPTH; slot++) begin
      o_cut_views[LOOKAHEAD+slot] = cut_view(backlog_r[slot].valid, backlog_r[slot].line,
                                             backlog_r[slot].cmd, backlog_r[slot].seq);
      o_queue_line_views[LOOKAHEAD+slot] =
          line_view(backlog_r[slot].valid, backlog_r[slot].line, 1'b1, backlog_r[slot].cmd);
    end
  end

`ifndef SYNTHESIS
  logic [FREE_W:0] total_r;
  logic [FREE_W:0] valid_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) total_r <= '0;
    else total_r <= total_r + (FREE_W + 1)'(i_push) - (FREE_W + 1)'(i_pop);
  end

  always_comb begin
    valid_count = '0;
    for (int slot = 0; slot < LOOKAHEAD; slot++) valid_count += (FREE_W + 1)'(window_r[slot].valid);
    for (int slot = 0; slot < CUT_DEPTH; slot++)
    valid_count += (FREE_W + 1)'(backlog_r[slot].valid);
  end

  // Nothing lost or duplicated: the entries held are the pushes less the issues
  a_queue_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_count == total_r)
  else $error("cut queue holds %0d entries after %0d net pushes", valid_count, total_r);

  a_window_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(window_count_r) <= LOOKAHEAD && (window_count_r == '0 || window_r[window_count_r-1].valid));

  a_backlog_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_backlog |-> backlog_tail < FREE_W'(CUT_DEPTH))
  else $error("cut backlog overflow");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> window_r[i_pop_slot].valid);

  // The window holds leaders of different QPs, and no backlog entry of a
  // window entry's line is older than it
  for (genvar first = 0; first < LOOKAHEAD; first++) begin : g_window_check
    for (genvar second = first + 1; second < LOOKAHEAD; second++) begin : g_pair
      a_window_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          window_r[first].valid && window_r[second].valid |->
          window_r[first].line != window_r[second].line);
    end
    for (genvar slot = 0; slot < CUT_DEPTH; slot++) begin : g_backlog
      a_window_leads :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          window_r[first].valid && backlog_r[slot].valid
          && (backlog_r[slot].line == window_r[first].line) |->
          backlog_r[slot].follower && key_older(
          entry_key(
              window_r[first].cmd, window_r[first].seq
          ),
          entry_key(
              backlog_r[slot].cmd, backlog_r[slot].seq)
      ))
      else $error("cut of line %0h queued ahead of its window entry", window_r[first].line);
    end
  end

  // Every follower has an older entry of its line queued, or the one issued
  // in the last cycle
  for (genvar slot = 0; slot < CUT_DEPTH; slot++) begin : g_follower_check
    logic ahead;
    always_comb begin
      ahead = issued_valid_r && (issued_line_r == backlog_r[slot].line);
      for (int other = 0; other < LOOKAHEAD; other++) begin
        if (window_r[other].valid && (window_r[other].line == backlog_r[slot].line)) ahead = 1'b1;
      end
      for (int other = 0; other < slot; other++) begin
        if (backlog_r[other].valid && (backlog_r[other].line == backlog_r[slot].line)) ahead = 1'b1;
      end
    end
    a_follower_led :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        backlog_r[slot].valid && backlog_r[slot].follower |-> ahead)
    else $error("cut follower of line %0h without a leader", backlog_r[slot].line);

    a_backlog_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        backlog_r[slot].valid == (32'(backlog_count_r) > slot));
  end
`endif

endmodule
