// Lane F front: takes one receive event, command or replay per cycle, looks
// its QPN up, reads the NP line and decides CE and CNP events in a one-cycle
// read-decide-write loop closed by forwarding. Handled CNPs and commands
// continue into the cut path. Nothing stalls: the port readies are credits
// that keep park and cut queue room for every event already taken.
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
    output logic        o_np_re,
    output line_t       o_np_line,
    input  np_entry_t   i_np_data,
    input  np_request_t i_np_request,
    input  np_write_t   i_np_last,
    input  np_write_t   i_np_fill_entry,
    output np_write_t   o_np_write,
    output logic        o_np_write_mark,
    input  logic        i_np_claim,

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
    output firings_t                            o_cut_firings,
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
  logic   cmd_parked_r;

  function automatic logic uses_cut(fev_kind_e kind);
    return kind != FEV_CE;
  endfunction

  function automatic logic is_command(fev_kind_e kind);
    return (kind != FEV_CE) && (kind != FEV_CNP);
  endfunction

  // Compare stage. Nothing waits here: a replay always hits, and a new event
  // hits or parks. An event that looked up the victim of the fill committing
  // now parks as a miss, because its line changes hands in this cycle.
  logic compare_park;
  logic compare_pass;

  assign compare_park = compare_valid_r && !compare_r.replay
      && (!i_hit || i_cam_hit || i_must_park || i_victim_wait);
  assign compare_pass = compare_valid_r && !compare_park;

  // Dispatch input: a receive event, else a command, else a replay. The
  // intake presents a receive event only in its acceptance cycle, under our
  // ready, so it is always taken.
  logic rx_ready_r;
  logic cmd_ready_r;
  logic np_gap_r;
  logic rx_take;
  logic cmd_take;
  logic rpl_take;
  logic cut_room;
  logic [FREE_W-1:0] stages_busy;

  assign stages_busy = FREE_W'(compare_valid_r && uses_cut(
      compare_r.ev.kind
  )) + FREE_W'(read_valid_r && uses_cut(
      read_r.ev.kind
  )) + FREE_W'(decide_valid_r && uses_cut(
      decide_r.ev.kind
  ));
  assign cut_room = (i_cut_free > stages_busy);

  assign o_rx_ev_ready = rx_ready_r && !i_block && !i_order_hold;
  assign rx_take = i_rx_ev_valid;
  assign o_cmd_ev_ready = cmd_ready_r && !i_block && !i_fill_block && !i_order_hold;
  assign cmd_take = i_cmd_ev_valid && o_cmd_ev_ready;
  // A replay always hits, so it needs no park room. While a command runs,
  // replays wait for its answer, unless the command itself parked, so that
  // its own list can drain.
  assign o_rpl_ready = !i_block && !rx_take && !cmd_take && (cut_room || !uses_cut(
      i_rpl_ev.kind
  )) && (!cmd_block_r || cmd_parked_r) && !np_gap_r;
  assign rpl_take = i_rpl_valid && o_rpl_ready;

  // A command is stamped when it is taken, so the receive port closes a
  // cycle before, and stays closed until its answer. It opens for a cycle
  // after every answer, so that back-to-back commands cannot starve it.
  logic cmd_gap_r;

  assign o_rx_hold = (i_cmd_ev_valid && !cmd_gap_r) || cmd_block_r;

  always_comb begin
    incoming = '0;
    if (rx_take) begin
      incoming.valid = 1'b1;
      incoming.ev = i_rx_ev;
    end else if (cmd_take) begin
      incoming.valid = 1'b1;
      incoming.ev = i_cmd_ev;
    end else if (rpl_take) begin
      incoming.valid = 1'b1;
      incoming.replay = 1'b1;
      incoming.ev = i_rpl_ev;
    end
  end

  // Credits for the next cycle. An event taken then may park a cycle later
  // and, as a CNP or command, push the cut queue three cycles later, so we
  // count every event that can still do either, and one more. A receive
  // event counts as a CNP, because its kind is not known before it arrives.
  // A replay refused for a port event gets the next cycle.
  logic [2:0] park_need;
  logic [FREE_W-1:0] cut_need;
  logic room;
  logic reserve;

  assign park_need = 3'(compare_valid_r && !compare_r.replay)
      + 3'(incoming.valid && !incoming.replay);
  assign cut_need = stages_busy + FREE_W'(incoming.valid && uses_cut(incoming.ev.kind));
  assign room = (i_park_free > park_need) && (i_cut_free > cut_need);
  assign reserve = i_rpl_valid && (rx_take || cmd_take);

  // Tag read for the event that sits in the compare stage next cycle
  assign o_look_en  = incoming.valid;
  assign o_look_qpn = incoming.ev.qpn;
  assign o_cam_qpn  = compare_r.ev.qpn;

  // Park record
  always_comb begin
    o_park = '0;
    o_park.lane = 1'b0;
    o_park.resident = i_hit && !i_victim_wait;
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
      rx_ready_r <= 1'b0;
      cmd_ready_r <= 1'b0;
      cmd_gap_r <= 1'b0;
      np_gap_r <= 1'b0;
    end else begin
      compare_valid_r <= incoming.valid;
      read_valid_r <= compare_pass;
      decide_valid_r <= read_valid_r;
      // A fill entry's claim leaves the decide stage empty four cycles on
      rx_ready_r <= room && !reserve && !o_rx_hold && !i_np_claim;
      cmd_ready_r <= room && !reserve && o_rx_hold && !cmd_take && !cmd_block_r && !i_np_claim;
      cmd_gap_r <= i_cmd_done;
      np_gap_r <= i_np_claim;

      if (cmd_take) begin
        cmd_block_r <= 1'b1;
      end else if (i_cmd_done) begin
        cmd_block_r <= 1'b0;
      end
      if (compare_park && is_command(compare_r.ev.kind)) begin
        cmd_parked_r <= 1'b1;
      end else if (rpl_take && is_command(i_rpl_ev.kind)) begin
        cmd_parked_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    compare_r <= incoming;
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

  assign entry = np_view(i_np_data, decide_r.line, i_np_last, i_np_fill_entry, i_np_request);
  assign now = decide_r.ev.stamp.tick;
  assign ce = decide_valid_r && (decide_r.ev.kind == FEV_CE);
  assign cnp = decide_valid_r && (decide_r.ev.kind == FEV_CNP);
  assign wants_cnp = np_wants_cnp(entry.line.np, now, i_cfg.np_interval);
  assign holdoff = in_holdoff(entry.line.hold, now, i_cfg.holdoff);

  // Timer firings since the QP's last handled CNP, whose stamp the hold copy's
  // t_cut holds, up to one past what a chained cut can follow
  localparam int MULTIPLE_W = TICK_W + 4;

  logic [CHAIN_FIRINGS_MAX+1:1][MULTIPLE_W-1:0] timer_multiple_r;
  tick_t cut_age;

  always_ff @(posedge i_clk) begin
    for (int count = 1; count <= CHAIN_FIRINGS_MAX + 1; count++) begin
      timer_multiple_r[count] <= MULTIPLE_W'(count) * MULTIPLE_W'(i_cfg.timer);
    end
  end

  assign cut_age = tick_age(now, entry.line.hold.t_cut);

  always_comb begin
    o_cut_firings = '0;
    for (int count = 1; count <= CHAIN_FIRINGS_MAX + 1; count++) begin
      if (MULTIPLE_W'(cut_age) >= timer_multiple_r[count]) o_cut_firings = firings_t'(count);
    end
  end

  always_comb begin
    o_cnt = '0;
    o_cnp_push = 1'b0;
    o_cut_push = 1'b0;
    o_np_write = '0;
    o_np_write_mark = 1'b0;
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
    o_np_write_mark = ce;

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

  // Credits: every event taken finds its park and cut queue room, so
  // nothing waits in front of the compare stage
  a_rx_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_ev_valid |-> o_rx_ev_ready)
  else $error("receive event presented without a credit");

  a_dispatch_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_take || cmd_take |=> compare_valid_r && !compare_r.replay
      && (compare_r.ev == $past(rx_take ? i_rx_ev : i_cmd_ev)))
  else $error("a lane F event missed its compare cycle");

  a_port_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rx_ev_ready && o_cmd_ev_ready));

  // The cycle the NP fill entry claimed has no lane F write
  a_claim_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_valid_r |-> !$past(
      i_np_claim, 4
  ));

  // Replays are never refused for park space, only while the slot holds, the
  // cut queue is short, an unparked command runs or the NP fill entry claims
  a_replay_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rpl_valid && !o_rpl_ready |-> i_block || rx_take || cmd_take
      || (uses_cut(
      i_rpl_ev.kind
  ) && !cut_room) || (cmd_block_r && !cmd_parked_r) || np_gap_r);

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
