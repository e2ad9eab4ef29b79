// Gavotte-CC shared types, build constants and single-step arithmetic
package gv_pkg;

  // Build selection
  typedef enum int {
    BUILD_SMALL = 0,
    BUILD_LARGE = 1
  } build_e;

  // Type widths (the large build sets the widths of shared types)
  localparam int QPN_W = 18;
  localparam int RATE_W = 20;
  localparam int ALPHA_W = 10;
  localparam int TICK_W = 16;
  localparam int FRAC_W = 16;
  localparam int TSTAGE_W = 10;
  localparam int BSTAGE_W = 4;
  localparam int BYTES_W = 24;
  localparam int ALLOW_W = 16;
  localparam int TC_W = 3;
  localparam int TC_COUNT = 8;
  localparam int SEQ_W = 12;

  localparam int TSTAGE_MAX = (1 << TSTAGE_W) - 1;
  localparam int BSTAGE_MAX = (1 << BSTAGE_W) - 1;
  localparam int ALPHA_MAX = (1 << ALPHA_W) - 1;
  localparam int TB_SHIFT_MAX = 10;

  // AXI backing-store port
  localparam int AXI_DATA_W = 256;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_ID_W = 7;
  localparam int SLOT_BYTES = 32;
  localparam int SLOT_SHIFT = 5;

  // Cache, miss and scheduler sizing
  localparam int WAYS = 4;
  localparam int EVENT_MSHRS = 64;
  localparam int SWEEP_SLOTS = 8;
  localparam int TOMBSTONES = 16;
  localparam int CNP_QUEUE_DEPTH = 64;
  localparam int WHEEL_SLOTS = 1024;
  localparam int SWEEP_INTERVAL_MIN = 96;

  // Per-build figures
  function automatic int qpn_bits(build_e build);
    return (build == BUILD_LARGE) ? 18 : 14;
  endfunction

  function automatic int cache_lines(build_e build);
    return (build == BUILD_LARGE) ? 4096 : 1024;
  endfunction

  function automatic int node_count(build_e build);
    return (build == BUILD_LARGE) ? 4096 : 1024;
  endfunction

  function automatic int ceil_log2(int value);
    int result;
    result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  // Scalar types
  typedef logic [QPN_W-1:0] qpn_t;
  typedef logic [RATE_W-1:0] rate_t;
  typedef logic [ALPHA_W-1:0] alpha_t;
  typedef logic [TICK_W-1:0] tick_t;
  typedef logic [FRAC_W-1:0] frac_t;
  typedef logic [TSTAGE_W-1:0] tstage_t;
  typedef logic [BSTAGE_W-1:0] bstage_t;
  typedef logic [BYTES_W-1:0] bytes_t;
  typedef logic [ALLOW_W-1:0] allow_t;
  typedef logic [TC_W-1:0] tc_t;
  typedef logic [SEQ_W-1:0] seq_t;

  // Event time: tick and sub-tick fraction, compared modulo 2^16 ticks
  typedef struct packed {
    tick_t tick;
    frac_t frac;
  } stamp_t;

  typedef enum logic [1:0] {
    QP_INVALID = 2'd0,
    QP_IDLE    = 2'd1,
    QP_BUSY    = 2'd2,
    QP_BUSY_DB = 2'd3
  } qp_state_e;

  // Canonical context, grouped by the array that holds each part
  typedef struct packed {
    tick_t t_last_cnp;
    logic  np_stale;
  } np_ctx_t;

  typedef struct packed {
    rate_t   rc;
    rate_t   rt;
    alpha_t  alpha_cut;
    tstage_t t_stage;
    bstage_t b_stage;
    bytes_t  byte_count;
    tick_t   t_ref;
  } rp_ctx_t;

  typedef struct packed {
    qp_state_e state;
    logic      incarnation;
    tc_t       tc;
    stamp_t    t_next;
  } tx_ctx_t;

  typedef struct packed {
    np_ctx_t np;
    rp_ctx_t rp;
    tx_ctx_t tx;
  } ctx_t;

  localparam int NP_CTX_W = $bits(np_ctx_t);
  localparam int RP_CTX_W = $bits(rp_ctx_t);
  localparam int TX_CTX_W = $bits(tx_ctx_t);
  localparam int CTX_W = $bits(ctx_t);

  // Hold-off copy kept beside the NP fields in the cache only. It is derived
  // from t_ref and t_stage on fill and never written back.
  typedef struct packed {
    tick_t t_cut;
    logic  cut_live;
  } hold_ctx_t;

  typedef struct packed {
    np_ctx_t   np;
    hold_ctx_t hold;
  } np_line_t;

  // Backing-store slot: the context sits in the low bits, the rest is zero
  function automatic logic [AXI_DATA_W-1:0] ctx_to_slot(ctx_t ctx);
    logic [AXI_DATA_W-1:0] slot;
    slot = '0;
    slot[CTX_W-1:0] = ctx;
    return slot;
  endfunction

  function automatic ctx_t slot_to_ctx(logic [AXI_DATA_W-1:0] slot);
    return ctx_t'(slot[CTX_W-1:0]);
  endfunction

  function automatic hold_ctx_t hold_from_rp(rp_ctx_t rp);
    hold_ctx_t hold;
    hold.t_cut = rp.t_ref;
    hold.cut_live = (rp.t_stage == '0);
    return hold;
  endfunction

  // Run-time configuration, distributed from the register file
  typedef struct packed {
    logic                    enable;
    logic [3:0]              tb_shift;
    tick_t                   timer;
    logic [31:0]             timer_recip;
    logic [3:0]              alpha_gain;
    tstage_t                 stage_f;
    rate_t                   rate_ai;
    rate_t                   rate_hai;
    rate_t                   rate_min;
    rate_t                   rate_max;
    logic [QPN_W:0]          qp_count;
    logic [AXI_ADDR_W-1:0]   ctx_base;
    tick_t                   np_interval;
    tick_t                   holdoff;
    rate_t                   rate_init;
    alpha_t                  alpha_init;
    bytes_t                  byte_thresh;
    logic [31:0]             tpb;
    tick_t                   slack;
    logic [15:0]             grant_bytes;
    allow_t                  allow_min;
    tc_t                     cnp_tc;
    logic [23:0]             sweep_interval;
    logic [TC_COUNT-1:0][15:0] quantum;
    logic [TC_COUNT-1:0][12:0] node_quota;
  } cfg_t;

  // Lane F events: receive events and commands
  typedef enum logic [2:0] {
    FEV_CE      = 3'd0,
    FEV_CNP     = 3'd1,
    FEV_CREATE  = 3'd2,
    FEV_MODIFY  = 3'd3,
    FEV_DESTROY = 3'd4,
    FEV_READ    = 3'd5
  } fev_kind_e;

  typedef struct packed {
    logic  set_tc;
    tc_t   tc;
    logic  set_rate;
    rate_t rate;
  } cmd_arg_t;

  typedef struct packed {
    fev_kind_e kind;
    qpn_t      qpn;
    stamp_t    stamp;
    seq_t      seq;
    cmd_arg_t  arg;
  } fev_t;

  // Lane T events: completions and sweeper visits on the main slot,
  // doorbells on the light slot
  typedef enum logic [1:0] {
    TEV_CPL   = 2'd0,
    TEV_SWEEP = 2'd1,
    TEV_DB    = 2'd2
  } tev_kind_e;

  typedef struct packed {
    tev_kind_e           kind;
    qpn_t                qpn;
    stamp_t              stamp;
    seq_t                seq;
    logic [11:0]         tag;
    bytes_t              bytes;
    logic                more;
    logic                incarnation;
    tc_t                 tc;
  } tev_t;

  // Command results
  typedef enum logic [3:0] {
    CMD_OK         = 4'd0,
    CMD_ERR_RANGE  = 4'd1,
    CMD_ERR_INVAL  = 4'd2,
    CMD_ERR_EXISTS = 4'd3,
    CMD_ERR_ARG    = 4'd4,
    CMD_ERR_STATE  = 4'd5,
    CMD_ERR_FATAL  = 4'd6
  } cmd_err_e;

  typedef struct packed {
    cmd_err_e err;
    ctx_t     ctx;
  } cmd_rsp_t;

  // Scheduler node payload
  typedef struct packed {
    qpn_t   qpn;
    tc_t    tc;
    logic   incarnation;
    allow_t allowance;
    stamp_t due;
  } node_t;

  // Plug-in unit latencies, issue to result, in cycles
  localparam int CUT_PATH_LAT = 7;
  localparam int CATCHUP_LAT = 6;
  localparam int PACER_LAT = 7;
  localparam int ALLOW_LAT = 2;

  typedef enum logic {
    RP_OP_CATCHUP = 1'b0,
    RP_OP_CUT     = 1'b1
  } rp_op_e;

  // Chained cuts: timer firings between a cut and its follower, saturating
  // one past the most a chain link applies, and issue distance in cycles. A
  // follower seven cycles behind is marked by the cut path in its
  // predecessor's multiply stage. A cut issued in its predecessor's write
  // cycle takes that result instead.
  localparam int CHAIN_FIRINGS_MAX = 8;
  localparam int CHAIN_DISTANCE_MAX = 7;
  localparam int FORWARD_DISTANCE = CUT_PATH_LAT + 1;
  localparam int SINCE_NONE = 15;

  typedef logic [3:0] firings_t;
  typedef logic [2:0] distance_t;
  typedef logic [3:0] since_t;

  // Fewest cycles from a cut to a follower chained across this many firings.
  // Up to one firing the operand is formed beside the predecessor's multiply,
  // and beyond that the link applies two alpha decay steps per cycle.
  function automatic distance_t chain_distance_min(firings_t firings);
    return (firings <= 4'd1) ? distance_t'(1) : distance_t'((firings + 4'd3) >> 1);
  endfunction

  // Counter events, one strobe each, collected by the register file
  typedef struct packed {
    logic ce_rx;
    logic cnp_sent;
    logic ce_supp_interval;
    logic ce_supp_full;
    logic ce_supp_invalid;
    logic cnp_rx;
    logic cnp_handled;
    logic cnp_ign_invalid;
    logic cnp_ign_holdoff;
    logic rx_range_drop;
    logic rx_other;
    logic doorbell;
    logic db_merged;
    logic db_returned;
    logic db_invalid;
    logic grant;
    logic completion;
    logic cpl_stray;
    logic cache_hit;
    logic cache_miss;
    logic eviction;
    logic sweep_visit;
  } cnt_ev_t;

  // Counter sources of the block, with the event bits that each one can raise
  localparam int CNT_SOURCES = 5;
  localparam logic [CNT_SOURCES-1:0][$bits(cnt_ev_t)-1:0] CNT_USED_BITS = {
    cnt_ev_t'('h100040),
    cnt_ev_t'('h78e),
    cnt_ev_t'('h3d),
    cnt_ev_t'('hee00c),
    cnt_ev_t'('h211cb0)
  };

  // Tick difference modulo the wrap
  function automatic tick_t tick_age(tick_t now, tick_t then_tick);
    return tick_t'(now - then_tick);
  endfunction

  // NP decision for one CE: 1 = request a CNP
  function automatic logic np_wants_cnp(np_ctx_t np, tick_t now, tick_t interval);
    return np.np_stale || (tick_age(now, np.t_last_cnp) >= interval);
  endfunction

  // Hold-off decision for one CNP: 1 = ignore
  function automatic logic in_holdoff(hold_ctx_t hold, tick_t now, tick_t holdoff);
    return hold.cut_live && (tick_age(now, hold.t_cut) < holdoff);
  endfunction

  // One alpha decay step: alpha - ceil(alpha * 2^-j)
  function automatic alpha_t alpha_decay_step(alpha_t alpha, logic [3:0] gain);
    logic [ALPHA_W:0] biased;
    biased = {1'b0, alpha} + ((ALPHA_W + 1)'(1) << gain) - (ALPHA_W + 1)'(1);
    return alpha - alpha_t'(biased >> gain);
  endfunction

  // Alpha update at a cut: min(1023, alpha + ((1024 - alpha) >> j))
  function automatic alpha_t alpha_cut_update(alpha_t alpha, logic [3:0] gain);
    logic [ALPHA_W:0] sum;
    sum = {1'b0, alpha} + (((ALPHA_W + 1)'(1 << ALPHA_W) - {1'b0, alpha}) >> gain);
    return (sum > (ALPHA_W + 1)'(ALPHA_MAX)) ? alpha_t'(ALPHA_MAX) : alpha_t'(sum);
  endfunction

  // One recovery firing after the stage counts have been advanced
  function automatic rp_ctx_t recovery_apply(rp_ctx_t rp, tstage_t stage_f, rate_t rate_ai,
                                             rate_t rate_hai, rate_t rate_max);
    rp_ctx_t result;
    logic [RATE_W:0] raised;
    logic [RATE_W:0] mean;
    logic t_past;
    logic b_past;
    result = rp;
    t_past = (rp.t_stage > stage_f);
    b_past = (tstage_t'(rp.b_stage) > stage_f);
    raised = {1'b0, rp.rt};
    if (t_past && b_past) begin
      raised = {1'b0, rp.rt} + {1'b0, rate_hai};
    end else if (t_past || b_past) begin
      raised = {1'b0, rp.rt} + {1'b0, rate_ai};
    end
    if (raised > {1'b0, rate_max}) raised = {1'b0, rate_max};
    result.rt = rate_t'(raised);
    mean = ({1'b0, rp.rc} + raised) >> 1;
    result.rc = rate_t'(mean);
    return result;
  endfunction

  // One byte firing, applied in lane T after catch-up
  function automatic rp_ctx_t byte_firing(rp_ctx_t rp, tstage_t stage_f, rate_t rate_ai,
                                          rate_t rate_hai, rate_t rate_max);
    rp_ctx_t stepped;
    stepped = rp;
    if (rp.b_stage != bstage_t'(BSTAGE_MAX)) stepped.b_stage = rp.b_stage + 1'b1;
    return recovery_apply(stepped, stage_f, rate_ai, rate_hai, rate_max);
  endfunction

  // RAM macro tile shape, area in whole square microns
  typedef struct packed {
    int depth;
    int width;
    int area;
  } ram_shape_t;

endpackage
