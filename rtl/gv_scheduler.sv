// Timing wheel and traffic-class arbiter, joined by the ready heads, pops and completion corrections
module gv_scheduler
  import gv_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int QPN_BITS = qpn_bits(BUILD),
    localparam int NODE_BITS = ceil_log2(node_count(BUILD))
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input cfg_t                  i_cfg,
    input stamp_t                i_now,
    input logic   [TC_COUNT-1:0] i_xoff,
    input logic                  i_fatal,

    // Node allocation
    input  logic                 i_alloc_valid,
    input  tc_t                  i_alloc_tc,
    output logic                 o_alloc_ok,
    output logic [NODE_BITS-1:0] o_alloc_tag,

    // Insertion from the main and light slots
    input  logic  [1:0]                i_ins_valid,
    input  node_t [1:0]                i_ins_node,
    input  logic  [1:0][NODE_BITS-1:0] i_ins_tag,
    output logic  [1:0]                o_ins_ready,

    // Node return
    input logic                 i_free_valid,
    input logic [NODE_BITS-1:0] i_free_tag,

    // Completions for the deficit correction
    input logic                   i_cpl_valid,
    input tc_t                    i_cpl_tc,
    input logic   [NODE_BITS-1:0] i_cpl_tag,
    input bytes_t                 i_cpl_bytes,

    // Tombstones
    input  logic i_tomb_ins_valid,
    input  qpn_t i_tomb_ins_qpn,
    input  logic i_tomb_ins_incarnation,
    output qpn_t o_tomb_check_qpn,
    output logic o_tomb_check_incarnation,
    input  logic i_tomb_check_hit,
    output logic o_tomb_clr_valid,
    output qpn_t o_tomb_clr_qpn,
    output logic o_tomb_clr_incarnation,

    // CNP request queue head
    input  logic i_cnp_req_valid,
    input  qpn_t i_cnp_req_qpn,
    output logic o_cnp_req_ready,

    // Data grants
    output logic                   o_gnt_valid,
    input  logic                   i_gnt_ready,
    output logic   [ QPN_BITS-1:0] o_gnt_qpn,
    output logic   [NODE_BITS-1:0] o_gnt_tag,
    output logic                   o_gnt_incarnation,
    output tc_t                    o_gnt_tc,
    output allow_t                 o_gnt_allowance,

    // CNP requests
    output logic                o_cnp_valid,
    input  logic                i_cnp_ready,
    output logic [QPN_BITS-1:0] o_cnp_qpn,

    // Counter strobes
    output logic o_cnt_grant,
    output logic o_cnt_cnp_sent
);

  // Completion correction
  logic                                      corr_valid;
  tc_t                                       corr_tc;
  logic signed [   BYTES_W:0]                corr_delta;

  // Ready heads and pops
  logic        [TC_COUNT-1:0]                head_valid;
  qpn_t        [TC_COUNT-1:0]                head_qpn;
  logic        [TC_COUNT-1:0]                head_incarnation;
  allow_t      [TC_COUNT-1:0]                head_allowance;
  logic        [TC_COUNT-1:0][NODE_BITS-1:0] head_tag;
  logic        [TC_COUNT-1:0]                class_backlog;
  logic        [TC_COUNT-1:0]                head_dead;
  logic                                      grant_pop;
  tc_t                                       grant_tc;
  logic                                      discard_pop;
  tc_t                                       discard_tc;
  logic                                      discard_ready;

  // Full QPNs of the transfers
  qpn_t                                      gnt_qpn;
  qpn_t                                      cnp_qpn;

  // Timing wheel and ready lists
  gv_wheel #(
      .BUILD(BUILD)
  ) u_wheel (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_cfg                   (i_cfg),
      .i_now                   (i_now),
      .i_xoff                  (i_xoff),
      .i_alloc_valid           (i_alloc_valid),
      .i_alloc_tc              (i_alloc_tc),
      .o_alloc_ok              (o_alloc_ok),
      .o_alloc_tag             (o_alloc_tag),
      .i_ins_valid             (i_ins_valid),
      .i_ins_node              (i_ins_node),
      .i_ins_tag               (i_ins_tag),
      .o_ins_ready             (o_ins_ready),
      .i_free_valid            (i_free_valid),
      .i_free_tag              (i_free_tag),
      .i_cpl_valid             (i_cpl_valid),
      .i_cpl_tc                (i_cpl_tc),
      .i_cpl_tag               (i_cpl_tag),
      .i_cpl_bytes             (i_cpl_bytes),
      .o_corr_valid            (corr_valid),
      .o_corr_tc               (corr_tc),
      .o_corr_delta            (corr_delta),
      .o_head_valid            (head_valid),
      .o_head_qpn              (head_qpn),
      .o_head_incarnation      (head_incarnation),
      .o_head_allowance        (head_allowance),
      .o_head_tag              (head_tag),
      .o_class_backlog         (class_backlog),
      .i_grant_pop             (grant_pop),
      .i_grant_tc              (grant_tc),
      .i_discard_pop           (discard_pop),
      .i_discard_tc            (discard_tc),
      .o_discard_ready         (discard_ready),
      .o_head_dead             (head_dead),
      .i_tomb_ins_valid        (i_tomb_ins_valid),
      .i_tomb_ins_qpn          (i_tomb_ins_qpn),
      .i_tomb_ins_incarnation  (i_tomb_ins_incarnation),
      .o_tomb_check_qpn        (o_tomb_check_qpn),
      .o_tomb_check_incarnation(o_tomb_check_incarnation),
      .i_tomb_check_hit        (i_tomb_check_hit)
  );

  // Traffic-class arbiter
  gv_tc_arb #(
      .NODE_BITS(NODE_BITS)
  ) u_tc_arb (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cfg                 (i_cfg),
      .i_xoff                (i_xoff),
      .i_fatal               (i_fatal),
      .i_cnp_req_valid       (i_cnp_req_valid),
      .i_cnp_req_qpn         (i_cnp_req_qpn),
      .o_cnp_req_ready       (o_cnp_req_ready),
      .i_head_valid          (head_valid),
      .i_head_qpn            (head_qpn),
      .i_head_incarnation    (head_incarnation),
      .i_head_allowance      (head_allowance),
      .i_head_tag            (head_tag),
      .i_class_backlog       (class_backlog),
      .i_head_dead           (head_dead),
      .o_grant_pop           (grant_pop),
      .o_grant_tc            (grant_tc),
      .o_discard_pop         (discard_pop),
      .o_discard_tc          (discard_tc),
      .i_discard_ready       (discard_ready),
      .o_tomb_clr_valid      (o_tomb_clr_valid),
      .o_tomb_clr_qpn        (o_tomb_clr_qpn),
      .o_tomb_clr_incarnation(o_tomb_clr_incarnation),
      .i_corr_valid          (corr_valid),
      .i_corr_tc             (corr_tc),
      .i_corr_delta          (corr_delta),
      .o_gnt_valid           (o_gnt_valid),
      .i_gnt_ready           (i_gnt_ready),
      .o_gnt_qpn             (gnt_qpn),
      .o_gnt_tag             (o_gnt_tag),
      .o_gnt_incarnation     (o_gnt_incarnation),
      .o_gnt_tc              (o_gnt_tc),
      .o_gnt_allowance       (o_gnt_allowance),
      .o_cnp_valid           (o_cnp_valid),
      .i_cnp_ready           (i_cnp_ready),
      .o_cnp_qpn             (cnp_qpn),
      .o_cnt_grant           (o_cnt_grant),
      .o_cnt_cnp_sent        (o_cnt_cnp_sent)
  );

  assign o_gnt_qpn = gnt_qpn[QPN_BITS-1:0];
  assign o_cnp_qpn = cnp_qpn[QPN_BITS-1:0];

`ifndef SYNTHESIS
  // Transfers to the transmit engine
  a_one_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_gnt_valid && o_cnp_valid));
  a_gnt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gnt_valid && !i_gnt_ready |=> o_gnt_valid && $stable(
      o_gnt_qpn
  ) && $stable(
      o_gnt_tag
  ) && $stable(
      o_gnt_allowance
  ));
  a_cnp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cnp_valid && !i_cnp_ready |=> o_cnp_valid && $stable(
      o_cnp_qpn
  ));

  // Queue pairs above the build's range never leave the block
  if (QPN_BITS < QPN_W) begin : g_qpn_range
    a_gnt_qpn_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_gnt_valid |-> gnt_qpn[QPN_W-1:QPN_BITS] == '0);
    a_cnp_qpn_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cnp_valid |-> cnp_qpn[QPN_W-1:QPN_BITS] == '0);
  end
`endif

endmodule
