// Cut queue of lane F: an issue window of leaders and a backlog in acceptance
// order. A leader has no older entry of its QP in the queue, so the window holds
// one entry per QP and a QP with a pile of cuts never blocks the others. When a
// window entry issues, the oldest backlog follower of its line becomes a leader
// in the same cycle and takes the freed place at the end of the window, and
// every entry counts the cycles since its predecessor issued, which tells the
// cut path when it may chain on that cut.
module gv_cut_queue
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter int CUT_DEPTH = 16,
    parameter int LOOKAHEAD = 4,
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
    output logic o_late_mark,
    output firings_t o_late_firings,
    input logic i_pop,
    input logic [LOOKAHEAD-1:0] i_pop_pick,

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
  logic [FREE_W-1:0] backlog_count_r;

  // Oldest follower of each window entry's line, from flops
  logic [LOOKAHEAD-1:0][CUT_DEPTH-1:0] follow_hit;
  logic [LOOKAHEAD-1:0][CUT_DEPTH-1:0] follow_sel;
  logic [LOOKAHEAD-1:0][CUT_DEPTH-1:0] follow_below;
  logic [LOOKAHEAD-1:0] follow_any;
  entry_t [LOOKAHEAD-1:0] follow_entry;

  always_comb begin
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      for (int entry = 0; entry < CUT_DEPTH; entry++) begin
        follow_hit[slot][entry] = window_r[slot].valid && backlog_r[entry].valid
            && backlog_r[entry].follower && (backlog_r[entry].line == window_r[slot].line);
      end
      follow_sel[slot] = follow_hit[slot] & ~(follow_hit[slot] - 1'b1);
      follow_below[slot] = follow_sel[slot] - 1'b1;
      follow_any[slot] = |follow_hit[slot];
      follow_entry[slot] = '0;
      for (int entry = 0; entry < CUT_DEPTH; entry++) begin
        if (follow_sel[slot][entry]) follow_entry[slot] = follow_entry[slot] | backlog_r[entry];
      end
    end
  end

  // Oldest backlog leader, from flops
  logic [CUT_DEPTH-1:0] leader;
  logic [CUT_DEPTH-1:0] move_sel;
  logic [CUT_DEPTH-1:0] move_below;
  logic leader_waiting;
  entry_t moved;

  always_comb begin
    for (int entry = 0; entry < CUT_DEPTH; entry++) begin
      leader[entry] = backlog_r[entry].valid && !backlog_r[entry].follower;
    end
    move_sel = leader & ~(leader - 1'b1);
    move_below = move_sel - 1'b1;
    leader_waiting = |leader;
    moved = '0;
    for (int entry = 0; entry < CUT_DEPTH; entry++) begin
      if (move_sel[entry]) moved = moved | backlog_r[entry];
    end
  end

  // Push lookups, from flops and the push line
  logic [LOOKAHEAD-1:0] push_window_hit;
  logic push_backlog_hit;

  always_comb begin
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      push_window_hit[slot] = window_r[slot].valid && (window_r[slot].line == i_push_line);
    end
    push_backlog_hit = 1'b0;
    for (int entry = 0; entry < CUT_DEPTH; entry++) begin
      if (backlog_r[entry].valid && (backlog_r[entry].line == i_push_line)) push_backlog_hit = 1'b1;
    end
  end

  // Issue options: no issue, or an issue from one of the window slots. Every
  // select of the next state is formed for each option from flops and the
  // push, so the late pick only chooses among them through one AND-OR.
  localparam int OPTIONS = LOOKAHEAD + 1;

  logic [OPTIONS-1:0] option;
  logic [LOOKAHEAD:0] at_count;
  logic [CUT_DEPTH:0] at_backlog_count;

  always_comb begin
    option[0] = !i_pop;
    for (int slot = 0; slot < LOOKAHEAD; slot++) option[slot+1] = i_pop && i_pop_pick[slot];
    for (int slot = 0; slot <= LOOKAHEAD; slot++) at_count[slot] = (32'(window_count_r) == slot);
    for (int entry = 0; entry <= CUT_DEPTH; entry++) begin
      at_backlog_count[entry] = (32'(backlog_count_r) == entry);
    end
  end

  // Per option. Release: the oldest follower of the issuing line leads from
  // this cycle and takes the issued entry's place at the end of the window. A
  // backlog leader that waits only while the window is full goes first, and
  // the follower then waits as a leader. Move: the oldest backlog leader
  // enters the window when it has room, counting this cycle's issue, so the
  // window stays full under a steady issue. Push: a follower when its line is
  // queued, which pins the line to its QP. The entry issuing in this cycle no
  // longer counts, and a CNP pushed beside it leads with that issue as its
  // predecessor.
  logic [OPTIONS-1:0] popped_cmd_at;
  logic [OPTIONS-1:0] release_enter_at;
  logic [OPTIONS-1:0] release_stay_at;
  logic [OPTIONS-1:0] move_at;
  logic [OPTIONS-1:0] push_match_at;
  logic [OPTIONS-1:0] push_beside_at;
  logic [OPTIONS-1:0] push_window_at;
  logic [OPTIONS-1:0] push_backlog_at;
  logic [OPTIONS-1:0] first_enter_at;
  logic [OPTIONS-1:0] second_enter_at;
  logic [OPTIONS-1:0] removed_at;
  logic [OPTIONS-1:0][LOOKAHEAD-1:0] shift_at;
  logic [OPTIONS-1:0][LOOKAHEAD-1:0] enter_slot_at;
  logic [OPTIONS-1:0][LOOKAHEAD-1:0] second_slot_at;
  logic [OPTIONS-1:0][CUT_DEPTH-1:0] remove_below_at;
  logic [OPTIONS-1:0][CUT_DEPTH-1:0] release_sel_at;
  logic [OPTIONS-1:0][CUT_DEPTH-1:0] stay_at;
  logic [OPTIONS-1:0][CUT_DEPTH-1:0] insert_at;

  always_comb begin
    for (int opt = 0; opt < OPTIONS; opt++) begin
      logic [LOOKAHEAD-1:0] popped;
      logic release_any;
      logic push_room;
      popped = (opt == 0) ? '0 : LOOKAHEAD'(1) << (opt - 1);
      popped_cmd_at[opt] = 1'b0;
      release_any = 1'b0;
      release_sel_at[opt] = '0;
      remove_below_at[opt] = (leader_waiting && !at_count[LOOKAHEAD]) ? move_below : '1;
      removed_at[opt] = leader_waiting && !at_count[LOOKAHEAD];
      for (int slot = 0; slot < LOOKAHEAD; slot++) begin
        shift_at[opt][slot] = (opt != 0) && (opt - 1 <= slot);
        if (popped[slot]) begin
          popped_cmd_at[opt] = window_r[slot].cmd;
          release_any = follow_any[slot];
          release_sel_at[opt] = follow_sel[slot];
          remove_below_at[opt] = leader_waiting ? move_below
              : follow_any[slot] ? follow_below[slot] : '1;
          removed_at[opt] = leader_waiting || follow_any[slot];
        end
      end
      release_enter_at[opt] = release_any && !leader_waiting;
      release_stay_at[opt] = release_any && leader_waiting;
      move_at[opt] = leader_waiting && (!at_count[LOOKAHEAD] || (opt != 0));

      push_match_at[opt] = push_backlog_hit || |(push_window_hit & ~popped);
      push_beside_at[opt] = |(push_window_hit & popped);
      push_room = !at_count[LOOKAHEAD] || ((opt != 0) && !release_enter_at[opt]);
      push_window_at[opt] = i_push && !push_match_at[opt] && !leader_waiting && push_room;
      push_backlog_at[opt] = i_push && !push_window_at[opt];

      first_enter_at[opt] = move_at[opt] || release_enter_at[opt] || push_window_at[opt];
      second_enter_at[opt] = release_enter_at[opt] && push_window_at[opt];
      for (int slot = 0; slot < LOOKAHEAD; slot++) begin
        enter_slot_at[opt][slot] = first_enter_at[opt]
            && ((opt != 0) ? at_count[slot+1] : at_count[slot]);
        second_slot_at[opt][slot] = second_enter_at[opt] && at_count[slot];
      end
      for (int entry = 0; entry < CUT_DEPTH; entry++) begin
        stay_at[opt][entry] = release_stay_at[opt] && release_sel_at[opt][entry];
        insert_at[opt][entry] = push_backlog_at[opt]
            && (removed_at[opt] ? at_backlog_count[entry+1] : at_backlog_count[entry]);
      end
    end
  end

  // The option taken
  logic popped_cmd;
  logic release_enter;
  logic move;
  logic push_match;
  logic push_beside;
  logic push_window;
  logic push_backlog;
  logic first_enter;
  logic second_enter;
  logic removed;
  logic [LOOKAHEAD-1:0] shift;
  logic [LOOKAHEAD-1:0] enter_slot;
  logic [LOOKAHEAD-1:0] second_slot;
  logic [CUT_DEPTH-1:0] remove_below;
  logic [CUT_DEPTH-1:0] stay;
  logic [CUT_DEPTH-1:0] insert;

  assign popped_cmd = |(option & popped_cmd_at);
  assign release_enter = |(option & release_enter_at);
  assign move = |(option & move_at);
  assign push_match = |(option & push_match_at);
  assign push_beside = |(option & push_beside_at);
  assign push_window = |(option & push_window_at);
  assign push_backlog = |(option & push_backlog_at);
  assign first_enter = |(option & first_enter_at);
  assign second_enter = |(option & second_enter_at);
  assign removed = |(option & removed_at);

  always_comb begin
    shift = '0;
    enter_slot = '0;
    second_slot = '0;
    remove_below = '0;
    stay = '0;
    insert = '0;
    for (int opt = 0; opt < OPTIONS; opt++) begin
      if (option[opt]) begin
        shift = shift | shift_at[opt];
        enter_slot = enter_slot | enter_slot_at[opt];
        second_slot = second_slot | second_slot_at[opt];
        remove_below = remove_below | remove_below_at[opt];
        stay = stay | stay_at[opt];
        insert = insert | insert_at[opt];
      end
    end
  end

  // Push
  entry_t pushed;

  always_comb begin
    pushed = '0;
    pushed.valid = 1'b1;
    pushed.follower = push_match;
    pushed.cmd = is_command(i_push_ev.kind);
    pushed.firings = i_push_firings;
    pushed.since = push_match ? since_t'(SINCE_NONE) : push_beside ? '0 : i_push_since;
    pushed.pred_cut = !push_match && (push_beside ? !popped_cmd : i_push_pred_cut);
    pushed.qpn = i_push_ev.qpn;
    pushed.tick = i_push_ev.stamp.tick;
    pushed.seq = i_push_ev.seq;
    pushed.line = i_push_line;
  end

  // Window next state. At most two entries come in: a released follower and a
  // push behind it, or else one moved leader or one push. Every entry that can
  // land in the window is aged before the selects, so the chain flags do not
  // wait for the pick. An empty slot keeps a since of zero instead of one.
  entry_t [LOOKAHEAD-1:0] window_aged;
  entry_t [LOOKAHEAD-1:0] released_aged;
  entry_t moved_aged;
  entry_t pushed_plain;
  entry_t pushed_beside;
  entry_t pushed_aged;
  entry_t released_taken;
  entry_t entering;

  always_comb begin
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      entry_t lead;
      window_aged[slot] = aged(window_r[slot]);
      lead = follow_entry[slot];
      lead.follower = 1'b0;
      lead.since = '0;
      lead.pred_cut = !window_r[slot].cmd;
      released_aged[slot] = aged(lead);
    end
    moved_aged = aged(moved);

    pushed_plain = pushed;
    pushed_plain.follower = 1'b0;
    pushed_plain.since = i_push_since;
    pushed_plain.pred_cut = i_push_pred_cut;
    pushed_beside = pushed;
    pushed_beside.follower = 1'b0;
    pushed_beside.since = '0;
    pushed_beside.pred_cut = 1'b1;
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      if (push_window_hit[slot] && window_r[slot].cmd) pushed_beside.pred_cut = 1'b0;
    end
    pushed_aged = push_beside ? aged(pushed_beside) : aged(pushed_plain);

    released_taken = '0;
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      if (option[slot+1]) released_taken = released_taken | released_aged[slot];
    end
    entering = '0;
    if (move) entering = entering | moved_aged;
    if (release_enter) entering = entering | released_taken;
    if (push_window && !release_enter) entering = entering | pushed_aged;

    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      window_nxt[slot] = '0;
      if (!shift[slot] && window_r[slot].valid) begin
        window_nxt[slot] = window_nxt[slot] | window_aged[slot];
      end
      if (slot + 1 < LOOKAHEAD) begin
        if (shift[slot] && window_r[slot+1].valid) begin
          window_nxt[slot] = window_nxt[slot] | window_aged[slot+1];
        end
      end
      if (enter_slot[slot]) window_nxt[slot] = window_nxt[slot] | entering;
      if (second_slot[slot]) window_nxt[slot] = window_nxt[slot] | pushed_aged;
    end
  end

  // Backlog next state
  entry_t [CUT_DEPTH-1:0] updated;

  always_comb begin
    updated = backlog_r;
    for (int entry = 0; entry < CUT_DEPTH; entry++) begin
      if (stay[entry]) begin
        updated[entry].follower = 1'b0;
        updated[entry].since = '0;
        updated[entry].pred_cut = !popped_cmd;
      end
    end

    for (int entry = 0; entry < CUT_DEPTH; entry++) begin
      backlog_nxt[entry] = '0;
      if (remove_below[entry] && updated[entry].valid) begin
        backlog_nxt[entry] = backlog_nxt[entry] | updated[entry];
      end
      if (entry + 1 < CUT_DEPTH) begin
        if (!remove_below[entry] && updated[entry+1].valid) begin
          backlog_nxt[entry] = backlog_nxt[entry] | updated[entry+1];
        end
      end
      if (insert[entry]) backlog_nxt[entry] = backlog_nxt[entry] | pushed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
      window_count_r <= '0;
      backlog_r <= '0;
      backlog_count_r <= '0;
    end else begin
      window_r <= window_nxt;
      window_count_r <= window_count_r - WINDOW_W'(i_pop) + WINDOW_W'(first_enter)
          + WINDOW_W'(second_enter);
      for (int entry = 0; entry < CUT_DEPTH; entry++) backlog_r[entry] <= aged(backlog_nxt[entry]);
      backlog_count_r <= backlog_count_r - FREE_W'(removed) + FREE_W'(push_backlog);
    end
  end

  logic unused_arguments;
  assign unused_arguments = ^i_push_ev.arg;

  // Every push may land in the backlog, so only its room is credited
  assign o_free = FREE_W'(CUT_DEPTH) - backlog_count_r;

  // The entry in its last cycle to chain is the follower of the op now in
  // gv_rp_cut's multiply stage. That op is marked for it in this cycle, from
  // the window flops and before the pick, whether or not the entry issues.
  always_comb begin
    o_late_mark = 1'b0;
    o_late_firings = '0;
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      if (window_r[slot].valid && window_r[slot].last) begin
        o_late_mark = 1'b1;
        o_late_firings = o_late_firings | window_r[slot].firings;
      end
    end
  end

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_backlog |-> removed || !at_backlog_count[CUT_DEPTH])
  else $error("cut backlog overflow");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop |-> $onehot(i_pop_pick) && |(i_pop_pick & o_window_valid));

  // A backlog leader waits only behind a full window, so it never competes
  // with a released follower for room
  a_removal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) removed == (move || release_enter));

  a_leader_waits_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leader_waiting |-> at_count[LOOKAHEAD]);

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

  // Every follower has an older entry of its line queued
  for (genvar slot = 0; slot < CUT_DEPTH; slot++) begin : g_follower_check
    logic ahead;
    always_comb begin
      ahead = 1'b0;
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
