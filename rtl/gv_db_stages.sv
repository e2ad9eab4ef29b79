// Doorbell stages of the light slot, after the issue. Stage 1 takes the TX
// word and rc, decides on the QP state and takes a scheduler node for an IDLE
// QP, stage 2 writes the new state and hands a doorbell without a node back,
// and stage 3 sizes the allowance and queues the first insert.
module gv_db_stages
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter  int NODE_BITS   = 12,
    parameter  int QUEUE_DEPTH = 8,
    localparam int COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Issue and the read data of the cycle after
    input logic    i_issue,
    input tev_t    i_ev,
    input line_t   i_line,
    input tx_ctx_t i_tx_rdata,
    input rp_ctx_t i_rp_rdata,

    // Room in both queues for one more doorbell
    output logic o_room,

    // Stages for the scoreboard and the slot's write port
    output logic  [2:1] o_stage_valid,
    output line_t [2:1] o_stage_line,

    // Node allocation
    output logic                 o_alloc_valid,
    output tc_t                  o_alloc_tc,
    input  logic                 i_alloc_ok,
    input  logic [NODE_BITS-1:0] i_alloc_tag,

    // TX write of stage 2
    output logic    o_tx_we,
    output line_t   o_tx_wline,
    output tx_ctx_t o_tx_wdata,

    // Wheel inserts and handed-back doorbells
    output logic                  o_ins_valid,
    input  logic                  i_ins_ready,
    output node_t                 o_ins_node,
    output logic  [NODE_BITS-1:0] o_ins_tag,
    output logic                  o_dbr_valid,
    input  logic                  i_dbr_ready,
    output qpn_t                  o_dbr_qpn,

    // Counter strobes of stage 1
    output logic o_cnt_invalid,
    output logic o_cnt_merged,
    output logic o_cnt_returned
);

  typedef struct packed {
    tev_t    ev;
    line_t   line;
    tx_ctx_t tx;
  } ring_t;

  localparam int TX_WRITE = 2;
  localparam int INSERT_W = $bits(node_t) + NODE_BITS;
  localparam int PRODUCT_W = RATE_W + 16;

  localparam logic [1:0] ACT_NONE = 2'd0;
  localparam logic [1:0] ACT_BUSY = 2'd1;
  localparam logic [1:0] ACT_MERGE = 2'd2;
  localparam logic [1:0] ACT_RETURN = 2'd3;

  ring_t [TX_WRITE:1] db_r;
  logic [TX_WRITE+1:1] valid_r;
  logic [1:0] action_r;
  logic [1:0] action3_r;
  logic [NODE_BITS-1:0] node_tag2_r;
  stamp_t due_r;
  logic [31:0] product_high_r;
  logic [19:0] product_low_r;
  logic [PRODUCT_W-1:0] product_r;
  node_t node_r;
  logic [NODE_BITS-1:0] node_tag_r;
  logic [COUNT_W-1:0] insert_count;
  logic [COUNT_W-1:0] dbr_count;
  logic [COUNT_W-1:0] in_flight;

  // Modular order of two stamps: first strictly before second
  function automatic logic stamp_before(stamp_t first, stamp_t second);
    logic [31:0] distance;
    distance = second - first;
    return (distance != '0) && !distance[31];
  endfunction

  // Room: every doorbell in the stages may still need an entry
  assign in_flight = COUNT_W'(valid_r[1]) + COUNT_W'(valid_r[2]) + COUNT_W'(valid_r[3]);
  assign o_room = (insert_count + in_flight < COUNT_W'(QUEUE_DEPTH))
      && (dbr_count + in_flight < COUNT_W'(QUEUE_DEPTH));

  // Stage 1: state decision and node allocation
  tx_ctx_t tx;
  stamp_t now;
  logic [1:0] action;

  assign tx = i_tx_rdata;
  assign now = db_r[1].ev.stamp;
  assign o_alloc_valid = valid_r[1] && (tx.state == QP_IDLE);
  assign o_alloc_tc = tx.tc;

  always_comb begin
    action = ACT_NONE;
    case (tx.state)
      QP_IDLE: action = i_alloc_ok ? ACT_BUSY : ACT_RETURN;
      QP_BUSY: action = ACT_MERGE;
      default: action = ACT_NONE;
    endcase
  end

  assign o_cnt_invalid = valid_r[1] && (tx.state == QP_INVALID);
  assign o_cnt_merged = valid_r[1] && ((tx.state == QP_BUSY) || (tx.state == QP_BUSY_DB));
  assign o_cnt_returned = valid_r[1] && (tx.state == QP_IDLE) && !i_alloc_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[TX_WRITE:1], i_issue};
    end
  end

  // The rc product is split in two multiplies and an add over two stages
  always_ff @(posedge i_clk) begin
    db_r[1].ev <= i_ev;
    db_r[1].line <= i_line;
    db_r[1].tx <= '0;
    db_r[2].ev <= db_r[1].ev;
    db_r[2].line <= db_r[1].line;
    db_r[2].tx <= tx;
    action_r <= action;
    action3_r <= action_r;
    node_tag2_r <= i_alloc_tag;
    due_r <= stamp_before(now, tx.t_next) ? tx.t_next : now;
    product_high_r <= i_rp_rdata.rc[RATE_W-1:4] * i_cfg.grant_bytes;
    product_low_r <= i_rp_rdata.rc[3:0] * i_cfg.grant_bytes;
    product_r <= {product_high_r, 4'b0} + PRODUCT_W'(product_low_r);
    node_r.qpn <= db_r[2].ev.qpn;
    node_r.tc <= db_r[2].tx.tc;
    node_r.incarnation <= db_r[2].tx.incarnation;
    node_r.due <= due_r;
    node_r.allowance <= '0;
    node_tag_r <= node_tag2_r;
  end

  // Stage 2: the new state
  assign o_tx_we = valid_r[2] && ((action_r == ACT_BUSY) || (action_r == ACT_MERGE));
  assign o_tx_wline = db_r[2].line;

  always_comb begin
    o_tx_wdata = db_r[2].tx;
    o_tx_wdata.state = (action_r == ACT_BUSY) ? QP_BUSY : QP_BUSY_DB;
  end

  assign o_stage_valid = valid_r[2:1];
  assign o_stage_line[1] = db_r[1].line;
  assign o_stage_line[2] = db_r[2].line;

  // Stage 3: allowance rc * GRANT_BYTES >> 20, at least ALLOW_MIN
  logic insert_push;
  logic insert_empty;
  logic insert_full;
  logic [INSERT_W-1:0] insert_head;
  logic dbr_push;
  logic dbr_empty;
  logic dbr_full;
  node_t node_out;
  allow_t allowance;

  assign allowance = allow_t'(product_r >> 20);

  always_comb begin
    node_out = node_r;
    node_out.allowance = (allowance > i_cfg.allow_min) ? allowance : i_cfg.allow_min;
  end

  assign insert_push = valid_r[3] && (action3_r == ACT_BUSY);
  assign dbr_push = valid_r[2] && (action_r == ACT_RETURN);

  gv_fifo #(
      .WIDTH(INSERT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_insert (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (insert_push),
      .i_wdata({node_out, node_tag_r}),
      .o_full (insert_full),
      .i_pop  (o_ins_valid && i_ins_ready),
      .o_rdata(insert_head),
      .o_empty(insert_empty),
      .o_count(insert_count)
  );

  assign o_ins_valid = !insert_empty;
  assign {o_ins_node, o_ins_tag} = insert_head;

  gv_fifo #(
      .WIDTH($bits(qpn_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_return (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (dbr_push),
      .i_wdata(db_r[2].ev.qpn),
      .o_full (dbr_full),
      .i_pop  (o_dbr_valid && i_dbr_ready),
      .o_rdata(o_dbr_qpn),
      .o_empty(dbr_empty),
      .o_count(dbr_count)
  );

  assign o_dbr_valid = !dbr_empty;

  logic unused_fields;
  assign unused_fields = ^{i_cfg, db_r[1].tx, i_rp_rdata};

`ifndef SYNTHESIS
  a_insert_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) insert_push |-> !insert_full);

  a_return_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dbr_push |-> !dbr_full);

  a_dbr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dbr_valid && !i_dbr_ready |=> o_dbr_valid && $stable(
      o_dbr_qpn
  ));
`endif

endmodule
