// Scheduler node pool with per-class quotas. Tags are handed out fresh in order after reset and
// then from a free FIFO. Each node remembers the class it was charged to, so a later class change
// of its QP cannot unbalance the quota counts.
module gv_node_pool
  import gv_pkg::*;
#(
    parameter  int NODES         = 4096,
    parameter  int DISCARD_DEPTH = 4,
    localparam int NODE_BITS     = $clog2(NODES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Allocation
    input  logic                 i_alloc_valid,
    input  tc_t                  i_alloc_tc,
    output logic                 o_alloc_ok,
    output logic [NODE_BITS-1:0] o_alloc_tag,

    // Return from lane T
    input logic                 i_free_valid,
    input logic [NODE_BITS-1:0] i_free_tag,

    // Return of a discarded node
    input  logic                 i_discard_valid,
    input  logic [NODE_BITS-1:0] i_discard_tag,
    output logic                 o_discard_ready
);

  localparam int COUNT_W = NODE_BITS + 1;
  localparam int QUOTA_W = 13;

  // Fresh tags and the free FIFO
  logic [COUNT_W-1:0] fresh_r;
  logic fresh_left;
  logic [NODE_BITS-1:0] free_head;
  logic free_empty;
  logic free_full;
  logic [COUNT_W-1:0] free_count;
  logic alloc;
  logic alloc_from_fifo;

  assign fresh_left = (fresh_r != COUNT_W'(NODES));

  // Quota check against the class count
  logic [TC_COUNT-1:0][QUOTA_W-1:0] used_r;
  logic quota_ok;

  // Nothing is handed out in reset or in the cycle it ends
  logic ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // Every class is compared in parallel, so that only the class select lies after i_alloc_tc
  logic [TC_COUNT-1:0] room;
  logic available;

  always_comb begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      room[tc] = (used_r[tc] < i_cfg.node_quota[tc]);
    end
  end

  assign available = ready_r && (fresh_left || !free_empty);
  assign quota_ok = room[i_alloc_tc];
  assign o_alloc_ok = available && quota_ok;
  assign o_alloc_tag = fresh_left ? fresh_r[NODE_BITS-1:0] : free_head;
  assign alloc = i_alloc_valid && o_alloc_ok;
  assign alloc_from_fifo = alloc && !fresh_left;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else if (alloc && fresh_left) begin
      fresh_r <= fresh_r + 1'b1;
    end
  end

  // Discarded nodes wait here for a cycle without a lane T return
  logic [NODE_BITS-1:0] discard_head;
  logic discard_empty;
  logic discard_full;
  logic drain;
  logic [$clog2(DISCARD_DEPTH+1)-1:0] discard_count;

  assign drain = !i_free_valid && !discard_empty;
  assign o_discard_ready = ready_r && !discard_full;

  gv_fifo #(
      .WIDTH(NODE_BITS),
      .DEPTH(DISCARD_DEPTH)
  ) u_discard (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_discard_valid),
      .i_wdata(i_discard_tag),
      .o_full (discard_full),
      .i_pop  (drain),
      .o_rdata(discard_head),
      .o_empty(discard_empty),
      .o_count(discard_count)
  );

  logic returned;
  logic [NODE_BITS-1:0] returned_tag;

  assign returned = i_free_valid || drain;
  assign returned_tag = i_free_valid ? i_free_tag : discard_head;

  gv_fifo #(
      .WIDTH(NODE_BITS),
      .DEPTH(NODES)
  ) u_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (returned),
      .i_wdata(returned_tag),
      .o_full (free_full),
      .i_pop  (alloc_from_fifo),
      .o_rdata(free_head),
      .o_empty(free_empty),
      .o_count(free_count)
  );

  // Class charged per node
  tc_t  returned_tc;
  logic returned_r;

  gv_ram_1r1w #(
      .WIDTH(TC_W),
      .DEPTH(NODES)
  ) u_class (
      .i_clk  (i_clk),
      .i_we   (alloc),
      .i_waddr(o_alloc_tag),
      .i_wdata(i_alloc_tc),
      .i_re   (returned),
      .i_raddr(returned_tag),
      .o_rdata(returned_tc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      returned_r <= 1'b0;
      used_r <= '0;
    end else begin
      returned_r <= returned;
      // The counts one up and one down are ready early, and the allocation only selects
      for (int tc = 0; tc < TC_COUNT; tc++) begin
        logic taken;
        logic given_back;
        taken = alloc && (i_alloc_tc == tc_t'(tc));
        given_back = returned_r && (returned_tc == tc_t'(tc));
        if (taken && !given_back) begin
          used_r[tc] <= used_r[tc] + 1'b1;
        end else if (given_back && !taken) begin
          used_r[tc] <= used_r[tc] - 1'b1;
        end
      end
    end
  end

  logic unused;
  assign unused = ^{i_cfg, free_full, free_count, discard_count};

`ifndef SYNTHESIS
  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) returned |-> !free_full)
  else $error("node returned to a full pool");

  a_discard_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_discard_valid |-> !discard_full);

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_alloc_valid, i_free_valid, i_discard_valid}
  ));

  for (genvar tc = 0; tc < TC_COUNT; tc++) begin : g_check
    a_used_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r[tc]) <= NODES);
  end
`endif

endmodule
