// Lane T main slot: completions and sweeper visits, one per cycle. After the
// lookup an operation waits at issue until its line has no older write
// pending and no older event of its QP is still ahead in another slot; from
// then on it runs at fixed latency: catch-up, byte step, early RP write,
// pacer, late TX write, and the wheel re-insert or free at the end. The
// window offers its oldest ready entry to the bank scheduler (an entry that
// can take a cut's result in this cycle goes first) and, as an alternate, the
// oldest ready entry on another bank, so a cut on one bank does not cost the
// slot its cycle. Visits and completions without a byte
// firing write RP softly: a younger cut may pass the write, and the write is
// dropped when that cut lands first.
module gv_lane_t
  import gv_pkg::*;
  import gv_cache_pkg::*;
  import gv_arith_pkg::*;
#(
    parameter int NODE_BITS = 12,
    localparam int RP_WRITE = CATCHUP_LAT + 4,
    localparam int TX_WRITE = RP_WRITE + PACER_LAT,
    localparam int INSERT_DEPTH = 32,
    localparam int INSERT_WAIT_MAX = 256,
    parameter int WINDOW = 4,
    localparam int STAGE_TAG_W = 1 + $bits(line_t),
    localparam int PICK_W = $clog2(WINDOW),
    localparam int CUT_STAGES = 1 + CUT_PATH_LAT,
    parameter int CUT_WRITTEN = 8,
    parameter int CUT_VIEWS = 20
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input cfg_t   i_cfg,
    input stamp_t i_stamp,
    input seq_t   i_seq,

    input logic i_block,
    input logic i_fill_block,
    input logic i_order_hold,

    // Completions, sweeper visits and replays
    input  logic                   i_cpl_valid,
    output logic                   o_cpl_ready,
    input  qpn_t                   i_cpl_qpn,
    input  logic   [NODE_BITS-1:0] i_cpl_tag,
    input  logic                   i_cpl_incarnation,
    input  tc_t                    i_cpl_tc,
    input  bytes_t                 i_cpl_bytes,
    input  logic                   i_cpl_more,
    input  logic                   i_sweep_valid,
    output logic                   o_sweep_ready,
    input  qpn_t                   i_sweep_qpn,
    input  logic                   i_rpl_valid,
    output logic                   o_rpl_ready,
    input  tev_t                   i_rpl_ev,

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

    // Issue
    output order_view_t [WINDOW-1:0] o_window_views,
    output line_t       [WINDOW-1:0] o_window_lines,
    output logic        [WINDOW-1:0] o_window_sweep,
    input  logic        [WINDOW-1:0] i_order_ok,
    input  logic        [WINDOW-1:0] i_drop_rp,
    input  logic        [WINDOW-1:0] i_window_mark,
    output logic        [WINDOW-1:0] o_window_marked,
    output bank_req_t                o_bank_req,
    input  logic                     i_grant,
    output bank_req_t                o_alt_req,
    input  logic                     i_alt_grant,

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
    output logic        o_rp_wsoft,
    output logic        o_tx_we,
    output line_t       o_tx_wline,
    output tx_ctx_t     o_tx_wdata,
    output logic        o_np2_re,
    output line_t       o_np2_line,
    input  np_entry_t   i_np2_data,
    input  np_request_t i_np2_request,
    input  np_write_t   i_np_last,
    input  np_write_t   i_np_fill_entry,
    output np_write_t   o_np_sweep,

    // Cut path and fill writes
    input line_view_t [ CUT_STAGES-1:0] i_cut_pipe_lines,
    input line_view_t [CUT_WRITTEN-1:0] i_cut_written,
    input line_view_t [  CUT_VIEWS-1:0] i_cut_queue_lines,
    input logic                         i_cut_result_valid,
    input line_t                        i_cut_result_line,
    input rp_ctx_t                      i_cut_result,
    input logic                         i_fill_write,

    // gv_catchup
    output logic                      o_catch_valid,
    output rp_ctx_t                   o_catch_rp,
    output tick_t                     o_catch_now,
    output logic    [STAGE_TAG_W-1:0] o_catch_tag,
    input  logic                      i_catch_valid,
    input  rp_ctx_t                   i_catch_rp,
    input  logic    [STAGE_TAG_W-1:0] i_catch_tag,

    // gv_pacer
    output logic                     o_pace_valid,
    output rate_t                    o_pace_rc,
    output stamp_t                   o_pace_t_next,
    output bytes_t                   o_pace_bytes,
    output stamp_t                   o_pace_now,
    output logic   [STAGE_TAG_W-1:0] o_pace_tag,
    input  logic                     i_pace_valid,
    input  stamp_t                   i_pace_t_next,
    input  allow_t                   i_pace_allowance,
    input  logic   [STAGE_TAG_W-1:0] i_pace_tag,

    // Wheel
    output logic                   o_ins_valid,
    input  logic                   i_ins_ready,
    output node_t                  o_ins_node,
    output logic   [NODE_BITS-1:0] o_ins_tag,
    output logic                   o_free_valid,
    output logic   [NODE_BITS-1:0] o_free_tag,
    output logic                   o_cpl_corr_valid,
    output tc_t                    o_cpl_corr_tc,
    output logic   [NODE_BITS-1:0] o_cpl_corr_tag,
    output bytes_t                 o_cpl_corr_bytes,
    output logic                   o_tomb_clr_valid,
    output qpn_t                   o_tomb_clr_qpn,
    output logic                   o_tomb_clr_inc,

    // Views
    output logic                     o_compare_busy,
    output order_view_t              o_compare_view,
    output order_view_t [  WINDOW:0] o_issue_views,
    output line_view_t  [TX_WRITE:0] o_line_views,

    // Events entering the slot and leaving its order checks
    output logic o_enter_valid,
    output seq_t o_enter_seq,
    output logic o_leave_valid,
    output seq_t o_leave_seq,

    output cnt_ev_t o_cnt
);

  typedef struct packed {
    logic  valid;
    logic  replay;
    tev_t  ev;
    line_t line;
  } front_t;

  // An operation that booked its RP write (booked) may still drop it, and a
  // soft one may be passed by a younger cut
  typedef struct packed {
    logic    sweep;
    logic    live;
    logic    booked;
    logic    drop;
    logic    rp_soft;
    logic    take;
    line_t   line;
    tev_t    ev;
    tx_ctx_t tx;
  } stage_t;


  localparam int INSERT_W = $bits(node_t) + NODE_BITS;
  localparam int INSERT_COUNT_W = $clog2(INSERT_DEPTH + 1);
  localparam int CATCH_STAGE = 1 + CATCHUP_LAT;
  localparam int CUT_WRITE = CUT_STAGES - 1;

  front_t compare_r;
  front_t incoming;
  logic compare_valid_r;
  logic [TX_WRITE:1] stage_valid_r;
  stage_t [TX_WRITE:1] stage_r;
  logic issue;

  // Compare stage. The credits keep a window entry free for every event that
  // reaches it, so it never waits: a hit goes on to the window and anything
  // else parks. An event that looked up the victim of the fill committing in
  // this cycle parks as a miss, since its line is about to change hands.
  logic compare_park;
  logic compare_pass;

  assign compare_park = compare_valid_r && !compare_r.replay
      && (!i_hit || i_cam_hit || i_must_park || i_victim_wait);
  assign compare_pass = compare_valid_r && !compare_park;

  // Dispatch input: a completion, else a sweeper visit, else a replay
  logic cpl_ready_r;
  logic sweep_ready_r;
  logic cpl_take;
  logic sweep_take;
  logic rpl_take;
  logic sweep_due;
  logic admit;
  tev_t cpl_ev;
  tev_t sweep_ev;
  logic [PICK_W:0] window_count;
  logic [PICK_W+1:0] occupied;

  assign occupied = (PICK_W + 2)'(window_count) + (PICK_W + 2)'(compare_valid_r);

  assign o_cpl_ready = cpl_ready_r && !i_block && !i_fill_block && !i_order_hold;
  assign cpl_take = i_cpl_valid && o_cpl_ready;
  assign o_sweep_ready = sweep_ready_r && !cpl_take && !i_block && !i_fill_block && !i_order_hold;
  assign sweep_take = i_sweep_valid && o_sweep_ready;
  assign o_rpl_ready = !i_block && !cpl_take && !sweep_take && (occupied < (PICK_W + 2)'(WINDOW));
  assign rpl_take = i_rpl_valid && o_rpl_ready;

  always_comb begin
    cpl_ev = '0;
    cpl_ev.kind = TEV_CPL;
    cpl_ev.qpn = i_cpl_qpn;
    cpl_ev.stamp = i_stamp;
    cpl_ev.seq = i_seq;
    cpl_ev.tag = 12'(i_cpl_tag);
    cpl_ev.bytes = i_cpl_bytes;
    cpl_ev.more = i_cpl_more;
    cpl_ev.incarnation = i_cpl_incarnation;
    cpl_ev.tc = i_cpl_tc;
    sweep_ev = '0;
    sweep_ev.kind = TEV_SWEEP;
    sweep_ev.qpn = i_sweep_qpn;
    sweep_ev.stamp = i_stamp;
    sweep_ev.seq = i_seq;

    incoming = '0;
    if (cpl_take) begin
      incoming.valid = 1'b1;
      incoming.ev = cpl_ev;
    end else if (sweep_take) begin
      incoming.valid = 1'b1;
      incoming.ev = sweep_ev;
    end else if (rpl_take) begin
      incoming.valid = 1'b1;
      incoming.replay = 1'b1;
      incoming.ev = i_rpl_ev;
    end
  end

  // Credits for the next cycle. An event taken then looks up a cycle later,
  // so the window must have room for the events already in it, the one in
  // the compare stage, the one taken now and one more, less the one issued
  // now. The grant reaches only the ready flops, not the lookup. Only new
  // events can park. A replay refused for a port event gets the next cycle.
  logic window_credit;
  logic park_credit;
  logic reserve;
  logic [2:0] park_need;

  assign window_credit = (occupied + (PICK_W + 2)'(incoming.valid))
      < ((PICK_W + 2)'(WINDOW) + (PICK_W + 2)'(issue));
  assign park_need = 3'(compare_valid_r && !compare_r.replay)
      + 3'(incoming.valid && !incoming.replay);
  assign park_credit = i_park_free > park_need;
  assign reserve = i_rpl_valid && (cpl_take || sweep_take);

  // A sweeper visit that has waited SWEEP_WAIT cycles closes the completion
  // port until it is taken
  localparam int SWEEP_WAIT = 4;
  localparam int SWEEP_WAIT_W = $clog2(SWEEP_WAIT + 1);

  logic [SWEEP_WAIT_W-1:0] sweep_wait_r;
  logic [SWEEP_WAIT_W-1:0] sweep_wait_nxt;

  always_comb begin
    sweep_wait_nxt = sweep_wait_r;
    if (!i_sweep_valid || o_sweep_ready) begin
      sweep_wait_nxt = '0;
    end else if (sweep_wait_r != SWEEP_WAIT_W'(SWEEP_WAIT)) begin
      sweep_wait_nxt = sweep_wait_r + 1'b1;
    end
  end

  assign sweep_due = (sweep_wait_nxt == SWEEP_WAIT_W'(SWEEP_WAIT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_wait_r  <= '0;
      cpl_ready_r   <= 1'b0;
      sweep_ready_r <= 1'b0;
    end else begin
      sweep_wait_r  <= sweep_wait_nxt;
      cpl_ready_r   <= window_credit && park_credit && admit && !sweep_due && !reserve;
      sweep_ready_r <= window_credit && park_credit && !reserve;
    end
  end

  assign o_look_en  = incoming.valid;
  assign o_look_qpn = incoming.ev.qpn;
  assign o_cam_qpn  = compare_r.ev.qpn;

  // Class correction for every completion taken at the port
  assign o_cpl_corr_valid = i_cpl_valid && o_cpl_ready;
  assign o_cpl_corr_tc = i_cpl_tc;
  assign o_cpl_corr_tag = i_cpl_tag;
  assign o_cpl_corr_bytes = i_cpl_bytes;

  always_comb begin
    o_park = '0;
    o_park.lane = 1'b1;
    o_park.resident = i_hit && !i_victim_wait;
    o_park.sweep = (compare_r.ev.kind == TEV_SWEEP);
    o_park.qpn = compare_r.ev.qpn;
    o_park.key = tev_key(compare_r.ev.kind, compare_r.ev.seq);
    o_park.ev = PARK_W'(compare_r.ev);
  end

  assign o_park_push = compare_park;

  // Issue window
  logic [WINDOW-1:0] window_valid;
  logic [WINDOW-1:0] entry_ready;
  logic insert_room_r;
  logic [INSERT_COUNT_W-1:0] insert_count;
  logic pick_valid;
  logic [WAY_W-1:0] pick_bank;
  line_t pick_line;
  tev_t pick_ev;
  logic alt_valid;
  line_t alt_line;
  logic alt_sweep;
  tev_t issue_ev;
  line_t issue_line;
  tev_t [WINDOW-1:0] window_events;
  logic [WINDOW-1:0][2:0] entry_flags;
  logic pick_drop;
  logic pick_take;
  logic [1:0] pick_flags_unused;
  logic alt_drop;
  logic [WINDOW-1:0] entry_take;
  logic [1:0] alt_flags_unused;
  logic issue_drop;
  logic issue_take;
  logic issue_soft;

  // We take a completion only while fewer than QUEUE_LIMIT operations wait
  // in the window and the insert queue. Its node must be granted within 40
  // cycles of the acceptance and the fixed stages use about 35, so a longer
  // queue is left outside the port.
  localparam int QUEUE_LIMIT = 6;

  assign admit = ({1'b0, insert_count} + (INSERT_COUNT_W + 1)'(window_count))
      < (INSERT_COUNT_W + 1)'(QUEUE_LIMIT);

  always_comb begin
    for (int entry = 0; entry < WINDOW; entry++) begin
      entry_ready[entry] = i_order_ok[entry] && insert_room_r;
    end
  end

  gv_issue_window #(
      .WINDOW   (WINDOW),
      .ALTERNATE(1'b1),
      .FLAG_W   (3)
  ) u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (compare_pass),
      .i_push_ev   (compare_r.ev),
      .i_push_line (i_line),
      .o_valid     (window_valid),
      .o_count     (window_count),
      .o_views     (o_window_views),
      .o_lines     (o_window_lines),
      .o_events    (window_events),
      .o_sweep     (o_window_sweep),
      .i_ready     (entry_ready),
      .i_prefer    ('1),
      .i_first     (entry_take),
      .o_first_any (pick_take),
      .i_flag      (entry_flags),
      .i_mark      (i_window_mark),
      .o_marked    (o_window_marked),
      .o_pick_valid(pick_valid),
      .o_pick_bank (pick_bank),
      .o_pick_line (pick_line),
      .o_pick_ev   (pick_ev),
      .o_pick_flag ({pick_drop, pick_flags_unused}),
      .o_alt_valid (alt_valid),
      .o_alt_line  (alt_line),
      .o_alt_sweep (alt_sweep),
      .o_alt_flag  ({alt_drop, alt_flags_unused}),
      .i_take_pick (i_grant),
      .i_take_alt  (i_alt_grant),
      .o_issue_ev  (issue_ev),
      .o_issue_line(issue_line),
      .o_issue_flag({issue_drop, issue_take, issue_soft})
  );

  always_comb begin
    o_bank_req = '0;
    o_bank_req.valid = pick_valid;
    o_bank_req.bank = pick_bank;
    o_bank_req.rp_read = !pick_drop && !pick_take;
    o_bank_req.tx_read = 1'b1;
    o_bank_req.np2_read = (pick_ev.kind == TEV_SWEEP);
    o_bank_req.rp_write = !pick_drop;
    o_bank_req.rp_offset = OFFSET_W'(RP_WRITE);
    o_bank_req.tx_write = 1'b1;
    o_bank_req.tx_offset = OFFSET_W'(TX_WRITE);
    o_alt_req = o_bank_req;
    o_alt_req.valid = alt_valid;
    o_alt_req.bank = alt_line.way;
    o_alt_req.rp_read = !alt_drop;
    o_alt_req.np2_read = alt_sweep;
    o_alt_req.rp_write = !alt_drop;
  end

  // The scheduler grants only valid requests, and the alternate only when it
  // refuses the oldest entry. The valids stay out of issue, which feeds the
  // compare stage and the port.
  // The read ports take the line and flags of the two offers selected by the
  // pick's grant alone, which keeps the grant off the window's wide select.
  // The take never goes with an alternate.
  logic read_sweep;
  logic read_drop;
  line_t read_line;

  assign issue = i_grant || i_alt_grant;
  assign read_line = i_grant ? pick_line : alt_line;
  assign read_sweep = i_grant ? (pick_ev.kind == TEV_SWEEP) : alt_sweep;
  assign read_drop = i_grant ? (pick_drop || pick_take) : alt_drop;
  assign o_rp_re = issue && !read_drop;
  assign o_rp_rline = read_line;
  assign o_tx_re = issue;
  assign o_tx_rline = read_line;
  assign o_np2_re = issue && read_sweep;
  assign o_np2_line = read_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_valid_r <= 1'b0;
    end else begin
      compare_valid_r <= incoming.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    compare_r <= incoming;
  end

  // Soft from the issue. A completion that takes a cut's result, or reads a
  // word that a cut wrote in the last few cycles, starts from byte_count 0, so
  // it fires no byte stage when its bytes stay below BYTE_THRESH. Nothing but
  // a fill can write the line between that cut and the read, because the
  // completion waited for the TX writes of the main slot, which come seven
  // cycles after its RP writes. Every window entry works out its flags from
  // flops, and the issue only selects them.
  logic [CUT_WRITTEN-1:0] fill_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_seen_r <= '0;
    end else begin
      fill_seen_r <= {fill_seen_r[CUT_WRITTEN-2:0], i_fill_write};
    end
  end

  function automatic logic soft_start(logic sweep, bytes_t bytes, line_t line, logic take,
                                      line_view_t [CUT_WRITTEN-1:0] written, logic fill_seen,
                                      bytes_t threshold);
    logic written_cut;
    logic written_cmd;
    written_cut = 1'b0;
    written_cmd = 1'b0;
    for (int age = 0; age < CUT_WRITTEN; age++) begin
      if (cut_of(written[age], line)) written_cut = 1'b1;
      if (written[age].valid && (written[age].line == line) && written[age].tx_pending) begin
        written_cmd = 1'b1;
      end
    end
    return sweep || ((bytes < threshold) && (take || (written_cut && !written_cmd && !fill_seen)));
  endfunction

  // An entry in its take cycle goes first, because a cycle later it issues
  // after the cut's write and the next cut of its QP is held a cycle longer.
  // It takes the result, so it reads no RP. The window then offers no other
  // entry, so the RP read of the request follows the flag alone.
  // The cut pipe shifts every cycle, so we register the stage before the
  // write stage, and a marked visit's drop is formed here from the window's
  // own flops as the hazard checks form i_drop_rp. Both keep the take flags,
  // which gate every offer, off the input ports.
  line_view_t cut_write_r;
  logic [WINDOW-1:0] entry_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_write_r.valid <= 1'b0;
    end else begin
      cut_write_r.valid <= i_cut_pipe_lines[CUT_WRITE-1].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    cut_write_r.line <= i_cut_pipe_lines[CUT_WRITE-1].line;
    cut_write_r.rp_pending <= i_cut_pipe_lines[CUT_WRITE-1].rp_pending;
    cut_write_r.tx_pending <= i_cut_pipe_lines[CUT_WRITE-1].tx_pending;
    cut_write_r.rp_soft <= i_cut_pipe_lines[CUT_WRITE-1].rp_soft;
  end

  assign entry_drop = o_window_sweep & o_window_marked;

  always_comb begin
    for (int entry = 0; entry < WINDOW; entry++) begin
      logic take;
      take = !entry_drop[entry] && cut_of(cut_write_r, o_window_lines[entry]);
      entry_take[entry] = take;
      entry_flags[entry] = {entry_drop[entry], take,
                            soft_start(o_window_sweep[entry], window_events[entry].bytes,
                                       o_window_lines[entry], take, i_cut_written, |fill_seen_r,
                                       i_cfg.byte_thresh)};
    end
  end

  // Fixed-latency stages
  stage_t first;
  logic   stray;
  rp_ctx_t rp_word;
  logic [BYTES_W:0] soft_limit;
  logic word_soft;

  // A taken result replaces the read, which missed the cut's write. The soft
  // test compares byte_count with BYTE_THRESH - bytes, formed from flops
  // beside the read.
  assign rp_word = stage_r[1].take ? i_cut_result : i_rp_rdata;
  assign soft_limit = {1'b0, i_cfg.byte_thresh} - {1'b0, stage_r[1].ev.bytes};
  assign word_soft = !soft_limit[BYTES_W] && (rp_word.byte_count < soft_limit[BYTES_W-1:0]);

  assign stray = (i_tx_rdata.state != QP_BUSY && i_tx_rdata.state != QP_BUSY_DB)
      || (i_tx_rdata.incarnation != stage_r[1].ev.incarnation);

  always_comb begin
    first = stage_r[1];
    first.tx = i_tx_rdata;
    first.rp_soft = stage_r[1].rp_soft || word_soft;
    first.drop = stage_r[1].drop || cut_of(i_cut_pipe_lines[0], stage_r[1].line);
    first.live = 1'b0;
    if (stage_r[1].sweep) begin
      first.live = (i_tx_rdata.state != QP_INVALID);
    end else begin
      first.live = !stray;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[TX_WRITE-1:1], issue};
    end
  end

  // Sweeps raise a stale t_next to now - SLACK a cycle after the read
  stamp_t floor_stamp;
  logic [31:0] floor_distance;
  logic floor_raise;

  assign floor_stamp = {stage_r[2].ev.stamp.tick - i_cfg.slack, stage_r[2].ev.stamp.frac};
  assign floor_distance = floor_stamp - stage_r[2].tx.t_next;
  assign floor_raise = (floor_distance != '0) && !floor_distance[31];

  // A cut that issues in the cycle of the operation or the one after writes
  // first, so the operation drops its RP write. Such a cut is in the first
  // pipe stage one or two cycles later. Only a visit can see one in its own
  // issue cycle, since a cut waits for the issue of any other older operation.
  always_ff @(posedge i_clk) begin
    stage_r[1].sweep <= (issue_ev.kind == TEV_SWEEP);
    stage_r[1].live <= 1'b0;
    stage_r[1].booked <= !issue_drop;
    stage_r[1].drop <= issue_drop;
    stage_r[1].rp_soft <= issue_soft;
    stage_r[1].take <= issue_take;
    stage_r[1].line <= issue_line;
    stage_r[1].ev <= issue_ev;
    stage_r[1].tx <= '0;
    stage_r[2] <= first;
    for (int stage = 3; stage <= TX_WRITE; stage++) stage_r[stage] <= stage_r[stage-1];
    if (stage_r[2].sweep && floor_raise) stage_r[3].tx.t_next <= floor_stamp;
    if (cut_of(i_cut_pipe_lines[0], stage_r[2].line)) stage_r[3].drop <= 1'b1;
  end

  // Catch-up
  assign o_catch_valid = stage_valid_r[1];
  assign o_catch_rp = rp_word;
  assign o_catch_now = stage_r[1].ev.stamp.tick;
  assign o_catch_tag = {stage_r[1].sweep, stage_r[1].line};

  // Sweep NP update: age out the hold copy and saturate the CNP age. The
  // result becomes the line's stale request, which applies to the NP word the
  // sweep read, so the posted view carries the inverse of that word's gen.
  np_entry_t np_word;
  np_entry_t np_seen;
  np_entry_t np_aged;
  tick_t sweep_now;

  assign sweep_now = stage_r[1].ev.stamp.tick;
  assign np_word = np_forward(i_np2_data, stage_r[1].line, i_np_last, i_np_fill_entry);
  assign np_seen = np_apply(np_word, i_np2_request);

  // A younger lane F event may already have written the line. Its time then
  // lies after the sweep's stamp and the age wraps, so such a field is left
  // alone. An age from LIMIT up to 2^15 puts a time between now - 2^15 + 1
  // and now - LIMIT, counted round the wrap. We form those ends from flops
  // and compare the times of every word the forward may pick with them, so
  // the read data pass only compare trees and a select on their way to the
  // port, and the write goes out exactly when a field changes.
  typedef struct packed {
    logic  none;
    logic  wraps;
    tick_t low;
    tick_t high;
  } age_range_t;

  function automatic age_range_t age_range(tick_t now, tick_t limit);
    age_range_t range;
    range.none  = limit[TICK_W-1];
    range.low   = tick_t'(fast_add(ARITH_W'(now), ARITH_W'(1) << (TICK_W - 1), 1'b1));
    range.high  = tick_t'(fast_subtract(ARITH_W'(now), ARITH_W'(limit)));
    range.wraps = !at_least(ARITH_W'(range.high), ARITH_W'(range.low));
    return range;
  endfunction

  function automatic logic aged(age_range_t range, tick_t then_tick);
    logic from_low;
    logic to_high;
    from_low = at_least(ARITH_W'(then_tick), ARITH_W'(range.low));
    to_high  = at_least(ARITH_W'(range.high), ARITH_W'(then_tick));
    return !range.none && (range.wraps ? (from_low || to_high) : (from_low && to_high));
  endfunction

  age_range_t holdoff_range;
  age_range_t interval_range;
  logic fill_hit;
  logic last_hit;
  logic cut_expired;
  logic cnp_expired;
  logic cut_clear;
  logic stale_set;

  assign holdoff_range = age_range(sweep_now, i_cfg.holdoff);
  assign interval_range = age_range(sweep_now, i_cfg.np_interval);
  assign fill_hit = i_np_fill_entry.valid && (i_np_fill_entry.line == stage_r[1].line);
  assign last_hit = i_np_last.valid && (i_np_last.line == stage_r[1].line);

  always_comb begin
    if (fill_hit) begin
      cut_expired = aged(holdoff_range, i_np_fill_entry.entry.line.hold.t_cut);
      cnp_expired = aged(interval_range, i_np_fill_entry.entry.line.np.t_last_cnp);
    end else if (last_hit) begin
      cut_expired = aged(holdoff_range, i_np_last.entry.line.hold.t_cut);
      cnp_expired = aged(interval_range, i_np_last.entry.line.np.t_last_cnp);
    end else begin
      cut_expired = aged(holdoff_range, i_np2_data.line.hold.t_cut);
      cnp_expired = aged(interval_range, i_np2_data.line.np.t_last_cnp);
    end
  end

  assign cut_clear = np_seen.line.hold.cut_live && cut_expired;
  assign stale_set = !np_seen.line.np.np_stale && cnp_expired;

  always_comb begin
    np_aged = np_seen;
    np_aged.line.hold.cut_live = np_seen.line.hold.cut_live && !cut_clear;
    np_aged.line.np.np_stale = np_seen.line.np.np_stale || stale_set;
    o_np_sweep.valid = stage_valid_r[1] && stage_r[1].sweep && np_seen.qp_valid
        && (cut_clear || stale_set);
    o_np_sweep.line = stage_r[1].line;
    o_np_sweep.entry = np_aged;
    o_np_sweep.entry.gen = !np_word.gen;
  end

  // Byte step, three stages after the catch-up
  rp_ctx_t step3_r;

  gv_byte_step u_byte_step (
      .i_clk  (i_clk),
      .i_cfg  (i_cfg),
      .i_rp   (i_catch_rp),
      .i_cpl  (!stage_r[CATCH_STAGE].sweep),
      .i_bytes(stage_r[CATCH_STAGE].ev.bytes),
      .o_rp   (step3_r)
  );

  // Early RP write and pacer
  stage_t rp_stage;
  logic   rp_valid;

  assign rp_stage = stage_r[RP_WRITE];
  assign rp_valid = stage_valid_r[RP_WRITE];
  assign o_rp_we = rp_valid && rp_stage.live && !rp_stage.drop;
  assign o_rp_wline = rp_stage.line;
  assign o_rp_wdata = step3_r;
  assign o_rp_wsoft = rp_stage.rp_soft;

  assign o_pace_valid = rp_valid;
  assign o_pace_rc = step3_r.rc;
  assign o_pace_t_next = rp_stage.tx.t_next;
  assign o_pace_bytes = rp_stage.ev.bytes;
  assign o_pace_now = rp_stage.ev.stamp;
  assign o_pace_tag = {rp_stage.sweep, rp_stage.line};

  // Late TX write and the wheel
  stage_t last;
  logic last_valid;
  logic busy_after;
  tx_ctx_t tx_after;
  node_t node;
  logic insert_push;
  logic insert_empty;
  logic insert_full;
  logic [INSERT_W-1:0] insert_head;

  assign last = stage_r[TX_WRITE];
  assign last_valid = stage_valid_r[TX_WRITE];
  assign busy_after = last.ev.more || (last.tx.state == QP_BUSY_DB);

  always_comb begin
    tx_after = last.tx;
    if (!last.sweep) begin
      tx_after.t_next = i_pace_t_next;
      tx_after.state  = busy_after ? QP_BUSY : QP_IDLE;
    end
    node.qpn = last.ev.qpn;
    node.tc = last.tx.tc;
    node.incarnation = last.tx.incarnation;
    node.allowance = i_pace_allowance;
    node.due = i_pace_t_next;
  end

  assign o_tx_we = last_valid && last.live;
  assign o_tx_wline = last.line;
  assign o_tx_wdata = tx_after;

  assign insert_push = last_valid && !last.sweep && last.live && busy_after;
  assign o_free_valid = last_valid && !last.sweep && !(last.live && busy_after);
  assign o_free_tag = NODE_BITS'(last.ev.tag);
  assign o_tomb_clr_valid = last_valid && !last.sweep && !last.live;
  assign o_tomb_clr_qpn = last.ev.qpn;
  assign o_tomb_clr_inc = last.ev.incarnation;

  gv_fifo #(
      .WIDTH(INSERT_W),
      .DEPTH(INSERT_DEPTH)
  ) u_insert (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (insert_push),
      .i_wdata({node, NODE_BITS'(last.ev.tag)}),
      .o_full (insert_full),
      .i_pop  (o_ins_valid && i_ins_ready),
      .o_rdata(insert_head),
      .o_empty(insert_empty),
      .o_count(insert_count)
  );

  assign o_ins_valid = !insert_empty;
  assign {o_ins_node, o_ins_tag} = insert_head;

  // Insert room for every operation from the window on. We step a count with
  // the window push and the exits instead of adding up the window, the stages
  // and the queue, so that the issue checks start from a flop.
  localparam int FLIGHT_W = INSERT_COUNT_W + 1;

  logic [FLIGHT_W-1:0] flight_count_r;
  logic [FLIGHT_W-1:0] flight_count_nxt;

  assign flight_count_nxt = flight_count_r + FLIGHT_W'(compare_pass)
      - FLIGHT_W'(last_valid && !insert_push) - FLIGHT_W'(o_ins_valid && i_ins_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_count_r <= '0;
      insert_room_r  <= 1'b1;
    end else begin
      flight_count_r <= flight_count_nxt;
      insert_room_r  <= flight_count_nxt < FLIGHT_W'(INSERT_DEPTH);
    end
  end

  // Counters
  always_comb begin
    o_cnt = '0;
    o_cnt.completion = i_cpl_valid && o_cpl_ready;
    o_cnt.sweep_visit = i_sweep_valid && o_sweep_ready;
    o_cnt.cache_hit = compare_pass && !compare_r.replay;
    o_cnt.cache_miss = compare_park;
    o_cnt.cpl_stray = last_valid && !last.sweep && !last.live;
  end

  // Order counts
  assign o_enter_valid = incoming.valid && !incoming.replay;
  assign o_enter_seq = incoming.ev.seq;
  assign o_leave_valid = issue;
  assign o_leave_seq = issue_ev.seq;

  // Views
  assign o_compare_busy = compare_valid_r;

  always_comb begin
    o_compare_view.valid = compare_valid_r && !compare_r.replay;
    o_compare_view.qpn = compare_r.ev.qpn;
    o_compare_view.key = tev_key(compare_r.ev.kind, compare_r.ev.seq);
    o_issue_views[0].valid = compare_valid_r;
    o_issue_views[0].qpn = compare_r.ev.qpn;
    o_issue_views[0].key = tev_key(compare_r.ev.kind, compare_r.ev.seq);
    o_issue_views[WINDOW:1] = o_window_views;
    o_line_views[0] = line_view(1'b0, o_window_lines[0], 1'b0, 1'b0);
    for (int stage = 1; stage <= TX_WRITE; stage++) begin
      o_line_views[stage] = line_view(stage_valid_r[stage], stage_r[stage].line,
                                      (stage <= RP_WRITE) && stage_r[stage].booked, 1'b1,
                                      stage_r[stage].rp_soft);
    end
  end

  logic unused_fields;
  assign unused_fields = ^{i_cfg, compare_r.valid, compare_r.line, pick_line.set, pick_ev,
                           alt_line.set, window_events, pick_flags_unused,
                           alt_flags_unused, window_valid[WINDOW-2:0], rp_stage.take,
                           last.booked, last.drop, last.rp_soft, last.take, i_cut_queue_lines,
                           i_cut_pipe_lines, i_cut_written, i_cut_result_valid,
                           i_cut_result_line, i_drop_rp};

`ifndef SYNTHESIS
  a_cut_write_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cut_write_r.valid == i_cut_pipe_lines[CUT_WRITE].valid)
      && (!cut_write_r.valid || (cut_write_r == i_cut_pipe_lines[CUT_WRITE])));

  a_drop_local :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_drop == i_drop_rp);

  // The sweep's age tests against a plain subtract and compare
  tick_t cut_age;
  tick_t cnp_age;

  assign cut_age = tick_age(sweep_now, np_seen.line.hold.t_cut);
  assign cnp_age = tick_age(sweep_now, np_seen.line.np.t_last_cnp);

  a_sweep_ages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[1] && stage_r[1].sweep |->
      (cut_expired == (!cut_age[TICK_W-1] && (cut_age >= i_cfg.holdoff)))
      && (cnp_expired == (!cnp_age[TICK_W-1] && (cnp_age >= i_cfg.np_interval))));

  a_grants_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_grant |-> o_bank_req.valid) and (i_alt_grant |-> o_alt_req.valid && !i_grant));

  a_replay_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compare_valid_r && compare_r.replay |-> i_hit)
  else $error("lane T replay of QPN %0h missed", compare_r.ev.qpn);

  a_catch_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_catch_valid == stage_valid_r[CATCH_STAGE]);

  a_catch_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_catch_valid |-> i_catch_tag == {stage_r[CATCH_STAGE].sweep, stage_r[CATCH_STAGE].line});

  a_pace_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pace_valid == last_valid);

  a_pace_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pace_valid |-> i_pace_tag == {last.sweep, last.line});

  logic [FLIGHT_W-1:0] flight_sum;

  always_comb begin
    flight_sum = FLIGHT_W'(insert_count) + FLIGHT_W'(window_count);
    for (int stage = 1; stage <= TX_WRITE; stage++) begin
      flight_sum = flight_sum + FLIGHT_W'(stage_valid_r[stage]);
    end
  end

  a_flight_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (flight_count_r == flight_sum) && (insert_room_r == (flight_sum < FLIGHT_W'(INSERT_DEPTH))));

  a_insert_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) insert_push |-> !insert_full)
  else $error("main slot insert queue overflow");

  a_rate_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rp_we |-> (o_rp_wdata.rc >= i_cfg.rate_min) && (o_rp_wdata.rc <= o_rp_wdata.rt)
      && (o_rp_wdata.rt <= i_cfg.rate_max))
  else $error("lane T result breaks the rate bounds");

  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) compare_park |-> i_park_free != '0);

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_cpl_valid, i_sweep_valid, i_rpl_valid}
  ));

  // The order hold needs every issued operation to leave its window in
  // bounded time, so the wheel must take an insert within INSERT_WAIT_MAX
  logic [$clog2(INSERT_WAIT_MAX+1)-1:0] insert_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_ins_valid || i_ins_ready) begin
      insert_wait_r <= '0;
    end else if (insert_wait_r != INSERT_WAIT_MAX[$bits(insert_wait_r)-1:0]) begin
      insert_wait_r <= insert_wait_r + 1'b1;
    end
  end

  a_insert_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) insert_wait_r != INSERT_WAIT_MAX[$bits(
      insert_wait_r
  )-1:0])
  else $error("main slot insert waits %0d cycles for the wheel", INSERT_WAIT_MAX);

  // Credits: the window has room for every event that reaches it, so
  // nothing waits between a port and the compare stage
  a_window_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compare_pass |-> !window_valid[WINDOW-1])
  else $error("main window overrun");

  a_dispatch_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cpl_take || sweep_take |=> compare_valid_r && !compare_r.replay
      && (compare_r.ev.seq == $past(i_seq)))
  else $error("a main slot event missed its compare cycle");

  a_one_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({cpl_take, sweep_take, rpl_take}));

  a_cpl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cpl_valid && !o_cpl_ready |=> i_cpl_valid && $stable(
      i_cpl_qpn
  ));

  a_read_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> (read_line == issue_line) && (o_rp_re == !(issue_drop || issue_take))
      && (read_sweep == (issue_ev.kind == TEV_SWEEP)));

  // Only a visit skips RP at its issue
  a_drop_visit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && issue_drop |-> issue_ev.kind == TEV_SWEEP);

  // A taken result is the cut's write of the operation's line in its issue
  // cycle, and an operation that read RP in such a cycle must take it
  a_take_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[1] && stage_r[1].take |->
      i_cut_result_valid && (i_cut_result_line == stage_r[1].line))
  else $error("lane T took the result of another line");

  a_no_missed_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[1] && stage_r[1].booked && !stage_r[1].take |->
      !(i_cut_result_valid && (i_cut_result_line == stage_r[1].line)))
  else $error("lane T read missed a cut's write of line %0h", stage_r[1].line);

  // Cut writes of the operation's line after its read (p = 0 to the stage
  // before, apart from a taken result)
  logic [RP_WRITE:1] cut_wrote_r;

  always_ff @(posedge i_clk) begin
    cut_wrote_r[1] <= !issue_take && cut_of(i_cut_pipe_lines[CUT_WRITE], issue_line);
    for (int stage = 2; stage <= RP_WRITE; stage++) begin
      cut_wrote_r[stage] <= cut_wrote_r[stage-1]
          || cut_of(i_cut_pipe_lines[CUT_WRITE], stage_r[stage-1].line);
    end
  end

  logic cut_ahead;

  always_comb begin
    cut_ahead = 1'b0;
    for (int stage = 0; stage < CUT_STAGES; stage++) begin
      if (cut_of(i_cut_pipe_lines[stage], rp_stage.line)) cut_ahead = 1'b1;
    end
    for (int slot = 0; slot < CUT_VIEWS; slot++) begin
      if (cut_of(i_cut_queue_lines[slot], rp_stage.line)) cut_ahead = 1'b1;
    end
  end

  // A write that lands after a younger cut's would lose the cut
  a_no_lost_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rp_we |-> !cut_wrote_r[RP_WRITE])
  else $error("main slot RP write of line %0h over a cut written after its read", o_rp_wline);

  // A write dropped after the issue is made up for by a cut that wrote the
  // line after the read or will write it
  a_drop_after_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rp_valid && rp_stage.live && rp_stage.booked && rp_stage.drop |->
      cut_wrote_r[RP_WRITE] || cut_ahead)
  else $error("main slot dropped the RP write of line %0h with no cut behind it", rp_stage.line);

  a_drop_soft :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rp_valid && rp_stage.drop |-> rp_stage.rp_soft);

  // A soft completion applies no byte firing: the byte step adds its bytes
  // to the count it found after the catch-up, and the sum stays below the
  // threshold
  logic [RP_WRITE:CATCH_STAGE+1][BYTES_W:0] count_sum_r;

  always_ff @(posedge i_clk) begin
    count_sum_r[CATCH_STAGE+1] <= {1'b0, i_catch_rp.byte_count}
        + {1'b0, stage_r[CATCH_STAGE].ev.bytes};
    for (int stage = CATCH_STAGE + 2; stage <= RP_WRITE; stage++) begin
      count_sum_r[stage] <= count_sum_r[stage-1];
    end
  end

  a_soft_no_firing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rp_valid && !rp_stage.sweep && rp_stage.rp_soft |->
      (count_sum_r[RP_WRITE] < {1'b0, i_cfg.byte_thresh})
      && ({1'b0, step3_r.byte_count} == count_sum_r[RP_WRITE]))
  else $error("soft completion of line %0h applied a byte firing", rp_stage.line);
`endif

endmodule
