// Register file: an APB4 slave holding the configuration, status, interrupt, error capture,
// event counters and the command registers. The request is registered in the setup phase and
// answered from flops, so a transfer takes one wait state. A write that touches the sweep rule
// waits while gv_reg_sweep_rule forms its product. A write is checked against the rules of the
// configuration it would leave and is stored in the cycle of its PREADY.
module gv_regs
  import gv_pkg::*;
  import gv_reg_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    parameter int CNT_SRC = CNT_SOURCES,
    parameter logic [CNT_SRC-1:0][$bits(cnt_ev_t)-1:0] CNT_USED = CNT_USED_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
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

    // Configuration
    output cfg_t        o_cfg,
    output logic        o_cfg_j_written,
    output logic        o_cfg_timer_written,
    input  logic [31:0] i_timer_recip,
    input  logic        i_init_busy,

    // Counter events
    input cnt_ev_t i_cnt_ev[CNT_SRC],

    // Fatal error and sweep status
    input logic                  i_fatal,
    input logic [AXI_ADDR_W-1:0] i_fatal_addr,
    input qpn_t                  i_fatal_qpn,
    input logic                  i_fatal_write,
    input logic [           1:0] i_fatal_resp,
    input logic                  i_sweep_late,

    // Command path
    output logic           o_cmd_start,
    output logic     [2:0] o_cmd_op,
    output qpn_t           o_cmd_qpn,
    output cmd_arg_t       o_cmd_arg,
    input  logic           i_cmd_busy,
    input  logic           i_cmd_done,
    input  cmd_err_e       i_cmd_err,
    input  ctx_t           i_cmd_ctx,
    input  logic           i_cmd_ctx_valid,
    input  stamp_t         i_cmd_stamp,
    input  logic           i_qp_valid_any,
    input  logic           i_scrub_busy,

    output logic o_irq
);

  // Build figures
  localparam int QPN_BITS = qpn_bits(BUILD);
  localparam int POOL = node_count(BUILD);
  localparam logic [QPN_W:0] QP_COUNT_MAX = (QPN_W + 1)'(1) << QPN_BITS;
  localparam logic [31:0] TPB_RESET = (BUILD == BUILD_LARGE) ? 32'd12583 : 32'd50332;
  localparam int CNT_COUNT = $bits(cnt_ev_t);
  localparam logic [5:0] CNT_LAST = 6'(CNT_COUNT - 1);


  function automatic cfg_t cfg_reset();
    cfg_t cfg;
    cfg = '0;
    cfg.tb_shift = 4'd4;
    cfg.timer = 16'd64;
    cfg.alpha_gain = 4'd4;
    cfg.stage_f = 10'd5;
    cfg.rate_ai = 20'h00400;
    cfg.rate_hai = 20'h01000;
    cfg.rate_min = 20'h00100;
    cfg.rate_max = 20'hFFFFF;
    cfg.qp_count = QP_COUNT_MAX;
    cfg.np_interval = 16'd32;
    cfg.holdoff = 16'd16;
    cfg.rate_init = 20'hFFFFF;
    cfg.alpha_init = 10'd1023;
    cfg.byte_thresh = 24'h100000;
    cfg.tpb = TPB_RESET;
    cfg.grant_bytes = 16'd4096;
    cfg.allow_min = 16'd64;
    cfg.cnp_tc = 3'd7;
    cfg.sweep_interval = 24'(SWEEP_INTERVAL_MIN);
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      cfg.quantum[tc] = 16'd4096;
      cfg.node_quota[tc] = 13'(POOL);
    end
    return cfg;
  endfunction

  localparam cfg_t CFG_RESET = cfg_reset();

  typedef enum logic {
    APB_IDLE  = 1'b0,
    APB_SWEEP = 1'b1
  } apb_state_e;

  // Stored state
  apb_state_e apb_state_r;
  apb_state_e apb_state_nxt;

  cfg_t cfg_r;
  cfg_t cfg_nxt;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_enable_nxt;
  logic irq_r;
  logic fatal_r;
  logic sweep_late_r;
  logic [AXI_ADDR_W-1:0] err_addr;
  qpn_t err_qpn;
  logic err_write;
  logic [1:0] err_resp;

  qpn_t cmd_qpn_r;
  qpn_t cmd_qpn_nxt;
  cmd_arg_t cmd_arg_r;
  cmd_arg_t cmd_arg_nxt;
  logic cmd_write;
  logic cmd_pending_r;
  logic cmd_pending_nxt;
  logic cmd_start_r;
  logic cmd_start_nxt;
  logic [2:0] cmd_op_r;
  logic [2:0] cmd_op_nxt;
  qpn_t start_qpn_r;
  qpn_t start_qpn_nxt;
  cmd_arg_t start_arg_r;
  cmd_arg_t start_arg_nxt;
  logic cmd_done_r;
  logic cmd_done_nxt;
  logic cmd_busy;

  logic boot_r;
  logic j_written_r;
  logic timer_written_r;

  logic counter_read;
  logic [31:0] counter_value;

  // Access decode
  logic access;
  logic [11:0] addr;
  logic in_quantum;
  logic in_quota;
  logic [2:0] tc_index;
  logic mapped;
  logic read_only;
  logic is_static;
  logic touches_sweep;
  logic [31:0] read_value;
  logic [31:0] stored_value;
  logic [31:0] byte_mask;
  logic [2:0] cmd_op;
  logic rule_fail;
  logic cmd_fail;
  logic write_fail;
  logic static_locked;
  logic write_wait;

  // Candidates for the sweep rule
  logic [QPN_W:0] cand_qp_count;
  logic [23:0] cand_sweep;
  logic [3:0] cand_tb_shift;

  // Request captured in the setup phase
  logic [11:2] req_addr_r;
  logic req_write_r;
  logic [31:0] req_wdata_r;
  logic [3:0] req_strb_r;

  // Response flops
  logic pready_r;
  logic pready_nxt;
  logic pslverr_r;
  logic pslverr_nxt;
  logic [31:0] prdata_r;
  logic commit_r;
  logic commit_nxt;

  logic sweep_done;
  logic sweep_pass;

  // Commit of one accepted write
  logic commit;

  // Request capture. It also runs in reset, so that an access in the first
  // cycle after reset finds its own setup phase.
  always_ff @(posedge i_clk) begin
    if (i_psel && !i_penable) begin
      req_addr_r  <= i_paddr[11:2];
      req_write_r <= i_pwrite;
      req_wdata_r <= i_pwdata;
      req_strb_r  <= i_pstrb;
    end
  end

  assign access = i_psel && i_penable && !pready_r && (apb_state_r == APB_IDLE);
  assign addr = {req_addr_r, 2'b00};
  assign tc_index = addr[4:2];

  // Read map and register classes
  gv_reg_map #(
      .BUILD(BUILD)
  ) u_map (
      .i_addr         (addr),
      .i_cfg          (cfg_r),
      .i_status       ({sweep_late_r, i_scrub_busy, i_qp_valid_any, cmd_busy, fatal_r, i_init_busy}),
      .i_irq_status   (irq_status_r),
      .i_irq_enable   (irq_enable_r),
      .i_err_addr     (err_addr),
      .i_err_qpn      (err_qpn),
      .i_err_write    (err_write),
      .i_err_resp     (err_resp),
      .i_cmd_qpn      (cmd_qpn_r),
      .i_cmd_arg      (cmd_arg_r),
      .i_cmd_busy     (cmd_busy),
      .i_cmd_done     (cmd_done_r || i_cmd_done),
      .i_cmd_err      (i_cmd_err),
      .i_cmd_stamp    (i_cmd_stamp),
      .i_cmd_ctx      (i_cmd_ctx),
      .i_cmd_ctx_valid(i_cmd_ctx_valid),
      .i_counter_value(counter_value),
      .o_stored_value (stored_value),
      .o_read_value   (read_value),
      .o_mapped       (mapped),
      .o_read_only    (read_only),
      .o_static       (is_static),
      .o_in_quantum   (in_quantum),
      .o_in_quota     (in_quota)
  );

  // Byte lanes. An unstrobed byte keeps its value, except where a write acts rather than stores
  // (W1C and CMD), where it counts as zero.
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[lane*8+:8] = {8{req_strb_r[lane]}};
    end
  end

  assign cmd_op = req_wdata_r[2:0] & byte_mask[2:0];

  // Write rules
  gv_reg_rules #(
      .BUILD(BUILD)
  ) u_rules (
      .i_addr    (addr),
      .i_wdata   (req_wdata_r),
      .i_strb    (req_strb_r),
      .i_old     (stored_value[23:0]),
      .i_cfg     (cfg_r),
      .o_fail    (rule_fail),
      .o_sweep   (touches_sweep),
      .o_qp_count(cand_qp_count),
      .o_interval(cand_sweep),
      .o_tb_shift(cand_tb_shift)
  );

  // A command counts as busy from the accepted CMD write until its done pulse
  assign cmd_busy = i_cmd_busy || cmd_pending_r || cmd_start_r;
  assign static_locked = i_qp_valid_any || cmd_busy;
  assign cmd_fail = (addr == ADDR_CMD) && (cmd_busy || (cmd_op < OP_CREATE) || (cmd_op > OP_SCRUB));
  assign write_fail = read_only || (is_static && static_locked) || rule_fail || cmd_fail;
  assign write_wait = access && req_write_r && mapped && !write_fail && touches_sweep;

  // Sweep rule. Its candidates come from the captured request and the configuration, and
  // neither changes while the write waits.
  gv_reg_sweep_rule u_sweep_rule (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (write_wait),
      .i_qp_count(cand_qp_count),
      .i_interval(cand_sweep),
      .i_tb_shift(cand_tb_shift),
      .o_done    (sweep_done),
      .o_pass    (sweep_pass)
  );

  // APB sequencing
  always_comb begin
    apb_state_nxt = apb_state_r;
    pready_nxt = 1'b0;
    pslverr_nxt = 1'b0;
    commit_nxt = 1'b0;

    case (apb_state_r)
      APB_IDLE: begin
        if (write_wait) begin
          apb_state_nxt = APB_SWEEP;
        end else if (access) begin
          pready_nxt = 1'b1;
          if (!mapped || (req_write_r && write_fail)) begin
            pslverr_nxt = 1'b1;
          end else begin
            commit_nxt = req_write_r;
          end
        end
      end

      // TB_SHIFT and QP_COUNT are static, so the lock is checked again here
      APB_SWEEP: begin
        if (sweep_done) begin
          commit_nxt = sweep_pass && !((addr != ADDR_SWEEP_INTERVAL) && static_locked);
          pready_nxt = 1'b1;
          pslverr_nxt = !commit_nxt;
          apb_state_nxt = APB_IDLE;
        end
      end

      default: apb_state_nxt = APB_IDLE;
    endcase
  end

  // The write is stored in its PREADY cycle from the captured request, which is unchanged since
  // the check
  assign commit = commit_r;

  // Response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      commit_r  <= 1'b0;
      prdata_r  <= '0;
    end else begin
      pready_r  <= pready_nxt;
      pslverr_r <= pslverr_nxt;
      commit_r  <= commit_nxt;
      prdata_r  <= read_value;
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata  = prdata_r;

  // Configuration update. A register merges the written bytes with its own old value, which
  // keeps the read multiplexer off the write path.
  function automatic logic [31:0] merge(logic [31:0] data, logic [31:0] mask, logic [31:0] old);
    return (data & mask) | (old & ~mask);
  endfunction

  logic [31:0] ctx_base_lo;
  logic [31:0] ctx_base_hi;
  logic [31:0] cmd_arg_word;

  assign ctx_base_lo = merge(req_wdata_r, byte_mask, cfg_r.ctx_base[31:0]);
  assign ctx_base_hi = merge(req_wdata_r, byte_mask, 32'(cfg_r.ctx_base[39:32]));
  assign cmd_arg_word = merge(
      req_wdata_r, byte_mask, {22'd0, cmd_arg_r.set_rate, cmd_arg_r.set_tc, 5'd0, cmd_arg_r.tc}
  );

  logic merge_unused;
  assign merge_unused = ^{
    ctx_base_lo[SLOT_SHIFT-1:0], ctx_base_hi[31:8], cmd_arg_word[31:10], cmd_arg_word[7:3]
  };

  always_comb begin
    cfg_nxt = cfg_r;
    irq_enable_nxt = irq_enable_r;
    cmd_qpn_nxt = cmd_qpn_r;
    cmd_arg_nxt = cmd_arg_r;
    cmd_op_nxt = cmd_op_r;
    if (commit) begin
      case (addr)
        ADDR_CTRL: cfg_nxt.enable = (1)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.enable)));
        ADDR_IRQ_ENABLE:
        irq_enable_nxt = (IRQ_W)'(merge(req_wdata_r, byte_mask, 32'(irq_enable_r)));
        ADDR_TB_SHIFT: cfg_nxt.tb_shift = (4)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.tb_shift)));
        ADDR_TIMER: cfg_nxt.timer = (16)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.timer)));
        ADDR_ALPHA_GAIN:
        cfg_nxt.alpha_gain = (4)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.alpha_gain)));
        ADDR_STAGE_F:
        cfg_nxt.stage_f = (TSTAGE_W)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.stage_f)));
        ADDR_RATE_AI:
        cfg_nxt.rate_ai = (RATE_W)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.rate_ai)));
        ADDR_RATE_HAI:
        cfg_nxt.rate_hai = (RATE_W)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.rate_hai)));
        ADDR_RATE_MIN:
        cfg_nxt.rate_min = (RATE_W)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.rate_min)));
        ADDR_RATE_MAX:
        cfg_nxt.rate_max = (RATE_W)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.rate_max)));
        ADDR_QP_COUNT:
        cfg_nxt.qp_count = (QPN_W + 1)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.qp_count)));
        ADDR_NP_INTERVAL:
        cfg_nxt.np_interval = (16)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.np_interval)));
        ADDR_HOLDOFF: cfg_nxt.holdoff = (16)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.holdoff)));
        ADDR_RATE_INIT:
        cfg_nxt.rate_init = (RATE_W)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.rate_init)));
        ADDR_ALPHA_INIT:
        cfg_nxt.alpha_init = (ALPHA_W)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.alpha_init)));
        ADDR_BYTE_THRESH:
        cfg_nxt.byte_thresh = (BYTES_W)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.byte_thresh)));
        ADDR_TPB: cfg_nxt.tpb = (32)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.tpb)));
        ADDR_SLACK: cfg_nxt.slack = (16)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.slack)));
        ADDR_GRANT_BYTES:
        cfg_nxt.grant_bytes = (16)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.grant_bytes)));
        ADDR_ALLOW_MIN:
        cfg_nxt.allow_min = (ALLOW_W)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.allow_min)));
        ADDR_CNP_TC: cfg_nxt.cnp_tc = (TC_W)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.cnp_tc)));
        ADDR_SWEEP_INTERVAL:
        cfg_nxt.sweep_interval = (24)'(merge(req_wdata_r, byte_mask, 32'(cfg_r.sweep_interval)));
        ADDR_CMD_QPN: cmd_qpn_nxt = (QPN_W)'(merge(req_wdata_r, byte_mask, 32'(cmd_qpn_r)));
        ADDR_CMD_RATE:
        cmd_arg_nxt.rate = (RATE_W)'(merge(req_wdata_r, byte_mask, 32'(cmd_arg_r.rate)));
        ADDR_CTX_BASE_LO: cfg_nxt.ctx_base[31:SLOT_SHIFT] = ctx_base_lo[31:SLOT_SHIFT];
        ADDR_CTX_BASE_HI: cfg_nxt.ctx_base[39:32] = ctx_base_hi[7:0];
        ADDR_CMD_ARG: begin
          cmd_arg_nxt.tc = cmd_arg_word[TC_W-1:0];
          cmd_arg_nxt.set_tc = cmd_arg_word[8];
          cmd_arg_nxt.set_rate = cmd_arg_word[9];
        end
        ADDR_CMD: cmd_op_nxt = cmd_op;
        default: begin
          for (int tc = 0; tc < TC_COUNT; tc++) begin
            if (in_quantum && (tc_index == 3'(tc))) begin
              cfg_nxt.quantum[tc] = 16'(merge(req_wdata_r, byte_mask, 32'(cfg_r.quantum[tc])));
            end
            if (in_quota && (tc_index == 3'(tc))) begin
              cfg_nxt.node_quota[tc] =
                  13'(merge(req_wdata_r, byte_mask, 32'(cfg_r.node_quota[tc])));
            end
          end
        end
      endcase
    end
  end

  // Interrupt status: a new event wins over a clear in the same cycle
  always_comb begin
    irq_status_nxt = irq_status_r;
    if (commit && (addr == ADDR_IRQ_STATUS)) begin
      irq_status_nxt = irq_status_r & ~(req_wdata_r[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]);
    end
    if (i_fatal && !fatal_r) irq_status_nxt[IRQ_FATAL] = 1'b1;
    if (i_cmd_done) irq_status_nxt[IRQ_CMD_DONE] = 1'b1;
    if (i_sweep_late) irq_status_nxt[IRQ_SWEEP_LATE] = 1'b1;
  end

  // Command start. The QPN and arguments are taken with the CMD write, and the
  // start waits for the end of initialisation.
  assign cmd_write = commit && (addr == ADDR_CMD);

  always_comb begin
    cmd_pending_nxt = cmd_pending_r;
    cmd_start_nxt   = 1'b0;
    start_qpn_nxt   = start_qpn_r;
    start_arg_nxt   = start_arg_r;
    if (cmd_write) begin
      cmd_pending_nxt = 1'b1;
      start_qpn_nxt   = cmd_qpn_r;
      start_arg_nxt   = cmd_arg_r;
    end else if (cmd_pending_r && !i_init_busy) begin
      cmd_pending_nxt = 1'b0;
      cmd_start_nxt   = 1'b1;
    end
  end

  // Command done flag, cleared by the next CMD write. Reads also see the pulse
  // itself because busy has already dropped in that cycle.
  always_comb begin
    cmd_done_nxt = cmd_done_r;
    if (cmd_write) cmd_done_nxt = 1'b0;
    if (i_cmd_done) cmd_done_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_state_r <= APB_IDLE;
      cfg_r <= CFG_RESET;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      cmd_qpn_r <= '0;
      cmd_arg_r <= '0;
      cmd_pending_r <= 1'b0;
      cmd_start_r <= 1'b0;
      cmd_op_r <= '0;
      start_qpn_r <= '0;
      start_arg_r <= '0;
      cmd_done_r <= 1'b0;
      boot_r <= 1'b1;
      j_written_r <= 1'b0;
      timer_written_r <= 1'b0;
    end else begin
      apb_state_r <= apb_state_nxt;
      cfg_r <= cfg_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      cmd_qpn_r <= cmd_qpn_nxt;
      cmd_arg_r <= cmd_arg_nxt;
      cmd_pending_r <= cmd_pending_nxt;
      cmd_start_r <= cmd_start_nxt;
      cmd_op_r <= cmd_op_nxt;
      start_qpn_r <= start_qpn_nxt;
      start_arg_r <= start_arg_nxt;
      cmd_done_r <= cmd_done_nxt;
      boot_r <= 1'b0;
      // The tables are built once after reset with the reset values
      j_written_r <= boot_r || (commit && (addr == ADDR_ALPHA_GAIN));
      timer_written_r <= boot_r || (commit && (addr == ADDR_TIMER));
    end
  end

  // Fatal error. The miss unit holds the first error's address and source from its fatal flag
  // on, so the error registers read its capture once our own flag has followed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fatal_r <= 1'b0;
      sweep_late_r <= 1'b0;
    end else begin
      if (i_fatal) fatal_r <= 1'b1;
      if (i_sweep_late) sweep_late_r <= 1'b1;
    end
  end

  assign err_addr = fatal_r ? i_fatal_addr : '0;
  assign err_qpn = fatal_r ? i_fatal_qpn : '0;
  assign err_write = fatal_r && i_fatal_write;
  assign err_resp = fatal_r ? i_fatal_resp : '0;

  // Event counters. A counter read takes the counter engine in its setup cycle, and the value
  // comes back in the first access cycle.
  assign counter_read = i_psel && !i_penable && (i_paddr[11:8] == ADDR_COUNTERS[11:8]) &&
      (i_paddr[7:2] <= CNT_LAST);

  gv_reg_counters #(
      .CNT_SRC (CNT_SRC),
      .CNT_USED(CNT_USED)
  ) u_counters (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cnt_ev    (i_cnt_ev),
      .i_read      (counter_read),
      .i_read_index(i_paddr[6:2]),
      .o_read_value(counter_value)
  );

  // Outputs
  always_comb begin
    o_cfg = cfg_r;
    o_cfg.timer_recip = i_timer_recip;
  end

  assign o_cfg_j_written = j_written_r;
  assign o_cfg_timer_written = timer_written_r;

  assign o_cmd_start = cmd_start_r;
  assign o_cmd_op = cmd_op_r;
  assign o_cmd_qpn = start_qpn_r;
  assign o_cmd_arg = start_arg_r;

  assign o_irq = irq_r;

  // Protection attributes are accepted and ignored
  logic pprot_unused;
  assign pprot_unused = ^i_pprot;

  // The write rules look at no stored bit above 23
  logic stored_unused;
  assign stored_unused = ^stored_value[31:24];

`ifndef SYNTHESIS
  typedef struct packed {
    logic [3:0] tb_shift;
    tick_t timer;
    logic [3:0] alpha_gain;
    tstage_t stage_f;
    rate_t rate_ai;
    rate_t rate_hai;
    rate_t rate_min;
    rate_t rate_max;
    logic [QPN_W:0] qp_count;
    logic [AXI_ADDR_W-1:0] ctx_base;
  } static_cfg_t;

  logic checked_q;
  logic apb_wait_q;
  logic valid_any_q;
  logic [48:0] apb_q;
  static_cfg_t static_cfg;
  static_cfg_t static_cfg_q;

  assign static_cfg = '{
          tb_shift: cfg_r.tb_shift,
          timer: cfg_r.timer,
          alpha_gain: cfg_r.alpha_gain,
          stage_f: cfg_r.stage_f,
          rate_ai: cfg_r.rate_ai,
          rate_hai: cfg_r.rate_hai,
          rate_min: cfg_r.rate_min,
          rate_max: cfg_r.rate_max,
          qp_count: cfg_r.qp_count,
          ctx_base: cfg_r.ctx_base
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_q   <= 1'b0;
      apb_wait_q  <= 1'b0;
      valid_any_q <= 1'b0;
    end else begin
      checked_q   <= 1'b1;
      apb_wait_q  <= i_psel && i_penable && !o_pready;
      valid_any_q <= i_qp_valid_any;
    end
    apb_q <= {i_paddr, i_pwrite, i_pwdata, i_pstrb};
    static_cfg_q <= static_cfg;
  end

  // APB master behaviour
  a_apb_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && !i_penable |=> i_psel && i_penable);
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   apb_wait_q |-> i_psel && i_penable &&
                   ({i_paddr, i_pwrite, i_pwdata, i_pstrb} == apb_q));

  // APB slave behaviour
  a_ready_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);
  a_error_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  a_ready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);
  a_commit_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> o_pready && !o_pslverr);

  // Configuration rules that every accepted write keeps
  a_cfg_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (cfg_r.tb_shift <= 4'(TB_SHIFT_MAX)) &&
                   (cfg_r.alpha_gain <= ALPHA_GAIN_MAX) &&
                   (cfg_r.timer != '0) && (cfg_r.timer <= TIMER_MAX) &&
                   (cfg_r.holdoff <= cfg_r.timer) &&
                   (cfg_r.rate_min != '0) && (cfg_r.rate_min <= cfg_r.rate_init) &&
                   (cfg_r.rate_init <= cfg_r.rate_max) &&
                   (cfg_r.qp_count != '0) && (cfg_r.qp_count <= QP_COUNT_MAX) &&
                   (cfg_r.byte_thresh != '0) && (cfg_r.slack < SLACK_LIMIT) &&
                   (cfg_r.allow_min != '0) &&
                   (cfg_r.sweep_interval >= 24'(SWEEP_INTERVAL_MIN)) &&
                   (cfg_r.ctx_base[SLOT_SHIFT-1:0] == '0));
  for (genvar tc = 0; tc < TC_COUNT; tc++) begin : g_tc_rules
    a_tc_rules :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (cfg_r.quantum[tc] != '0) && (cfg_r.node_quota[tc] <= 13'(POOL)));
  end

  // Static registers hold while a QP is valid
  a_static_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   checked_q && valid_any_q |-> static_cfg == static_cfg_q);
  a_static_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   commit && (addr[11:8] == 4'h0) && (addr >= ADDR_TB_SHIFT) &&
                   (addr <= ADDR_CTX_BASE_HI) |-> !static_locked);

  // The error capture holds once the fatal flag is set
  logic [AXI_ADDR_W+QPN_W+2:0] fatal_capture;
  logic [AXI_ADDR_W+QPN_W+2:0] fatal_capture_q;

  assign fatal_capture = {i_fatal_addr, i_fatal_qpn, i_fatal_write, i_fatal_resp};

  always_ff @(posedge i_clk) begin
    fatal_capture_q <= fatal_capture;
  end

  a_fatal_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fatal_r |-> i_fatal && (fatal_capture == fatal_capture_q));

  // Command start
  a_cmd_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cmd_start |-> !i_cmd_busy && (o_cmd_op >= OP_CREATE) && (o_cmd_op <= OP_SCRUB));
  a_cmd_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cmd_write |-> !i_cmd_busy && !cmd_pending_r && !cmd_start_r);

`endif

endmodule
