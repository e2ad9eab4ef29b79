// Write rules of the register file, checked on the configuration that a write would leave. Only
// the rules that name the written register are checked. The old value comes from a multiplexer
// over the registers with rules alone, which keeps the full read multiplexer off this path.
module gv_reg_rules
  import gv_pkg::*;
  import gv_reg_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input logic [11:0] i_addr,
    input logic [31:0] i_wdata,
    input logic [ 3:0] i_strb,
    input cfg_t        i_cfg,

    output logic o_fail,
    output logic o_sweep,

    // Candidates for the sweep rule
    output logic [QPN_W:0] o_qp_count,
    output logic [   23:0] o_interval,
    output logic [    3:0] o_tb_shift
);

  localparam int POOL = node_count(BUILD);
  localparam logic [QPN_W:0] QP_COUNT_MAX = (QPN_W + 1)'(1) << qpn_bits(BUILD);

  logic in_quantum;
  logic in_quota;
  logic [2:0] tc_index;
  logic [23:0] byte_mask;
  logic [23:0] old_value;
  logic [23:0] data;

  assign in_quantum = (i_addr[11:5] == ADDR_QUANTUM[11:5]);
  assign in_quota   = (i_addr[11:5] == ADDR_NODE_QUOTA[11:5]);
  assign tc_index   = i_addr[4:2];

  always_comb begin
    for (int lane = 0; lane < 3; lane++) begin
      byte_mask[lane*8+:8] = {8{i_strb[lane]}};
    end
  end

  // Old value of the written register, for the unstrobed bytes
  always_comb begin
    old_value = '0;
    case (i_addr)
      ADDR_TB_SHIFT: old_value[3:0] = i_cfg.tb_shift;
      ADDR_TIMER: old_value[15:0] = i_cfg.timer;
      ADDR_HOLDOFF: old_value[15:0] = i_cfg.holdoff;
      ADDR_ALPHA_GAIN: old_value[3:0] = i_cfg.alpha_gain;
      ADDR_RATE_MIN: old_value[RATE_W-1:0] = i_cfg.rate_min;
      ADDR_RATE_MAX: old_value[RATE_W-1:0] = i_cfg.rate_max;
      ADDR_RATE_INIT: old_value[RATE_W-1:0] = i_cfg.rate_init;
      ADDR_QP_COUNT: old_value[QPN_W:0] = i_cfg.qp_count;
      ADDR_BYTE_THRESH: old_value[BYTES_W-1:0] = i_cfg.byte_thresh;
      ADDR_SLACK: old_value[15:0] = i_cfg.slack;
      ADDR_ALLOW_MIN: old_value[ALLOW_W-1:0] = i_cfg.allow_min;
      ADDR_SWEEP_INTERVAL: old_value[23:0] = i_cfg.sweep_interval;
      default: begin
        for (int tc = 0; tc < TC_COUNT; tc++) begin
          if (in_quantum && (tc_index == 3'(tc))) old_value[15:0] = i_cfg.quantum[tc];
          if (in_quota && (tc_index == 3'(tc))) old_value[12:0] = i_cfg.node_quota[tc];
        end
      end
    endcase
  end

  assign data = (i_wdata[23:0] & byte_mask) | (old_value & ~byte_mask);

  // Candidate configuration
  tick_t timer;
  tick_t holdoff;
  rate_t rate_min;
  rate_t rate_max;
  rate_t rate_init;

  assign timer = (i_addr == ADDR_TIMER) ? data[15:0] : i_cfg.timer;
  assign holdoff = (i_addr == ADDR_HOLDOFF) ? data[15:0] : i_cfg.holdoff;
  assign rate_min = (i_addr == ADDR_RATE_MIN) ? data[RATE_W-1:0] : i_cfg.rate_min;
  assign rate_max = (i_addr == ADDR_RATE_MAX) ? data[RATE_W-1:0] : i_cfg.rate_max;
  assign rate_init = (i_addr == ADDR_RATE_INIT) ? data[RATE_W-1:0] : i_cfg.rate_init;
  assign o_qp_count = (i_addr == ADDR_QP_COUNT) ? data[QPN_W:0] : i_cfg.qp_count;
  assign o_interval = (i_addr == ADDR_SWEEP_INTERVAL) ? data[23:0] : i_cfg.sweep_interval;
  assign o_tb_shift = (i_addr == ADDR_TB_SHIFT) ? data[3:0] : i_cfg.tb_shift;

  // Rules
  always_comb begin
    o_fail  = 1'b0;
    o_sweep = 1'b0;
    case (i_addr)
      ADDR_TB_SHIFT: begin
        o_fail  = (o_tb_shift > 4'(TB_SHIFT_MAX));
        o_sweep = 1'b1;
      end
      ADDR_TIMER, ADDR_HOLDOFF: begin
        o_fail = (timer == '0) || (timer > TIMER_MAX) || (holdoff > timer);
      end
      ADDR_ALPHA_GAIN: o_fail = (data[3:0] > ALPHA_GAIN_MAX);
      ADDR_RATE_MIN, ADDR_RATE_MAX, ADDR_RATE_INIT: begin
        o_fail = (rate_min == '0) || (rate_min > rate_init) || (rate_init > rate_max);
      end
      ADDR_QP_COUNT: begin
        o_fail  = (o_qp_count == '0) || (o_qp_count > QP_COUNT_MAX);
        o_sweep = 1'b1;
      end
      ADDR_BYTE_THRESH: o_fail = (data[BYTES_W-1:0] == '0);
      ADDR_SLACK: o_fail = (data[15:0] >= SLACK_LIMIT);
      ADDR_ALLOW_MIN: o_fail = (data[ALLOW_W-1:0] == '0);
      ADDR_SWEEP_INTERVAL: begin
        o_fail  = (o_interval < 24'(SWEEP_INTERVAL_MIN));
        o_sweep = 1'b1;
      end
      default: begin
        if (in_quantum) o_fail = (data[15:0] == '0);
        if (in_quota) o_fail = (data[12:0] > 13'(POOL));
      end
    endcase
  end

  // Only the rule fields of the configuration are read here
  logic unused;
  assign unused = ^{i_wdata[31:24], i_strb[3], i_cfg};

endmodule
