// Level-0 cursor and expiry walk. The cursor follows wheel time exactly, one level-0 slot a
// cycle, and takes the slot in every level-0 stack set. The chains of a slot wait as one record,
// and the expiry walk follows the records in order, one node a cycle, into the ready lists. The
// level-0 links are kept in two banks by the node's low bit, and the wheel never lets two sets
// write one bank in the same cycle.
module gv_wheel_cursor #(
    parameter  int NODES        = 4096,
    parameter  int SLOT_BITS    = 10,
    parameter  int PERIOD_BITS  = 16,
    parameter  int RECORD_DEPTH = 4096,
    parameter  int SETS         = 3,
    localparam int NODE_BITS    = $clog2(NODES),
    localparam int RING_W       = SLOT_BITS + 1,
    localparam int TIME_W       = PERIOD_BITS + SLOT_BITS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ready,

    // Wheel time
    output logic [     TIME_W-1:0] o_now,
    output logic [PERIOD_BITS-1:0] o_next_period,
    output logic                   o_period_step,

    // Takes of every level-0 set, chains the next cycle
    output logic                             o_take_valid,
    output logic [RING_W-1:0]                o_take_slot,
    input  logic [  SETS-1:0]                i_chain_valid,
    input  logic [  SETS-1:0][NODE_BITS-1:0] i_chain_head,

    // Links of every set
    input logic [SETS-1:0]                i_link_valid,
    input logic [SETS-1:0][NODE_BITS-1:0] i_link_node,
    input logic [SETS-1:0][NODE_BITS-1:0] i_link_next,
    input logic [SETS-1:0]                i_link_last,

    // Late cascade moves: taken into the late stage, then released or pushed into level 0
    input  logic                 i_late_valid,
    input  logic [NODE_BITS-1:0] i_late_node,
    output logic                 o_late_take,
    output logic                 o_late_level0,
    output logic [NODE_BITS-1:0] o_late_level0_node,
    input  logic                 i_late_level0_ready,

    // Class copy, written as the node is accepted
    input logic                        i_class_write,
    input logic        [NODE_BITS-1:0] i_class_node,
    input gv_pkg::tc_t                 i_class_tc,

    // Release into the ready lists
    output logic                        o_push_valid,
    output logic        [NODE_BITS-1:0] o_push_node,
    output gv_pkg::tc_t                 o_push_tc,
    input  logic                        i_push_ready
);

  typedef logic [NODE_BITS-1:0] tag_t;

  typedef struct packed {
    logic next_last;
    tag_t next;
  } link_t;

  typedef struct packed {
    logic [SETS-1:0] valid;
    tag_t [SETS-1:0] head;
  } record_t;

  // Lowest set of a mask, one-hot
  function automatic logic [SETS-1:0] first_set(logic [SETS-1:0] mask);
    return mask & ~(mask - 1'b1);
  endfunction

  function automatic tag_t head_of(tag_t [SETS-1:0] heads, logic [SETS-1:0] one_hot);
    tag_t head;
    head = '0;
    for (int set = 0; set < SETS; set++) begin
      head = head | (heads[set] & {NODE_BITS{one_hot[set]}});
    end
    return head;
  endfunction

  // Wheel time, kept one cycle ahead as well
  logic [TIME_W-1:0] now_r;
  logic [TIME_W-1:0] now_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
      now_next_r <= TIME_W'(1);
    end else begin
      now_r <= now_next_r;
      now_next_r <= now_next_r + 1'b1;
    end
  end

  assign o_now = now_r;
  assign o_next_period = now_next_r[TIME_W-1:SLOT_BITS];
  assign o_period_step = (now_r[SLOT_BITS-1:0] == '1);

  assign o_take_valid = i_ready;
  assign o_take_slot = now_r[RING_W-1:0];

  // Records of taken slots
  record_t record_in;
  record_t record;
  logic record_empty;
  logic record_full;
  logic record_pop;
  logic [$clog2(RECORD_DEPTH+1)-1:0] record_count;

  assign record_in = '{valid: i_chain_valid, head: i_chain_head};

  gv_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_chain_valid != '0),
      .i_wdata(record_in),
      .o_full (record_full),
      .i_pop  (record_pop),
      .o_rdata(record),
      .o_empty(record_empty),
      .o_count(record_count)
  );

  // Link banks. The wheel never lets both sets write one bank in the same cycle.
  logic [1:0] bank_write;
  tag_t [1:0] bank_waddr;
  link_t [1:0] bank_wdata;
  link_t [1:0] bank_rdata;
  logic [1:0] bank_read;
  tag_t read_node;
  logic read_bank_r;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_write[bank] = 1'b0;
      bank_waddr[bank] = i_link_node[0];
      bank_wdata[bank] = '{next_last: i_link_last[0], next: i_link_next[0]};
      for (int set = 0; set < SETS; set++) begin
        if (i_link_valid[set] && (i_link_node[set][0] == 1'(bank))) begin
          bank_write[bank] = 1'b1;
          bank_waddr[bank] = i_link_node[set];
          bank_wdata[bank] = '{next_last: i_link_last[set], next: i_link_next[set]};
        end
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_link
    gv_ram_1r1w #(
        .WIDTH($bits(link_t)),
        .DEPTH(NODES / 2)
    ) u_link (
        .i_clk  (i_clk),
        .i_we   (bank_write[bank]),
        .i_waddr(bank_waddr[bank][NODE_BITS-1:1]),
        .i_wdata(bank_wdata[bank]),
        .i_re   (bank_read[bank]),
        .i_raddr(read_node[NODE_BITS-1:1]),
        .o_rdata(bank_rdata[bank])
    );
  end

  // Expiry walk. The node in hand has its link and class on the read ports; a held walk issues
  // no read, so they stay.
  logic walk_r;
  tag_t walk_node_r;
  logic [SETS-1:0] pending_r;
  tag_t [SETS-1:0] pending_head_r;
  logic [SETS-1:0] pending_first;
  logic [SETS-1:0] record_first;
  link_t link;
  gv_pkg::tc_t walk_tc;
  logic advance;
  logic issue;
  logic from_record;

  assign link = bank_rdata[read_bank_r];
  assign advance = walk_r && i_push_ready;
  assign pending_first = first_set(pending_r);
  assign record_first = first_set(record.valid);

  // The chains of a record are walked in set order
  always_comb begin
    from_record = 1'b0;
    issue = 1'b0;
    read_node = link.next;
    if (advance && !link.next_last) begin
      issue = 1'b1;
    end else if ((advance || !walk_r) && (pending_r != '0)) begin
      issue = 1'b1;
      read_node = head_of(pending_head_r, pending_first);
    end else if ((advance || !walk_r) && !record_empty) begin
      issue = 1'b1;
      from_record = 1'b1;
      read_node = head_of(record.head, record_first);
    end
  end

  assign record_pop = from_record;
  assign bank_read  = {issue && read_node[0], issue && !read_node[0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= 1'b0;
      pending_r <= '0;
    end else begin
      if (issue) begin
        walk_r <= 1'b1;
      end else if (advance) begin
        walk_r <= 1'b0;
      end
      if (from_record) begin
        pending_r <= record.valid & ~record_first;
      end else if (issue && !(advance && !link.next_last)) begin
        pending_r <= pending_r & ~pending_first;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      walk_node_r <= read_node;
      read_bank_r <= read_node[0];
    end
    if (from_record) begin
      pending_head_r <= record.head;
    end
  end

  // Late stage. A node that the cascade moves after its due cycle waits here one cycle, so that
  // the chain of the slot taken in its move cycle is seen. It is released straight into the ready
  // lists when the walk holds nothing and no chain arrives, because then every node due before
  // it has been released. Otherwise it is pushed into the level-0 slot of the next cycle and
  // released behind the others. Its class is read in its move cycle, when the walk neither
  // issues a read nor holds a node whose class is still on the read port.
  logic late_r;
  tag_t late_node_r;
  logic late_class_r;
  logic late_class_read;
  logic late_release;
  logic late_leave;

  assign late_class_read = o_late_take && !issue && (!walk_r || advance);
  assign late_release = late_r && late_class_r && !walk_r && (pending_r == '0) && record_empty &&
      (i_chain_valid == '0) && i_push_ready;
  assign o_late_level0 = late_r && !late_release;
  assign o_late_level0_node = late_node_r;
  assign late_leave = late_release || (o_late_level0 && i_late_level0_ready);
  assign o_late_take = i_late_valid && (!late_r || late_leave);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r <= 1'b0;
      late_class_r <= 1'b0;
    end else begin
      if (o_late_take) begin
        late_r <= 1'b1;
      end else if (late_leave) begin
        late_r <= 1'b0;
      end
      if (issue) begin
        late_class_r <= 1'b0;
      end else if (late_class_read) begin
        late_class_r <= 1'b1;
      end else if (o_late_take) begin
        late_class_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_late_take) begin
      late_node_r <= i_late_node;
    end
  end

  gv_ram_1r1w #(
      .WIDTH(gv_pkg::TC_W),
      .DEPTH(NODES)
  ) u_class_copy (
      .i_clk  (i_clk),
      .i_we   (i_class_write),
      .i_waddr(i_class_node),
      .i_wdata(i_class_tc),
      .i_re   (issue || late_class_read),
      .i_raddr(issue ? read_node : i_late_node),
      .o_rdata(walk_tc)
  );

  assign o_push_valid = advance || late_release;
  assign o_push_node = late_release ? late_node_r : walk_node_r;
  assign o_push_tc = walk_tc;

  logic unused;
  assign unused = ^{record_count, now_next_r[SLOT_BITS-1:0]};

`ifndef SYNTHESIS
  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_chain_valid != '0) |-> !record_full)
  else $error("expiry record queue overflow");

  // A late release finds the walk idle, so the two never meet on the release port
  a_late_release_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_release |-> !advance && !issue);

  a_late_stage_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_late_valid, i_late_level0_ready}
  ));

  for (genvar first = 0; first < SETS; first++) begin : g_banks_apart
    for (genvar second = first + 1; second < SETS; second++) begin : g_pair
      a_link_banks_apart :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_link_valid[first] && i_link_valid[second] |->
          (i_link_node[first][0] != i_link_node[second][0]));
    end
  end
`endif

endmodule
