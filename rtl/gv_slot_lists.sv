// Per-slot node stacks for one wheel level, with every slot's state in RAM. A push puts a node
// on top of its slot's stack and hands back the node's link (the old top, or the bottom mark).
// A take detaches a slot's whole stack as a chain, which the caller walks through its link array.
// A slot is empty when the toggle in its head entry, written by pushes, equals the toggle of the
// slot's last take, written by takes, so a take never writes the head arrays.
module gv_slot_lists #(
    parameter  int NODES      = 4096,
    parameter  int SLOTS      = 1024,
    parameter  int BANK_DEPTH = (SLOTS < 128) ? SLOTS : 128,
    localparam int NODE_BITS  = $clog2(NODES),
    localparam int SLOT_W     = $clog2(SLOTS),
    localparam int BANKS      = SLOTS / BANK_DEPTH,
    localparam int INDEX_W    = $clog2(BANK_DEPTH),
    localparam int BANK_W     = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_ready,

    // Push: read in the first cycle, head write and link in the second
    input  logic                 i_push_valid,
    input  logic [   SLOT_W-1:0] i_push_slot,
    input  logic [NODE_BITS-1:0] i_push_node,
    output logic                 o_link_valid,
    output logic [NODE_BITS-1:0] o_link_node,
    output logic [NODE_BITS-1:0] o_link_next,
    output logic                 o_link_last,

    // Take: chain head in the second cycle
    input  logic                 i_take_valid,
    input  logic [   SLOT_W-1:0] i_take_slot,
    output logic                 o_chain_valid,
    output logic [NODE_BITS-1:0] o_chain_head
);

  typedef struct packed {
    logic                 toggle;
    logic [NODE_BITS-1:0] node;
  } head_t;

  localparam int HEAD_W = $bits(head_t);

  function automatic logic [BANK_W-1:0] bank_of(logic [SLOT_W-1:0] slot);
    if (BANKS > 1) begin
      return BANK_W'(slot >> INDEX_W);
    end else begin
      return '0;
    end
  endfunction

  // Clear after reset: every bank writes one index a cycle
  logic clearing_r;
  logic [INDEX_W-1:0] clear_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r <= 1'b1;
      clear_index_r <= '0;
    end else if (clearing_r) begin
      clear_index_r <= clear_index_r + 1'b1;
      if (clear_index_r == INDEX_W'(BANK_DEPTH - 1)) begin
        clearing_r <= 1'b0;
      end
    end
  end

  assign o_ready = !clearing_r;

  // Second stages
  logic push_r;
  logic [SLOT_W-1:0] push_slot_r;
  logic [NODE_BITS-1:0] push_node_r;
  logic take_r;
  logic [SLOT_W-1:0] take_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= 1'b0;
      take_r <= 1'b0;
    end else begin
      push_r <= i_push_valid;
      take_r <= i_take_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    push_slot_r <= i_push_slot;
    push_node_r <= i_push_node;
    take_slot_r <= i_take_slot;
  end

  // Writes of the second stages
  logic head_write;
  logic [SLOT_W-1:0] head_write_slot;
  head_t head_write_data;
  logic toggle_write;
  logic [SLOT_W-1:0] toggle_write_slot;
  logic toggle_write_data;

  // Banks
  logic [INDEX_W-1:0] push_index;
  logic [INDEX_W-1:0] take_index;
  logic [INDEX_W-1:0] head_index;
  logic [INDEX_W-1:0] toggle_index;

  assign push_index   = i_push_slot[INDEX_W-1:0];
  assign take_index   = i_take_slot[INDEX_W-1:0];
  assign head_index   = head_write_slot[INDEX_W-1:0];
  assign toggle_index = toggle_write_slot[INDEX_W-1:0];

  head_t [BANKS-1:0] push_head_bank;
  head_t [BANKS-1:0] take_head_bank;
  logic  [BANKS-1:0] push_toggle_bank;
  logic  [BANKS-1:0] take_toggle_bank;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic head_we;
    logic toggle_we;
    logic [INDEX_W-1:0] head_waddr;
    logic [INDEX_W-1:0] toggle_waddr;
    head_t head_wdata;
    logic toggle_wdata;
    logic push_re;
    logic take_re;

    assign head_we = clearing_r || (head_write && (bank_of(head_write_slot) == BANK_W'(bank)));
    assign head_waddr = clearing_r ? clear_index_r : head_index;
    assign head_wdata = clearing_r ? '0 : head_write_data;
    assign toggle_we = clearing_r || (toggle_write && (bank_of(
        toggle_write_slot
    ) == BANK_W'(bank)));
    assign toggle_waddr = clearing_r ? clear_index_r : toggle_index;
    assign toggle_wdata = clearing_r ? 1'b0 : toggle_write_data;
    assign push_re = i_push_valid && (bank_of(i_push_slot) == BANK_W'(bank));
    assign take_re = i_take_valid && (bank_of(i_take_slot) == BANK_W'(bank));

    // Head copy read by pushes
    gv_ram_1r1w #(
        .WIDTH(HEAD_W),
        .DEPTH(BANK_DEPTH)
    ) u_push_head (
        .i_clk  (i_clk),
        .i_we   (head_we),
        .i_waddr(head_waddr),
        .i_wdata(head_wdata),
        .i_re   (push_re),
        .i_raddr(push_index),
        .o_rdata(push_head_bank[bank])
    );

    // Head copy read by takes
    gv_ram_1r1w #(
        .WIDTH(HEAD_W),
        .DEPTH(BANK_DEPTH)
    ) u_take_head (
        .i_clk  (i_clk),
        .i_we   (head_we),
        .i_waddr(head_waddr),
        .i_wdata(head_wdata),
        .i_re   (take_re),
        .i_raddr(take_index),
        .o_rdata(take_head_bank[bank])
    );

    // Take toggles, one copy per reader
    gv_ram_1r1w #(
        .WIDTH(1),
        .DEPTH(BANK_DEPTH)
    ) u_push_toggle (
        .i_clk  (i_clk),
        .i_we   (toggle_we),
        .i_waddr(toggle_waddr),
        .i_wdata(toggle_wdata),
        .i_re   (push_re),
        .i_raddr(push_index),
        .o_rdata(push_toggle_bank[bank])
    );

    gv_ram_1r1w #(
        .WIDTH(1),
        .DEPTH(BANK_DEPTH)
    ) u_take_toggle (
        .i_clk  (i_clk),
        .i_we   (toggle_we),
        .i_waddr(toggle_waddr),
        .i_wdata(toggle_wdata),
        .i_re   (take_re),
        .i_raddr(take_index),
        .o_rdata(take_toggle_bank[bank])
    );
  end

  // Writes of the cycle before, for the reads that could not see them
  logic last_head_r;
  logic [SLOT_W-1:0] last_head_slot_r;
  head_t last_head_data_r;
  logic last_toggle_r;
  logic [SLOT_W-1:0] last_toggle_slot_r;
  logic last_toggle_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_head_r   <= 1'b0;
      last_toggle_r <= 1'b0;
    end else begin
      last_head_r   <= head_write;
      last_toggle_r <= toggle_write;
    end
  end

  always_ff @(posedge i_clk) begin
    last_head_slot_r   <= head_write_slot;
    last_head_data_r   <= head_write_data;
    last_toggle_slot_r <= toggle_write_slot;
    last_toggle_data_r <= toggle_write_data;
  end

  // Take, second cycle: empty when the toggles agree. The take toggle follows the head toggle.
  head_t take_head;
  logic  take_toggle;
  logic  take_full;

  always_comb begin
    take_head   = take_head_bank[bank_of(take_slot_r)];
    take_toggle = take_toggle_bank[bank_of(take_slot_r)];
    if (last_head_r && (last_head_slot_r == take_slot_r)) begin
      take_head = last_head_data_r;
    end
    if (last_toggle_r && (last_toggle_slot_r == take_slot_r)) begin
      take_toggle = last_toggle_data_r;
    end
  end

  assign take_full = (take_head.toggle != take_toggle);
  assign toggle_write = take_r;
  assign toggle_write_slot = take_slot_r;
  assign toggle_write_data = take_head.toggle;
  assign o_chain_valid = take_r && take_full;
  assign o_chain_head = take_head.node;

  // Push, second cycle. A take of the same slot in this cycle detaches the old stack, so the
  // node starts a new one.
  head_t push_head;
  logic  push_toggle;
  logic  push_empty;
  logic  take_here;

  always_comb begin
    push_head   = push_head_bank[bank_of(push_slot_r)];
    push_toggle = push_toggle_bank[bank_of(push_slot_r)];
    if (last_head_r && (last_head_slot_r == push_slot_r)) begin
      push_head = last_head_data_r;
    end
    if (last_toggle_r && (last_toggle_slot_r == push_slot_r)) begin
      push_toggle = last_toggle_data_r;
    end
  end

  assign take_here = take_r && (take_slot_r == push_slot_r);
  assign push_empty = take_here || (push_head.toggle == push_toggle);

  assign head_write = push_r;
  assign head_write_slot = push_slot_r;
  assign head_write_data = '{toggle: push_head.toggle ^ push_empty, node: push_node_r};

  assign o_link_valid = push_r;
  assign o_link_node = push_node_r;
  assign o_link_next = push_head.node;
  assign o_link_last = push_empty;

`ifndef SYNTHESIS
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> o_ready)
  else $error("push while clearing");

  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take_valid |-> o_ready);

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_push_valid, i_take_valid}
  ));
`endif

endmodule
