// Per-slot node lists for one wheel level. A push appends a node to its slot's list. A take
// detaches a slot's whole list as a chain {head, tail} and empties the slot, and the caller then
// walks the chain through the link port. Once taken, a chain is never written again, so pushes
// and walks do not interfere. Each array sees at most one read and one write per cycle.
module gv_slot_lists #(
    parameter  int NODES     = 4096,
    parameter  int SLOTS     = 1024,
    localparam int NODE_BITS = $clog2(NODES),
    localparam int SLOT_W    = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Append
    input logic                 i_push_valid,
    input logic [   SLOT_W-1:0] i_push_slot,
    input logic [NODE_BITS-1:0] i_push_node,

    // Detach a slot's list, chain returned the next cycle
    input  logic                 i_take_valid,
    input  logic [   SLOT_W-1:0] i_take_slot,
    output logic                 o_chain_valid,
    output logic [NODE_BITS-1:0] o_chain_head,
    output logic [NODE_BITS-1:0] o_chain_tail,

    // Chain walk, next pointer returned the next cycle
    input  logic                 i_link_read,
    input  logic [NODE_BITS-1:0] i_link_node,
    output logic [NODE_BITS-1:0] o_link_next,

    // Non-empty slots
    output logic [SLOTS-1:0] o_occupied
);

  logic [SLOTS-1:0] occupied_r;
  logic [SLOTS-1:0] occupied_nxt;
  logic take_same_slot;
  logic push_to_list;
  logic push_first;

  // A push in the cycle of a take on its slot starts a new list
  assign take_same_slot = i_take_valid && (i_take_slot == i_push_slot);
  assign push_to_list = i_push_valid && occupied_r[i_push_slot] && !take_same_slot;
  assign push_first = i_push_valid && !push_to_list;

  always_comb begin
    occupied_nxt = occupied_r;
    if (i_take_valid) begin
      occupied_nxt[i_take_slot] = 1'b0;
    end
    if (i_push_valid) begin
      occupied_nxt[i_push_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupied_r <= '0;
    end else begin
      occupied_r <= occupied_nxt;
    end
  end

  assign o_occupied = occupied_r;

  // Head, written only by a push into an empty slot
  gv_ram_1r1w #(
      .WIDTH(NODE_BITS),
      .DEPTH(SLOTS)
  ) u_head (
      .i_clk  (i_clk),
      .i_we   (push_first),
      .i_waddr(i_push_slot),
      .i_wdata(i_push_node),
      .i_re   (i_take_valid),
      .i_raddr(i_take_slot),
      .o_rdata(o_chain_head)
  );

  // Tail copy for appends: read and written in the same cycle, the read returns the old tail
  logic [NODE_BITS-1:0] old_tail;

  gv_ram_1r1w #(
      .WIDTH(NODE_BITS),
      .DEPTH(SLOTS)
  ) u_tail_push (
      .i_clk  (i_clk),
      .i_we   (i_push_valid),
      .i_waddr(i_push_slot),
      .i_wdata(i_push_node),
      .i_re   (push_to_list),
      .i_raddr(i_push_slot),
      .o_rdata(old_tail)
  );

  // Tail copy for takes
  gv_ram_1r1w #(
      .WIDTH(NODE_BITS),
      .DEPTH(SLOTS)
  ) u_tail_take (
      .i_clk  (i_clk),
      .i_we   (i_push_valid),
      .i_waddr(i_push_slot),
      .i_wdata(i_push_node),
      .i_re   (i_take_valid),
      .i_raddr(i_take_slot),
      .o_rdata(o_chain_tail)
  );

  // Link of the old tail, written the cycle after the append
  logic link_write_r;
  logic [NODE_BITS-1:0] link_node_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_write_r <= 1'b0;
    end else begin
      link_write_r <= push_to_list;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_to_list) begin
      link_node_r <= i_push_node;
    end
  end

  gv_ram_1r1w #(
      .WIDTH(NODE_BITS),
      .DEPTH(NODES)
  ) u_link (
      .i_clk  (i_clk),
      .i_we   (link_write_r),
      .i_waddr(old_tail),
      .i_wdata(link_node_r),
      .i_re   (i_link_read),
      .i_raddr(i_link_node),
      .o_rdata(o_link_next)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_chain_valid <= 1'b0;
    end else begin
      o_chain_valid <= i_take_valid;
    end
  end

`ifndef SYNTHESIS
  a_take_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take_valid |-> occupied_r[i_take_slot])
  else $error("take of an empty slot");

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_push_valid, i_take_valid, i_link_read}
  ));
`endif

endmodule
