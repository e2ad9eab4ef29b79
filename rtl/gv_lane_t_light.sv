// Lane T light slot: doorbells, and the install of fills with the eviction of
// their victims. Doorbells wait in a small issue window, and the oldest one
// whose line is free issues, so a doorbell that waits for a write to its line
// does not hold the ones behind it. A doorbell reads TX and rc, takes a
// scheduler node for an IDLE QP and writes the new state two cycles after its
// issue. A fill waits for an empty window, picks a victim way that no
// operation, parked event or pending list holds, reads the victim a cycle
// before it changes the tag, and hands the victim to the miss unit in the
// cycle of the fill handshake.
module gv_lane_t_light
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter int NODE_BITS = 12,
    parameter int WINDOW = 1,
    localparam int PICK_W = (WINDOW > 1) ? $clog2(WINDOW) : 1,
    localparam int TX_WRITE = 2,
    localparam int FILL_WRITE = 1,
    localparam int QUEUE_DEPTH = 8
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input cfg_t   i_cfg,
    input stamp_t i_stamp,
    input seq_t   i_seq,

    input  logic i_block,
    input  logic i_fill_block,
    input  logic i_order_hold,
    output logic o_fill_waiting,
    input  logic i_db_clear,

    // Doorbells and replays
    input  logic i_db_valid,
    output logic o_db_ready,
    input  qpn_t i_db_qpn,
    input  logic i_rpl_valid,
    output logic o_rpl_ready,
    input  tev_t i_rpl_ev,

    // Fills and victims
    input  logic i_fill_valid,
    output logic o_fill_ready,
    output logic o_fill_retry,
    input  qpn_t i_fill_qpn,
    input  ctx_t i_fill_ctx,
    output logic o_evict_valid,
    output qpn_t o_evict_qpn,
    output ctx_t o_evict_ctx,

    // Tag lookup, install and pending CAM
    output logic                  o_look_en,
    output qpn_t                  o_look_qpn,
    input  logic                  i_hit,
    input  line_t                 i_line,
    input  logic  [     WAYS-1:0] i_way_valid,
    input  qpn_t  [     WAYS-1:0] i_way_qpn,
    output logic                  o_tag_wr_valid,
    output logic  [SET_MAX_W-1:0] o_tag_wr_set,
    output logic  [     WAYS-1:0] o_tag_wr_way_valid,
    output qpn_t  [     WAYS-1:0] o_tag_wr_way_qpn,
    output qpn_t                  o_cam_qpn,
    input  logic                  i_cam_hit,
    output qpn_t                  o_victim_cam_qpn,
    input  logic                  i_victim_cam_hit,

    // Victim candidate, checked against operations and parked events
    output order_view_t o_victim_view,
    output line_t       o_victim_line,
    input  logic        i_victim_busy,
    input  logic        i_victim_held,

    // Park
    input  logic        i_must_park,
    input  logic        i_victim_wait,
    input  logic  [2:0] i_park_free,
    output logic        o_park_push,
    output park_t       o_park,

    // Issue
    output order_view_t              o_issue_view,
    output line_t       [WINDOW-1:0] o_issue_line,
    input  logic        [WINDOW-1:0] i_order_ok,
    output bank_req_t                o_bank_req,
    input  logic                     i_grant,

    // Arrays
    output logic      o_rp_re,
    output line_t     o_rp_rline,
    input  rp_ctx_t   i_rp_rdata,
    output logic      o_tx_re,
    output line_t     o_tx_rline,
    input  tx_ctx_t   i_tx_rdata,
    output logic      o_rp_we,
    output line_t     o_rp_wline,
    output rp_ctx_t   o_rp_wdata,
    output logic      o_tx_we,
    output line_t     o_tx_wline,
    output tx_ctx_t   o_tx_wdata,
    output logic      o_np2_re,
    output line_t     o_np2_line,
    input  np_entry_t i_np2_data,
    input  np_write_t i_np_last,
    input  np_write_t i_np_fill_entry,
    input  np_write_t i_np_sweep_entry,
    output np_write_t o_np_fill,

    // Wheel and doorbell return
    output logic                  o_alloc_valid,
    output tc_t                   o_alloc_tc,
    input  logic                  i_alloc_ok,
    input  logic  [NODE_BITS-1:0] i_alloc_tag,
    output logic                  o_ins_valid,
    input  logic                  i_ins_ready,
    output node_t                 o_ins_node,
    output logic  [NODE_BITS-1:0] o_ins_tag,
    output logic                  o_dbr_valid,
    input  logic                  i_dbr_ready,
    output qpn_t                  o_dbr_qpn,

    // Views
    output logic                     o_compare_busy,
    output order_view_t              o_compare_view,
    output order_view_t [  WINDOW:0] o_issue_views,
    output order_view_t [       1:0] o_skid_views,
    output logic                     o_enter_valid,
    output seq_t                     o_enter_seq,
    output logic                     o_leave_valid,
    output seq_t                     o_leave_seq,
    output line_view_t  [TX_WRITE:0] o_line_views,

    output cnt_ev_t o_cnt
);

  typedef enum logic [1:0] {
    FILL_IDLE   = 2'd0,
    FILL_READ   = 2'd1,
    FILL_COMMIT = 2'd2
  } fill_state_e;

  typedef struct packed {
    logic  fill;
    logic  replay;
    tev_t  ev;
    line_t line;
  } front_t;

  typedef struct packed {
    tev_t    ev;
    line_t   line;
    tx_ctx_t tx;
    rate_t   rc;
  } ring_t;

  localparam int INSERT_W = $bits(node_t) + NODE_BITS;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int STARVE_LIMIT = 16;
  localparam int PRODUCT_W = RATE_W + 16;

  front_t compare_r;
  front_t issue_r;
  front_t incoming;
  logic compare_valid_r;
  logic issue_valid_r;
  front_t [WINDOW-1:0] window_r;
  logic [WINDOW-1:0] window_valid_r;
  logic [WINDOW-1:0] ready;
  logic [WINDOW-1:0] pick_onehot;
  logic [PICK_W-1:0] taken;
  front_t picked;
  logic fill_in_pipe_r;
  fill_state_e fill_state_r;

  // Compare stage
  logic compare_hold;
  logic compare_park;
  logic compare_pass;
  logic window_free;
  logic fill_free;
  logic fill_enter;
  logic db_issue;
  logic fill_done;
  logic fill_give_up;

  // A doorbell enters the window only when an entry was free at the start of
  // the cycle. Counting this cycle's issue as well would put the bank grant
  // on the path into the compare hold, the lookup and the port. A fill takes
  // the issue register only with the window empty, and no doorbell issues
  // while it holds the register.
  assign window_free = !window_valid_r[WINDOW-1];
  assign fill_free = !issue_valid_r && (window_valid_r == '0);

  always_comb begin
    compare_hold = 1'b0;
    compare_park = 1'b0;
    compare_pass = 1'b0;
    if (compare_valid_r) begin
      if (compare_r.fill) begin
        compare_pass = fill_free;
        compare_hold = !fill_free;
      end else if (compare_r.replay) begin
        compare_pass = window_free;
        compare_hold = !window_free;
      end else if (i_victim_wait) begin
        compare_hold = 1'b1;
      end else if (!i_hit || i_cam_hit || i_must_park) begin
        compare_park = 1'b1;
      end else begin
        compare_pass = window_free;
        compare_hold = !window_free;
      end
    end
  end

  assign fill_enter = compare_pass && compare_r.fill;

  // Doorbell skid. The port ready is a register, so a doorbell taken in a
  // cycle the slot cannot use waits here, in acceptance order.
  localparam int SKID_DEPTH = 2;

  tev_t [SKID_DEPTH-1:0] skid_r;
  logic [SKID_DEPTH-1:0] skid_valid_r;
  logic db_ready_r;
  logic port_take;
  logic db_source;
  tev_t port_ev;
  logic take_db;

  assign o_db_ready = db_ready_r && !i_block && !i_fill_block && !i_order_hold;
  assign port_take  = i_db_valid && o_db_ready;
  assign db_source  = skid_valid_r[0] || port_take;

  always_comb begin
    port_ev = '0;
    port_ev.kind = TEV_DB;
    port_ev.qpn = i_db_qpn;
    port_ev.stamp = i_stamp;
    port_ev.seq = i_seq;
  end

  // Input: replays, then a fill, then doorbells
  logic can_take;
  logic skid_ok;
  logic take_fill;

  assign can_take = !compare_valid_r || !compare_hold;
  // An accepted event is never held for a starving fill: a park queue head
  // may be waiting for it, and the fill for that head's line.
  assign skid_ok = !i_block && can_take && (i_park_free >= 3'd2);
  assign o_rpl_ready = !i_block && can_take;
  assign take_fill = !i_block && can_take && !i_rpl_valid && i_fill_valid && !fill_in_pipe_r;
  assign take_db = db_source && skid_ok && i_db_clear && !i_rpl_valid && !take_fill;

  always_comb begin
    incoming = '0;
    if (i_rpl_valid && o_rpl_ready) begin
      incoming.replay = 1'b1;
      incoming.ev = i_rpl_ev;
    end else if (take_fill) begin
      incoming.fill   = 1'b1;
      incoming.ev.qpn = i_fill_qpn;
    end else begin
      incoming.ev = skid_valid_r[0] ? skid_r[0] : port_ev;
    end
  end

  logic incoming_valid;
  assign incoming_valid = (i_rpl_valid && o_rpl_ready) || take_fill || take_db;

  // Skid update
  logic skid_pop;
  logic skid_push;
  logic [SKID_DEPTH-1:0] skid_valid_nxt;
  tev_t [SKID_DEPTH-1:0] skid_nxt;

  assign skid_pop  = take_db && skid_valid_r[0];
  assign skid_push = port_take && !(take_db && !skid_valid_r[0]);

  always_comb begin
    skid_valid_nxt = skid_valid_r;
    skid_nxt = skid_r;
    if (skid_pop) begin
      skid_valid_nxt = {1'b0, skid_valid_r[SKID_DEPTH-1:1]};
      skid_nxt[0] = skid_r[1];
    end
    if (skid_push) begin
      if (!skid_valid_nxt[0]) begin
        skid_valid_nxt[0] = 1'b1;
        skid_nxt[0] = port_ev;
      end else begin
        skid_valid_nxt[1] = 1'b1;
        skid_nxt[1] = port_ev;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= '0;
      db_ready_r   <= 1'b0;
    end else begin
      skid_valid_r <= skid_valid_nxt;
      db_ready_r   <= !skid_valid_nxt[SKID_DEPTH-1];
    end
  end

  always_ff @(posedge i_clk) begin
    skid_r <= skid_nxt;
  end

  assign o_look_en  = compare_hold || incoming_valid;
  assign o_look_qpn = compare_hold ? compare_r.ev.qpn : incoming.ev.qpn;
  assign o_cam_qpn  = compare_r.ev.qpn;

  always_comb begin
    o_park = '0;
    o_park.lane = 1'b1;
    o_park.resident = i_hit;
    o_park.qpn = compare_r.ev.qpn;
    o_park.key = tev_key(compare_r.ev.kind, compare_r.ev.seq);
    o_park.ev = PARK_W'(compare_r.ev);
  end

  assign o_park_push = compare_park;

  // Window update: drop the issued entry, keep the age order, append behind
  front_t arriving;
  logic [WINDOW-1:0] kept_valid;
  front_t [WINDOW-1:0] kept;
  logic [PICK_W:0] kept_count;
  logic window_push;

  assign window_push = compare_pass && !compare_r.fill;

  always_comb begin
    arriving = compare_r;
    arriving.line = i_line;
    kept_valid = window_valid_r;
    kept = window_r;
    if (db_issue) begin
      for (int entry = 0; entry < WINDOW - 1; entry++) begin
        if (entry >= int'(taken)) begin
          kept_valid[entry] = window_valid_r[entry+1];
          kept[entry] = window_r[entry+1];
        end
      end
      kept_valid[WINDOW-1] = 1'b0;
    end
    kept_count = '0;
    for (int entry = 0; entry < WINDOW; entry++) begin
      kept_count = kept_count + (PICK_W + 1)'(kept_valid[entry]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_valid_r <= '0;
    end else begin
      window_valid_r <= kept_valid;
      if (window_push) window_valid_r[kept_count[PICK_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    window_r <= kept;
    if (window_push) window_r[kept_count[PICK_W-1:0]] <= arriving;
  end

  // Fill victim choice: a free way first, else rotate over ways not yet refused
  logic [WAYS-1:0] snap_valid_r;
  qpn_t [WAYS-1:0] snap_qpn_r;
  logic [WAYS-1:0] tried_r;
  logic [WAY_W-1:0] victim_r;
  logic [WAY_W-1:0] rotate_r;
  ctx_t fill_ctx_r;
  logic [$clog2(STARVE_LIMIT+1)-1:0] starve_r;
  logic [1:0] retry_gap_r;

  function automatic logic [WAY_W-1:0] pick_way(logic [WAYS-1:0] valid, logic [WAYS-1:0] tried,
                                                logic [WAY_W-1:0] start);
    logic [WAY_W-1:0] choice;
    logic found;
    choice = start;
    found  = 1'b0;
    // Free ways are searched from the rotation too, so a lightly used cache
    // spreads its QPs over the banks. With the lowest free way first they all
    // land in bank 0, and lane T and the cut path share one port.
    for (int step = 0; step < WAYS; step++) begin
      if (!found && !valid[WAY_W'(start+WAY_W'(step))]) begin
        choice = WAY_W'(start + WAY_W'(step));
        found  = 1'b1;
      end
    end
    for (int step = 0; step < WAYS; step++) begin
      if (!found && !tried[WAY_W'(start+WAY_W'(step))]) begin
        choice = WAY_W'(start + WAY_W'(step));
        found  = 1'b1;
      end
    end
    return choice;
  endfunction

  line_t victim_line;
  logic  victim_valid;
  logic  victim_refused;
  logic  fill_np_room;
  logic  fill_issue;

  assign victim_line.way = victim_r;
  assign victim_line.set = issue_r.line.set;
  assign victim_valid = snap_valid_r[victim_r];
  assign o_victim_cam_qpn = snap_qpn_r[victim_r];
  assign victim_refused = victim_valid && (i_victim_busy || i_victim_cam_hit);
  assign fill_np_room = !i_np_fill_entry.valid || (i_np_fill_entry.line == victim_line);

  always_comb begin
    o_victim_view.valid = issue_valid_r && issue_r.fill && victim_valid
        && (fill_state_r != FILL_IDLE);
    o_victim_view.qpn = snap_qpn_r[victim_r];
    o_victim_view.key = '0;
    o_victim_line = victim_line;
  end

  // Issue
  logic [COUNT_W-1:0] insert_count;
  logic [COUNT_W-1:0] dbr_count;
  logic [COUNT_W-1:0] in_flight;
  logic [TX_WRITE+1:1] db_valid_r;
  logic db_room;

  assign in_flight = COUNT_W'(db_valid_r[1]) + COUNT_W'(db_valid_r[2]) + COUNT_W'(db_valid_r[3]);
  assign db_room = (insert_count + in_flight < COUNT_W'(QUEUE_DEPTH))
      && (dbr_count + in_flight < COUNT_W'(QUEUE_DEPTH));

  // Doorbell window: the oldest ready entry issues, and an entry never passes
  // an older one of its own QP
  always_comb begin
    logic ready_seen;
    for (int entry = 0; entry < WINDOW; entry++) begin
      ready[entry] = window_valid_r[entry] && i_order_ok[entry] && db_room && !issue_valid_r;
      for (int older = 0; older < entry; older++) begin
        if (window_valid_r[older] && (window_r[older].ev.qpn == window_r[entry].ev.qpn)) begin
          ready[entry] = 1'b0;
        end
      end
    end
    ready_seen = 1'b0;
    picked = '0;
    taken = '0;
    for (int entry = 0; entry < WINDOW; entry++) begin
      pick_onehot[entry] = ready[entry] && !ready_seen;
      ready_seen = ready_seen || ready[entry];
      picked = picked | (window_r[entry] & {$bits(front_t){pick_onehot[entry]}});
      if (pick_onehot[entry]) taken = PICK_W'(entry);
    end
  end

  always_comb begin
    o_issue_view.valid = window_valid_r[0];
    o_issue_view.qpn = window_r[0].ev.qpn;
    o_issue_view.key = tev_key(window_r[0].ev.kind, window_r[0].ev.seq);
    for (int entry = 0; entry < WINDOW; entry++) o_issue_line[entry] = window_r[entry].line;

    o_bank_req = '0;
    if (!issue_valid_r) begin
      o_bank_req.valid = |ready;
      o_bank_req.bank = picked.line.way;
      o_bank_req.rp_read = 1'b1;
      o_bank_req.tx_read = 1'b1;
      o_bank_req.tx_write = 1'b1;
      o_bank_req.tx_offset = OFFSET_W'(TX_WRITE);
    end else if (issue_valid_r && (fill_state_r == FILL_READ)) begin
      // The commit shares the slot's write port with a doorbell in its
      // second stage, so it waits for that write to pass.
      o_bank_req.valid = !victim_refused && fill_np_room && !db_valid_r[1];
      o_bank_req.bank = victim_r;
      o_bank_req.rp_read = victim_valid;
      o_bank_req.tx_read = victim_valid;
      o_bank_req.np2_read = victim_valid;
      o_bank_req.rp_write = 1'b1;
      o_bank_req.rp_offset = OFFSET_W'(FILL_WRITE);
      o_bank_req.tx_write = 1'b1;
      o_bank_req.tx_offset = OFFSET_W'(FILL_WRITE);
    end
  end

  // Each issue takes its own request terms, so the fill's victim checks stay
  // off the doorbell's path into the compare hold and the lookup
  assign db_issue = (|ready) && i_grant;
  assign fill_issue = issue_valid_r && issue_r.fill && (fill_state_r == FILL_READ)
      && o_bank_req.valid && i_grant;
  assign fill_done = issue_valid_r && issue_r.fill && (fill_state_r == FILL_COMMIT);

  // Every way refused: the fill leaves the slot so that the replays which
  // release the pinned lines can pass, and goes back behind the other fills
  assign fill_give_up = issue_valid_r && issue_r.fill && (fill_state_r == FILL_READ)
      && victim_refused && ((tried_r | (WAYS'(1) << victim_r)) == '1);

  assign o_rp_re = db_issue || (fill_issue && victim_valid);
  assign o_rp_rline = issue_valid_r ? victim_line : picked.line;
  assign o_tx_re = o_rp_re;
  assign o_tx_rline = o_rp_rline;
  assign o_np2_re = fill_issue && victim_valid;
  assign o_np2_line = victim_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_valid_r <= 1'b0;
      issue_valid_r <= 1'b0;
      fill_in_pipe_r <= 1'b0;
      fill_state_r <= FILL_IDLE;
      tried_r <= '0;
      rotate_r <= '0;
      starve_r <= '0;
      retry_gap_r <= '0;
    end else begin
      if (!compare_hold) compare_valid_r <= incoming_valid;
      if (fill_enter) issue_valid_r <= 1'b1;
      else if (fill_done || fill_give_up) issue_valid_r <= 1'b0;
      if (take_fill) begin
        fill_in_pipe_r <= 1'b1;
      end else if (fill_done || fill_give_up) begin
        fill_in_pipe_r <= 1'b0;
      end

      case (fill_state_r)
        FILL_IDLE: begin
          if (fill_enter) fill_state_r <= FILL_READ;
          tried_r <= '0;
        end
        FILL_READ: begin
          if (fill_issue) begin
            fill_state_r <= FILL_COMMIT;
          end else if (fill_give_up) begin
            fill_state_r <= FILL_IDLE;
          end else if (victim_refused) begin
            tried_r[victim_r] <= 1'b1;
            victim_r <= pick_way(snap_valid_r, tried_r | (WAYS'(1) << victim_r), rotate_r);
          end
        end
        default: begin
          fill_state_r <= FILL_IDLE;
          rotate_r <= rotate_r + 1'b1;
          tried_r <= '0;
        end
      endcase

      // Cycles a fill has waited, across retries and the gap a retry leaves
      retry_gap_r <= {retry_gap_r[0], fill_give_up};
      if ((!i_fill_valid && (retry_gap_r == '0)) || fill_done) begin
        starve_r <= '0;
      end else if (starve_r != STARVE_LIMIT[$bits(starve_r)-1:0]) begin
        starve_r <= starve_r + 1'b1;
      end

      if (fill_enter) victim_r <= pick_way(i_way_valid, '0, rotate_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!compare_hold) compare_r <= incoming;
    if (fill_enter) begin
      issue_r <= compare_r;
      issue_r.line <= i_line;
      snap_valid_r <= i_way_valid;
      snap_qpn_r <= i_way_qpn;
    end
    if (take_fill) fill_ctx_r <= i_fill_ctx;
  end

  assign o_fill_waiting = (starve_r == STARVE_LIMIT[$bits(starve_r)-1:0]);

  // Fill commit: tag, victim hand-off and the new context
  np_entry_t victim_np;

  assign victim_np = np_forward(
      i_np2_data, victim_line, i_np_last, i_np_fill_entry, i_np_sweep_entry
  );

  always_comb begin
    o_tag_wr_valid = fill_done;
    o_tag_wr_set = issue_r.line.set;
    o_tag_wr_way_valid = snap_valid_r;
    o_tag_wr_way_qpn = snap_qpn_r;
    o_tag_wr_way_valid[victim_r] = 1'b1;
    o_tag_wr_way_qpn[victim_r] = issue_r.ev.qpn;
  end

  assign o_fill_ready  = fill_done;
  assign o_fill_retry  = fill_give_up;
  assign o_evict_valid = fill_done && victim_valid;
  assign o_evict_qpn   = snap_qpn_r[victim_r];
  assign o_evict_ctx   = {victim_np.line.np, i_rp_rdata, i_tx_rdata};

  always_comb begin
    o_np_fill.valid = fill_done;
    o_np_fill.line = victim_line;
    o_np_fill.entry.qp_valid = (fill_ctx_r.tx.state != QP_INVALID);
    o_np_fill.entry.line.np = fill_ctx_r.np;
    o_np_fill.entry.line.hold = hold_from_rp(fill_ctx_r.rp);
  end

  // Doorbell stages 1 to 3 after the issue
  ring_t [TX_WRITE:1] db_r;
  logic [1:0] db_action_r;
  logic [NODE_BITS-1:0] db_node_r;
  stamp_t db_due_r;
  logic [31:0] product_high_r;
  logic [19:0] product_low_r;
  logic [PRODUCT_W-1:0] product_r;
  node_t node_r;
  logic [NODE_BITS-1:0] node_tag_r;

  localparam logic [1:0] ACT_NONE = 2'd0;
  localparam logic [1:0] ACT_BUSY = 2'd1;
  localparam logic [1:0] ACT_MERGE = 2'd2;
  localparam logic [1:0] ACT_RETURN = 2'd3;

  tx_ctx_t db_tx;
  logic [1:0] db_action;

  // Modular order of two stamps: first strictly before second
  function automatic logic stamp_before(stamp_t first, stamp_t second);
    logic [31:0] distance;
    distance = second - first;
    return (distance != '0) && !distance[31];
  endfunction
  logic   db_idle;
  stamp_t db_now;

  assign db_tx = i_tx_rdata;
  assign db_now = db_r[1].ev.stamp;
  assign db_idle = db_valid_r[1] && (db_tx.state == QP_IDLE);
  assign o_alloc_valid = db_idle;
  assign o_alloc_tc = db_tx.tc;

  always_comb begin
    db_action = ACT_NONE;
    case (db_tx.state)
      QP_IDLE: db_action = i_alloc_ok ? ACT_BUSY : ACT_RETURN;
      QP_BUSY: db_action = ACT_MERGE;
      default: db_action = ACT_NONE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      db_valid_r <= '0;
    end else begin
      db_valid_r <= {db_valid_r[TX_WRITE:1], db_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    db_r[1].ev <= picked.ev;
    db_r[1].line <= picked.line;
    db_r[1].tx <= '0;
    db_r[1].rc <= '0;
    db_r[2].ev <= db_r[1].ev;
    db_r[2].line <= db_r[1].line;
    db_r[2].tx <= db_tx;
    db_r[2].rc <= i_rp_rdata.rc;
    db_action_r <= db_action;
    db_node_r <= i_alloc_tag;
    db_due_r <= stamp_before(db_now, db_tx.t_next) ? db_tx.t_next : db_now;
    product_high_r <= i_rp_rdata.rc[RATE_W-1:4] * i_cfg.grant_bytes;
    product_low_r <= i_rp_rdata.rc[3:0] * i_cfg.grant_bytes;
    product_r <= {product_high_r, 4'b0} + PRODUCT_W'(product_low_r);
    node_r.qpn <= db_r[2].ev.qpn;
    node_r.tc <= db_r[2].tx.tc;
    node_r.incarnation <= db_r[2].tx.incarnation;
    node_r.due <= db_due_r;
    node_r.allowance <= '0;
    node_tag_r <= db_node_r;
  end

  // Write the new state two cycles after the issue
  logic [1:0] action3_r;

  always_ff @(posedge i_clk) begin
    action3_r <= db_action_r;
  end

  assign o_tx_we = (db_valid_r[2] && ((db_action_r == ACT_BUSY) || (db_action_r == ACT_MERGE)))
      || fill_done;
  assign o_tx_wline = fill_done ? victim_line : db_r[2].line;

  always_comb begin
    o_tx_wdata = db_r[2].tx;
    o_tx_wdata.state = (db_action_r == ACT_BUSY) ? QP_BUSY : QP_BUSY_DB;
    if (fill_done) o_tx_wdata = fill_ctx_r.tx;
  end

  assign o_rp_we = fill_done;
  assign o_rp_wline = victim_line;
  assign o_rp_wdata = fill_ctx_r.rp;

  // Insert and return queues
  logic insert_push;
  logic insert_empty;
  logic insert_full;
  logic [INSERT_W-1:0] insert_head;
  logic dbr_push;
  logic dbr_empty;
  logic dbr_full;
  node_t node_out;

  // Allowance: rc * GRANT_BYTES >> 20, at least ALLOW_MIN
  allow_t allowance;

  assign allowance = allow_t'(product_r >> 20);

  always_comb begin
    node_out = node_r;
    node_out.allowance = (allowance > i_cfg.allow_min) ? allowance : i_cfg.allow_min;
  end

  assign insert_push = db_valid_r[3] && (action3_r == ACT_BUSY);
  assign dbr_push = db_valid_r[2] && (db_action_r == ACT_RETURN);

  gv_fifo #(
      .WIDTH(INSERT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_insert (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (insert_push),
      .i_wdata({node_out, node_tag_r}),
      .o_full (insert_full),
      .i_pop  (o_ins_valid && i_ins_ready),
      .o_rdata(insert_head),
      .o_empty(insert_empty),
      .o_count(insert_count)
  );

  assign o_ins_valid = !insert_empty;
  assign {o_ins_node, o_ins_tag} = insert_head;

  gv_fifo #(
      .WIDTH($bits(qpn_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_return (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (dbr_push),
      .i_wdata(db_r[2].ev.qpn),
      .o_full (dbr_full),
      .i_pop  (o_dbr_valid && i_dbr_ready),
      .o_rdata(o_dbr_qpn),
      .o_empty(dbr_empty),
      .o_count(dbr_count)
  );

  assign o_dbr_valid = !dbr_empty;

  // Counters
  always_comb begin
    o_cnt = '0;
    o_cnt.doorbell = i_db_valid && o_db_ready;
    o_cnt.cache_hit = compare_pass && !compare_r.replay && !compare_r.fill;
    o_cnt.cache_miss = compare_park;
    o_cnt.db_invalid = db_valid_r[1] && (db_tx.state == QP_INVALID);
    o_cnt.db_merged = db_valid_r[1] && ((db_tx.state == QP_BUSY) || (db_tx.state == QP_BUSY_DB));
    o_cnt.db_returned = db_valid_r[1] && (db_tx.state == QP_IDLE) && !i_alloc_ok;
    o_cnt.eviction = o_evict_valid;
  end

  // Order counts
  assign o_enter_valid = take_db;
  assign o_enter_seq = incoming.ev.seq;
  assign o_leave_valid = db_issue;
  assign o_leave_seq = picked.ev.seq;

  // Views
  assign o_compare_busy = compare_valid_r && !compare_r.fill;

  always_comb begin
    o_compare_view.valid = compare_valid_r && !compare_r.replay && !compare_r.fill;
    o_compare_view.qpn = compare_r.ev.qpn;
    o_compare_view.key = tev_key(compare_r.ev.kind, compare_r.ev.seq);
    o_issue_views[0].valid = compare_valid_r && !compare_r.fill;
    o_issue_views[0].qpn = compare_r.ev.qpn;
    o_issue_views[0].key = tev_key(compare_r.ev.kind, compare_r.ev.seq);
    for (int entry = 0; entry < WINDOW; entry++) begin
      o_issue_views[entry+1].valid = window_valid_r[entry];
      o_issue_views[entry+1].qpn = window_r[entry].ev.qpn;
      o_issue_views[entry+1].key = tev_key(window_r[entry].ev.kind, window_r[entry].ev.seq);
    end
    for (int entry = 0; entry < SKID_DEPTH; entry++) begin
      o_skid_views[entry].valid = skid_valid_r[entry];
      o_skid_views[entry].qpn   = skid_r[entry].qpn;
      o_skid_views[entry].key   = tev_key(TEV_DB, skid_r[entry].seq);
    end
    o_line_views[0] = line_view(window_valid_r[0], window_r[0].line, 1'b0, 1'b0);
    o_line_views[1] = line_view(db_valid_r[1], db_r[1].line, 1'b0, 1'b1);
    o_line_views[2] = line_view(db_valid_r[2], db_r[2].line, 1'b0, 1'b1);
  end

  logic unused_fields;
  assign unused_fields = ^{i_cfg, issue_r.replay, victim_np.qp_valid};

`ifndef SYNTHESIS
  a_replay_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compare_valid_r && compare_r.replay |-> i_hit)
  else $error("doorbell replay of QPN %0h missed", compare_r.ev.qpn);

  // A fill never finds its QPN resident
  a_fill_not_resident :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compare_valid_r && compare_r.fill |-> !i_hit)
  else $error("fill of resident QPN %0h", compare_r.ev.qpn);

  // Nothing may use the victim between its read and the tag change
  a_victim_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_done && victim_valid |-> !i_victim_held)
  else $error("victim line in use at install");

  a_window_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((window_valid_r + 1'b1) & window_valid_r) == '0);

  a_fill_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue_valid_r && db_issue));

  a_one_tx_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fill_done && db_valid_r[TX_WRITE]))
  else $error("doorbell and fill write in one cycle");

  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_in_pipe_r |-> i_fill_valid
      && (i_fill_qpn == (issue_valid_r ? issue_r.ev.qpn : compare_r.ev.qpn)));

  a_insert_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) insert_push |-> !insert_full);

  a_return_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dbr_push |-> !dbr_full);

  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) compare_park |-> i_park_free != '0);

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_push |-> !skid_valid_r[SKID_DEPTH-1])
  else $error("doorbell skid overflow");

  a_skid_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r != 2'b10);

  a_dbr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dbr_valid && !i_dbr_ready |=> o_dbr_valid && $stable(
      o_dbr_qpn
  ));

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_db_valid, i_fill_valid, i_rpl_valid}
  ));
`endif

endmodule
