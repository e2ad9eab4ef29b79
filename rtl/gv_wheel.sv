// Transmit scheduler: node pool, insert skids, the two-level timing wheel and per-class ready
// lists. Each insert port has a one-entry skid, and the skids are drained one a cycle into the
// wheel, which never holds an insertion. Nodes leave the wheel in due order into the ready lists,
// whose heads the arbiter pops.
module gv_wheel
  import gv_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    parameter int NODES = node_count(BUILD),
    parameter int SLOT_BITS = 10,
    parameter int PERIOD_BITS = 16,
    localparam int NODE_BITS = ceil_log2(NODES)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input cfg_t                  i_cfg,
    input stamp_t                i_now,
    input logic   [TC_COUNT-1:0] i_xoff,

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

  typedef logic [NODE_BITS-1:0] tag_t;

  typedef struct packed {
    node_t node;
    tag_t  tag;
  } insert_t;

  logic ready;

  // Insert skids, one entry per port, drained one a cycle in turn
  insert_t [1:0] skid_r;
  logic [1:0] skid_valid_r;
  logic turn_r;
  logic take_insert;
  logic take_port;
  insert_t taken;

  assign take_insert = ready && (skid_valid_r != '0);
  assign take_port = (skid_valid_r == 2'b11) ? turn_r : skid_valid_r[1];
  assign taken = skid_r[take_port];
  assign o_ins_ready = {
    ready && (!skid_valid_r[1] || (take_insert && take_port)),
    ready && (!skid_valid_r[0] || (take_insert && !take_port))
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= '0;
      turn_r <= 1'b0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (i_ins_valid[port] && o_ins_ready[port]) begin
          skid_valid_r[port] <= 1'b1;
        end else if (take_insert && (take_port == 1'(port))) begin
          skid_valid_r[port] <= 1'b0;
        end
      end
      if (take_insert) begin
        turn_r <= !take_port;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < 2; port++) begin
      if (i_ins_valid[port] && o_ins_ready[port]) begin
        skid_r[port] <= '{node: i_ins_node[port], tag: i_ins_tag[port]};
      end
    end
  end

  // Levels, cursor and cascade
  logic release_valid;
  tag_t release_node;
  tc_t  release_tc;
  logic release_ready;

  gv_wheel_levels #(
      .NODES      (NODES),
      .SLOT_BITS  (SLOT_BITS),
      .PERIOD_BITS(PERIOD_BITS)
  ) u_levels (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_now          (i_now),
      .o_ready        (ready),
      .i_insert_valid (take_insert),
      .i_insert_tag   (taken.tag),
      .i_insert_tc    (taken.node.tc),
      .i_insert_due   (taken.node.due),
      .o_release_valid(release_valid),
      .o_release_node (release_node),
      .o_release_tc   (release_tc),
      .i_release_ready(release_ready)
  );

  // Ready lists
  logic [TC_COUNT-1:0][NODE_BITS-1:0] head_tag;

  gv_ready_lists #(
      .NODES(NODES)
  ) u_ready (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_paused             (i_xoff),
      .i_push_valid         (release_valid),
      .i_push_tc            (release_tc),
      .i_push_node          (release_node),
      .o_push_ready         (release_ready),
      .i_payload_write      (take_insert),
      .i_payload_node       (taken.tag),
      .i_payload_qpn        (taken.node.qpn),
      .i_payload_incarnation(taken.node.incarnation),
      .i_payload_allowance  (taken.node.allowance),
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
      .i_we   (take_insert),
      .i_waddr(taken.tag),
      .i_wdata(taken.node.allowance),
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


`ifndef SYNTHESIS
  // Insertions never wait: the pipeline has no stall, and a full skid is drained in two cycles
  for (genvar port = 0; port < 2; port++) begin : g_insert_check
    a_insert_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ins_valid[port] && !o_ins_ready[port] |=> i_ins_valid[port] &&
        $stable(
        i_ins_node[port]
    ) && $stable(
        i_ins_tag[port]
    ));

    a_insert_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ready && !o_ins_ready[port] |=> o_ins_ready[port]);
  end

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_ins_valid, i_free_valid, i_cpl_valid, i_grant_pop, i_discard_pop, i_alloc_valid}
  ));

  a_discard_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_discard_pop |-> o_discard_ready);
`endif

endmodule
