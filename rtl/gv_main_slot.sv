// Lane T main slot with its arithmetic: gv_lane_t for the order, banks and
// wheel, gv_catchup before the byte step and gv_pacer after the RP write.
module gv_main_slot
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter int NODE_BITS = 12,
    parameter int WINDOW = 4,
    parameter int CUT_WRITTEN = 8,
    parameter int CUT_VIEWS = 20,
    localparam int CUT_STAGES = 1 + CUT_PATH_LAT,
    localparam int RP_WRITE = CATCHUP_LAT + 4,
    localparam int TX_WRITE = RP_WRITE + PACER_LAT,
    localparam int MAIN_TAG_W = 1 + $bits(line_t)
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input cfg_t   i_cfg,
    input stamp_t i_stamp,
    input seq_t   i_seq,

    input logic i_block,
    input logic i_fill_block,
    input logic i_order_hold,

    // Completions, sweeper visits and replays
    input  logic                   i_cpl_valid,
    output logic                   o_cpl_ready,
    input  qpn_t                   i_cpl_qpn,
    input  logic   [NODE_BITS-1:0] i_cpl_tag,
    input  logic                   i_cpl_incarnation,
    input  tc_t                    i_cpl_tc,
    input  bytes_t                 i_cpl_bytes,
    input  logic                   i_cpl_more,
    input  logic                   i_sweep_valid,
    output logic                   o_sweep_ready,
    input  qpn_t                   i_sweep_qpn,
    input  logic                   i_rpl_valid,
    output logic                   o_rpl_ready,
    input  tev_t                   i_rpl_ev,

    // Tag lookup and pending CAM
    output logic  o_look_en,
    output qpn_t  o_look_qpn,
    input  logic  i_hit,
    input  line_t i_line,
    output qpn_t  o_cam_qpn,
    input  logic  i_cam_hit,

    // Park
    input  logic        i_must_park,
    input  logic        i_victim_wait,
    input  logic  [2:0] i_park_free,
    output logic        o_park_push,
    output park_t       o_park,

    // Issue
    output order_view_t [WINDOW-1:0] o_window_views,
    output line_t       [WINDOW-1:0] o_window_lines,
    output logic        [WINDOW-1:0] o_window_sweep,
    input  logic        [WINDOW-1:0] i_order_ok,
    input  logic        [WINDOW-1:0] i_drop_rp,
    input  logic        [WINDOW-1:0] i_window_mark,
    output logic        [WINDOW-1:0] o_window_marked,
    output bank_req_t                o_bank_req,
    input  logic                     i_grant,
    output bank_req_t                o_alt_req,
    input  logic                     i_alt_grant,

    // Arrays
    output logic        o_rp_re,
    output line_t       o_rp_rline,
    input  rp_ctx_t     i_rp_rdata,
    output logic        o_tx_re,
    output line_t       o_tx_rline,
    input  tx_ctx_t     i_tx_rdata,
    output logic        o_rp_we,
    output line_t       o_rp_wline,
    output rp_ctx_t     o_rp_wdata,
    output logic        o_rp_wsoft,
    output logic        o_tx_we,
    output line_t       o_tx_wline,
    output tx_ctx_t     o_tx_wdata,
    output logic        o_np2_re,
    output line_t       o_np2_line,
    input  np_entry_t   i_np2_data,
    input  np_request_t i_np2_request,
    input  np_write_t   i_np_last,
    input  np_write_t   i_np_fill_entry,
    output np_write_t   o_np_sweep,

    // Cut path and fill writes
    input line_view_t [ CUT_STAGES-1:0] i_cut_pipe_lines,
    input line_view_t [CUT_WRITTEN-1:0] i_cut_written,
    input line_view_t [  CUT_VIEWS-1:0] i_cut_queue_lines,
    input logic                         i_cut_result_valid,
    input line_t                        i_cut_result_line,
    input rp_ctx_t                      i_cut_result,
    input logic                         i_fill_write,

    // Wheel
    output logic                   o_ins_valid,
    input  logic                   i_ins_ready,
    output node_t                  o_ins_node,
    output logic   [NODE_BITS-1:0] o_ins_tag,
    output logic                   o_free_valid,
    output logic   [NODE_BITS-1:0] o_free_tag,
    output logic                   o_cpl_corr_valid,
    output tc_t                    o_cpl_corr_tc,
    output logic   [NODE_BITS-1:0] o_cpl_corr_tag,
    output bytes_t                 o_cpl_corr_bytes,
    output logic                   o_tomb_clr_valid,
    output qpn_t                   o_tomb_clr_qpn,
    output logic                   o_tomb_clr_inc,

    // Views
    output logic                     o_compare_busy,
    output order_view_t              o_compare_view,
    output order_view_t [  WINDOW:0] o_issue_views,
    output line_view_t  [TX_WRITE:0] o_line_views,
    output logic                     o_enter_valid,
    output seq_t                     o_enter_seq,
    output logic                     o_leave_valid,
    output seq_t                     o_leave_seq,

    output cnt_ev_t o_cnt
);

  // Configuration a cycle behind i_cfg, so that no path of the slot starts at the port. An
  // event may use either value of a dynamic register that changes while it runs.
  cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    cfg_r <= i_cfg;
  end

  logic catch_valid;
  rp_ctx_t catch_rp;
  tick_t catch_now;
  logic [MAIN_TAG_W-1:0] catch_tag;
  logic catch_out_valid;
  rp_ctx_t catch_out_rp;
  logic [MAIN_TAG_W-1:0] catch_out_tag;
  tstage_t catch_stage_early;
  logic pace_valid;
  rate_t pace_rc;
  stamp_t pace_t_next;
  bytes_t pace_bytes;
  stamp_t pace_now;
  logic [MAIN_TAG_W-1:0] pace_tag;
  logic pace_out_valid;
  stamp_t pace_out_t_next;
  allow_t pace_out_allowance;
  logic [MAIN_TAG_W-1:0] pace_out_tag;

  gv_lane_t #(
      .NODE_BITS  (NODE_BITS),
      .WINDOW     (WINDOW),
      .CUT_WRITTEN(CUT_WRITTEN),
      .CUT_VIEWS  (CUT_VIEWS)
  ) u_lane_t (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg(cfg_r),
      .i_stamp(i_stamp),
      .i_seq(i_seq),
      .i_block(i_block),
      .i_fill_block(i_fill_block),
      .i_order_hold(i_order_hold),
      .i_cpl_valid(i_cpl_valid),
      .o_cpl_ready(o_cpl_ready),
      .i_cpl_qpn(i_cpl_qpn),
      .i_cpl_tag(i_cpl_tag),
      .i_cpl_incarnation(i_cpl_incarnation),
      .i_cpl_tc(i_cpl_tc),
      .i_cpl_bytes(i_cpl_bytes),
      .i_cpl_more(i_cpl_more),
      .i_sweep_valid(i_sweep_valid),
      .o_sweep_ready(o_sweep_ready),
      .i_sweep_qpn(i_sweep_qpn),
      .i_rpl_valid(i_rpl_valid),
      .o_rpl_ready(o_rpl_ready),
      .i_rpl_ev(i_rpl_ev),
      .o_look_en(o_look_en),
      .o_look_qpn(o_look_qpn),
      .i_hit(i_hit),
      .i_line(i_line),
      .o_cam_qpn(o_cam_qpn),
      .i_cam_hit(i_cam_hit),
      .i_must_park(i_must_park),
      .i_victim_wait(i_victim_wait),
      .i_park_free(i_park_free),
      .o_park_push(o_park_push),
      .o_park(o_park),
      .o_window_views(o_window_views),
      .o_window_lines(o_window_lines),
      .o_window_sweep(o_window_sweep),
      .i_order_ok(i_order_ok),
      .i_drop_rp(i_drop_rp),
      .i_window_mark(i_window_mark),
      .o_window_marked(o_window_marked),
      .o_bank_req(o_bank_req),
      .i_grant(i_grant),
      .o_alt_req(o_alt_req),
      .i_alt_grant(i_alt_grant),
      .o_rp_re(o_rp_re),
      .o_rp_rline(o_rp_rline),
      .i_rp_rdata(i_rp_rdata),
      .o_tx_re(o_tx_re),
      .o_tx_rline(o_tx_rline),
      .i_tx_rdata(i_tx_rdata),
      .o_rp_we(o_rp_we),
      .o_rp_wline(o_rp_wline),
      .o_rp_wdata(o_rp_wdata),
      .o_rp_wsoft(o_rp_wsoft),
      .o_tx_we(o_tx_we),
      .o_tx_wline(o_tx_wline),
      .o_tx_wdata(o_tx_wdata),
      .o_np2_re(o_np2_re),
      .o_np2_line(o_np2_line),
      .i_np2_data(i_np2_data),
      .i_np2_request(i_np2_request),
      .i_np_last(i_np_last),
      .i_np_fill_entry(i_np_fill_entry),
      .o_np_sweep(o_np_sweep),
      .i_cut_pipe_lines(i_cut_pipe_lines),
      .i_cut_written(i_cut_written),
      .i_cut_queue_lines(i_cut_queue_lines),
      .i_cut_result_valid(i_cut_result_valid),
      .i_cut_result_line(i_cut_result_line),
      .i_cut_result(i_cut_result),
      .i_fill_write(i_fill_write),
      .o_catch_valid(catch_valid),
      .o_catch_rp(catch_rp),
      .o_catch_now(catch_now),
      .o_catch_tag(catch_tag),
      .i_catch_valid(catch_out_valid),
      .i_catch_rp(catch_out_rp),
      .i_catch_tag(catch_out_tag),
      .o_pace_valid(pace_valid),
      .o_pace_rc(pace_rc),
      .o_pace_t_next(pace_t_next),
      .o_pace_bytes(pace_bytes),
      .o_pace_now(pace_now),
      .o_pace_tag(pace_tag),
      .i_pace_valid(pace_out_valid),
      .i_pace_t_next(pace_out_t_next),
      .i_pace_allowance(pace_out_allowance),
      .i_pace_tag(pace_out_tag),
      .o_ins_valid(o_ins_valid),
      .i_ins_ready(i_ins_ready),
      .o_ins_node(o_ins_node),
      .o_ins_tag(o_ins_tag),
      .o_free_valid(o_free_valid),
      .o_free_tag(o_free_tag),
      .o_cpl_corr_valid(o_cpl_corr_valid),
      .o_cpl_corr_tc(o_cpl_corr_tc),
      .o_cpl_corr_tag(o_cpl_corr_tag),
      .o_cpl_corr_bytes(o_cpl_corr_bytes),
      .o_tomb_clr_valid(o_tomb_clr_valid),
      .o_tomb_clr_qpn(o_tomb_clr_qpn),
      .o_tomb_clr_inc(o_tomb_clr_inc),
      .o_compare_busy(o_compare_busy),
      .o_compare_view(o_compare_view),
      .o_issue_views(o_issue_views),
      .o_line_views(o_line_views),
      .o_enter_valid(o_enter_valid),
      .o_enter_seq(o_enter_seq),
      .o_leave_valid(o_leave_valid),
      .o_leave_seq(o_leave_seq),
      .o_cnt(o_cnt)
  );

  gv_catchup #(
      .TAG_W(MAIN_TAG_W)
  ) u_catchup (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg_r),
      .i_valid      (catch_valid),
      .i_rp         (catch_rp),
      .i_now        (catch_now),
      .i_tag        (catch_tag),
      .i_restart    (1'b0),
      .o_valid      (catch_out_valid),
      .o_rp         (catch_out_rp),
      .o_tag        (catch_out_tag),
      .o_stage_early(catch_stage_early)
  );

  // The early stage feeds the cut unit only
  logic unused_stage_early;
  assign unused_stage_early = ^catch_stage_early;

  gv_pacer #(
      .TAG_W(MAIN_TAG_W)
  ) u_pacer (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (cfg_r),
      .i_valid    (pace_valid),
      .i_rc       (pace_rc),
      .i_t_next   (pace_t_next),
      .i_bytes    (pace_bytes),
      .i_now      (pace_now),
      .i_tag      (pace_tag),
      .o_valid    (pace_out_valid),
      .o_t_next   (pace_out_t_next),
      .o_allowance(pace_out_allowance),
      .o_tag      (pace_out_tag)
  );

endmodule
