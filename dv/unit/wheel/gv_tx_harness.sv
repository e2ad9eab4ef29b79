// Wheel, tombstones and arbiter wired as in the top level, with a timebase
module gv_tx_harness
  import gv_pkg::*;
#(
    parameter int NODES = 4096,
    parameter int SLOT_BITS = 10,
    parameter int PERIOD_BITS = 16,
    localparam int NODE_BITS = $clog2(NODES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic [TC_COUNT-1:0] i_xoff,
    output stamp_t o_stamp,

    input  logic                 i_alloc_valid,
    input  tc_t                  i_alloc_tc,
    output logic                 o_alloc_ok,
    output logic [NODE_BITS-1:0] o_alloc_tag,

    input  logic  [1:0]                i_ins_valid,
    input  node_t [1:0]                i_ins_node,
    input  logic  [1:0][NODE_BITS-1:0] i_ins_tag,
    output logic  [1:0]                o_ins_ready,

    input logic                 i_free_valid,
    input logic [NODE_BITS-1:0] i_free_tag,

    input logic                   i_cpl_valid,
    input tc_t                    i_cpl_tc,
    input logic   [NODE_BITS-1:0] i_cpl_tag,
    input bytes_t                 i_cpl_bytes,

    input  logic i_tomb_ins_valid,
    input  qpn_t i_tomb_ins_qpn,
    input  logic i_tomb_ins_incarnation,
    output logic o_tomb_full,
    input  qpn_t i_tomb_query_qpn,
    output logic o_tomb_hit,
    input  logic i_tomb_clr_valid,
    input  qpn_t i_tomb_clr_qpn,
    input  logic i_tomb_clr_incarnation,

    input  logic i_cnp_req_valid,
    input  qpn_t i_cnp_req_qpn,
    output logic o_cnp_req_ready,

    output logic                   o_gnt_valid,
    input  logic                   i_gnt_ready,
    output qpn_t                   o_gnt_qpn,
    output logic   [NODE_BITS-1:0] o_gnt_tag,
    output logic                   o_gnt_incarnation,
    output tc_t                    o_gnt_tc,
    output allow_t                 o_gnt_allowance,

    output logic o_cnp_valid,
    input  logic i_cnp_ready,
    output qpn_t o_cnp_qpn,

    output logic o_cnt_grant,
    output logic o_cnt_cnp_sent,
    output logic o_discard,
    output qpn_t o_discard_qpn,
    output logic o_discard_incarnation,

    // Pushes into level 1, cascade moves into level 0 or the late stage (late when after the due
    // cycle), and late nodes handed back into level 0
    output logic                                o_level1_valid,
    output logic [NODE_BITS-1:0]                o_level1_tag,
    output logic [          1:0]                o_move_valid,
    output logic [          1:0][NODE_BITS-1:0] o_move_tag,
    output logic [          1:0]                o_move_late,
    output logic                                o_replace_valid,
    output logic [NODE_BITS-1:0]                o_replace_tag
);

  seq_t seq;

  gv_timebase u_timebase (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_tb_shift(i_cfg.tb_shift),
      .o_stamp   (o_stamp),
      .o_seq     (seq)
  );

  logic corr_valid;
  tc_t corr_tc;
  logic signed [BYTES_W:0] corr_delta;
  logic [TC_COUNT-1:0] head_valid;
  qpn_t [TC_COUNT-1:0] head_qpn;
  logic [TC_COUNT-1:0] head_incarnation;
  allow_t [TC_COUNT-1:0] head_allowance;
  logic [TC_COUNT-1:0][NODE_BITS-1:0] head_tag;
  logic [TC_COUNT-1:0] class_backlog;
  logic [TC_COUNT-1:0] head_dead;
  qpn_t check_qpn;
  logic check_incarnation;
  logic check_hit;
  logic grant_pop;
  tc_t grant_tc;
  logic discard_pop;
  tc_t discard_tc;
  logic discard_ready;
  logic clr_valid;
  qpn_t clr_qpn;
  logic clr_incarnation;

  gv_wheel #(
      .NODES      (NODES),
      .SLOT_BITS  (SLOT_BITS),
      .PERIOD_BITS(PERIOD_BITS)
  ) u_wheel (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_cfg                   (i_cfg),
      .i_now                   (o_stamp),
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
      .o_head_dead             (head_dead),
      .o_class_backlog         (class_backlog),
      .i_grant_pop             (grant_pop),
      .i_grant_tc              (grant_tc),
      .i_discard_pop           (discard_pop),
      .i_discard_tc            (discard_tc),
      .o_discard_ready         (discard_ready),
      .i_tomb_ins_valid        (i_tomb_ins_valid),
      .i_tomb_ins_qpn          (i_tomb_ins_qpn),
      .i_tomb_ins_incarnation  (i_tomb_ins_incarnation),
      .o_tomb_check_qpn        (check_qpn),
      .o_tomb_check_incarnation(check_incarnation),
      .i_tomb_check_hit        (check_hit)
  );

  gv_tombstones u_tombstones (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ins_valid        (i_tomb_ins_valid),
      .i_ins_qpn          (i_tomb_ins_qpn),
      .i_ins_incarnation  (i_tomb_ins_incarnation),
      .o_full             (o_tomb_full),
      .i_query_qpn        (i_tomb_query_qpn),
      .o_query_hit        (o_tomb_hit),
      .i_clr_valid        ({clr_valid, i_tomb_clr_valid}),
      .i_clr_qpn          ({clr_qpn, i_tomb_clr_qpn}),
      .i_clr_incarnation  ({clr_incarnation, i_tomb_clr_incarnation}),
      .i_check_qpn        (check_qpn),
      .i_check_incarnation(check_incarnation),
      .o_check_hit        (check_hit)
  );

  gv_tc_arb #(
      .NODE_BITS(NODE_BITS)
  ) u_arb (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cfg                 (i_cfg),
      .i_xoff                (i_xoff),
      .i_fatal               (1'b0),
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
      .o_tomb_clr_valid      (clr_valid),
      .o_tomb_clr_qpn        (clr_qpn),
      .o_tomb_clr_incarnation(clr_incarnation),
      .i_corr_valid          (corr_valid),
      .i_corr_tc             (corr_tc),
      .i_corr_delta          (corr_delta),
      .o_gnt_valid           (o_gnt_valid),
      .i_gnt_ready           (i_gnt_ready),
      .o_gnt_qpn             (o_gnt_qpn),
      .o_gnt_tag             (o_gnt_tag),
      .o_gnt_incarnation     (o_gnt_incarnation),
      .o_gnt_tc              (o_gnt_tc),
      .o_gnt_allowance       (o_gnt_allowance),
      .o_cnp_valid           (o_cnp_valid),
      .i_cnp_ready           (i_cnp_ready),
      .o_cnp_qpn             (o_cnp_qpn),
      .o_cnt_grant           (o_cnt_grant),
      .o_cnt_cnp_sent        (o_cnt_cnp_sent)
  );

  assign o_discard = discard_pop;
  assign o_level1_valid = u_wheel.u_levels.insert_level1;
  assign o_level1_tag = u_wheel.u_levels.x_tag_r;
  for (genvar half = 0; half < 2; half++) begin : g_moves
    assign o_move_valid[half] = u_wheel.u_levels.move_level0[half] ||
        (u_wheel.u_levels.late_take && (u_wheel.u_levels.late_half == 1'(half)));
    assign o_move_tag[half] = u_wheel.u_levels.move_node[half];
    assign o_move_late[half] = u_wheel.u_levels.move_place[half].late;
  end
  assign o_replace_valid = u_wheel.u_levels.late_level0_push;
  assign o_replace_tag = u_wheel.u_levels.late_level0_node;
  assign o_discard_qpn = clr_qpn;
  assign o_discard_incarnation = clr_incarnation;

  logic seq_unused;
  assign seq_unused = ^seq;

endmodule
