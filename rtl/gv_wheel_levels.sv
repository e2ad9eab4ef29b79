// Timing wheel levels: the insert pipeline, placement, level 1 in two halves with a cascade each,
// the three level-0 stack sets and the cursor. A node taken from an insert skid gets its due cycle
// and is pushed into a level-0 slot (this and the next period), a level-1 slot (later periods) or
// the last level-1 slot (beyond the horizon). Insertions and the moves of each cascade push into
// level 0 through sets of their own, and the cursor releases one level-0 slot a cycle to the
// expiry walk.
module gv_wheel_levels
  import gv_pkg::*;
#(
    parameter  int NODES       = 4096,
    parameter  int SLOT_BITS   = 10,
    parameter  int PERIOD_BITS = 16,
    parameter  int BANK_DEPTH  = 128,
    localparam int NODE_BITS   = $clog2(NODES)
) (
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  cfg_t   i_cfg,
    input  stamp_t i_now,
    output logic   o_ready,

    // Node taken from an insert skid
    input logic                   i_insert_valid,
    input logic   [NODE_BITS-1:0] i_insert_tag,
    input tc_t                    i_insert_tc,
    input stamp_t                 i_insert_due,

    // Release into the ready lists
    output logic                 o_release_valid,
    output logic [NODE_BITS-1:0] o_release_node,
    output tc_t                  o_release_tc,
    input  logic                 i_release_ready
);

  localparam int SLOTS = 1 << SLOT_BITS;
  localparam int RING_W = SLOT_BITS + 1;
  localparam int TIME_W = PERIOD_BITS + SLOT_BITS;
  localparam int STAMP_W = TICK_W + FRAC_W;
  localparam int REACH = SLOTS - 1;
  localparam int REPARK_DEPTH = 2;

  typedef logic [NODE_BITS-1:0] tag_t;
  typedef logic [TIME_W-1:0] wheel_time_t;
  typedef logic signed [PERIOD_BITS-1:0] ahead_t;

  typedef struct packed {
    tag_t        tag;
    wheel_time_t due;
  } repark_t;

  // Where a node goes, from its due cycle and its distance in periods from the cursor
  typedef struct packed {
    logic                 late;
    logic                 to_level0;
    logic                 beyond;
    logic [RING_W-1:0]    level0_slot;
    logic [SLOT_BITS-1:0] level1_slot;
  } placement_t;

  wheel_time_t now;
  logic [PERIOD_BITS-1:0] next_period;
  logic period_step;

  // Due now or earlier: the slot after the cursor, which is taken next cycle
  function automatic placement_t place(ahead_t ahead, logic [2*SLOT_BITS-1:0] due,
                                       logic [2*SLOT_BITS-1:0] at);
    placement_t placement;
    placement.late = (ahead < 0) || ((ahead == '0) && (due[SLOT_BITS-1:0] <= at[SLOT_BITS-1:0]));
    placement.to_level0 = (ahead <= ahead_t'(1));
    placement.beyond = (ahead > ahead_t'(REACH));
    placement.level0_slot = placement.late ? at[RING_W-1:0] + 1'b1 : due[RING_W-1:0];
    placement.level1_slot = placement.beyond ? at[2*SLOT_BITS-1:SLOT_BITS] + SLOT_BITS'(REACH) :
        due[2*SLOT_BITS-1:SLOT_BITS];
    return placement;
  endfunction

  // Reset, then the slot arrays clear
  logic reset_done_r;
  logic [4:0] list_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_done_r <= 1'b0;
    end else begin
      reset_done_r <= 1'b1;
    end
  end

  assign o_ready = reset_done_r && (&list_ready);

  // Insert pipeline: stamp difference, cycles, due cycle, placement
  logic [4:0] cycle_shift;
  logic [STAMP_W-1:0] stamp_delta;

  assign cycle_shift = 5'(FRAC_W) - ((i_cfg.tb_shift > 4'(TB_SHIFT_MAX)) ? 5'(TB_SHIFT_MAX)
                                                                           : 5'(i_cfg.tb_shift));
  assign stamp_delta = i_insert_due - i_now;

  logic a_valid_r;
  tag_t a_tag_r;
  logic [STAMP_W-1:0] a_delta_r;
  wheel_time_t a_now_r;

  logic b_valid_r;
  tag_t b_tag_r;
  wheel_time_t b_delta_r;
  logic b_round_r;
  wheel_time_t b_now_r;

  logic c_valid_r;
  tag_t c_tag_r;
  wheel_time_t c_due_r;

  logic x_valid_r;
  tag_t x_tag_r;
  wheel_time_t x_due_r;
  ahead_t x_ahead_r;

  logic [STAMP_W-1:0] shifted_delta;
  logic below_cycle;

  // A node is due in the first cycle whose stamp is not before its due stamp, so the
  // difference in cycles is rounded up
  assign shifted_delta = STAMP_W'($signed(a_delta_r) >>> cycle_shift);
  assign below_cycle   = |(a_delta_r & ((STAMP_W'(1) << cycle_shift) - 1'b1));

  // Reparked nodes enter placement in a cycle without an insertion
  repark_t repark_in;
  repark_t repark;
  logic repark_push;
  logic repark_full;
  logic repark_empty;
  logic repark_go;
  logic [$clog2(REPARK_DEPTH+1)-1:0] repark_count;
  wheel_time_t x_due_in;

  assign repark_go = !c_valid_r && !repark_empty;
  assign x_due_in  = c_valid_r ? c_due_r : repark.due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
      x_valid_r <= 1'b0;
    end else begin
      a_valid_r <= i_insert_valid;
      b_valid_r <= a_valid_r;
      c_valid_r <= b_valid_r;
      x_valid_r <= c_valid_r || repark_go;
    end
  end

  always_ff @(posedge i_clk) begin
    a_tag_r   <= i_insert_tag;
    a_delta_r <= stamp_delta;
    a_now_r   <= now;
    b_tag_r   <= a_tag_r;
    b_delta_r <= shifted_delta[TIME_W-1:0];
    b_round_r <= below_cycle;
    b_now_r   <= a_now_r;
    c_tag_r   <= b_tag_r;
    c_due_r   <= b_now_r + b_delta_r + TIME_W'(b_round_r);
    x_tag_r   <= c_valid_r ? c_tag_r : repark.tag;
    x_due_r   <= x_due_in;
    x_ahead_r <= ahead_t'(x_due_in[TIME_W-1:SLOT_BITS] - next_period);
  end

  // Placement of insertions and cascade moves. Level 1 is kept in two halves by the node's low
  // tag bit, each with a cascade of its own, so two nodes can move down in a cycle.
  placement_t insert_place;
  placement_t [1:0] move_place;
  logic [1:0] move_valid;
  tag_t [1:0] move_node;
  wheel_time_t [1:0] move_due;
  ahead_t [1:0] move_ahead;
  logic [1:0] move_hold;
  logic [1:0] move_level0;
  logic [1:0] move_late;
  logic [1:0] move_repark;
  logic late_half;
  logic late_offer;
  logic late_take;
  logic late_level0;
  tag_t late_level0_node;
  logic late_level0_ready;
  logic late_level0_push;
  logic insert_level0;
  logic insert_level1;

  assign insert_place = place(x_ahead_r, x_due_r[2*SLOT_BITS-1:0], now[2*SLOT_BITS-1:0]);
  assign insert_level0 = x_valid_r && insert_place.to_level0;
  assign insert_level1 = x_valid_r && !insert_place.to_level0;

  // Level 0 has a set for insertions and one for each cascade half, and the cascade set of a half
  // writes its links into that half's bank. A push of a cascade set therefore waits while an
  // insertion pushes a node of the same bank. A node moved after its due cycle goes to the
  // cursor's late stage, the even half first, and one that the late stage hands back goes into its
  // half's cascade set ahead of that half's own move. A move back into level 1 waits for room in
  // the repark queue, the even half first.
  assign late_half = !move_late[0];
  assign late_offer = move_late != '0;
  assign late_level0_ready = !(insert_level0 && (x_tag_r[0] == late_level0_node[0]));
  assign late_level0_push = late_level0 && late_level0_ready;

  for (genvar half = 0; half < 2; half++) begin : g_move
    assign move_place[half] = place(
        move_ahead[half], move_due[half][2*SLOT_BITS-1:0], now[2*SLOT_BITS-1:0]
    );
    assign move_late[half] = move_valid[half] && move_place[half].late;
    assign move_level0[half] = move_valid[half] && move_place[half].to_level0 &&
        !move_place[half].late && !(late_level0 && (late_level0_node[0] == 1'(half))) &&
        !(insert_level0 && (x_tag_r[0] == 1'(half)));
    assign move_repark[half] = move_valid[half] && !move_place[half].to_level0 && !repark_full &&
        ((half == 0) || !move_repark[0]);
    assign move_hold[half] = move_valid[half] && (move_place[half].late ?
        !(late_take && (late_half == 1'(half))) :
        move_place[half].to_level0 ? !move_level0[half] : !move_repark[half]);
  end

  assign repark_push = move_repark != '0;
  assign repark_in = move_repark[0] ?
      '{tag: move_node[0], due: move_due[0]} :
      '{tag: move_node[1], due: move_due[1]};

  gv_fifo #(
      .WIDTH($bits(repark_t)),
      .DEPTH(REPARK_DEPTH)
  ) u_repark (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (repark_push),
      .i_wdata(repark_in),
      .o_full (repark_full),
      .i_pop  (repark_go),
      .o_rdata(repark),
      .o_empty(repark_empty),
      .o_count(repark_count)
  );

  // Level 1, two halves with their cascades
  logic [1:0] level1_push;
  logic [1:0] level1_take;
  logic [1:0][SLOT_BITS-1:0] level1_take_slot;
  logic [1:0] level1_chain_valid;
  tag_t [1:0] level1_chain_head;
  logic [1:0] level1_link_valid;
  tag_t [1:0] level1_link_node;
  tag_t [1:0] level1_link_next;
  logic [1:0] level1_link_last;

  for (genvar half = 0; half < 2; half++) begin : g_level1
    assign level1_push[half] = insert_level1 && (x_tag_r[0] == 1'(half));

    gv_slot_lists #(
        .NODES     (NODES),
        .SLOTS     (SLOTS),
        .BANK_DEPTH((SLOTS < BANK_DEPTH) ? SLOTS : BANK_DEPTH)
    ) u_level1 (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .o_ready      (list_ready[3+half]),
        .i_push_valid (level1_push[half]),
        .i_push_slot  (insert_place.level1_slot),
        .i_push_node  (x_tag_r),
        .o_link_valid (level1_link_valid[half]),
        .o_link_node  (level1_link_node[half]),
        .o_link_next  (level1_link_next[half]),
        .o_link_last  (level1_link_last[half]),
        .i_take_valid (level1_take[half]),
        .i_take_slot  (level1_take_slot[half]),
        .o_chain_valid(level1_chain_valid[half]),
        .o_chain_head (level1_chain_head[half])
    );

    gv_wheel_cascade #(
        .NODES      (NODES),
        .SLOT_BITS  (SLOT_BITS),
        .PERIOD_BITS(PERIOD_BITS)
    ) u_cascade (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_ready      (o_ready),
        .i_period     (now[TIME_W-1:SLOT_BITS]),
        .i_next_period(next_period),
        .i_period_step(period_step),
        .o_take_valid (level1_take[half]),
        .o_take_slot  (level1_take_slot[half]),
        .i_chain_valid(level1_chain_valid[half]),
        .i_chain_head (level1_chain_head[half]),
        .i_link_valid (level1_link_valid[half]),
        .i_link_node  (level1_link_node[half]),
        .i_link_next  (level1_link_next[half]),
        .i_link_last  (level1_link_last[half]),
        .i_due_write  (level1_push[half]),
        .i_due_node   (x_tag_r),
        .i_due        (x_due_r),
        .o_move_valid (move_valid[half]),
        .o_move_node  (move_node[half]),
        .o_move_due   (move_due[half]),
        .o_move_ahead (move_ahead[half]),
        .i_move_hold  (move_hold[half])
    );
  end

  // Level 0: set 0 takes insertions, sets 1 and 2 the moves of the even and odd halves
  logic level0_take;
  logic [RING_W-1:0] level0_take_slot;
  logic [2:0] level0_chain_valid;
  tag_t [2:0] level0_chain_head;
  logic [2:0] level0_link_valid;
  tag_t [2:0] level0_link_node;
  tag_t [2:0] level0_link_next;
  logic [2:0] level0_link_last;
  logic [2:0] level0_push;
  logic [2:0][RING_W-1:0] level0_push_slot;
  tag_t [2:0] level0_push_node;

  assign level0_push[0] = insert_level0;
  assign level0_push_slot[0] = insert_place.level0_slot;
  assign level0_push_node[0] = x_tag_r;

  // A node handed back by the late stage is due, so it takes the slot of the next cycle
  for (genvar half = 0; half < 2; half++) begin : g_level0_push
    logic replace;
    assign replace = late_level0_push && (late_level0_node[0] == 1'(half));
    assign level0_push[1+half] = move_level0[half] || replace;
    assign level0_push_slot[1+half] = replace ? now[RING_W-1:0] + 1'b1 :
        move_place[half].level0_slot;
    assign level0_push_node[1+half] = replace ? late_level0_node : move_node[half];
  end

  for (genvar set = 0; set < 3; set++) begin : g_level0
    gv_slot_lists #(
        .NODES     (NODES),
        .SLOTS     (2 * SLOTS),
        .BANK_DEPTH((2 * SLOTS < BANK_DEPTH) ? 2 * SLOTS : BANK_DEPTH)
    ) u_level0 (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .o_ready      (list_ready[set]),
        .i_push_valid (level0_push[set]),
        .i_push_slot  (level0_push_slot[set]),
        .i_push_node  (level0_push_node[set]),
        .o_link_valid (level0_link_valid[set]),
        .o_link_node  (level0_link_node[set]),
        .o_link_next  (level0_link_next[set]),
        .o_link_last  (level0_link_last[set]),
        .i_take_valid (level0_take),
        .i_take_slot  (level0_take_slot),
        .o_chain_valid(level0_chain_valid[set]),
        .o_chain_head (level0_chain_head[set])
    );
  end

  // Cursor and expiry walk

  gv_wheel_cursor #(
      .NODES       (NODES),
      .SLOT_BITS   (SLOT_BITS),
      .PERIOD_BITS (PERIOD_BITS),
      .RECORD_DEPTH(NODES),
      .SETS        (3)
  ) u_cursor (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ready            (o_ready),
      .o_now              (now),
      .o_next_period      (next_period),
      .o_period_step      (period_step),
      .o_take_valid       (level0_take),
      .o_take_slot        (level0_take_slot),
      .i_chain_valid      (level0_chain_valid),
      .i_chain_head       (level0_chain_head),
      .i_link_valid       (level0_link_valid),
      .i_link_node        (level0_link_node),
      .i_link_next        (level0_link_next),
      .i_link_last        (level0_link_last),
      .i_late_valid       (late_offer),
      .i_late_node        (move_node[late_half]),
      .o_late_take        (late_take),
      .o_late_level0      (late_level0),
      .o_late_level0_node (late_level0_node),
      .i_late_level0_ready(late_level0_ready),
      .i_class_write      (i_insert_valid),
      .i_class_node       (i_insert_tag),
      .i_class_tc         (i_insert_tc),
      .o_push_valid       (o_release_valid),
      .o_push_node        (o_release_node),
      .o_push_tc          (o_release_tc),
      .i_push_ready       (i_release_ready)
  );

  logic unused;
  assign unused = ^{i_cfg, shifted_delta, repark_count, insert_place.late, insert_place.beyond,
                    move_place[0].beyond, move_place[0].level1_slot, move_place[1].beyond,
                    move_place[1].level1_slot};

`ifndef SYNTHESIS
  // Placement never pushes onto the slot the cursor takes in this cycle
  a_level0_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      level0_push[0] |-> (level0_push_slot[0] != now[RING_W-1:0]));

  a_move_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (level0_push[1] |-> (level0_push_slot[1] != now[RING_W-1:0])) and
      (level0_push[2] |-> (level0_push_slot[2] != now[RING_W-1:0])));

  a_insert_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert_valid |-> o_ready);

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_insert_valid, i_release_ready}
  ));
`endif

endmodule
