// Transmit scheduler: node pool, two-level timing wheel and per-class ready lists. An inserted
// node's due stamp is turned into a wheel cycle and the node is appended to a level-0 slot (due
// within this or the next 1,024-cycle period), a level-1 slot (later periods) or the last level-1
// slot (beyond the horizon). Level 1 cascades the next period into level 0 while the cursor walks
// the current one, and the cursor releases level-0 slots into the ready lists in due order.
module gv_wheel
  import gv_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    parameter int NODES = node_count(BUILD),
    parameter int SLOT_BITS = 10,
    parameter int PERIOD_BITS = 16,
    localparam int NODE_BITS = ceil_log2(NODES)
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input cfg_t                i_cfg,
    input stamp_t              i_now,
    input logic [TC_COUNT-1:0] i_xoff,

    // Node allocation
    input  logic                 i_alloc_valid,
    input  tc_t                  i_alloc_tc,
    output logic                 o_alloc_ok,
    output logic [NODE_BITS-1:0] o_alloc_tag,

    // Insertion, port 0 main slot and port 1 light slot
    input  logic  [1:0]                i_ins_valid,
    input  node_t [1:0]                i_ins_node,
    input  logic  [1:0][NODE_BITS-1:0] i_ins_tag,
    output logic  [1:0]                o_ins_ready,

    // Node return
    input logic                 i_free_valid,
    input logic [NODE_BITS-1:0] i_free_tag,

    // Completion correction for the arbiter
    input  logic                        i_cpl_valid,
    input  tc_t                         i_cpl_tc,
    input  logic        [NODE_BITS-1:0] i_cpl_tag,
    input  bytes_t                      i_cpl_bytes,
    output logic                        o_corr_valid,
    output tc_t                         o_corr_tc,
    output logic signed [    BYTES_W:0] o_corr_delta,

    // Ready heads to the arbiter
    output logic   [TC_COUNT-1:0]                o_head_valid,
    output qpn_t   [TC_COUNT-1:0]                o_head_qpn,
    output logic   [TC_COUNT-1:0]                o_head_incarnation,
    output allow_t [TC_COUNT-1:0]                o_head_allowance,
    output logic   [TC_COUNT-1:0][NODE_BITS-1:0] o_head_tag,
    output logic   [TC_COUNT-1:0]                o_head_dead,
    output logic   [TC_COUNT-1:0]                o_class_backlog,
    input  logic                                 i_grant_pop,
    input  tc_t                                  i_grant_tc,
    input  logic                                 i_discard_pop,
    input  tc_t                                  i_discard_tc,
    output logic                                 o_discard_ready,

    // Tombstones: inserts (as into gv_tombstones) and the head-buffer check
    input  logic i_tomb_ins_valid,
    input  qpn_t i_tomb_ins_qpn,
    input  logic i_tomb_ins_incarnation,
    output qpn_t o_tomb_check_qpn,
    output logic o_tomb_check_incarnation,
    input  logic i_tomb_check_hit
);

  localparam int SLOTS = 1 << SLOT_BITS;
  localparam int RING_W = SLOT_BITS + 1;
  localparam int TIME_W = PERIOD_BITS + SLOT_BITS;
  localparam int INSERT_DEPTH = 4;
  localparam int CHAIN_DEPTH = 4;
  localparam int STAMP_W = TICK_W + FRAC_W;
  localparam int WORD_W = (SLOT_BITS < 5) ? SLOT_BITS : 5;
  localparam int WORD_SIZE = 1 << WORD_W;
  localparam int LEVEL1_WORDS = SLOTS / WORD_SIZE;
  localparam int LEVEL1_INDEX_W = (LEVEL1_WORDS > 1) ? $clog2(LEVEL1_WORDS) : 1;
  localparam int LEVEL0_INDEX_W = $clog2(2 * LEVEL1_WORDS);

  typedef logic [NODE_BITS-1:0] tag_t;
  typedef logic [TIME_W-1:0] wheel_time_t;
  typedef logic signed [PERIOD_BITS-1:0] period_delta_t;

  typedef struct packed {
    node_t node;
    tag_t  tag;
  } insert_t;

  // Due period relative to the cursor's period, as kept in the pipeline beside the difference
  // itself: its comparisons, decoded as it is registered, and whether the cursor has entered the
  // next period since
  typedef struct packed {
    logic          negative;
    logic          zero;
    logic          one;
    logic          two;
    logic          above_horizon;
    logic          above_horizon_next;
    logic          lag;
  } distance_t;

  // Placement of a node relative to the cursor
  typedef struct packed {
    logic                 to_level0;
    logic [RING_W-1:0]    level0_slot;
    logic [SLOT_BITS-1:0] level1_slot;
  } placement_t;

  logic [PERIOD_BITS-1:0] cursor_period;
  logic [SLOT_BITS-1:0] cursor_offset;
  logic cursor_cross;
  wheel_time_t wheel_now;

  // Due period relative to the cursor period: behind or early in the cursor slot go to the
  // cursor slot, this and the next period to level 0, up to the horizon to their level-1 slot,
  // and beyond it to the level-1 slot that is cascaded last.
  function automatic distance_t distance_of(period_delta_t ahead, logic lag);
    distance_t distance;
    distance.negative = (ahead < 0);
    distance.zero = (ahead == '0);
    distance.one = (ahead == period_delta_t'(1));
    distance.two = (ahead == period_delta_t'(2));
    distance.above_horizon = (ahead > period_delta_t'(SLOTS));
    distance.above_horizon_next = (ahead > period_delta_t'(SLOTS + 1));
    distance.lag = lag;
    return distance;
  endfunction

  function automatic logic this_period(logic lag, logic zero, logic one);
    return lag ? one : zero;
  endfunction

  function automatic logic before_period(logic lag, logic negative, logic zero);
    return negative || (lag && zero);
  endfunction

  function automatic placement_t place(distance_t distance, logic [2*SLOT_BITS-1:0] due,
                                       logic [SLOT_BITS-1:0] period, logic [SLOT_BITS-1:0] offset);
    placement_t placement;
    logic late;
    logic beyond;
    logic next_period;
    next_period = distance.lag ? distance.two : distance.one;
    late = before_period(distance.lag, distance.negative, distance.zero) ||
        (this_period(distance.lag, distance.zero, distance.one) && (due[SLOT_BITS-1:0] < offset));
    beyond = distance.lag ? distance.above_horizon_next : distance.above_horizon;
    placement.to_level0 = late || this_period(distance.lag, distance.zero, distance.one) ||
        next_period;
    placement.level0_slot = late ? {period[0], offset} : due[RING_W-1:0];
    placement.level1_slot = beyond ? period : due[2*SLOT_BITS-1:SLOT_BITS];
    return placement;
  endfunction

  // Insert FIFOs
  insert_t [1:0] insert_head;
  logic [1:0] insert_empty;
  logic [1:0] insert_full;
  logic [1:0] insert_pop;
  logic freeze;
  logic insert_turn_r;
  logic insert_take;
  logic insert_port;

  for (genvar port = 0; port < 2; port++) begin : g_insert_fifo
    logic [$clog2(INSERT_DEPTH+1)-1:0] count;

    gv_fifo #(
        .WIDTH($bits(insert_t)),
        .DEPTH(INSERT_DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (i_ins_valid[port] && o_ins_ready[port]),
        .i_wdata({i_ins_node[port], i_ins_tag[port]}),
        .o_full (insert_full[port]),
        .i_pop  (insert_pop[port]),
        .o_rdata(insert_head[port]),
        .o_empty(insert_empty[port]),
        .o_count(count)
    );

    logic count_unused;
    assign count_unused = ^count;
  end

  // Ready is low in reset and while full
  logic ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_ins_ready = {ready_r && !insert_full[1], ready_r && !insert_full[0]};

  // Take turns when both ports wait
  assign insert_take = !freeze && (insert_empty != 2'b11);
  assign insert_port = (insert_empty == 2'b10) ? 1'b0 :
                       (insert_empty == 2'b01) ? 1'b1 : insert_turn_r;
  assign insert_pop = {insert_take && insert_port, insert_take && !insert_port};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      insert_turn_r <= 1'b0;
    end else if (insert_take) begin
      insert_turn_r <= !insert_port;
    end
  end

  // Insert pipeline: stamp difference, cycles, wheel time, placement
  logic [4:0] cycle_shift;
  logic [STAMP_W-1:0] stamp_delta;

  assign cycle_shift = 5'(FRAC_W) - ((i_cfg.tb_shift > 4'(TB_SHIFT_MAX)) ? 5'(TB_SHIFT_MAX)
                                                                           : 5'(i_cfg.tb_shift));
  assign stamp_delta = insert_head[insert_port].node.due - i_now;

  logic a_valid_r;
  insert_t a_entry_r;
  logic [STAMP_W-1:0] a_delta_r;
  wheel_time_t a_now_r;

  logic b_valid_r;
  insert_t b_entry_r;
  wheel_time_t b_delta_r;
  logic b_round_r;
  wheel_time_t b_now_r;

  logic c_valid_r;
  insert_t c_entry_r;
  wheel_time_t c_due_r;

  logic x_valid_r;
  insert_t x_entry_r;
  wheel_time_t x_due_r;
  period_delta_t x_ahead_r;
  distance_t x_distance_r;

  period_delta_t c_ahead;
  logic [STAMP_W-1:0] shifted_delta;
  logic below_cycle;

  // A node is due in the first cycle whose stamp is not before its due stamp, so the
  // difference in cycles is rounded up
  assign shifted_delta = STAMP_W'($signed(a_delta_r) >>> cycle_shift);
  assign below_cycle = |(a_delta_r & ((STAMP_W'(1) << cycle_shift) - 1'b1));
  assign c_ahead = period_delta_t'(c_due_r[TIME_W-1:SLOT_BITS] - cursor_period);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
      x_valid_r <= 1'b0;
    end else if (!freeze) begin
      a_valid_r <= insert_take;
      b_valid_r <= a_valid_r;
      c_valid_r <= b_valid_r;
      x_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!freeze) begin
      a_entry_r <= insert_head[insert_port];
      a_delta_r <= stamp_delta;
      a_now_r   <= wheel_now;
      b_entry_r <= a_entry_r;
      b_delta_r <= shifted_delta[TIME_W-1:0];
      b_round_r <= below_cycle;
      b_now_r   <= a_now_r;
      c_entry_r <= b_entry_r;
      c_due_r   <= b_now_r + b_delta_r + TIME_W'(b_round_r);
      x_entry_r <= c_entry_r;
      x_due_r   <= c_due_r;
      x_ahead_r <= c_ahead;
      x_distance_r <= distance_of(c_ahead, cursor_cross);
    end else begin
      // Held at placement: follow the cursor into the next period
      x_ahead_r <= x_ahead_r - period_delta_t'(x_distance_r.lag);
      x_distance_r <= distance_of(x_ahead_r - period_delta_t'(x_distance_r.lag), cursor_cross);
    end
  end

  // Insertion that waited at placement, and the cascade stall it causes
  logic insert_waited_r;
  logic cascade_stall;

  // Cascade: level-1 slot of the next period, walked into level 0
  logic [SLOT_BITS-1:0] cascade_slot;
  logic [WORD_SIZE-1:0] level1_word;
  logic [LEVEL1_WORDS-1:0] level1_summary;
  logic [LEVEL1_INDEX_W-1:0] cascade_word;
  logic cascade_occupied;
  logic cascade_take;
  logic cascade_take_r;
  logic cascade_chain_valid;
  tag_t cascade_chain_head;
  tag_t cascade_chain_tail;
  logic cascade_walk_r;
  tag_t cascade_node_r;
  tag_t cascade_last_r;
  logic cascade_continue;
  logic cascade_issue;
  tag_t cascade_issue_node;
  tag_t level1_next;
  wheel_time_t cascade_due;

  logic cascade_push_valid_r;
  tag_t cascade_push_node_r;
  logic [2*SLOT_BITS-1:0] cascade_push_due_r;
  period_delta_t cascade_push_ahead_r;
  distance_t cascade_push_distance_r;
  period_delta_t cascade_ahead;
  period_delta_t cascade_ahead_held;
  logic cascade_busy;
  logic cascade_done;

  assign cascade_slot = cursor_period[SLOT_BITS-1:0] + 1'b1;
  assign cascade_occupied = level1_word[cascade_slot[WORD_W-1:0]];

  if (LEVEL1_WORDS > 1) begin : g_cascade_word
    assign cascade_word = cascade_slot[SLOT_BITS-1:WORD_W];
  end else begin : g_cascade_one_word
    assign cascade_word = '0;
  end
  assign cascade_stall = x_valid_r && insert_waited_r && cascade_push_valid_r;
  assign cascade_continue = cascade_walk_r && (cascade_node_r != cascade_last_r);
  assign cascade_issue = (cascade_continue || cascade_chain_valid) && !cascade_stall;
  assign cascade_issue_node = cascade_continue ? level1_next : cascade_chain_head;
  assign cascade_busy = cascade_take_r || cascade_walk_r || cascade_push_valid_r;
  assign cascade_take = cascade_occupied && !cascade_busy;
  // The cursor may enter the period while the last node is still in the push stage, because
  // that node is a stop of the cursor until it is pushed. A stalled walk stage keeps the period
  // open, as its node is not a stop yet.
  assign cascade_done = !cascade_occupied && !cascade_take_r && !cascade_continue &&
      !(cascade_walk_r && cascade_stall);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cascade_take_r <= 1'b0;
      cascade_walk_r <= 1'b0;
      cascade_push_valid_r <= 1'b0;
    end else begin
      cascade_take_r <= cascade_take;
      if (!cascade_stall) begin
        cascade_walk_r <= cascade_issue;
        cascade_push_valid_r <= cascade_walk_r;
      end
    end
  end

  assign cascade_ahead = period_delta_t'(cascade_due[TIME_W-1:SLOT_BITS] - cursor_period);
  assign cascade_ahead_held = cascade_push_ahead_r - period_delta_t'(cascade_push_distance_r.lag);

  // A stalled cascade holds its walk and push stages. The read data of the walk stage holds too,
  // as no read is issued.
  always_ff @(posedge i_clk) begin
    if (cascade_issue) begin
      cascade_node_r <= cascade_issue_node;
      cascade_last_r <= cascade_continue ? cascade_last_r : cascade_chain_tail;
    end
    if (!cascade_stall) begin
      cascade_push_node_r <= cascade_node_r;
      cascade_push_due_r <= cascade_due[2*SLOT_BITS-1:0];
      cascade_push_ahead_r <= cascade_ahead;
      cascade_push_distance_r <= distance_of(cascade_ahead, cursor_cross);
    end else begin
      cascade_push_ahead_r <= cascade_ahead_held;
      cascade_push_distance_r <= distance_of(cascade_ahead_held, cursor_cross);
    end
  end

  // Push ports: the cascade has priority, and an insertion that waited a cycle goes first while
  // the cascade stalls for a cycle, so a large level-1 slot never holds insertions for long
  placement_t insert_place;
  placement_t cascade_place;
  logic insert_go;
  logic level0_push;
  logic [RING_W-1:0] level0_push_slot;
  tag_t level0_push_node;
  logic level1_push;
  logic [SLOT_BITS-1:0] level1_push_slot;
  tag_t level1_push_node;

  assign insert_place = place(
      x_distance_r, x_due_r[2*SLOT_BITS-1:0], cursor_period[SLOT_BITS-1:0], cursor_offset
  );
  assign cascade_place = place(
      cascade_push_distance_r, cascade_push_due_r, cursor_period[SLOT_BITS-1:0], cursor_offset
  );

  always_comb begin
    level0_push = 1'b0;
    level0_push_slot = insert_place.level0_slot;
    level0_push_node = x_entry_r.tag;
    level1_push = 1'b0;
    level1_push_slot = insert_place.level1_slot;
    level1_push_node = x_entry_r.tag;
    insert_go = 1'b0;

    if (cascade_push_valid_r && !cascade_stall) begin
      if (cascade_place.to_level0) begin
        level0_push = 1'b1;
        level0_push_slot = cascade_place.level0_slot;
        level0_push_node = cascade_push_node_r;
      end else begin
        level1_push = 1'b1;
        level1_push_slot = cascade_place.level1_slot;
        level1_push_node = cascade_push_node_r;
      end
    end

    if (x_valid_r) begin
      if (insert_place.to_level0 && !level0_push) begin
        insert_go   = 1'b1;
        level0_push = 1'b1;
      end else if (!insert_place.to_level0 && !level1_push) begin
        insert_go   = 1'b1;
        level1_push = 1'b1;
      end
    end
  end

  assign freeze = x_valid_r && !insert_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      insert_waited_r <= 1'b0;
    end else begin
      insert_waited_r <= freeze;
    end
  end

  // Level 1
  gv_slot_lists #(
      .NODES (NODES),
      .SLOTS (SLOTS),
      .WORD_W(WORD_W)
  ) u_level1 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (level1_push),
      .i_push_slot  (level1_push_slot),
      .i_push_node  (level1_push_node),
      .i_take_valid (cascade_take),
      .i_take_slot  (cascade_slot),
      .o_chain_valid(cascade_chain_valid),
      .o_chain_head (cascade_chain_head),
      .o_chain_tail (cascade_chain_tail),
      .i_link_read  (cascade_issue),
      .i_link_node  (cascade_issue_node),
      .o_link_next  (level1_next),
      .i_word_index (cascade_word),
      .o_word       (level1_word),
      .o_summary    (level1_summary)
  );

  // Due time copy for the cascade
  gv_ram_1r1w #(
      .WIDTH(TIME_W),
      .DEPTH(NODES)
  ) u_due_copy (
      .i_clk  (i_clk),
      .i_we   (insert_go),
      .i_waddr(x_entry_r.tag),
      .i_wdata(x_due_r),
      .i_re   (cascade_issue),
      .i_raddr(cascade_issue_node),
      .o_rdata(cascade_due)
  );

  // Level 0 and the cursor
  logic [LEVEL0_INDEX_W-1:0] cursor_word;
  logic [WORD_SIZE-1:0] level0_word;
  logic [2*LEVEL1_WORDS-1:0] level0_summary;
  logic cursor_hold;
  logic expiry_take;
  logic [RING_W-1:0] expiry_take_slot;
  logic expiry_take_r;
  logic expiry_chain_valid;
  tag_t expiry_chain_head;
  tag_t expiry_chain_tail;
  logic chain_room;
  logic [$clog2(CHAIN_DEPTH+1)-1:0] chain_count;
  logic chain_empty;
  logic chain_full;
  tag_t chain_head;
  tag_t chain_tail;
  logic expiry_walk_r;
  logic ready_push_ready;
  tag_t expiry_node_r;
  tag_t expiry_last_r;
  logic expiry_continue;
  logic expiry_issue;
  tag_t expiry_issue_node;
  tag_t level0_next;
  tc_t expiry_tc;

  assign chain_room = (32'(chain_count) + 32'(expiry_take_r)) < CHAIN_DEPTH;

  // Pushes into the cursor's period are stops for this cycle's cursor move, found through the
  // occupancy words from the next cycle on. A push into or behind the cursor's slot holds it.
  logic [1:0] cursor_stop;
  logic [1:0][SLOT_BITS-1:0] cursor_stop_offset;

  assign cursor_stop = {
    cascade_push_valid_r && this_period(
        cascade_push_distance_r.lag, cascade_push_distance_r.zero, cascade_push_distance_r.one
    ),
    x_valid_r && this_period(x_distance_r.lag, x_distance_r.zero, x_distance_r.one)
  };
  assign cursor_stop_offset = {cascade_push_due_r[SLOT_BITS-1:0], x_due_r[SLOT_BITS-1:0]};
  assign cursor_hold = (x_valid_r && before_period(
      x_distance_r.lag, x_distance_r.negative, x_distance_r.zero
  )) ||
      (cursor_stop[0] && (cursor_stop_offset[0] <= cursor_offset)) ||
      (cursor_stop[1] && (cursor_stop_offset[1] <= cursor_offset));

  gv_wheel_cursor #(
      .SLOT_BITS  (SLOT_BITS),
      .PERIOD_BITS(PERIOD_BITS),
      .STOPS      (2)
  ) u_cursor (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_summary     (level0_summary),
      .i_word        (level0_word),
      .o_word_index  (cursor_word),
      .i_stop_valid  (cursor_stop),
      .i_stop_offset (cursor_stop_offset),
      .i_hold        (cursor_hold),
      .i_chain_room  (chain_room),
      .i_cascade_done(cascade_done),
      .o_take_valid  (expiry_take),
      .o_take_slot   (expiry_take_slot),
      .o_period      (cursor_period),
      .o_offset      (cursor_offset),
      .o_cross       (cursor_cross),
      .o_now         (wheel_now)
  );

  gv_slot_lists #(
      .NODES (NODES),
      .SLOTS (2 * SLOTS),
      .WORD_W(WORD_W)
  ) u_level0 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (level0_push),
      .i_push_slot  (level0_push_slot),
      .i_push_node  (level0_push_node),
      .i_take_valid (expiry_take),
      .i_take_slot  (expiry_take_slot),
      .o_chain_valid(expiry_chain_valid),
      .o_chain_head (expiry_chain_head),
      .o_chain_tail (expiry_chain_tail),
      .i_link_read  (expiry_issue),
      .i_link_node  (expiry_issue_node),
      .o_link_next  (level0_next),
      .i_word_index (cursor_word),
      .o_word       (level0_word),
      .o_summary    (level0_summary)
  );

  // Taken chains wait in slot order for the expiry walk
  gv_fifo #(
      .WIDTH(2 * NODE_BITS),
      .DEPTH(CHAIN_DEPTH)
  ) u_chains (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (expiry_chain_valid),
      .i_wdata({expiry_chain_head, expiry_chain_tail}),
      .o_full (chain_full),
      .i_pop  (expiry_issue && !expiry_continue),
      .o_rdata({chain_head, chain_tail}),
      .o_empty(chain_empty),
      .o_count(chain_count)
  );

  // The walk holds while the ready lists take their link write port. The link and class reads
  // keep their data until the next read.
  assign expiry_continue = expiry_walk_r && (expiry_node_r != expiry_last_r);
  assign expiry_issue = (expiry_continue || !chain_empty) && ready_push_ready;
  assign expiry_issue_node = expiry_continue ? level0_next : chain_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expiry_take_r <= 1'b0;
      expiry_walk_r <= 1'b0;
    end else begin
      expiry_take_r <= expiry_take;
      if (ready_push_ready) begin
        expiry_walk_r <= expiry_issue;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (expiry_issue) begin
      expiry_node_r <= expiry_issue_node;
      expiry_last_r <= expiry_continue ? expiry_last_r : chain_tail;
    end
  end

  // Class copy for the expiry walk
  gv_ram_1r1w #(
      .WIDTH(TC_W),
      .DEPTH(NODES)
  ) u_class_copy (
      .i_clk  (i_clk),
      .i_we   (insert_go),
      .i_waddr(x_entry_r.tag),
      .i_wdata(x_entry_r.node.tc),
      .i_re   (expiry_issue),
      .i_raddr(expiry_issue_node),
      .o_rdata(expiry_tc)
  );

  // Ready lists
  logic [TC_COUNT-1:0][NODE_BITS-1:0] head_tag;

  gv_ready_lists #(
      .NODES(NODES)
  ) u_ready (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_paused             (i_xoff),
      .i_push_valid         (expiry_walk_r && ready_push_ready),
      .i_push_tc            (expiry_tc),
      .i_push_node          (expiry_node_r),
      .o_push_ready         (ready_push_ready),
      .i_payload_write      (insert_go),
      .i_payload_node       (x_entry_r.tag),
      .i_payload_qpn        (x_entry_r.node.qpn),
      .i_payload_incarnation(x_entry_r.node.incarnation),
      .i_payload_allowance  (x_entry_r.node.allowance),
      .i_tomb_valid         (i_tomb_ins_valid),
      .i_tomb_qpn           (i_tomb_ins_qpn),
      .i_tomb_incarnation   (i_tomb_ins_incarnation),
      .o_check_qpn          (o_tomb_check_qpn),
      .o_check_incarnation  (o_tomb_check_incarnation),
      .i_check_hit          (i_tomb_check_hit),
      .o_head_valid         (o_head_valid),
      .o_head_qpn           (o_head_qpn),
      .o_head_incarnation   (o_head_incarnation),
      .o_head_allowance     (o_head_allowance),
      .o_head_tag           (head_tag),
      .o_head_dead          (o_head_dead),
      .o_backlog            (o_class_backlog),
      .i_grant_pop          (i_grant_pop),
      .i_grant_tc           (i_grant_tc),
      .i_discard_pop        (i_discard_pop),
      .i_discard_tc         (i_discard_tc)
  );

  assign o_head_tag = head_tag;

  // Node pool
  gv_node_pool #(
      .NODES(NODES)
  ) u_pool (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_alloc_valid  (i_alloc_valid),
      .i_alloc_tc     (i_alloc_tc),
      .o_alloc_ok     (o_alloc_ok),
      .o_alloc_tag    (o_alloc_tag),
      .i_free_valid   (i_free_valid),
      .i_free_tag     (i_free_tag),
      .i_discard_valid(i_discard_pop),
      .i_discard_tag  (head_tag[i_discard_tc]),
      .o_discard_ready(o_discard_ready)
  );

  // Completion correction: allowance copy read by tag
  allow_t cpl_allowance;
  logic cpl_valid_r;
  tc_t cpl_tc_r;
  bytes_t cpl_bytes_r;

  gv_ram_1r1w #(
      .WIDTH(ALLOW_W),
      .DEPTH(NODES)
  ) u_allowance_copy (
      .i_clk  (i_clk),
      .i_we   (insert_go),
      .i_waddr(x_entry_r.tag),
      .i_wdata(x_entry_r.node.allowance),
      .i_re   (i_cpl_valid),
      .i_raddr(i_cpl_tag),
      .o_rdata(cpl_allowance)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r  <= 1'b0;
      o_corr_valid <= 1'b0;
    end else begin
      cpl_valid_r  <= i_cpl_valid;
      o_corr_valid <= cpl_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cpl_tc_r <= i_cpl_tc;
    cpl_bytes_r <= i_cpl_bytes;
    o_corr_tc <= cpl_tc_r;
    o_corr_delta <= $signed({1'b0, BYTES_W'(cpl_allowance)}) - $signed({1'b0, cpl_bytes_r});
  end

  logic unused;
  assign unused = ^{i_cfg, shifted_delta, chain_full, x_entry_r.node.due, level1_summary};

`ifndef SYNTHESIS
  // Level 1 is never pushed into the slot being cascaded
  a_level1_not_cascade_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      level1_push |-> level1_push_slot != cascade_slot);

  // Cascaded nodes are due in the cursor's period or later
  a_cascade_not_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cascade_push_valid_r |-> !before_period(
      cascade_push_distance_r.lag, cascade_push_distance_r.negative, cascade_push_distance_r.zero
  ));

  // The cascade is finished before the cursor enters the period
  a_cross_after_cascade :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cursor_cross |-> cascade_done);

  // A level-0 push never lands behind the cursor
  a_push_not_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      level0_push && (level0_push_slot[SLOT_BITS] == cursor_period[0]) |->
      level0_push_slot[SLOT_BITS-1:0] >= cursor_offset);

  // An insertion waits at most one cycle at placement
  a_insert_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) freeze |=> !freeze);

  // A take is returned while the cascade pipeline is empty, so a stall never drops it
  a_chain_not_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cascade_chain_valid |-> !cascade_stall);

  a_chain_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expiry_chain_valid |-> !chain_full);

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_ins_valid, i_free_valid, i_cpl_valid, i_grant_pop, i_discard_pop, i_alloc_valid}
  ));

  // Insert handshake: valid holds until accepted
  for (genvar port = 0; port < 2; port++) begin : g_insert_check
    a_insert_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ins_valid[port] && !o_ins_ready[port] |=> i_ins_valid[port] &&
        $stable(
        i_ins_node[port]
    ) && $stable(
        i_ins_tag[port]
    ));
  end

  a_discard_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_discard_pop |-> o_discard_ready);
`endif

endmodule
