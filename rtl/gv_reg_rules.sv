// Write rules of the register file, checked on the value that a write would leave. The
// configuration in force keeps every rule, so a write only has to be checked against the registers
// that its own rules name. Each rule is then a lower and an upper bound on the written field, and
// one pair of comparators serves them all.
module gv_reg_rules
  import gv_pkg::*;
  import gv_reg_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input logic [11:0] i_addr,
    input logic [31:0] i_wdata,
    input logic [ 3:0] i_strb,
    input logic [23:0] i_old,
    input cfg_t        i_cfg,

    output logic o_fail,
    output logic o_sweep,

    // Candidates for the sweep rule
    output logic [QPN_W:0] o_qp_count,
    output logic [   23:0] o_interval,
    output logic [    3:0] o_tb_shift
);

  localparam logic [23:0] POOL = 24'(node_count(BUILD));
  localparam logic [23:0] QP_COUNT_MAX = 24'(1) << qpn_bits(BUILD);
  localparam logic [23:0] RATE_MASK = 24'((1 << RATE_W) - 1);

  logic in_quantum;
  logic in_quota;
  logic [23:0] byte_mask;
  logic [23:0] data;

  assign in_quantum = (i_addr[11:5] == ADDR_QUANTUM[11:5]);
  assign in_quota   = (i_addr[11:5] == ADDR_NODE_QUOTA[11:5]);

  // Written value, with unstrobed bytes from the old value
  always_comb begin
    for (int lane = 0; lane < 3; lane++) begin
      byte_mask[lane*8+:8] = {8{i_strb[lane]}};
    end
  end

  assign data = (i_wdata[23:0] & byte_mask) | (i_old & ~byte_mask);

  // Field width and bounds of the written register
  logic checked;
  logic [23:0] field_mask;
  logic [23:0] low;
  logic [23:0] high;
  logic [23:0] field;

  always_comb begin
    checked = 1'b1;
    field_mask = '1;
    low = '0;
    high = '1;
    o_sweep = 1'b0;
    case (i_addr)
      ADDR_TB_SHIFT: begin
        field_mask = 24'hF;
        high = 24'(TB_SHIFT_MAX);
        o_sweep = 1'b1;
      end
      ADDR_TIMER: begin
        field_mask = 24'hFFFF;
        low = (i_cfg.holdoff == '0) ? 24'd1 : 24'(i_cfg.holdoff);
        high = 24'(TIMER_MAX);
      end
      ADDR_NP_INTERVAL: begin
        field_mask = 24'hFFFF;
        high = 24'(NP_INTERVAL_MAX);
      end
      ADDR_HOLDOFF: begin
        field_mask = 24'hFFFF;
        high = 24'(i_cfg.timer);
      end
      ADDR_ALPHA_GAIN: begin
        field_mask = 24'hF;
        high = 24'(ALPHA_GAIN_MAX);
      end
      ADDR_RATE_MIN: begin
        field_mask = RATE_MASK;
        low = 24'd1;
        high = 24'(i_cfg.rate_init);
      end
      ADDR_RATE_INIT: begin
        field_mask = RATE_MASK;
        low = 24'(i_cfg.rate_min);
        high = 24'(i_cfg.rate_max);
      end
      ADDR_RATE_MAX: begin
        field_mask = RATE_MASK;
        low = 24'(i_cfg.rate_init);
      end
      ADDR_QP_COUNT: begin
        field_mask = 24'h7FFFF;
        low = 24'd1;
        high = QP_COUNT_MAX;
        o_sweep = 1'b1;
      end
      ADDR_BYTE_THRESH: low = 24'd1;
      ADDR_SLACK: begin
        field_mask = 24'hFFFF;
        high = 24'(SLACK_LIMIT) - 24'd1;
      end
      ADDR_ALLOW_MIN: begin
        field_mask = 24'hFFFF;
        low = 24'd1;
      end
      ADDR_SWEEP_INTERVAL: begin
        low = 24'(SWEEP_INTERVAL_MIN);
        o_sweep = 1'b1;
      end
      default: begin
        if (in_quantum) begin
          field_mask = 24'hFFFF;
          low = 24'd1;
        end else if (in_quota) begin
          field_mask = 24'h1FFF;
          high = POOL;
        end else begin
          checked = 1'b0;
        end
      end
    endcase
  end

  assign field  = data & field_mask;
  assign o_fail = checked && ((field < low) || (field > high));

  // Sweep rule candidates. They merge with the configuration directly rather than with the old
  // value, which keeps the read multiplexer off the path into the sweep rule's multiplier.
  logic [23:0] qp_count_data;
  logic [23:0] interval_data;
  logic [23:0] tb_shift_data;

  assign qp_count_data = (i_wdata[23:0] & byte_mask) | (24'(i_cfg.qp_count) & ~byte_mask);
  assign interval_data = (i_wdata[23:0] & byte_mask) | (i_cfg.sweep_interval & ~byte_mask);
  assign tb_shift_data = (i_wdata[23:0] & byte_mask) | (24'(i_cfg.tb_shift) & ~byte_mask);

  assign o_qp_count = (i_addr == ADDR_QP_COUNT) ? qp_count_data[QPN_W:0] : i_cfg.qp_count;
  assign o_interval = (i_addr == ADDR_SWEEP_INTERVAL) ? interval_data : i_cfg.sweep_interval;
  assign o_tb_shift = (i_addr == ADDR_TB_SHIFT) ? tb_shift_data[3:0] : i_cfg.tb_shift;

  logic candidates_unused;
  assign candidates_unused = ^{qp_count_data[23:QPN_W+1], tb_shift_data[23:4]};

  // Only the rule fields of the configuration are read here
  logic unused;
  assign unused = ^{i_wdata[31:24], i_strb[3], i_cfg};

endmodule
