// Lane F front: takes one receive event, command or replay per cycle, looks
// its QPN up, reads the NP line and decides CE and CNP events in a one-cycle
// read-decide-write loop closed by forwarding. Handled CNPs and commands
// continue into the cut path. Nothing stalls past the compare stage, which
// waits only while a fill is about to evict the event's line.
module gv_lane_f
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter int CUT_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Gating from the wrapper
    input logic i_block,
    input logic i_fill_block,
    input logic i_order_hold,
    input logic i_rx_clear,
    input logic i_cmd_clear,

    // Receive events, commands and replays
    input  logic i_rx_ev_valid,
    output logic o_rx_ev_ready,
    input  fev_t i_rx_ev,
    input  logic i_cmd_ev_valid,
    output logic o_cmd_ev_ready,
    input  fev_t i_cmd_ev,
    output logic o_rx_hold,
    input  logic i_rpl_valid,
    output logic o_rpl_ready,
    input  fev_t i_rpl_ev,

    // Tag lookup and pending CAM
    output logic  o_look_en,
    output qpn_t  o_look_qpn,
    input  logic  i_hit,
    input  line_t i_line,
    output qpn_t  o_cam_qpn,
    input  logic  i_cam_hit,

    // Park
    input  logic        i_must_park,
    input  logic        i_victim_wait,
    input  logic  [2:0] i_park_free,
    output logic        o_park_push,
    output park_t       o_park,

    // NP array
    output logic      o_np_re,
    output line_t     o_np_line,
    input  np_entry_t i_np_data,
    input  np_write_t i_np_last,
    input  np_write_t i_np_fill_entry,
    input  np_write_t i_np_sweep_entry,
    output np_write_t o_np_write,

    // CNP requests
    output logic o_cnp_push,
    output qpn_t o_cnp_qpn,
    input  logic i_cnp_full,

    // Cut path
    input  logic      [$clog2(CUT_DEPTH+1)-1:0] i_cut_free,
    output logic                                o_cut_push,
    output fev_t                                o_cut_ev,
    output line_t                               o_cut_line,
    output np_entry_t                           o_cut_np,
    input  logic                                i_cmd_done,

    // Views for the order checks
    output logic              o_compare_busy,
    output order_view_t       o_compare_view,
    output order_view_t [2:0] o_issue_views,
    output order_view_t [2:0] o_ce_views,
    output line_view_t  [1:0] o_line_views,

    // Events entering the lane and leaving its order checks
    output logic o_enter_valid,
    output seq_t o_enter_seq,
    output logic o_leave_valid,
    output seq_t o_leave_seq,

    output cnt_ev_t o_cnt
);

  typedef struct packed {
    logic  valid;
    logic  replay;
    fev_t  ev;
    line_t line;
  } stage_t;

  localparam int FREE_W = $clog2(CUT_DEPTH + 1);

  stage_t compare_r;
  stage_t read_r;
  stage_t decide_r;
  stage_t incoming;
  logic   compare_valid_r;
  logic   read_valid_r;
  logic   decide_valid_r;
  logic   cmd_block_r;
  logic   rx_hold_r;
  logic   cmd_parked_r;

  function automatic logic uses_cut(fev_kind_e kind);
    return kind != FEV_CE;
  endfunction

  function automatic logic is_command(fev_kind_e kind);
    return (kind != FEV_CE) && (kind != FEV_CNP);
  endfunction

  // Compare stage decision
  logic compare_hold;
  logic compare_park;
  logic compare_pass;
  logic need_park;

  assign need_park = !i_hit || i_cam_hit || i_must_park;

  always_comb begin
    compare_hold = 1'b0;
    compare_park = 1'b0;
    compare_pass = 1'b0;
    if (compare_valid_r) begin
      if (compare_r.replay) begin
        compare_pass = 1'b1;
      end else if (i_victim_wait) begin
        compare_hold = 1'b1;
      end else if (need_park) begin
        compare_park = 1'b1;
      end else begin
        compare_pass = 1'b1;
      end
    end
  end

  // Input selection: replays first, then commands unless the receive head
  // belongs to the same QP (it is older, so it goes first)
  logic can_take;
  logic cut_room;
  logic rx_room;
  logic park_room;
  logic new_ok;
  logic replay_ok;
  logic [FREE_W-1:0] stages_busy;

  // Only CNPs and commands take cut queue entries, so a CE is never held for
  // room. Counting every CNP ahead of the decision is conservative because
  // some of them will be ignored.
  assign stages_busy = FREE_W'(compare_valid_r && uses_cut(
      compare_r.ev.kind
  )) + FREE_W'(read_valid_r && uses_cut(
      read_r.ev.kind
  )) + FREE_W'(decide_valid_r && uses_cut(
      decide_r.ev.kind
  ));
  assign cut_room = (i_cut_free > stages_busy);
  assign rx_room = cut_room || !uses_cut(i_rx_ev.kind);
  assign can_take = !compare_valid_r || !compare_hold;
  assign park_room = (i_park_free >= 3'd2);
  // Receive events are not held for a starving fill: lane F holds a line for
  // three cycles only, and a lane T wait on a held receive event would keep
  // the light slot, and with it the fill, from moving.
  assign new_ok = !i_block && can_take && !cmd_block_r && park_room;
  assign replay_ok = !i_block && can_take && (cut_room || !uses_cut(
      i_rpl_ev.kind
  )) && (!cmd_block_r || cmd_parked_r);
  // A command is stamped when it is taken, so it waits until the intake has
  // handed over every receive event it holds; those are older. It also waits
  // a cycle after raising the intake hold, because the receive port's ready
  // is a register and may still take an event in the cycle of the raise.
  assign o_rx_hold = i_cmd_ev_valid || cmd_block_r;
  assign o_rpl_ready = replay_ok;
  assign o_cmd_ev_ready = new_ok && cut_room && !i_fill_block && !i_rpl_valid && !i_rx_ev_valid
      && rx_hold_r && !i_order_hold && i_cmd_clear;
  assign o_rx_ev_ready = new_ok && rx_room && !i_rpl_valid && i_rx_clear;

  always_comb begin
    incoming = '0;
    if (i_rpl_valid && o_rpl_ready) begin
      incoming.valid = 1'b1;
      incoming.replay = 1'b1;
      incoming.ev = i_rpl_ev;
    end else if (i_cmd_ev_valid && o_cmd_ev_ready) begin
      incoming.valid = 1'b1;
      incoming.ev = i_cmd_ev;
    end else if (i_rx_ev_valid && o_rx_ev_ready) begin
      incoming.valid = 1'b1;
      incoming.ev = i_rx_ev;
    end
  end

  // Tag read for the event that sits in the compare stage next cycle
  assign o_look_en  = compare_hold || incoming.valid;
  assign o_look_qpn = compare_hold ? compare_r.ev.qpn : incoming.ev.qpn;
  assign o_cam_qpn  = compare_r.ev.qpn;

  // Park record
  always_comb begin
    o_park = '0;
    o_park.lane = 1'b0;
    o_park.resident = i_hit;
    o_park.sweep = 1'b0;
    o_park.qpn = compare_r.ev.qpn;
    o_park.key = fev_key(compare_r.ev.kind, compare_r.ev.seq);
    o_park.ev = PARK_W'(compare_r.ev);
  end

  assign o_park_push = compare_park;

  // Pipeline registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_valid_r <= 1'b0;
      read_valid_r <= 1'b0;
      decide_valid_r <= 1'b0;
      cmd_block_r <= 1'b0;
      cmd_parked_r <= 1'b0;
      rx_hold_r <= 1'b0;
    end else begin
      rx_hold_r <= o_rx_hold;
      if (!compare_hold) compare_valid_r <= incoming.valid;
      read_valid_r   <= compare_pass;
      decide_valid_r <= read_valid_r;

      if (incoming.valid && !incoming.replay && is_command(incoming.ev.kind)) begin
        cmd_block_r <= 1'b1;
      end else if (i_cmd_done) begin
        cmd_block_r <= 1'b0;
      end
      if (compare_park && is_command(compare_r.ev.kind)) begin
        cmd_parked_r <= 1'b1;
      end else if (incoming.valid && incoming.replay && is_command(incoming.ev.kind)) begin
        cmd_parked_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!compare_hold) compare_r <= incoming;
    read_r <= compare_r;
    read_r.line <= i_line;
    decide_r <= read_r;
  end

  // NP read
  assign o_np_re   = read_valid_r;
  assign o_np_line = read_r.line;

  // Decide
  np_entry_t entry;
  np_entry_t entry_nxt;
  tick_t now;
  logic ce;
  logic cnp;
  logic wants_cnp;
  logic holdoff;

  assign entry = np_forward(i_np_data, decide_r.line, i_np_last, i_np_fill_entry, i_np_sweep_entry);
  assign now = decide_r.ev.stamp.tick;
  assign ce = decide_valid_r && (decide_r.ev.kind == FEV_CE);
  assign cnp = decide_valid_r && (decide_r.ev.kind == FEV_CNP);
  assign wants_cnp = np_wants_cnp(entry.line.np, now, i_cfg.np_interval);
  assign holdoff = in_holdoff(entry.line.hold, now, i_cfg.holdoff);

  always_comb begin
    o_cnt = '0;
    o_cnp_push = 1'b0;
    o_cut_push = 1'b0;
    o_np_write = '0;
    o_np_write.line = decide_r.line;
    entry_nxt = entry;

    // CE: request a CNP unless one went out within the interval
    if (ce) begin
      if (!entry.qp_valid) begin
        o_cnt.ce_supp_invalid = 1'b1;
      end else if (!wants_cnp) begin
        o_cnt.ce_supp_interval = 1'b1;
      end else if (i_cnp_full) begin
        o_cnt.ce_supp_full = 1'b1;
      end else begin
        o_cnp_push = 1'b1;
        entry_nxt.line.np.t_last_cnp = now;
        entry_nxt.line.np.np_stale = 1'b0;
        o_np_write.valid = 1'b1;
      end
    end

    // CNP: the hold copy records the cut at once, so the next CNP sees it
    if (cnp) begin
      if (!entry.qp_valid) begin
        o_cnt.cnp_ign_invalid = 1'b1;
      end else if (holdoff) begin
        o_cnt.cnp_ign_holdoff = 1'b1;
      end else begin
        o_cnt.cnp_handled = 1'b1;
        entry_nxt.line.hold.t_cut = now;
        entry_nxt.line.hold.cut_live = 1'b1;
        o_np_write.valid = 1'b1;
        o_cut_push = 1'b1;
      end
    end

    if (decide_valid_r && is_command(decide_r.ev.kind)) o_cut_push = 1'b1;

    o_np_write.entry = entry_nxt;

    // Lookup outcome of new events
    o_cnt.cache_hit  = compare_pass && !compare_r.replay;
    o_cnt.cache_miss = compare_park;
  end

  assign o_cnp_qpn = decide_r.ev.qpn;
  assign o_cut_ev = decide_r.ev;
  assign o_cut_line = decide_r.line;
  assign o_cut_np = entry;

  // Order counts: a new event enters at its take, and leaves at the decision
  // unless it goes on to the cut queue
  assign o_enter_valid = incoming.valid && !incoming.replay;
  assign o_enter_seq = incoming.ev.seq;
  assign o_leave_valid = decide_valid_r && !o_cut_push;
  assign o_leave_seq = decide_r.ev.seq;

  // Views
  assign o_compare_busy = compare_valid_r;

  always_comb begin
    o_compare_view.valid = compare_valid_r && !compare_r.replay;
    o_compare_view.qpn = compare_r.ev.qpn;
    o_compare_view.key = fev_key(compare_r.ev.kind, compare_r.ev.seq);
    o_issue_views[0].valid = compare_valid_r && (compare_r.ev.kind != FEV_CE);
    o_issue_views[0].qpn = compare_r.ev.qpn;
    o_issue_views[0].key = fev_key(compare_r.ev.kind, compare_r.ev.seq);
    o_issue_views[1].valid = read_valid_r && (read_r.ev.kind != FEV_CE);
    o_issue_views[1].qpn = read_r.ev.qpn;
    o_issue_views[1].key = fev_key(read_r.ev.kind, read_r.ev.seq);
    o_issue_views[2].valid = decide_valid_r && (decide_r.ev.kind != FEV_CE);
    o_issue_views[2].qpn = decide_r.ev.qpn;
    o_issue_views[2].key = fev_key(decide_r.ev.kind, decide_r.ev.seq);
    for (int view = 0; view < 3; view++) begin
      o_ce_views[view] = o_issue_views[view];
    end
    o_ce_views[0].valid = compare_valid_r && (compare_r.ev.kind == FEV_CE);
    o_ce_views[1].valid = read_valid_r && (read_r.ev.kind == FEV_CE);
    o_ce_views[2].valid = decide_valid_r && (decide_r.ev.kind == FEV_CE);
    o_line_views[0] = line_view(read_valid_r, read_r.line, 1'b0, 1'b0);
    o_line_views[1] = line_view(decide_valid_r, decide_r.line, 1'b0, 1'b0);
  end

  // Fields carried for the views only
  logic unused_fields;
  assign unused_fields = ^{i_cfg, decide_r.valid, decide_r.replay, read_r.valid};

`ifndef SYNTHESIS
  // Replays come back to a resident line
  a_replay_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compare_valid_r && compare_r.replay |-> i_hit)
  else $error("lane F replay of QPN %0h missed", compare_r.ev.qpn);

  a_cut_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cut_push |-> i_cut_free != '0)
  else $error("cut queue overflow");

  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) compare_park |-> i_park_free != '0);

  a_cnp_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cnp_push |-> !i_cnp_full);

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_rx_ev_valid, i_cmd_ev_valid, i_rpl_valid}
  ));

  // Commands arrive in range and one at a time
  a_cmd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_ev_valid && o_cmd_ev_ready |-> {1'b0, i_cmd_ev.qpn} < i_cfg.qp_count);

  a_rx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_ev_valid && !o_rx_ev_ready |=> i_rx_ev_valid && $stable(
      i_rx_ev
  ));

  // Replays are never refused for park space, only while the slot holds, the
  // cut queue is short or an unparked command runs
  a_replay_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rpl_valid && !o_rpl_ready |-> i_block || compare_hold
      || (uses_cut(
      i_rpl_ev.kind
  ) && !cut_room) || (cmd_block_r && !cmd_parked_r));

  // An unparked command answers within a bound, so it holds replays briefly
  logic [9:0] cmd_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !cmd_block_r || cmd_parked_r) begin
      cmd_run_r <= '0;
    end else if (cmd_run_r != '1) begin
      cmd_run_r <= cmd_run_r + 1'b1;
    end
  end

  a_cmd_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_run_r != '1)
  else $error("command holds lane F replays for 1,023 cycles");

  // No receive event is accepted in the cycle a command is taken
  a_cmd_after_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_ev_valid && o_cmd_ev_ready |-> $past(
      o_rx_hold
  ) && !i_rx_ev_valid);

  a_rpl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rpl_valid && !o_rpl_ready |=> i_rpl_valid && $stable(
      i_rpl_ev
  ));
`endif

endmodule
