// Wheel proof harness: numbered nodes with ghost state around gv_wheel_levels, checked at the
// release port. A node that the cascade moves after its due cycle counts as due in the cycle after
// the move, or in the slot it is placed in when the late stage hands it back to level 0, and a
// node still in level 1 is not yet due for the order check.
module gv_wheel_formal
  import gv_pkg::*;
#(
    parameter  int NODES       = 8,
    parameter  int SLOT_BITS   = 2,
    parameter  int PERIOD_BITS = 5,
    parameter  int AHEAD_MAX   = 40,
    parameter  int BEHIND_MAX  = 4,
    parameter  int PROGRESS    = 12,
    parameter  int TIME_W      = 26,
    parameter  int BANK_DEPTH  = 128,
    localparam int NODE_BITS   = $clog2(NODES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_insert_valid,
    input logic [NODE_BITS-1:0] i_insert_tag,
    input logic                 i_insert_class,
    input logic [          7:0] i_insert_offset,
    input logic [          5:0] i_insert_fraction,
    input logic                 i_release_ready,

    // Ghost state for a simulation driver
    output logic [NODES-1:0] o_queued,
    output logic             o_ready
);

  // Acceptance to placement: four pipeline stages
  localparam int SKEW = 6;
  localparam int STAMP_W = $bits(stamp_t);

  typedef logic [TIME_W-1:0] time_t;
  typedef logic signed [TIME_W-1:0] time_delta_t;

  // Ghost time is modulo 2^TIME_W cycles. The stamps are built in 32 bits, so a narrow ghost
  // time only has to cover the depth of a proof.
  function automatic logic later(time_t a, time_t b, int margin);
    return time_delta_t'(a - b) > time_delta_t'(margin);
  endfunction

  // Harness state. Set by the first reset; the solver starts every trace in reset.
  logic started_r = 1'b0;
  time_t now_r;
  logic [NODES-1:0] queued_r;
  time_t [NODES-1:0] due_r;
  time_t [NODES-1:0] effective_r;
  time_t [NODES-1:0] accepted_r;
  logic [NODES-1:0] class_r;
  logic [NODES-1:0] level1_r;

  // Configuration: TB_SHIFT 10, so a stamp is the cycle count times 64
  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.tb_shift = 4'd10;
  end

  logic [STAMP_W-1:0] stamp_now;
  logic [STAMP_W-1:0] insert_due;
  time_t insert_cycle;

  assign stamp_now = STAMP_W'(now_r) << 6;
  assign insert_due = stamp_now + (STAMP_W'($signed(
      i_insert_offset
  )) << 6) + STAMP_W'(i_insert_fraction);

  // Eligible in the first cycle whose stamp is not before the due stamp
  assign insert_cycle = now_r + time_t'($signed(
      i_insert_offset
  )) + time_t'(i_insert_fraction != '0);

  logic ready;
  logic release_valid;
  logic [NODE_BITS-1:0] release_node;
  tc_t release_tc;

  gv_wheel_levels #(
      .NODES      (NODES),
      .SLOT_BITS  (SLOT_BITS),
      .PERIOD_BITS(PERIOD_BITS),
      .BANK_DEPTH (BANK_DEPTH)
  ) u_levels (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_now          (stamp_now),
      .o_ready        (ready),
      .i_insert_valid (i_insert_valid),
      .i_insert_tag   (i_insert_tag),
      .i_insert_tc    (tc_t'(i_insert_class)),
      .i_insert_due   (insert_due),
      .o_release_valid(release_valid),
      .o_release_node (release_node),
      .o_release_tc   (release_tc),
      .i_release_ready(i_release_ready)
  );

  assign o_queued = queued_r;
  assign o_ready  = ready;

  // Ghost state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b1;
      now_r <= '0;
      queued_r <= '0;
      level1_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
      if (i_insert_valid) begin
        queued_r[i_insert_tag] <= 1'b1;
        class_r[i_insert_tag] <= i_insert_class;
        due_r[i_insert_tag] <= insert_cycle;
        effective_r[i_insert_tag] <= insert_cycle;
        accepted_r[i_insert_tag] <= now_r;
      end
      if (u_levels.insert_level1) begin
        level1_r[u_levels.x_tag_r] <= 1'b1;
      end
      for (int half = 0; half < 2; half++) begin
        if (u_levels.move_level0[half]) begin
          level1_r[u_levels.move_node[half]] <= 1'b0;
        end
      end
      if (u_levels.late_take) begin
        level1_r[u_levels.move_node[u_levels.late_half]] <= 1'b0;
        effective_r[u_levels.move_node[u_levels.late_half]] <= now_r + 1'b1;
      end
      if (u_levels.late_level0_push) begin
        effective_r[u_levels.late_level0_node] <= now_r + 1'b1;
      end
      if (release_valid) begin
        queued_r[release_node] <= 1'b0;
        level1_r[release_node] <= 1'b0;
      end
    end
  end

  // Checks on the release port
  function automatic logic overtaken(logic [NODE_BITS-1:0] tag);
    logic found;
    found = 1'b0;
    for (int other = 0; other < NODES; other++) begin
      if ((other != int'(tag)) && queued_r[other] && !level1_r[other] &&
          (class_r[other] == class_r[tag]) && later(
              effective_r[tag], effective_r[other], 0
          ) && later(
              accepted_r[tag], accepted_r[other], SKEW
          )) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic stuck();
    logic found;
    found = 1'b0;
    for (int tag = 0; tag < NODES; tag++) begin
      if (queued_r[tag] && later(
              now_r, effective_r[tag], PROGRESS
          ) && later(
              now_r, accepted_r[tag], PROGRESS
          )) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic release_ghost_ok;
  logic release_due_ok;
  logic release_order_ok;

  assign release_ghost_ok = !release_valid ||
      (queued_r[release_node] && (release_tc == tc_t'(class_r[release_node])));
  assign release_due_ok = !release_valid || !later(due_r[release_node], now_r, 0);
  assign release_order_ok = !release_valid || !overtaken(release_node);

`ifdef FORMAL
  // Environment: skids hand over free tags while the wheel is ready, and the ready lists hold a
  // release for at most one cycle in a row
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_insert_valid) begin
      assume (ready);
      assume (!queued_r[i_insert_tag]);
      assume (($signed(i_insert_offset) >= -BEHIND_MAX) && ($signed(i_insert_offset) <= AHEAD_MAX));
    end
  end

  logic held_r;

  always_ff @(posedge i_clk) begin
    held_r <= !i_release_ready;
    if (held_r) assume (i_release_ready);
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // Nothing duplicated or invented: every release is a queued node of its class
      assert (release_ghost_ok);
      // Never early
      assert (release_due_ok);
      // In due order within a class
      assert (release_order_ok);
      // Nothing lost: every queued node is released within the bound
      assert (!stuck());
    end
  end
`else
  a_release_ghost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_ghost_ok);

  a_release_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_due_ok);

  a_release_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_order_ok);

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stuck());

  // The driver keeps to the environment rules
  a_insert_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_insert_valid |-> ready && !queued_r[i_insert_tag]);

  a_hold_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_release_ready |=> i_release_ready);
`endif

endmodule
