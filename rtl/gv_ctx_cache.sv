// Context cache: tags, NP/RP/TX arrays, lane F (receive events and
// commands) and lane T (main slot for completions and sweeps, light slot for
// doorbells and fills), with the miss unit and the arithmetic plug-ins. The
// lanes share the arrays through a bank scheduler, keep per-QP order through
// the hazard checks and send misses to the miss unit through one park port.
module gv_ctx_cache
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int NODE_BITS = ceil_log2(node_count(BUILD))
) (
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  cfg_t   i_cfg,
    input  stamp_t i_stamp,
    output seq_t   o_seq,
    output logic   o_order_hold,
    input  logic   i_rx_accept,
    input  logic   i_rebuild,

    // Lane F
    input  logic     i_rx_ev_valid,
    output logic     o_rx_ev_ready,
    input  fev_t     i_rx_ev,
    output logic     o_rx_hold,
    input  logic     i_cmd_ev_valid,
    output logic     o_cmd_ev_ready,
    input  fev_t     i_cmd_ev,
    output logic     o_cmd_rsp_valid,
    output cmd_rsp_t o_cmd_rsp,
    output logic     o_cnp_push,
    output qpn_t     o_cnp_qpn,
    input  logic     i_cnp_full,

    // Lane T
    input  logic                   i_cpl_valid,
    output logic                   o_cpl_ready,
    input  qpn_t                   i_cpl_qpn,
    input  logic   [NODE_BITS-1:0] i_cpl_tag,
    input  logic                   i_cpl_incarnation,
    input  tc_t                    i_cpl_tc,
    input  bytes_t                 i_cpl_bytes,
    input  logic                   i_cpl_more,
    input  logic                   i_db_valid,
    output logic                   o_db_ready,
    input  qpn_t                   i_db_qpn,
    input  logic                   i_sweep_valid,
    output logic                   o_sweep_ready,
    input  qpn_t                   i_sweep_qpn,
    output logic                   o_dbr_valid,
    input  logic                   i_dbr_ready,
    output qpn_t                   o_dbr_qpn,

    // Wheel and tombstones
    output logic                                  o_alloc_valid,
    output tc_t                                   o_alloc_tc,
    input  logic                                  i_alloc_ok,
    input  logic   [NODE_BITS-1:0]                i_alloc_tag,
    output logic   [          1:0]                o_ins_valid,
    output node_t  [          1:0]                o_ins_node,
    output logic   [          1:0][NODE_BITS-1:0] o_ins_tag,
    input  logic   [          1:0]                i_ins_ready,
    output logic                                  o_free_valid,
    output logic   [NODE_BITS-1:0]                o_free_tag,
    output logic                                  o_cpl_corr_valid,
    output tc_t                                   o_cpl_corr_tc,
    output logic   [NODE_BITS-1:0]                o_cpl_corr_tag,
    output bytes_t                                o_cpl_corr_bytes,
    output logic                                  o_tomb_ins_valid,
    output qpn_t                                  o_tomb_ins_qpn,
    output logic                                  o_tomb_ins_inc,
    input  logic                                  i_tomb_full,
    output logic                                  o_tomb_clr_valid,
    output qpn_t                                  o_tomb_clr_qpn,
    output logic                                  o_tomb_clr_inc,

    // Counters and status
    output cnt_ev_t o_cnt_f,
    output cnt_ev_t o_cnt_t,
    output cnt_ev_t o_cnt_l,
    output logic    o_init_busy,

    // Miss unit pass-through
    input  logic                    i_scrub_req,
    output logic                    o_scrub_done,
    output logic                    o_scrub_err,
    output logic                    o_fatal,
    output logic [  AXI_ADDR_W-1:0] o_fatal_addr,
    output qpn_t                    o_fatal_qpn,
    output logic                    o_fatal_write,
    output logic [             1:0] o_fatal_resp,
    output logic                    o_mem_idle,
    output logic [    AXI_ID_W-1:0] o_axi_awid,
    output logic [  AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [             7:0] o_axi_awlen,
    output logic [             2:0] o_axi_awsize,
    output logic [             1:0] o_axi_awburst,
    output logic                    o_axi_awlock,
    output logic [             3:0] o_axi_awcache,
    output logic [             2:0] o_axi_awprot,
    output logic                    o_axi_awvalid,
    input  logic                    i_axi_awready,
    output logic [  AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic                    o_axi_wlast,
    output logic                    o_axi_wvalid,
    input  logic                    i_axi_wready,
    input  logic [    AXI_ID_W-1:0] i_axi_bid,
    input  logic [             1:0] i_axi_bresp,
    input  logic                    i_axi_bvalid,
    output logic                    o_axi_bready,
    output logic [    AXI_ID_W-1:0] o_axi_arid,
    output logic [  AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [             7:0] o_axi_arlen,
    output logic [             2:0] o_axi_arsize,
    output logic [             1:0] o_axi_arburst,
    output logic                    o_axi_arlock,
    output logic [             3:0] o_axi_arcache,
    output logic [             2:0] o_axi_arprot,
    output logic                    o_axi_arvalid,
    input  logic                    i_axi_arready,
    input  logic [    AXI_ID_W-1:0] i_axi_rid,
    input  logic [  AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [             1:0] i_axi_rresp,
    input  logic                    i_axi_rlast,
    input  logic                    i_axi_rvalid,
    output logic                    o_axi_rready
);

  localparam int CUT_DEPTH = 16;
  localparam int MAIN_WINDOW = 4;
  localparam int LIGHT_WINDOW = 4;
  localparam int CUT_LOOKAHEAD = 4;
  localparam int CUT_VIEWS = CUT_DEPTH + CUT_LOOKAHEAD;
  localparam int CUT_STAGES = 1 + CUT_PATH_LAT;
  localparam int CUT_WRITTEN = 8;
  localparam int MAIN_RP_WRITE = CATCHUP_LAT + 4;
  localparam int MAIN_STAGES = MAIN_RP_WRITE + PACER_LAT;
  localparam int LIGHT_STAGES = 2;
  localparam int CUT_FREE_W = $clog2(CUT_DEPTH + 1);
  localparam int CUT_TAG_W = 1 + $bits(line_t);
  localparam int SLOT_F = 0;
  localparam int SLOT_MAIN = 1;
  localparam int SLOT_LIGHT = 2;
  localparam int CAM_VICTIM = 3;

  // Gating
  logic tags_busy;
  logic tables_busy;
  logic scrub_closed;
  logic block;
  logic fill_block;


  // Tags
  logic [2:0] look_en;
  qpn_t [2:0] look_qpn;
  logic [2:0] hit;
  line_t [2:0] hit_line;
  logic [2:0][WAYS-1:0] way_valid;
  qpn_t [2:0][WAYS-1:0] way_qpn;
  logic tag_wr_valid;
  logic [SET_MAX_W-1:0] tag_wr_set;
  logic [WAYS-1:0] tag_wr_way_valid;
  qpn_t [WAYS-1:0] tag_wr_way_qpn;
  logic tag_clear;

  gv_ctx_tags #(
      .BUILD(BUILD),
      .PORTS(3)
  ) u_tags (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_look_en     (look_en),
      .i_look_qpn    (look_qpn),
      .o_hit         (hit),
      .o_line        (hit_line),
      .o_way_valid   (way_valid),
      .o_way_qpn     (way_qpn),
      .i_wr_valid    (tag_wr_valid),
      .i_wr_set      (tag_wr_set),
      .i_wr_way_valid(tag_wr_way_valid),
      .i_wr_way_qpn  (tag_wr_way_qpn),
      .i_clear       (tag_clear),
      .o_init_busy   (tags_busy)
  );

  // Arrays
  np_write_t np_f_write;
  np_write_t np_cmd_write;
  logic np_f_write_mark;
  np_write_t np_fill;
  np_write_t np_sweep;
  np_write_t np_last;
  np_write_t np_fill_entry;
  logic np_claim;
  logic np1_re;
  line_t np1_line;
  np_entry_t np1_data;
  np_request_t np1_request;
  logic main_np2_re;
  line_t main_np2_line;
  logic light_np2_re;
  line_t light_np2_line;
  np_entry_t np2_data;
  np_request_t np2_request;
  logic [2:0] rp_re;
  line_t [2:0] rp_rline;
  rp_ctx_t [2:0] rp_rdata;
  logic [2:0] rp_we;
  line_t [2:0] rp_wline;
  rp_ctx_t [2:0] rp_wdata;
  logic [2:0] tx_re;
  line_t [2:0] tx_rline;
  tx_ctx_t [2:0] tx_rdata;
  logic [2:0] tx_we;
  line_t [2:0] tx_wline;
  tx_ctx_t [2:0] tx_wdata;

  gv_ctx_arrays #(
      .BUILD(BUILD)
  ) u_arrays (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_np_f_write     (np_f_write),
      .i_np_f_write_mark(np_f_write_mark),
      .i_np_cmd_write   (np_cmd_write),
      .i_np_fill      (np_fill),
      .i_np_sweep     (np_sweep),
      .o_np_last      (np_last),
      .o_np_fill_entry(np_fill_entry),
      .o_np_claim     (np_claim),
      .i_np1_re       (np1_re),
      .i_np1_line     (np1_line),
      .o_np1_data     (np1_data),
      .o_np1_request  (np1_request),
      .i_np2_main_re   (main_np2_re),
      .i_np2_main_line (main_np2_line),
      .i_np2_light_re  (light_np2_re),
      .i_np2_light_line(light_np2_line),
      .o_np2_data     (np2_data),
      .o_np2_request  (np2_request),
      .i_rp_re        (rp_re),
      .i_rp_rline     (rp_rline),
      .o_rp_rdata     (rp_rdata),
      .i_rp_we        (rp_we),
      .i_rp_wline     (rp_wline),
      .i_rp_wdata     (rp_wdata),
      .i_tx_re        (tx_re),
      .i_tx_rline     (tx_rline),
      .o_tx_rdata     (tx_rdata),
      .i_tx_we        (tx_we),
      .i_tx_wline     (tx_wline),
      .i_tx_wdata     (tx_wdata)
  );

  // Miss unit
  qpn_t [3:0] cam_qpn;
  logic [3:0] cam_hit;
  logic park_valid;
  logic park_ready;
  logic park_lane;
  logic park_resident;
  logic park_sweep;
  qpn_t park_qpn;
  logic [PARK_W-1:0] park_ev;
  logic fill_valid;
  logic fill_ready;
  logic fill_retry;
  logic [$clog2(SWEEP_SLOTS+1)-1:0] sweep_free;
  logic sweep_parked;
  qpn_t fill_qpn;
  ctx_t fill_ctx;
  logic fill_sweep;
  logic evict_valid;
  qpn_t evict_qpn;
  ctx_t evict_ctx;
  logic [1:0] rpl_valid;
  logic [1:0] rpl_ready;
  logic [1:0][PARK_W-1:0] rpl_ev;
  logic scrub_write;

  gv_ctx_miss #(
      .PARK_W   (PARK_W),
      .CAM_PORTS(4)
  ) u_miss (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_cam_qpn      (cam_qpn),
      .o_cam_hit      (cam_hit),
      .i_park_valid   (park_valid),
      .o_park_ready   (park_ready),
      .i_park_lane    (park_lane),
      .i_park_resident(park_resident),
      .i_park_sweep   (park_sweep),
      .i_park_qpn     (park_qpn),
      .i_park_ev      (park_ev),
      .o_sweep_free   (sweep_free),
      .o_sweep_parked (sweep_parked),
      .o_fill_valid   (fill_valid),
      .i_fill_ready   (fill_ready),
      .i_fill_retry   (fill_retry),
      .o_fill_qpn     (fill_qpn),
      .o_fill_ctx     (fill_ctx),
      .o_fill_sweep   (fill_sweep),
      .i_evict_valid  (evict_valid),
      .i_evict_qpn    (evict_qpn),
      .i_evict_ctx    (evict_ctx),
      .o_rpl_valid    (rpl_valid),
      .i_rpl_ready    (rpl_ready),
      .o_rpl_ev       (rpl_ev),
      .i_scrub_req    (scrub_write),
      .o_scrub_done   (o_scrub_done),
      .o_scrub_err    (o_scrub_err),
      .o_fatal        (o_fatal),
      .o_fatal_addr   (o_fatal_addr),
      .o_fatal_qpn    (o_fatal_qpn),
      .o_fatal_write  (o_fatal_write),
      .o_fatal_resp   (o_fatal_resp),
      .o_idle         (o_mem_idle),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awsize   (o_axi_awsize),
      .o_axi_awburst  (o_axi_awburst),
      .o_axi_awlock   (o_axi_awlock),
      .o_axi_awcache  (o_axi_awcache),
      .o_axi_awprot   (o_axi_awprot),
      .o_axi_awvalid  (o_axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .o_axi_wvalid   (o_axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (o_axi_bready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .o_axi_arlock   (o_axi_arlock),
      .o_axi_arcache  (o_axi_arcache),
      .o_axi_arprot   (o_axi_arprot),
      .o_axi_arvalid  (o_axi_arvalid),
      .i_axi_arready  (i_axi_arready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (o_axi_rready)
  );

  // Lane T replays, steered by dispatch
  tev_t t_replay;
  logic main_rpl_valid;
  logic main_rpl_ready;
  logic light_rpl_valid;
  logic light_rpl_ready;

  assign t_replay = tev_t'(rpl_ev[1]);

  // Park queues
  logic [2:0] park_push;
  park_t [2:0] park_record;
  logic [2:0][2:0] park_free;
  qpn_t [3:0] query_qpn;
  logic [3:0] query_hit;
  order_view_t [2:0] compare_views;
  logic [2:0] compare_busy;

  logic [2:0] enter_valid;

  gv_park_arb #(
      .SLOTS  (3),
      .DEPTH  (4),
      .QUERIES(4)
  ) u_park (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (park_push),
      .i_park         (park_record),
      .o_free         (park_free),
      .i_query_qpn    (query_qpn),
      .o_query_hit    (query_hit),
      .i_fill_valid   (fill_valid),
      .i_fill_ready   (fill_ready),
      .i_fill_qpn     (fill_qpn),
      .i_compare_views(compare_views),
      .o_park_valid   (park_valid),
      .i_park_ready   (park_ready),
      .o_park_lane    (park_lane),
      .o_park_resident(park_resident),
      .o_park_sweep   (park_sweep),
      .o_park_qpn     (park_qpn),
      .o_park_ev      (park_ev)
  );

  // Bank scheduler
  bank_req_t [2:0] bank_req;
  logic main_take_next;
  logic light_take_next;
  logic [2:0] grant;
  bank_req_t main_alt_req;
  logic main_alt_grant;
  logic [WAYS-1:0] rp_write_due;
  logic [WAYS-1:0] tx_write_due;

  gv_bank_sched u_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req            (bank_req),
      .o_grant          (grant),
      .i_alt_req        (main_alt_req),
      .o_alt_grant      (main_alt_grant),
      .i_main_take_next (main_take_next),
      .i_light_take_next(light_take_next),
      .o_rp_write_due   (rp_write_due),
      .o_tx_write_due   (tx_write_due)
  );

  // Hazard views
  order_view_t [2:0] f_issue_views;
  order_view_t [2:0] f_ce_views;
  line_view_t [1:0] f_line_views;
  order_view_t [CUT_LOOKAHEAD-1:0] cut_heads;
  line_t [CUT_LOOKAHEAD-1:0] cut_head_lines;
  logic [CUT_LOOKAHEAD-1:0] cut_head_cmd;
  logic [CUT_LOOKAHEAD-1:0] cut_head_chain;
  logic cut_issue_chain;
  cut_view_t [CUT_VIEWS-1:0] cut_views;
  line_view_t [CUT_VIEWS-1:0] cut_queue_lines;
  line_view_t [CUT_STAGES-1:0] cut_pipe_lines;
  order_view_t [MAIN_WINDOW:0] main_views;
  order_view_t [MAIN_WINDOW-1:0] main_window_views;
  line_t [MAIN_WINDOW-1:0] main_window_lines;
  logic [MAIN_WINDOW-1:0] main_window_sweep;
  line_view_t [MAIN_STAGES:0] main_lines;
  order_view_t [LIGHT_WINDOW:0] light_issue_views;
  line_t [LIGHT_WINDOW-1:0] light_line;
  line_view_t [LIGHT_STAGES:0] light_lines;
  order_view_t victim_view;
  line_t victim_line;
  logic victim_busy;
  logic victim_held;
  logic [2:0] victim_wait;
  logic [CUT_LOOKAHEAD-1:0] cut_ok;
  logic [MAIN_WINDOW-1:0] main_ok;
  logic [MAIN_WINDOW-1:0] main_drop;
  logic [MAIN_WINDOW-1:0] main_mark;
  logic [MAIN_WINDOW-1:0] main_window_marked;
  logic [LIGHT_WINDOW-1:0] light_ok;

  key_t cut_first_key_r;

  assign query_qpn[SLOT_F] = cam_qpn[SLOT_F];
  assign query_qpn[SLOT_MAIN] = cam_qpn[SLOT_MAIN];
  assign query_qpn[SLOT_LIGHT] = cam_qpn[SLOT_LIGHT];
  assign query_qpn[CAM_VICTIM] = cam_qpn[CAM_VICTIM];

  // Window entries of the line a cut writes in the next cycle. They take the
  // cut's result then or not at all, so their slot goes first at the bank
  // scheduler in that cycle.
  always_comb begin
    main_take_next = 1'b0;
    light_take_next = 1'b0;
    for (int entry = 0; entry < MAIN_WINDOW; entry++) begin
      if (main_window_views[entry].valid
          && cut_of(cut_pipe_lines[CUT_STAGES-2], main_window_lines[entry])) begin
        main_take_next = 1'b1;
      end
    end
    for (int entry = 0; entry < LIGHT_WINDOW; entry++) begin
      if (light_issue_views[entry+1].valid
          && cut_of(cut_pipe_lines[CUT_STAGES-2], light_line[entry])) begin
        light_take_next = 1'b1;
      end
    end
  end

  gv_ctx_hazard #(
      .CUT_VIEWS   (CUT_VIEWS),
      .CUT_STAGES  (CUT_STAGES),
      .MAIN_STAGES (MAIN_STAGES),
      .MAIN_FORWARD(MAIN_RP_WRITE - 1),
      .LIGHT_STAGES(LIGHT_STAGES),
      .MAIN_WINDOW  (MAIN_WINDOW),
      .LIGHT_WINDOW (LIGHT_WINDOW),
      .CUT_LOOKAHEAD(CUT_LOOKAHEAD)
  ) u_hazard (
      .i_f_issue_views    (f_issue_views),
      .i_f_ce_views       (f_ce_views),
      .i_f_line_views     (f_line_views),
      .i_cut_heads        (cut_heads),
      .i_cut_head_lines   (cut_head_lines),
      .i_cut_head_cmd     (cut_head_cmd),
      .i_cut_head_chain   (cut_head_chain),
      .i_cut_views        (cut_views),
      .i_cut_queue_lines  (cut_queue_lines),
      .i_cut_pipe_lines   (cut_pipe_lines),
      .i_cut_first_key    (cut_first_key_r),
      .i_main_views       (main_views),
      .i_main_window_lines(main_window_lines),
      .i_main_window_sweep(main_window_sweep),
      .i_main_window_marked(main_window_marked),
      .i_main_lines       (main_lines),
      .i_light_views       (light_issue_views),
      .i_light_window_lines(light_line),
      .i_light_lines       (light_lines),
      .i_victim_valid     (victim_view.valid),
      .i_victim_qpn       (victim_view.qpn),
      .i_victim_line      (victim_line),
      .i_victim_parked    (query_hit[CAM_VICTIM]),
      .o_victim_busy      (victim_busy),
      .o_victim_held      (victim_held),
      .i_compare_busy     (compare_busy),
      .i_compare_qpn      ({cam_qpn[SLOT_LIGHT], cam_qpn[SLOT_MAIN], cam_qpn[SLOT_F]}),
      .o_victim_wait      (victim_wait),
      .o_cut_ok           (cut_ok),
      .o_main_ok          (main_ok),
      .o_main_drop        (main_drop),
      .o_main_mark        (main_mark),
      .o_light_ok         (light_ok)
  );

  // Dispatch control: gating, sequence, order hold, sweep admission, scrub
  localparam int LEAVE_CUT = 3;

  seq_t [2:0] enter_seq;
  logic [3:0] leave_valid;
  seq_t [3:0] leave_seq;
  logic main_sweep_valid;
  logic main_sweep_ready;
  logic lanes_empty;

  gv_ctx_dispatch #(
      .ENTERS(3),
      .LEAVES(4)
  ) u_dispatch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rx_accept   (i_rx_accept),
      .i_cpl_valid   (i_cpl_valid),
      .i_cpl_ready   (o_cpl_ready),
      .i_db_valid    (i_db_valid),
      .i_db_ready    (o_db_ready),
      .i_cmd_valid   (i_cmd_ev_valid),
      .i_cmd_ready   (o_cmd_ev_ready),
      .i_sweep_valid (i_sweep_valid),
      .o_sweep_ready (o_sweep_ready),
      .o_main_sweep_valid(main_sweep_valid),
      .i_main_sweep_ready(main_sweep_ready),
      .i_rpl_valid   (rpl_valid[1]),
      .o_rpl_ready   (rpl_ready[1]),
      .i_rpl_kind    (t_replay.kind),
      .o_main_rpl_valid(main_rpl_valid),
      .i_main_rpl_ready(main_rpl_ready),
      .o_light_rpl_valid(light_rpl_valid),
      .i_light_rpl_ready(light_rpl_ready),
      .i_enter_valid (enter_valid),
      .i_enter_seq   (enter_seq),
      .i_leave_valid (leave_valid),
      .i_leave_seq   (leave_seq),
      .i_sweep_free  (sweep_free),
      .i_main_hit    (o_cnt_t.cache_hit),
      .i_main_valid  (compare_views[SLOT_MAIN].valid),
      .i_main_rank   (compare_views[SLOT_MAIN].key.rank),
      .i_sweep_parked(sweep_parked),
      .i_tags_busy   (tags_busy),
      .i_tables_busy (tables_busy),
      .i_fatal       (o_fatal),
      .i_mem_idle    (o_mem_idle),
      .o_block       (block),
      .o_init_busy   (o_init_busy),
      .o_seq         (o_seq),
      .o_order_hold  (o_order_hold),
      .o_empty       (lanes_empty),
      .i_scrub_req   (i_scrub_req),
      .i_scrub_done  (o_scrub_done),
      .o_tag_clear   (tag_clear),
      .o_scrub_write (scrub_write),
      .o_scrub_closed(scrub_closed)
  );

  // Key of the cut in the first stage of the cut pipe, for the visit marks
  always_ff @(posedge i_clk) begin
    cut_first_key_r.seq  <= leave_seq[LEAVE_CUT];
    cut_first_key_r.rank <= RANK_RX;
  end

  // Lane F front
  logic [CUT_FREE_W-1:0] cut_free;
  logic cut_push;
  fev_t cut_ev;
  line_t cut_line;
  np_entry_t cut_np;
  firings_t cut_firings;

  gv_lane_f #(
      .CUT_DEPTH(CUT_DEPTH)
  ) u_lane_f (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_block         (block),
      .i_fill_block    (fill_block),
      .i_order_hold    (o_order_hold),
      .i_rx_ev_valid   (i_rx_ev_valid),
      .o_rx_ev_ready   (o_rx_ev_ready),
      .i_rx_ev         (i_rx_ev),
      .i_cmd_ev_valid  (i_cmd_ev_valid),
      .o_cmd_ev_ready  (o_cmd_ev_ready),
      .i_cmd_ev        (i_cmd_ev),
      .o_rx_hold       (o_rx_hold),
      .i_rpl_valid     (rpl_valid[0]),
      .o_rpl_ready     (rpl_ready[0]),
      .i_rpl_ev        (fev_t'(rpl_ev[0])),
      .o_look_en       (look_en[SLOT_F]),
      .o_look_qpn      (look_qpn[SLOT_F]),
      .i_hit           (hit[SLOT_F]),
      .i_line          (hit_line[SLOT_F]),
      .o_cam_qpn       (cam_qpn[SLOT_F]),
      .i_cam_hit       (cam_hit[SLOT_F]),
      .i_must_park     (query_hit[SLOT_F]),
      .i_victim_wait   (victim_wait[SLOT_F]),
      .i_park_free     (park_free[SLOT_F]),
      .o_park_push     (park_push[SLOT_F]),
      .o_park          (park_record[SLOT_F]),
      .o_np_re         (np1_re),
      .o_np_line       (np1_line),
      .i_np_data       (np1_data),
      .i_np_request    (np1_request),
      .i_np_last       (np_last),
      .i_np_fill_entry (np_fill_entry),
      .o_np_write      (np_f_write),
      .o_np_write_mark (np_f_write_mark),
      .i_np_claim      (np_claim),
      .o_cnp_push      (o_cnp_push),
      .o_cnp_qpn       (o_cnp_qpn),
      .i_cnp_full      (i_cnp_full),
      .i_cut_free      (cut_free),
      .o_cut_push      (cut_push),
      .o_cut_ev        (cut_ev),
      .o_cut_line      (cut_line),
      .o_cut_np        (cut_np),
      .o_cut_firings   (cut_firings),
      .i_cmd_done      (o_cmd_rsp_valid),
      .o_compare_busy  (compare_busy[SLOT_F]),
      .o_compare_view  (compare_views[SLOT_F]),
      .o_issue_views   (f_issue_views),
      .o_ce_views      (f_ce_views),
      .o_line_views    (f_line_views),
      .o_enter_valid   (enter_valid[SLOT_F]),
      .o_enter_seq     (enter_seq[SLOT_F]),
      .o_leave_valid   (leave_valid[SLOT_F]),
      .o_leave_seq     (leave_seq[SLOT_F]),
      .o_cnt           (o_cnt_f)
  );

  // Lane F cut path and gv_rp_cut
  logic cut_valid;
  rp_op_e cut_op;
  logic cut_chain;
  distance_t cut_chain_distance;
  firings_t cut_chain_firings;
  logic cut_late_mark;
  firings_t cut_late_firings;
  rp_ctx_t cut_rp;
  tick_t cut_now;
  logic [CUT_TAG_W-1:0] cut_tag;
  logic cut_out_valid;
  rp_ctx_t cut_out_rp;
  alpha_t cut_out_alpha;
  logic [CUT_TAG_W-1:0] cut_out_tag;
  logic main_rp_wsoft;
  logic cut_result_valid;
  line_t cut_result_line;
  rp_ctx_t cut_result;
  line_view_t [CUT_WRITTEN-1:0] cut_written;

  gv_cut_path #(
      .CUT_DEPTH        (CUT_DEPTH),
      .LOOKAHEAD        (CUT_LOOKAHEAD),
      .CUT_WRITTEN_VIEWS(CUT_WRITTEN)
  ) u_cut_path (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_push            (cut_push),
      .i_push_ev         (cut_ev),
      .i_push_line       (cut_line),
      .i_push_firings    (cut_firings),
      .i_push_np         (cut_np),
      .i_np_sweep        (np_sweep),
      .o_free            (cut_free),
      .o_head_views      (cut_heads),
      .o_head_lines      (cut_head_lines),
      .o_head_cmd        (cut_head_cmd),
      .o_head_chain      (cut_head_chain),
      .i_order_ok        (cut_ok),
      .o_issue_chain     (cut_issue_chain),
      .o_bank_req        (bank_req[SLOT_F]),
      .i_grant           (grant[SLOT_F]),
      .o_rp_re           (rp_re[SLOT_F]),
      .o_rp_rline        (rp_rline[SLOT_F]),
      .i_rp_rdata        (rp_rdata[SLOT_F]),
      .o_tx_re           (tx_re[SLOT_F]),
      .o_tx_rline        (tx_rline[SLOT_F]),
      .i_tx_rdata        (tx_rdata[SLOT_F]),
      .o_rp_we           (rp_we[SLOT_F]),
      .o_rp_wline        (rp_wline[SLOT_F]),
      .o_rp_wdata        (rp_wdata[SLOT_F]),
      .i_main_rp_we      (rp_we[SLOT_MAIN]),
      .i_main_rp_wline   (rp_wline[SLOT_MAIN]),
      .i_main_rp_wdata   (rp_wdata[SLOT_MAIN]),
      .i_main_rp_wsoft   (main_rp_wsoft),
      .o_tx_we           (tx_we[SLOT_F]),
      .o_tx_wline        (tx_wline[SLOT_F]),
      .o_tx_wdata        (tx_wdata[SLOT_F]),
      .o_np_write        (np_cmd_write),
      .o_cut_valid       (cut_valid),
      .o_cut_op          (cut_op),
      .o_cut_chain       (cut_chain),
      .o_cut_chain_distance(cut_chain_distance),
      .o_cut_chain_firings(cut_chain_firings),
      .o_late_mark       (cut_late_mark),
      .o_late_firings    (cut_late_firings),
      .o_cut_rp          (cut_rp),
      .o_cut_now         (cut_now),
      .o_cut_tag         (cut_tag),
      .i_cut_valid       (cut_out_valid),
      .i_cut_rp          (cut_out_rp),
      .i_cut_tag         (cut_out_tag),
      .i_cut_busy        (tables_busy),
      .o_tomb_ins_valid  (o_tomb_ins_valid),
      .o_tomb_ins_qpn    (o_tomb_ins_qpn),
      .o_tomb_ins_inc    (o_tomb_ins_inc),
      .i_tomb_full       (i_tomb_full),
      .o_cmd_rsp_valid   (o_cmd_rsp_valid),
      .o_cmd_rsp         (o_cmd_rsp),
      .o_result_valid    (cut_result_valid),
      .o_result_line     (cut_result_line),
      .o_result          (cut_result),
      .o_cut_views       (cut_views),
      .o_queue_line_views(cut_queue_lines),
      .o_pipe_line_views (cut_pipe_lines),
      .o_written_views   (cut_written),
      .o_leave_valid     (leave_valid[LEAVE_CUT]),
      .o_leave_seq       (leave_seq[LEAVE_CUT])
  );

  gv_rp_cut #(
      .TAG_W(CUT_TAG_W)
  ) u_rp_cut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (i_cfg),
      .i_valid  (cut_valid),
      .i_op     (cut_op),
      .i_chain  (cut_chain),
      .i_chain_distance(cut_chain_distance),
      .i_chain_firings(cut_chain_firings),
      .i_late_mark(cut_late_mark),
      .i_late_firings(cut_late_firings),
      .i_rp     (cut_rp),
      .i_now    (cut_now),
      .i_tag    (cut_tag),
      .o_valid  (cut_out_valid),
      .o_rp     (cut_out_rp),
      .o_alpha  (cut_out_alpha),
      .o_tag    (cut_out_tag),
      .o_busy   (tables_busy),
      .i_rebuild(i_rebuild)
  );

  // Lane T main slot with gv_catchup and gv_pacer
  gv_main_slot #(
      .NODE_BITS  (NODE_BITS),
      .WINDOW     (MAIN_WINDOW),
      .CUT_WRITTEN(CUT_WRITTEN),
      .CUT_VIEWS  (CUT_VIEWS)
  ) u_main (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg(i_cfg),
      .i_stamp(i_stamp),
      .i_seq(o_seq),
      .i_block(block),
      .i_fill_block(fill_block),
      .i_order_hold(o_order_hold),
      .i_cpl_valid(i_cpl_valid),
      .o_cpl_ready(o_cpl_ready),
      .i_cpl_qpn(i_cpl_qpn),
      .i_cpl_tag(i_cpl_tag),
      .i_cpl_incarnation(i_cpl_incarnation),
      .i_cpl_tc(i_cpl_tc),
      .i_cpl_bytes(i_cpl_bytes),
      .i_cpl_more(i_cpl_more),
      .i_sweep_valid(main_sweep_valid),
      .o_sweep_ready(main_sweep_ready),
      .i_sweep_qpn(i_sweep_qpn),
      .i_rpl_valid(main_rpl_valid),
      .o_rpl_ready(main_rpl_ready),
      .i_rpl_ev(t_replay),
      .o_look_en(look_en[SLOT_MAIN]),
      .o_look_qpn(look_qpn[SLOT_MAIN]),
      .i_hit(hit[SLOT_MAIN]),
      .i_line(hit_line[SLOT_MAIN]),
      .o_cam_qpn(cam_qpn[SLOT_MAIN]),
      .i_cam_hit(cam_hit[SLOT_MAIN]),
      .i_must_park(query_hit[SLOT_MAIN]),
      .i_victim_wait(victim_wait[SLOT_MAIN]),
      .i_park_free(park_free[SLOT_MAIN]),
      .o_park_push(park_push[SLOT_MAIN]),
      .o_park(park_record[SLOT_MAIN]),
      .o_window_views(main_window_views),
      .o_window_lines(main_window_lines),
      .o_window_sweep(main_window_sweep),
      .i_order_ok(main_ok),
      .i_drop_rp(main_drop),
      .i_window_mark(main_mark),
      .o_window_marked(main_window_marked),
      .o_bank_req(bank_req[SLOT_MAIN]),
      .i_grant(grant[SLOT_MAIN]),
      .o_alt_req(main_alt_req),
      .i_alt_grant(main_alt_grant),
      .o_rp_re(rp_re[SLOT_MAIN]),
      .o_rp_rline(rp_rline[SLOT_MAIN]),
      .i_rp_rdata(rp_rdata[SLOT_MAIN]),
      .o_tx_re(tx_re[SLOT_MAIN]),
      .o_tx_rline(tx_rline[SLOT_MAIN]),
      .i_tx_rdata(tx_rdata[SLOT_MAIN]),
      .o_rp_we(rp_we[SLOT_MAIN]),
      .o_rp_wline(rp_wline[SLOT_MAIN]),
      .o_rp_wdata(rp_wdata[SLOT_MAIN]),
      .o_rp_wsoft(main_rp_wsoft),
      .o_tx_we(tx_we[SLOT_MAIN]),
      .o_tx_wline(tx_wline[SLOT_MAIN]),
      .o_tx_wdata(tx_wdata[SLOT_MAIN]),
      .o_np2_re(main_np2_re),
      .o_np2_line(main_np2_line),
      .i_np2_data(np2_data),
      .i_np2_request(np2_request),
      .i_np_last(np_last),
      .i_np_fill_entry(np_fill_entry),
      .o_np_sweep(np_sweep),
      .i_cut_pipe_lines(cut_pipe_lines),
      .i_cut_written(cut_written),
      .i_cut_queue_lines(cut_queue_lines),
      .i_cut_result_valid(cut_result_valid),
      .i_cut_result_line(cut_result_line),
      .i_cut_result(cut_result),
      .i_fill_write(rp_we[SLOT_LIGHT]),
      .o_ins_valid(o_ins_valid[0]),
      .i_ins_ready(i_ins_ready[0]),
      .o_ins_node(o_ins_node[0]),
      .o_ins_tag(o_ins_tag[0]),
      .o_free_valid(o_free_valid),
      .o_free_tag(o_free_tag),
      .o_cpl_corr_valid(o_cpl_corr_valid),
      .o_cpl_corr_tc(o_cpl_corr_tc),
      .o_cpl_corr_tag(o_cpl_corr_tag),
      .o_cpl_corr_bytes(o_cpl_corr_bytes),
      .o_tomb_clr_valid(o_tomb_clr_valid),
      .o_tomb_clr_qpn(o_tomb_clr_qpn),
      .o_tomb_clr_inc(o_tomb_clr_inc),
      .o_compare_busy(compare_busy[SLOT_MAIN]),
      .o_compare_view(compare_views[SLOT_MAIN]),
      .o_issue_views(main_views),
      .o_line_views(main_lines),
      .o_enter_valid(enter_valid[SLOT_MAIN]),
      .o_enter_seq(enter_seq[SLOT_MAIN]),
      .o_leave_valid(leave_valid[SLOT_MAIN]),
      .o_leave_seq(leave_seq[SLOT_MAIN]),
      .o_cnt(o_cnt_t)
  );

  // Lane T light slot
  logic fill_waiting;

  assign fill_block = fill_waiting;

  gv_lane_t_light #(
      .NODE_BITS(NODE_BITS),
      .WINDOW   (LIGHT_WINDOW)
  ) u_lane_light (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_stamp           (i_stamp),
      .i_seq             (o_seq),
      .i_block           (block),
      .i_fill_block      (fill_block),
      .i_order_hold      (o_order_hold),
      .o_fill_waiting    (fill_waiting),
      .i_db_valid        (i_db_valid),
      .o_db_ready        (o_db_ready),
      .i_db_qpn          (i_db_qpn),
      .i_rpl_valid       (light_rpl_valid),
      .o_rpl_ready       (light_rpl_ready),
      .i_rpl_ev          (t_replay),
      .i_fill_valid      (fill_valid),
      .o_fill_ready      (fill_ready),
      .o_fill_retry      (fill_retry),
      .i_fill_qpn        (fill_qpn),
      .i_fill_ctx        (fill_ctx),
      .o_evict_valid     (evict_valid),
      .o_evict_qpn       (evict_qpn),
      .o_evict_ctx       (evict_ctx),
      .o_look_en         (look_en[SLOT_LIGHT]),
      .o_look_qpn        (look_qpn[SLOT_LIGHT]),
      .i_hit             (hit[SLOT_LIGHT]),
      .i_line            (hit_line[SLOT_LIGHT]),
      .i_way_valid       (way_valid[SLOT_LIGHT]),
      .i_way_qpn         (way_qpn[SLOT_LIGHT]),
      .o_tag_wr_valid    (tag_wr_valid),
      .o_tag_wr_set      (tag_wr_set),
      .o_tag_wr_way_valid(tag_wr_way_valid),
      .o_tag_wr_way_qpn  (tag_wr_way_qpn),
      .o_cam_qpn         (cam_qpn[SLOT_LIGHT]),
      .i_cam_hit         (cam_hit[SLOT_LIGHT]),
      .o_victim_cam_qpn  (cam_qpn[CAM_VICTIM]),
      .i_victim_cam_hit  (cam_hit[CAM_VICTIM]),
      .o_victim_view     (victim_view),
      .o_victim_line     (victim_line),
      .i_victim_busy     (victim_busy),
      .i_victim_held     (victim_held),
      .i_must_park       (query_hit[SLOT_LIGHT]),
      .i_victim_wait     (victim_wait[SLOT_LIGHT]),
      .i_park_free       (park_free[SLOT_LIGHT]),
      .o_park_push       (park_push[SLOT_LIGHT]),
      .o_park            (park_record[SLOT_LIGHT]),
      .o_issue_line      (light_line),
      .i_order_ok        (light_ok),
      .i_main_head_valid (main_window_views[0].valid),
      .i_main_head_bank  (main_window_lines[0].way),
      .o_bank_req        (bank_req[SLOT_LIGHT]),
      .i_grant           (grant[SLOT_LIGHT]),
      .o_rp_re           (rp_re[SLOT_LIGHT]),
      .o_rp_rline        (rp_rline[SLOT_LIGHT]),
      .i_rp_rdata        (rp_rdata[SLOT_LIGHT]),
      .o_tx_re           (tx_re[SLOT_LIGHT]),
      .o_tx_rline        (tx_rline[SLOT_LIGHT]),
      .i_tx_rdata        (tx_rdata[SLOT_LIGHT]),
      .o_rp_we           (rp_we[SLOT_LIGHT]),
      .o_rp_wline        (rp_wline[SLOT_LIGHT]),
      .o_rp_wdata        (rp_wdata[SLOT_LIGHT]),
      .o_tx_we           (tx_we[SLOT_LIGHT]),
      .o_tx_wline        (tx_wline[SLOT_LIGHT]),
      .o_tx_wdata        (tx_wdata[SLOT_LIGHT]),
      .o_np2_re          (light_np2_re),
      .o_np2_line        (light_np2_line),
      .i_np2_data        (np2_data),
      .i_np2_request     (np2_request),
      .i_np_last         (np_last),
      .i_np_fill_entry   (np_fill_entry),
      .o_np_fill         (np_fill),
      .i_cut_write_line  (cut_pipe_lines[CUT_STAGES-1]),
      .i_cut_result_valid(cut_result_valid),
      .i_cut_result_line (cut_result_line),
      .i_cut_result      (cut_result),
      .o_alloc_valid     (o_alloc_valid),
      .o_alloc_tc        (o_alloc_tc),
      .i_alloc_ok        (i_alloc_ok),
      .i_alloc_tag       (i_alloc_tag),
      .o_ins_valid       (o_ins_valid[1]),
      .i_ins_ready       (i_ins_ready[1]),
      .o_ins_node        (o_ins_node[1]),
      .o_ins_tag         (o_ins_tag[1]),
      .o_dbr_valid       (o_dbr_valid),
      .i_dbr_ready       (i_dbr_ready),
      .o_dbr_qpn         (o_dbr_qpn),
      .o_compare_busy    (compare_busy[SLOT_LIGHT]),
      .o_compare_view    (compare_views[SLOT_LIGHT]),
      .o_issue_views     (light_issue_views),
      .o_line_views      (light_lines),
      .o_enter_valid     (enter_valid[SLOT_LIGHT]),
      .o_enter_seq       (enter_seq[SLOT_LIGHT]),
      .o_leave_valid     (leave_valid[SLOT_LIGHT]),
      .o_leave_seq       (leave_seq[SLOT_LIGHT]),
      .o_cnt             (o_cnt_l)
  );

  // Outputs of the units that the cache does not use
  logic unused_signals;
  assign unused_signals = ^{cut_out_alpha, fill_sweep, main_window_views,
                            victim_view.key};

`ifndef SYNTHESIS
  // Every array write was promised by the bank scheduler
  for (genvar bank = 0; bank < WAYS; bank++) begin : g_bank_check
    logic rp_write;
    logic tx_write;
    always_comb begin
      rp_write = 1'b0;
      tx_write = 1'b0;
      for (int req = 0; req < 3; req++) begin
        if (rp_we[req] && (rp_wline[req].way == WAY_W'(bank))) rp_write = 1'b1;
        if (tx_we[req] && (tx_wline[req].way == WAY_W'(bank))) tx_write = 1'b1;
      end
    end
    a_rp_write_promised :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rp_write |-> rp_write_due[bank])
    else $error("unscheduled RP write to bank %0d", bank);
    a_tx_write_promised :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_write |-> tx_write_due[bank])
    else $error("unscheduled TX write to bank %0d", bank);
  end

  // Scoreboard: no slot reads a line while another operation's write to it
  // is still pending (the reader's own stage 1 is the cycle after its read).
  // A cut may read past a soft main slot write, and past the main slot stage
  // one cycle before its RP write, because the cut path forwards that word. A
  // chained cut does not use its read at all. Lane T may read in the write
  // cycle of a cut, whose result it takes (a_take_line), and then reads TX
  // only, as a marked visit does.
  function automatic logic pending_write(
      line_t line, logic with_rp, logic with_tx, line_view_t [CUT_STAGES-1:0] cut_pipe,
      line_view_t [MAIN_STAGES:0] main, line_view_t [LIGHT_STAGES:0] light, logic cut_reader);
    logic found;
    found = 1'b0;
    for (int stage = 0; stage < CUT_STAGES; stage++) begin
      if (cut_pipe[stage].valid && (cut_pipe[stage].line == line)
          && ((with_rp && cut_pipe[stage].rp_pending) || (with_tx && cut_pipe[stage].tx_pending))
          && (cut_reader || (stage != CUT_STAGES - 1) || cut_pipe[stage].tx_pending)) begin
        found = 1'b1;
      end
    end
    for (int stage = 1; stage <= MAIN_STAGES; stage++) begin
      if (main[stage].valid && (main[stage].line == line)
          && ((with_rp && main[stage].rp_pending) || (with_tx && main[stage].tx_pending))
          && !(cut_reader && !with_tx
               && ((stage == MAIN_RP_WRITE - 1) || main[stage].rp_soft))) begin
        found = 1'b1;
      end
    end
    for (int stage = 1; stage <= LIGHT_STAGES; stage++) begin
      if (light[stage].valid && (light[stage].line == line) && with_tx
          && light[stage].tx_pending) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  for (genvar req = 0; req < 3; req++) begin : g_read_check
    a_no_stale_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (rp_re[req] || tx_re[req]) && !((req == SLOT_F) && cut_issue_chain) |-> !pending_write(
        rp_rline[req], rp_re[req], tx_re[req], cut_pipe_lines, main_lines, light_lines,
        req == SLOT_F
    ))
    else $error("slot %0d read a line with a write pending", req);
  end

  // Lane F and a command never write the NP array together
  a_np_single_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(np_f_write.valid && np_cmd_write.valid));

  a_np2_single_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(main_np2_re && light_np2_re));

  // Nothing enters while the tags are cleared
  a_quiet_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_init_busy |-> !o_rx_ev_ready && !o_cmd_ev_ready && !o_cpl_ready && !o_db_ready
      && !o_sweep_ready);

  // Nothing enters from the tag walk of a scrub to its last write
  a_quiet_in_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_closed |-> !o_rx_ev_ready && !o_cmd_ev_ready && !o_cpl_ready && !o_db_ready
      && !o_sweep_ready && lanes_empty);
`endif

endmodule
