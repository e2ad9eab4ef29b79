// Gavotte-CC congestion control and pacing
module gv_top
  import gv_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int QPN_BITS = qpn_bits(BUILD),
    localparam int NODE_BITS = ceil_log2(node_count(BUILD))
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 register and command port
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    // Receive events from the parser
    input  logic                i_rx_valid,
    output logic                o_rx_ready,
    input  logic [QPN_BITS-1:0] i_rx_qpn,
    input  logic [         1:0] i_rx_ecn,
    input  logic                i_rx_cnp,
    input  logic [    TC_W-1:0] i_rx_tc,
    input  logic [        15:0] i_rx_len,

    // Doorbells from the transmit engine
    input  logic                i_db_valid,
    output logic                o_db_ready,
    input  logic [QPN_BITS-1:0] i_db_qpn,

    // Doorbells handed back for a later retry
    output logic                o_dbr_valid,
    input  logic                i_dbr_ready,
    output logic [QPN_BITS-1:0] o_dbr_qpn,

    // Completions from the transmit engine
    input  logic                 i_cpl_valid,
    output logic                 o_cpl_ready,
    input  logic [ QPN_BITS-1:0] i_cpl_qpn,
    input  logic [NODE_BITS-1:0] i_cpl_tag,
    input  logic                 i_cpl_incarnation,
    input  logic [     TC_W-1:0] i_cpl_tc,
    input  logic [  BYTES_W-1:0] i_cpl_bytes,
    input  logic                 i_cpl_more,

    // Data grants to the transmit engine
    output logic                 o_gnt_valid,
    input  logic                 i_gnt_ready,
    output logic [ QPN_BITS-1:0] o_gnt_qpn,
    output logic [NODE_BITS-1:0] o_gnt_tag,
    output logic                 o_gnt_incarnation,
    output logic [     TC_W-1:0] o_gnt_tc,
    output logic [  ALLOW_W-1:0] o_gnt_allowance,

    // CNP requests to the transmit engine
    output logic                o_cnp_valid,
    input  logic                i_cnp_ready,
    output logic [QPN_BITS-1:0] o_cnp_qpn,

    // Per-priority pause from the MAC
    input logic [TC_COUNT-1:0] i_xoff,

    // AXI4 master to the context backing store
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
    output logic                    o_axi_rready,

    // Interrupt
    output logic o_irq
);

  localparam int CNT_SRC = CNT_SOURCES;

  // Reset copies, one per unit
  localparam int RESET_TIMEBASE = 0;
  localparam int RESET_CFG = 1;
  localparam int RESET_REGS = 2;
  localparam int RESET_CMD = 3;
  localparam int RESET_RX = 4;
  localparam int RESET_NP = 5;
  localparam int RESET_CACHE = 6;
  localparam int RESET_SWEEPER = 7;
  localparam int RESET_SCHEDULER = 8;
  localparam int RESET_TOMBSTONES = 9;
  localparam int RESET_COPIES = 10;

  // Handshakes and the interrupt behind the port gate
  localparam int GATED = 13;

  // The context must fit its 160-bit budget
  if (CTX_W > 160) begin : g_ctx_budget
    $error("context exceeds 160 bits");
  end

  // Time base and configuration
  cfg_t                                                         cfg;
  cfg_t                                                         cfg_written;
  stamp_t                                                       stamp;
  seq_t                                                         seq;
  logic                                                         rebuild;
  logic                                                         timer_written;
  logic     [                              31:0]                timer_recip;
  logic                                                         cache_init_busy;
  logic                                                         init_busy;

  // Commands
  logic                                                         cmd_start;
  logic     [                               2:0]                cmd_op;
  qpn_t                                                         cmd_qpn;
  cmd_arg_t                                                     cmd_arg;
  logic                                                         cmd_busy;
  logic                                                         cmd_done;
  cmd_err_e                                                     cmd_err;
  ctx_t                                                         cmd_ctx;
  logic                                                         cmd_ctx_valid;
  stamp_t                                                       cmd_stamp;
  logic                                                         qp_valid_any;
  logic                                                         cmd_ev_valid;
  logic                                                         cmd_ev_ready;
  fev_t                                                         cmd_ev;
  logic                                                         cmd_rsp_valid;
  cmd_rsp_t                                                     cmd_rsp;
  qpn_t                                                         tomb_query_qpn;
  logic                                                         tomb_query_hit;
  logic                                                         scrub_req;
  logic                                                         scrub_start;
  logic                                                         scrub_done;
  logic                                                         scrub_err;

  // Receive path
  logic                                                         rx_ready;
  logic                                                         rx_hold;
  logic                                                         rx_ev_valid;
  logic                                                         rx_ev_ready;
  fev_t                                                         rx_ev;
  logic                                                         rx_accept;
  logic                                                         cpl_drop;
  logic                                                         db_drop;
  cnt_ev_t                                                      cnt_ev                 [CNT_SRC];
  cnt_ev_t                                                      cnt_lane_f;
  cnt_ev_t                                                      cnt_lane_t;
  cnt_ev_t                                                      cnt_light;
  logic                                                         cnt_ce_rx;
  logic                                                         cnt_cnp_rx;
  logic                                                         cnt_range_drop;
  logic                                                         cnt_other;
  logic                                                         cnt_grant;
  logic                                                         cnt_cnp_sent;

  // CNP queue
  logic                                                         cnp_push;
  qpn_t                                                         cnp_push_qpn;
  logic                                                         cnp_full;
  logic                                                         cnp_req_valid;
  logic                                                         cnp_req_ready;
  qpn_t                                                         cnp_req_qpn;
  logic     [ceil_log2(CNP_QUEUE_DEPTH + 1)-1:0]                cnp_count;

  // Transmit ports into the cache
  logic                                                         cpl_valid;
  logic                                                         cpl_ready;
  logic                                                         cpl_open;
  logic                                                         db_valid;
  logic                                                         db_ready;
  logic                                                         db_open;
  logic                                                         dbr_valid;
  qpn_t                                                         dbr_qpn;

  // Sweeper
  logic                                                         sweep_valid;
  logic                                                         sweep_ready;
  qpn_t                                                         sweep_qpn;
  logic                                                         sweep_late;

  // Scheduler and tombstones
  logic                                                         alloc_valid;
  tc_t                                                          alloc_tc;
  logic                                                         alloc_ok;
  logic     [                     NODE_BITS-1:0]                alloc_tag;
  logic     [                               1:0]                ins_valid;
  node_t    [                               1:0]                ins_node;
  logic     [                               1:0][NODE_BITS-1:0] ins_tag;
  logic     [                               1:0]                ins_ready;
  logic                                                         free_valid;
  logic     [                     NODE_BITS-1:0]                free_tag;
  logic                                                         corr_in_valid;
  tc_t                                                          corr_in_tc;
  logic     [                     NODE_BITS-1:0]                corr_in_tag;
  bytes_t                                                       corr_in_bytes;
  logic                                                         tomb_ins_valid;
  qpn_t                                                         tomb_ins_qpn;
  logic                                                         tomb_ins_incarnation;
  logic                                                         tomb_full;
  logic     [                               1:0]                tomb_clr_valid;
  qpn_t     [                               1:0]                tomb_clr_qpn;
  logic     [                               1:0]                tomb_clr_incarnation;
  qpn_t                                                         tomb_check_qpn;
  logic                                                         tomb_check_incarnation;
  logic                                                         tomb_check_hit;

  // Handshakes and interrupt ahead of the port gate
  logic                                                         pready;
  logic                                                         irq;
  logic                                                         gnt_valid;
  logic                                                         cnp_valid;
  logic                                                         axi_awvalid;
  logic                                                         axi_wvalid;
  logic                                                         axi_arvalid;
  logic                                                         axi_bready;
  logic                                                         axi_rready;

  // Fatal error capture
  logic                                                         fatal;
  logic     [                    AXI_ADDR_W-1:0]                fatal_addr;
  qpn_t                                                         fatal_qpn;
  logic                                                         fatal_write;
  logic     [                               1:0]                fatal_resp;
  logic                                                         mem_idle;
  logic                                                         order_hold;
  seq_t                                                         cycle_seq;

  // Reset distribution
  logic     [                  RESET_COPIES-1:0]                unit_rst_n;

  // The units take a reset two edges after the pin, so every handshake and the interrupt are
  // held low from the edge that samples i_rst_n low until the units show their own reset values
  gv_reset_tree #(
      .COPIES(RESET_COPIES),
      .GATED (GATED)
  ) u_reset_tree (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(unit_rst_n),
      .i_handshakes({
        pready,
        irq,
        rx_ready,
        cpl_open,
        db_open,
        dbr_valid,
        gnt_valid,
        cnp_valid,
        axi_awvalid,
        axi_wvalid,
        axi_arvalid,
        axi_bready,
        axi_rready
      }),
      .o_handshakes({
        o_pready,
        o_irq,
        o_rx_ready,
        o_cpl_ready,
        o_db_ready,
        o_dbr_valid,
        o_gnt_valid,
        o_cnp_valid,
        o_axi_awvalid,
        o_axi_wvalid,
        o_axi_arvalid,
        o_axi_bready,
        o_axi_rready
      })
  );

  // Time base
  gv_timebase u_timebase (
      .i_clk     (i_clk),
      .i_rst_n   (unit_rst_n[RESET_TIMEBASE]),
      .i_tb_shift(cfg.tb_shift),
      .o_stamp   (stamp),
      .o_seq     (cycle_seq)
  );

  // The lanes run on the last TIMER whose reciprocal is ready
  gv_cfg_apply u_cfg_apply (
      .i_clk            (i_clk),
      .i_rst_n          (unit_rst_n[RESET_CFG]),
      .i_cfg_written    (cfg_written),
      .i_timer_written  (timer_written),
      .o_timer_recip    (timer_recip),
      .i_cache_init_busy(cache_init_busy),
      .o_init_busy      (init_busy),
      .o_cfg            (cfg)
  );

  // Register file
  gv_regs #(
      .BUILD(BUILD),
      .CNT_SRC(CNT_SRC),
      .CNT_USED(CNT_USED_BITS)
  ) u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n[RESET_REGS]),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .i_pprot            (i_pprot),
      .o_pready           (pready),
      .o_prdata           (o_prdata),
      .o_pslverr          (o_pslverr),
      .o_cfg              (cfg_written),
      .o_cfg_j_written    (rebuild),
      .o_cfg_timer_written(timer_written),
      .i_timer_recip      (timer_recip),
      .i_init_busy        (init_busy),
      .i_cnt_ev           (cnt_ev),
      .i_fatal            (fatal),
      .i_fatal_addr       (fatal_addr),
      .i_fatal_qpn        (fatal_qpn),
      .i_fatal_write      (fatal_write),
      .i_fatal_resp       (fatal_resp),
      .i_sweep_late       (sweep_late),
      .o_cmd_start        (cmd_start),
      .o_cmd_op           (cmd_op),
      .o_cmd_qpn          (cmd_qpn),
      .o_cmd_arg          (cmd_arg),
      .i_cmd_busy         (cmd_busy),
      .i_cmd_done         (cmd_done),
      .i_cmd_err          (cmd_err),
      .i_cmd_ctx          (cmd_ctx),
      .i_cmd_ctx_valid    (cmd_ctx_valid),
      .i_cmd_stamp        (cmd_stamp),
      .i_qp_valid_any     (qp_valid_any),
      .i_scrub_busy       (scrub_req),
      .o_irq              (irq)
  );

  // Command path
  gv_cmd u_cmd (
      .i_clk         (i_clk),
      .i_rst_n       (unit_rst_n[RESET_CMD]),
      .i_cfg         (cfg),
      .i_stamp       (stamp),
      .i_seq         (seq),
      .i_fatal       (fatal),
      .i_cmd_start   (cmd_start),
      .i_cmd_op      (cmd_op),
      .i_cmd_qpn     (cmd_qpn),
      .i_cmd_arg     (cmd_arg),
      .o_cmd_busy    (cmd_busy),
      .o_cmd_done    (cmd_done),
      .o_cmd_err     (cmd_err),
      .o_cmd_ctx     (cmd_ctx),
      .o_ctx_valid   (cmd_ctx_valid),
      .o_cmd_stamp   (cmd_stamp),
      .o_qp_valid_any(qp_valid_any),
      .o_fev_valid   (cmd_ev_valid),
      .i_fev_ready   (cmd_ev_ready),
      .o_fev         (cmd_ev),
      .i_rsp_valid   (cmd_rsp_valid),
      .i_rsp         (cmd_rsp),
      .o_tomb_qpn    (tomb_query_qpn),
      .i_tomb_hit    (tomb_query_hit),
      .o_scrub_req   (scrub_req),
      .o_scrub_start (scrub_start),
      .i_scrub_done  (scrub_done),
      .i_scrub_err   (scrub_err)
  );


  // Receive intake and the gates of the completion and doorbell ports
  gv_rx_intake #(
      .BUILD(BUILD)
  ) u_rx_intake (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[RESET_RX]),
      .i_rx_valid      (i_rx_valid),
      .o_rx_ready      (rx_ready),
      .i_rx_qpn        (i_rx_qpn),
      .i_rx_ecn        (i_rx_ecn),
      .i_rx_cnp        (i_rx_cnp),
      .i_rx_tc         (i_rx_tc),
      .i_rx_len        (i_rx_len),
      .i_stamp         (stamp),
      .i_seq           (seq),
      .i_cfg           (cfg),
      .i_init_busy     (init_busy),
      .i_rx_hold       (rx_hold),
      .i_fatal         (fatal),
      .i_order_hold    (order_hold),
      .o_rx_accept     (rx_accept),
      .i_cpl_valid     (i_cpl_valid),
      .i_cpl_qpn       (i_cpl_qpn),
      .i_cpl_ready     (cpl_ready),
      .o_cpl_valid     (cpl_valid),
      .o_cpl_open      (cpl_open),
      .o_cpl_drop      (cpl_drop),
      .i_db_valid      (i_db_valid),
      .i_db_qpn        (i_db_qpn),
      .i_db_ready      (db_ready),
      .o_db_valid      (db_valid),
      .o_db_open       (db_open),
      .o_db_drop       (db_drop),
      .o_ev_valid      (rx_ev_valid),
      .i_ev_ready      (rx_ev_ready),
      .o_ev            (rx_ev),
      .o_cnt_ce_rx     (cnt_ce_rx),
      .o_cnt_cnp_rx    (cnt_cnp_rx),
      .o_cnt_range_drop(cnt_range_drop),
      .o_cnt_other     (cnt_other)
  );

  // CNP request queue
  gv_np u_np (
      .i_clk      (i_clk),
      .i_rst_n    (unit_rst_n[RESET_NP]),
      .i_push     (cnp_push),
      .i_push_qpn (cnp_push_qpn),
      .o_full     (cnp_full),
      .o_req_valid(cnp_req_valid),
      .i_req_ready(cnp_req_ready),
      .o_req_qpn  (cnp_req_qpn),
      .o_count    (cnp_count)
  );

  assign o_dbr_qpn = dbr_qpn[QPN_BITS-1:0];

  // Context cache and both lanes
  gv_ctx_cache #(
      .BUILD(BUILD)
  ) u_ctx_cache (
      .i_clk            (i_clk),
      .i_rst_n          (unit_rst_n[RESET_CACHE]),
      .i_cfg            (cfg),
      .i_stamp          (stamp),
      .o_seq            (seq),
      .o_order_hold     (order_hold),
      .i_rx_accept      (rx_accept),
      .i_rebuild        (rebuild),
      .i_rx_ev_valid    (rx_ev_valid),
      .o_rx_ev_ready    (rx_ev_ready),
      .i_rx_ev          (rx_ev),
      .o_rx_hold        (rx_hold),
      .i_cmd_ev_valid   (cmd_ev_valid),
      .o_cmd_ev_ready   (cmd_ev_ready),
      .i_cmd_ev         (cmd_ev),
      .o_cmd_rsp_valid  (cmd_rsp_valid),
      .o_cmd_rsp        (cmd_rsp),
      .o_cnp_push       (cnp_push),
      .o_cnp_qpn        (cnp_push_qpn),
      .i_cnp_full       (cnp_full),
      .i_cpl_valid      (cpl_valid),
      .o_cpl_ready      (cpl_ready),
      .i_cpl_qpn        (qpn_t'(i_cpl_qpn)),
      .i_cpl_tag        (i_cpl_tag),
      .i_cpl_incarnation(i_cpl_incarnation),
      .i_cpl_tc         (i_cpl_tc),
      .i_cpl_bytes      (i_cpl_bytes),
      .i_cpl_more       (i_cpl_more),
      .i_db_valid       (db_valid),
      .o_db_ready       (db_ready),
      .i_db_qpn         (qpn_t'(i_db_qpn)),
      .i_sweep_valid    (sweep_valid),
      .o_sweep_ready    (sweep_ready),
      .i_sweep_qpn      (sweep_qpn),
      .o_dbr_valid      (dbr_valid),
      .i_dbr_ready      (i_dbr_ready),
      .o_dbr_qpn        (dbr_qpn),
      .o_alloc_valid    (alloc_valid),
      .o_alloc_tc       (alloc_tc),
      .i_alloc_ok       (alloc_ok),
      .i_alloc_tag      (alloc_tag),
      .o_ins_valid      (ins_valid),
      .o_ins_node       (ins_node),
      .o_ins_tag        (ins_tag),
      .i_ins_ready      (ins_ready),
      .o_free_valid     (free_valid),
      .o_free_tag       (free_tag),
      .o_cpl_corr_valid (corr_in_valid),
      .o_cpl_corr_tc    (corr_in_tc),
      .o_cpl_corr_tag   (corr_in_tag),
      .o_cpl_corr_bytes (corr_in_bytes),
      .o_tomb_ins_valid (tomb_ins_valid),
      .o_tomb_ins_qpn   (tomb_ins_qpn),
      .o_tomb_ins_inc   (tomb_ins_incarnation),
      .i_tomb_full      (tomb_full),
      .o_tomb_clr_valid (tomb_clr_valid[0]),
      .o_tomb_clr_qpn   (tomb_clr_qpn[0]),
      .o_tomb_clr_inc   (tomb_clr_incarnation[0]),
      .o_cnt_f          (cnt_lane_f),
      .o_cnt_t          (cnt_lane_t),
      .o_cnt_l          (cnt_light),
      .o_init_busy      (cache_init_busy),
      .i_scrub_req      (scrub_start),
      .o_scrub_done     (scrub_done),
      .o_scrub_err      (scrub_err),
      .o_fatal          (fatal),
      .o_fatal_addr     (fatal_addr),
      .o_fatal_qpn      (fatal_qpn),
      .o_fatal_write    (fatal_write),
      .o_fatal_resp     (fatal_resp),
      .o_mem_idle       (mem_idle),
      .o_axi_awid       (o_axi_awid),
      .o_axi_awaddr     (o_axi_awaddr),
      .o_axi_awlen      (o_axi_awlen),
      .o_axi_awsize     (o_axi_awsize),
      .o_axi_awburst    (o_axi_awburst),
      .o_axi_awlock     (o_axi_awlock),
      .o_axi_awcache    (o_axi_awcache),
      .o_axi_awprot     (o_axi_awprot),
      .o_axi_awvalid    (axi_awvalid),
      .i_axi_awready    (i_axi_awready),
      .o_axi_wdata      (o_axi_wdata),
      .o_axi_wstrb      (o_axi_wstrb),
      .o_axi_wlast      (o_axi_wlast),
      .o_axi_wvalid     (axi_wvalid),
      .i_axi_wready     (i_axi_wready),
      .i_axi_bid        (i_axi_bid),
      .i_axi_bresp      (i_axi_bresp),
      .i_axi_bvalid     (i_axi_bvalid),
      .o_axi_bready     (axi_bready),
      .o_axi_arid       (o_axi_arid),
      .o_axi_araddr     (o_axi_araddr),
      .o_axi_arlen      (o_axi_arlen),
      .o_axi_arsize     (o_axi_arsize),
      .o_axi_arburst    (o_axi_arburst),
      .o_axi_arlock     (o_axi_arlock),
      .o_axi_arcache    (o_axi_arcache),
      .o_axi_arprot     (o_axi_arprot),
      .o_axi_arvalid    (axi_arvalid),
      .i_axi_arready    (i_axi_arready),
      .i_axi_rid        (i_axi_rid),
      .i_axi_rdata      (i_axi_rdata),
      .i_axi_rresp      (i_axi_rresp),
      .i_axi_rlast      (i_axi_rlast),
      .i_axi_rvalid     (i_axi_rvalid),
      .o_axi_rready     (axi_rready)
  );

  // Background sweeper
  gv_sweeper u_sweeper (
      .i_clk        (i_clk),
      .i_rst_n      (unit_rst_n[RESET_SWEEPER]),
      .i_cfg        (cfg),
      .o_visit_valid(sweep_valid),
      .i_visit_ready(sweep_ready),
      .o_visit_qpn  (sweep_qpn),
      .o_sweep_late (sweep_late)
  );

  // Timing wheel and arbiter
  gv_scheduler #(
      .BUILD(BUILD)
  ) u_scheduler (
      .i_clk                   (i_clk),
      .i_rst_n                 (unit_rst_n[RESET_SCHEDULER]),
      .i_cfg                   (cfg),
      .i_now                   (stamp),
      .i_xoff                  (i_xoff),
      .i_fatal                 (fatal),
      .i_alloc_valid           (alloc_valid),
      .i_alloc_tc              (alloc_tc),
      .o_alloc_ok              (alloc_ok),
      .o_alloc_tag             (alloc_tag),
      .i_ins_valid             (ins_valid),
      .i_ins_node              (ins_node),
      .i_ins_tag               (ins_tag),
      .o_ins_ready             (ins_ready),
      .i_free_valid            (free_valid),
      .i_free_tag              (free_tag),
      .i_cpl_valid             (corr_in_valid),
      .i_cpl_tc                (corr_in_tc),
      .i_cpl_tag               (corr_in_tag),
      .i_cpl_bytes             (corr_in_bytes),
      .i_tomb_ins_valid        (tomb_ins_valid),
      .i_tomb_ins_qpn          (tomb_ins_qpn),
      .i_tomb_ins_incarnation  (tomb_ins_incarnation),
      .o_tomb_check_qpn        (tomb_check_qpn),
      .o_tomb_check_incarnation(tomb_check_incarnation),
      .i_tomb_check_hit        (tomb_check_hit),
      .o_tomb_clr_valid        (tomb_clr_valid[1]),
      .o_tomb_clr_qpn          (tomb_clr_qpn[1]),
      .o_tomb_clr_incarnation  (tomb_clr_incarnation[1]),
      .i_cnp_req_valid         (cnp_req_valid),
      .i_cnp_req_qpn           (cnp_req_qpn),
      .o_cnp_req_ready         (cnp_req_ready),
      .o_gnt_valid             (gnt_valid),
      .i_gnt_ready             (i_gnt_ready),
      .o_gnt_qpn               (o_gnt_qpn),
      .o_gnt_tag               (o_gnt_tag),
      .o_gnt_incarnation       (o_gnt_incarnation),
      .o_gnt_tc                (o_gnt_tc),
      .o_gnt_allowance         (o_gnt_allowance),
      .o_cnp_valid             (cnp_valid),
      .i_cnp_ready             (i_cnp_ready),
      .o_cnp_qpn               (o_cnp_qpn),
      .o_cnt_grant             (cnt_grant),
      .o_cnt_cnp_sent          (cnt_cnp_sent)
  );

  // Tombstones of destroyed busy QPs
  gv_tombstones u_tombstones (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n[RESET_TOMBSTONES]),
      .i_ins_valid        (tomb_ins_valid),
      .i_ins_qpn          (tomb_ins_qpn),
      .i_ins_incarnation  (tomb_ins_incarnation),
      .o_full             (tomb_full),
      .i_query_qpn        (tomb_query_qpn),
      .o_query_hit        (tomb_query_hit),
      .i_clr_valid        (tomb_clr_valid),
      .i_clr_qpn          (tomb_clr_qpn),
      .i_clr_incarnation  (tomb_clr_incarnation),
      .i_check_qpn        (tomb_check_qpn),
      .i_check_incarnation(tomb_check_incarnation),
      .o_check_hit        (tomb_check_hit)
  );

  // Counter sources
  gv_cnt_sources u_cnt_sources (
      .i_ce_rx        (cnt_ce_rx),
      .i_cnp_rx       (cnt_cnp_rx),
      .i_rx_range_drop(cnt_range_drop),
      .i_rx_other     (cnt_other),
      .i_cpl_drop     (cpl_drop),
      .i_db_drop      (db_drop),
      .i_lane_f       (cnt_lane_f),
      .i_lane_t       (cnt_lane_t),
      .i_light        (cnt_light),
      .i_grant        (cnt_grant),
      .i_cnp_sent     (cnt_cnp_sent),
      .o_cnt_ev       (cnt_ev)
  );


`ifndef SYNTHESIS
  // Port rules. After every edge that samples i_rst_n low, the handshakes stay low for two
  // cycles behind the gate and for one more while the units show their reset values. Assertions
  // are off for the first two edges of a reset, so in practice this checks the release.
  logic port_active;

  assign port_active = o_pready || o_irq || o_rx_ready || o_cpl_ready || o_db_ready ||
      o_dbr_valid || o_gnt_valid || o_cnp_valid || o_axi_awvalid || o_axi_wvalid ||
      o_axi_arvalid || o_axi_bready || o_axi_rready;

  a_ports_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !port_active [* 3]);
  a_dbr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dbr_valid && !i_dbr_ready |=> o_dbr_valid && $stable(
      o_dbr_qpn
  ));
  a_unused_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(cnp_count) <= CNP_QUEUE_DEPTH);

  // Queue pairs above the build's range are never handed back
  if (QPN_BITS < QPN_W) begin : g_qpn_range
    a_dbr_qpn_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_dbr_valid |-> dbr_qpn[QPN_W-1:QPN_BITS] == '0);
  end
`endif

endmodule
