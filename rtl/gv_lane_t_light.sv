// Lane T light slot: doorbells, and the install of fills with the eviction of
// their victims. Doorbells wait in a small issue window, and the oldest one
// whose line is free issues, so a doorbell that waits for a write to its line
// does not hold the ones behind it. A doorbell reads TX and rc, takes a
// scheduler node for an IDLE QP and writes the new state two cycles after its
// issue, or takes rc from the result of a cut of its line written in its issue
// cycle. A fill waits for an empty window, picks a victim way that no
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
    output line_t     [WINDOW-1:0] o_issue_line,
    input  logic      [WINDOW-1:0] i_order_ok,
    input  logic                   i_main_head_valid,
    input  logic      [ WAY_W-1:0] i_main_head_bank,
    output bank_req_t              o_bank_req,
    input  logic                   i_grant,

    // Arrays
    output logic        o_rp_re,
    output line_t       o_rp_rline,
    input  rp_ctx_t     i_rp_rdata,
    output logic        o_tx_re,
    output line_t       o_tx_rline,
    input  tx_ctx_t     i_tx_rdata,
    output logic        o_rp_we,
    output line_t       o_rp_wline,
    output rp_ctx_t     o_rp_wdata,
    output logic        o_tx_we,
    output line_t       o_tx_wline,
    output tx_ctx_t     o_tx_wdata,
    output logic        o_np2_re,
    output line_t       o_np2_line,
    input  np_entry_t   i_np2_data,
    input  np_request_t i_np2_request,
    input  np_write_t   i_np_last,
    input  np_write_t   i_np_fill_entry,
    output np_write_t   o_np_fill,

    // Cut path write of this cycle and its result in the next
    input line_view_t i_cut_write_line,
    input logic       i_cut_result_valid,
    input line_t      i_cut_result_line,
    input rp_ctx_t    i_cut_result,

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

  localparam int STARVE_LIMIT = 16;

  front_t compare_r;
  front_t issue_r;
  front_t incoming;
  logic compare_valid_r;
  logic issue_valid_r;
  logic [WINDOW-1:0] window_valid;
  logic [WINDOW-1:0] entry_ready;
  logic pick_valid;
  logic [WAY_W-1:0] pick_bank;
  line_t pick_line;
  tev_t pick_ev;
  logic fill_in_pipe_r;
  fill_state_e fill_state_r;

  // Compare stage. A doorbell or replay finds a window entry free, because
  // the credits count it, and a fill finds the window and the issue register
  // empty, because it is taken only then, so nothing here waits. An event
  // that looked up the victim of the fill committing now parks as a miss.
  logic compare_park;
  logic compare_pass;
  logic fill_enter;
  logic db_issue;
  logic fill_done;
  logic fill_give_up;

  assign compare_park = compare_valid_r && !compare_r.fill && !compare_r.replay
      && (!i_hit || i_cam_hit || i_must_park || i_victim_wait);
  assign compare_pass = compare_valid_r && !compare_park;
  assign fill_enter = compare_pass && compare_r.fill;

  // Dispatch input: a doorbell, else a replay, else a fill
  logic db_ready_r;
  logic db_take;
  logic rpl_take;
  logic take_fill;
  logic incoming_valid;
  logic [PICK_W:0] window_count;
  logic [PICK_W+1:0] occupied;
  tev_t port_ev;

  assign occupied = (PICK_W + 2)'(window_count)
      + (PICK_W + 2)'(compare_valid_r && !compare_r.fill);

  assign o_db_ready = db_ready_r && !i_block && !i_fill_block && !i_order_hold;
  assign db_take = i_db_valid && o_db_ready;
  assign o_rpl_ready = !i_block && !db_take && (occupied < (PICK_W + 2)'(WINDOW));
  assign rpl_take = i_rpl_valid && o_rpl_ready;
  assign take_fill = !i_block && !db_take && !i_rpl_valid && i_fill_valid && !fill_in_pipe_r
      && (occupied == '0);
  assign incoming_valid = db_take || rpl_take || take_fill;

  always_comb begin
    port_ev = '0;
    port_ev.kind = TEV_DB;
    port_ev.qpn = i_db_qpn;
    port_ev.stamp = i_stamp;
    port_ev.seq = i_seq;

    incoming = '0;
    if (db_take) begin
      incoming.ev = port_ev;
    end else if (rpl_take) begin
      incoming.replay = 1'b1;
      incoming.ev = i_rpl_ev;
    end else if (take_fill) begin
      incoming.fill   = 1'b1;
      incoming.ev.qpn = i_fill_qpn;
    end
  end

  // Credit for the next cycle, counted as in the main slot: the window must
  // hold what is in it, in the compare stage, taken now and one more
  logic reserve;
  logic [2:0] park_need;

  assign park_need = 3'(compare_valid_r && !compare_r.replay && !compare_r.fill) + 3'(db_take);
  assign reserve = i_rpl_valid && db_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      db_ready_r <= 1'b0;
    end else begin
      db_ready_r <= ((occupied + (PICK_W + 2)'(db_take || rpl_take))
          < ((PICK_W + 2)'(WINDOW) + (PICK_W + 2)'(db_issue)))
          && (i_park_free > park_need) && !reserve;
    end
  end

  assign o_look_en  = incoming_valid;
  assign o_look_qpn = incoming.ev.qpn;
  assign o_cam_qpn  = compare_r.ev.qpn;

  always_comb begin
    o_park = '0;
    o_park.lane = 1'b1;
    o_park.resident = i_hit && !i_victim_wait;
    o_park.qpn = compare_r.ev.qpn;
    o_park.key = tev_key(compare_r.ev.kind, compare_r.ev.seq);
    o_park.ev = PARK_W'(compare_r.ev);
  end

  assign o_park_push = compare_park;

  // Fill victim choice: a free way first, else rotate over ways not yet refused
  logic [WAYS-1:0] snap_valid_r;
  qpn_t [WAYS-1:0] snap_qpn_r;
  logic [WAYS-1:0] tried_r;
  logic [WAY_W-1:0] victim_r;
  logic [WAY_W-1:0] rotate_r;
  logic [WAY_W-1:0] evict_rotate_r;
  ctx_t fill_ctx_r;
  logic [$clog2(STARVE_LIMIT+1)-1:0] starve_r;
  logic [1:0] retry_gap_r;

  // Victims rotate on their own count of evictions. With one count for all
  // fills, the fills into free ways of other sets can keep the rotation in
  // step with the misses of one set, so one of its lines is never chosen.
  function automatic logic [WAY_W-1:0] pick_way(logic [WAYS-1:0] valid, logic [WAYS-1:0] tried,
                                                logic [WAY_W-1:0] start,
                                                logic [WAY_W-1:0] evict_start);
    logic [WAY_W-1:0] choice;
    logic found;
    choice = evict_start;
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
      if (!found && !tried[WAY_W'(evict_start+WAY_W'(step))]) begin
        choice = WAY_W'(evict_start + WAY_W'(step));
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
    o_victim_view.valid = fill_done && victim_valid;
    o_victim_view.qpn = snap_qpn_r[victim_r];
    o_victim_view.key = '0;
    o_victim_line = victim_line;
  end

  // Issue
  logic [TX_WRITE:1] db_valid;
  line_t [TX_WRITE:1] db_line;
  logic db_room;

  // Doorbell window: the oldest ready entry issues, one off the main slot's
  // bank first, and an entry never passes an older one of its own QP. No
  // doorbell issues while a fill holds the issue register.
  logic [WINDOW-1:0] window_sweep;
  logic alt_valid;
  line_t alt_line;
  logic alt_sweep;
  tev_t issue_ev;
  line_t issue_line;
  logic pick_flag;
  logic alt_flag;
  logic issue_flag;
  logic [WINDOW-1:0] window_marked;
  tev_t [WINDOW-1:0] window_events;

  // The main slot most likely reads the bank of its oldest entry in this
  // cycle, so doorbells on other banks go first. Once refused, a doorbell
  // goes ahead of the main slot, which then loses its cycle unless it has
  // an alternate on another bank.
  logic [WINDOW-1:0] prefer;
  logic [WINDOW-1:0] entry_take;
  logic take_any;

  // A doorbell in the write cycle of a cut of its line goes before every
  // other one, since it takes rc from the cut's result only in that cycle.
  // The window offers no other doorbell then.
  always_comb begin
    for (int entry = 0; entry < WINDOW; entry++) begin
      entry_ready[entry] = i_order_ok[entry] && db_room && !issue_valid_r;
      prefer[entry] = !i_main_head_valid || (o_issue_line[entry].way != i_main_head_bank);
      entry_take[entry] = cut_of(i_cut_write_line, o_issue_line[entry]);
    end
  end

  gv_issue_window #(
      .WINDOW   (WINDOW),
      .ALTERNATE(1'b0),
      .PREFER   (1'b1)
  ) u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (compare_pass && !compare_r.fill),
      .i_push_ev   (compare_r.ev),
      .i_push_line (i_line),
      .o_valid     (window_valid),
      .o_count     (window_count),
      .o_views     (o_issue_views[WINDOW:1]),
      .o_lines     (o_issue_line),
      .o_events    (window_events),
      .o_sweep     (window_sweep),
      .i_ready     (entry_ready),
      .i_prefer    (prefer),
      .i_first     (entry_take),
      .o_first_any (take_any),
      .i_flag      ('0),
      .i_mark      ('0),
      .o_marked    (window_marked),
      .o_pick_valid(pick_valid),
      .o_pick_bank (pick_bank),
      .o_pick_line (pick_line),
      .o_pick_ev   (pick_ev),
      .o_pick_flag (pick_flag),
      .o_alt_valid (alt_valid),
      .o_alt_line  (alt_line),
      .o_alt_sweep (alt_sweep),
      .o_alt_flag  (alt_flag),
      .i_take_pick (db_issue),
      .i_take_alt  (1'b0),
      .o_issue_ev  (issue_ev),
      .o_issue_line(issue_line),
      .o_issue_flag(issue_flag)
  );

  always_comb begin
    o_bank_req = '0;
    if (!issue_valid_r) begin
      o_bank_req.valid = pick_valid;
      o_bank_req.bank = pick_bank;
      o_bank_req.rp_read = !take_any;
      o_bank_req.tx_read = 1'b1;
      o_bank_req.tx_write = 1'b1;
      o_bank_req.tx_offset = OFFSET_W'(TX_WRITE);
    end else if (issue_valid_r && (fill_state_r == FILL_READ)) begin
      // The commit shares the slot's write port with a doorbell in its
      // second stage, so it waits for that write to pass.
      o_bank_req.valid = !victim_refused && fill_np_room && !db_valid[1];
      o_bank_req.bank = victim_r;
      o_bank_req.rp_read = victim_valid;
      o_bank_req.tx_read = victim_valid;
      o_bank_req.np2_read = 1'b1;
      o_bank_req.rp_write = 1'b1;
      o_bank_req.rp_offset = OFFSET_W'(FILL_WRITE);
      o_bank_req.tx_write = 1'b1;
      o_bank_req.tx_offset = OFFSET_W'(FILL_WRITE);
    end
  end

  // Each issue takes its own request terms, so the fill's victim checks stay
  // off the doorbell's path into the compare hold and the lookup
  assign db_issue = pick_valid && i_grant;
  assign fill_issue = issue_valid_r && issue_r.fill && (fill_state_r == FILL_READ)
      && o_bank_req.valid && i_grant;
  assign fill_done = issue_valid_r && issue_r.fill && (fill_state_r == FILL_COMMIT);

  // Every way refused: the fill leaves the slot so that the replays which
  // release the pinned lines can pass, and goes back behind the other fills
  assign fill_give_up = issue_valid_r && issue_r.fill && (fill_state_r == FILL_READ)
      && victim_refused && ((tried_r | (WAYS'(1) << victim_r)) == '1);

  assign o_rp_re = (db_issue && !take_any) || (fill_issue && victim_valid);
  assign o_rp_rline = issue_valid_r ? victim_line : pick_line;
  assign o_tx_re = db_issue || (fill_issue && victim_valid);
  assign o_tx_rline = o_rp_rline;
  // An empty victim way is read as well, because the fill clears the line's
  // stale request in the word it reads
  assign o_np2_re = fill_issue;
  assign o_np2_line = victim_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_valid_r <= 1'b0;
      issue_valid_r <= 1'b0;
      fill_in_pipe_r <= 1'b0;
      fill_state_r <= FILL_IDLE;
      tried_r <= '0;
      rotate_r <= '0;
      evict_rotate_r <= '0;
      starve_r <= '0;
      retry_gap_r <= '0;
    end else begin
      compare_valid_r <= incoming_valid;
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
            victim_r <= pick_way(snap_valid_r, tried_r | (WAYS'(1) << victim_r), rotate_r,
                                 evict_rotate_r);
          end
        end
        default: begin
          fill_state_r <= FILL_IDLE;
          rotate_r <= rotate_r + 1'b1;
          if (victim_valid) evict_rotate_r <= evict_rotate_r + 1'b1;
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

      if (fill_enter) victim_r <= pick_way(i_way_valid, '0, rotate_r, evict_rotate_r);
    end
  end

  always_ff @(posedge i_clk) begin
    compare_r <= incoming;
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

  assign victim_np = np_view(i_np2_data, victim_line, i_np_last, i_np_fill_entry, i_np2_request);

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
    o_np_fill.entry.gen = 1'b0;
    o_np_fill.entry.line.np = fill_ctx_r.np;
    o_np_fill.entry.line.hold = hold_from_rp(fill_ctx_r.rp);
  end

  // A doorbell issued in the write cycle of a cut of its line reads the word
  // before it lands, so it takes rc from the cut's result
  logic db_take_r;
  rp_ctx_t db_rp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      db_take_r <= 1'b0;
    end else begin
      db_take_r <= db_issue && take_any;
    end
  end

  assign db_rp = db_take_r ? i_cut_result : i_rp_rdata;

  // Doorbell stages after the issue. The fill commit shares the slot's TX
  // write port, which it never needs in a cycle with a doorbell write.
  logic db_tx_we;
  line_t db_tx_wline;
  tx_ctx_t db_tx_wdata;
  logic [2:0] db_cnt;

  gv_db_stages #(
      .NODE_BITS  (NODE_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_db (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_issue       (db_issue),
      .i_ev          (pick_ev),
      .i_line        (pick_line),
      .i_tx_rdata    (i_tx_rdata),
      .i_rp_rdata    (db_rp),
      .o_room        (db_room),
      .o_stage_valid (db_valid),
      .o_stage_line  (db_line),
      .o_alloc_valid (o_alloc_valid),
      .o_alloc_tc    (o_alloc_tc),
      .i_alloc_ok    (i_alloc_ok),
      .i_alloc_tag   (i_alloc_tag),
      .o_tx_we       (db_tx_we),
      .o_tx_wline    (db_tx_wline),
      .o_tx_wdata    (db_tx_wdata),
      .o_ins_valid   (o_ins_valid),
      .i_ins_ready   (i_ins_ready),
      .o_ins_node    (o_ins_node),
      .o_ins_tag     (o_ins_tag),
      .o_dbr_valid   (o_dbr_valid),
      .i_dbr_ready   (i_dbr_ready),
      .o_dbr_qpn     (o_dbr_qpn),
      .o_cnt_invalid (db_cnt[0]),
      .o_cnt_merged  (db_cnt[1]),
      .o_cnt_returned(db_cnt[2])
  );

  assign o_tx_we = db_tx_we || fill_done;
  assign o_tx_wline = fill_done ? victim_line : db_tx_wline;
  assign o_tx_wdata = fill_done ? fill_ctx_r.tx : db_tx_wdata;
  assign o_rp_we = fill_done;
  assign o_rp_wline = victim_line;
  assign o_rp_wdata = fill_ctx_r.rp;

  // Counters
  always_comb begin
    o_cnt = '0;
    o_cnt.doorbell = i_db_valid && o_db_ready;
    o_cnt.cache_hit = compare_pass && !compare_r.replay && !compare_r.fill;
    o_cnt.cache_miss = compare_park;
    o_cnt.db_invalid = db_cnt[0];
    o_cnt.db_merged = db_cnt[1];
    o_cnt.db_returned = db_cnt[2];
    o_cnt.eviction = o_evict_valid;
  end

  // Order counts
  assign o_enter_valid = db_take;
  assign o_enter_seq = incoming.ev.seq;
  assign o_leave_valid = db_issue;
  assign o_leave_seq = pick_ev.seq;

  // Views
  assign o_compare_busy = compare_valid_r && !compare_r.fill;

  always_comb begin
    o_compare_view.valid = compare_valid_r && !compare_r.replay && !compare_r.fill;
    o_compare_view.qpn = compare_r.ev.qpn;
    o_compare_view.key = tev_key(compare_r.ev.kind, compare_r.ev.seq);
    o_issue_views[0].valid = compare_valid_r && !compare_r.fill;
    o_issue_views[0].qpn = compare_r.ev.qpn;
    o_issue_views[0].key = tev_key(compare_r.ev.kind, compare_r.ev.seq);
    o_line_views[0] = line_view(window_valid[0], o_issue_line[0], 1'b0, 1'b0);
    o_line_views[1] = line_view(db_valid[1], db_line[1], 1'b0, 1'b1);
    o_line_views[2] = line_view(db_valid[2], db_line[2], 1'b0, 1'b1);
  end

  logic unused_fields;
  assign unused_fields = ^{i_cfg, issue_r.replay, victim_np.qp_valid, victim_np.gen, window_sweep,
                           alt_valid, alt_line, alt_sweep, alt_flag, issue_ev, issue_line,
                           issue_flag, pick_flag, window_marked, window_events, i_cut_result_valid,
                           i_cut_result_line};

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

  a_fill_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue_valid_r && db_issue));

  a_one_tx_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fill_done && db_tx_we))
  else $error("doorbell and fill write in one cycle");

  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_in_pipe_r |-> i_fill_valid
      && (i_fill_qpn == (issue_valid_r ? issue_r.ev.qpn : compare_r.ev.qpn)));

  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) compare_park |-> i_park_free != '0);

  // Credits: a doorbell or replay in compare finds a window entry, a fill
  // an empty window, so nothing waits between the port and the compare stage
  a_window_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compare_pass && !compare_r.fill |-> !window_valid[WINDOW-1])
  else $error("light window overrun");

  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_enter |-> !issue_valid_r && (window_valid == '0));

  a_dispatch_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      db_take |=> compare_valid_r && !compare_r.replay && !compare_r.fill
      && (compare_r.ev.seq == $past(i_seq)))
  else $error("a doorbell missed its compare cycle");

  a_one_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({db_take, rpl_take, take_fill}));

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_db_valid, i_fill_valid, i_rpl_valid}
  ));

  // A doorbell that read RP in a cut's write cycle of its line takes the result
  a_take_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      db_valid[1] && db_take_r |-> i_cut_result_valid && (i_cut_result_line == db_line[1]))
  else $error("doorbell took the result of another line");

  a_no_missed_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      db_valid[1] && !db_take_r |-> !(i_cut_result_valid && (i_cut_result_line == db_line[1])))
  else $error("doorbell read missed a cut's write of line %0h", db_line[1]);
`endif

endmodule
