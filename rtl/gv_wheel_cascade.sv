// Level-1 cascade of one half of the nodes, those with one value of the low tag bit. At the start
// of each period the level-1 slot of the next period is taken, and its chain is walked one node a
// cycle. Each node is handed to the wheel with its due cycle and its distance in periods, which
// the wheel uses to push it into level 0, to the cursor's late stage when it is already due, or
// back into level 1. A refused hand-over holds the walk.
module gv_wheel_cascade #(
    parameter  int NODES       = 4096,
    parameter  int SLOT_BITS   = 10,
    parameter  int PERIOD_BITS = 16,
    localparam int NODE_BITS   = $clog2(NODES),
    localparam int TIME_W      = PERIOD_BITS + SLOT_BITS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ready,

    // Wheel time
    input logic [PERIOD_BITS-1:0] i_period,
    input logic [PERIOD_BITS-1:0] i_next_period,
    input logic                   i_period_step,

    // Level-1 take, chain the next cycle
    output logic                 o_take_valid,
    output logic [SLOT_BITS-1:0] o_take_slot,
    input  logic                 i_chain_valid,
    input  logic [NODE_BITS-1:0] i_chain_head,

    // Level-1 links
    input logic                 i_link_valid,
    input logic [NODE_BITS-1:0] i_link_node,
    input logic [NODE_BITS-1:0] i_link_next,
    input logic                 i_link_last,

    // Due cycles of level-1 nodes
    input logic                 i_due_write,
    input logic [NODE_BITS-1:0] i_due_node,
    input logic [   TIME_W-1:0] i_due,

    // Moved nodes
    output logic                          o_move_valid,
    output logic        [  NODE_BITS-1:0] o_move_node,
    output logic        [     TIME_W-1:0] o_move_due,
    output logic signed [PERIOD_BITS-1:0] o_move_ahead,
    input  logic                          i_move_hold
);

  typedef logic [NODE_BITS-1:0] tag_t;
  typedef logic signed [PERIOD_BITS-1:0] ahead_t;

  typedef struct packed {
    logic next_last;
    tag_t next;
  } link_t;

  // Next period to take. A period is taken once it is at most one ahead of the cursor, and only
  // while no earlier chain is still being walked.
  logic [PERIOD_BITS-1:0] take_period_r;
  logic take_r;
  logic walk_r;
  logic take;

  assign take = i_ready && !take_r && !walk_r &&
      (ahead_t'(take_period_r - i_period) <= ahead_t'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_period_r <= '0;
      take_r <= 1'b0;
    end else begin
      take_r <= take;
      if (take) begin
        take_period_r <= take_period_r + 1'b1;
      end
    end
  end

  assign o_take_valid = take;
  assign o_take_slot  = take_period_r[SLOT_BITS-1:0];

  // Walk: the node in hand has its link and due cycle on the read ports
  link_t link;
  logic [TIME_W-1:0] due;
  tag_t walk_node_r;
  logic load;
  logic issue;
  tag_t read_node;

  assign load = walk_r && !(o_move_valid && i_move_hold);
  assign issue = (take_r && i_chain_valid) || (load && !link.next_last);
  assign read_node = take_r ? i_chain_head : link.next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= 1'b0;
    end else if (issue) begin
      walk_r <= 1'b1;
    end else if (load) begin
      walk_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      walk_node_r <= read_node;
    end
  end

  // Both arrays hold this half's nodes only, indexed by the tag without its low bit
  logic unused;
  assign unused = ^{i_link_node[0], i_due_node[0]};

  gv_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(NODES / 2)
  ) u_link (
      .i_clk  (i_clk),
      .i_we   (i_link_valid),
      .i_waddr(i_link_node[NODE_BITS-1:1]),
      .i_wdata({i_link_last, i_link_next}),
      .i_re   (issue),
      .i_raddr(read_node[NODE_BITS-1:1]),
      .o_rdata(link)
  );

  gv_ram_1r1w #(
      .WIDTH(TIME_W),
      .DEPTH(NODES / 2)
  ) u_due_copy (
      .i_clk  (i_clk),
      .i_we   (i_due_write),
      .i_waddr(i_due_node[NODE_BITS-1:1]),
      .i_wdata(i_due),
      .i_re   (issue),
      .i_raddr(read_node[NODE_BITS-1:1]),
      .o_rdata(due)
  );

  // Hand-over. A held node follows the cursor into the next period.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_move_valid <= 1'b0;
    end else if (load) begin
      o_move_valid <= 1'b1;
    end else if (!(o_move_valid && i_move_hold)) begin
      o_move_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      o_move_node  <= walk_node_r;
      o_move_due   <= due;
      o_move_ahead <= ahead_t'(due[TIME_W-1:SLOT_BITS] - i_next_period);
    end else if (i_period_step) begin
      o_move_ahead <= o_move_ahead - ahead_t'(1);
    end
  end

`ifndef SYNTHESIS
  // A take finds the walk idle, so a chain never meets a node in hand
  a_take_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_r |-> !walk_r);

  // The cascade is never more than a few periods behind the cursor
  a_take_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_t'(take_period_r - i_period) >= -ahead_t'(1 << (SLOT_BITS - 1)));

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_chain_valid, i_link_valid, i_due_write, i_move_hold}
  ));
`endif

endmodule
