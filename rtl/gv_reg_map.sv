// Read side of the register file: the address decode, the read value of every register and the
// class of each address (unmapped, read-only, static). It is purely combinational and reads the
// stored configuration, so the write rules can use the same stored values as their old values.
module gv_reg_map
  import gv_pkg::*;
  import gv_reg_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input logic [11:0] i_addr,
    input cfg_t        i_cfg,

    // Status, interrupt and error registers
    input logic [           5:0] i_status,
    input logic [     IRQ_W-1:0] i_irq_status,
    input logic [     IRQ_W-1:0] i_irq_enable,
    input logic [AXI_ADDR_W-1:0] i_err_addr,
    input qpn_t                  i_err_qpn,
    input logic                  i_err_write,
    input logic [           1:0] i_err_resp,

    // Command registers and counters
    input qpn_t            i_cmd_qpn,
    input cmd_arg_t        i_cmd_arg,
    input logic            i_cmd_busy,
    input logic            i_cmd_done,
    input cmd_err_e        i_cmd_err,
    input stamp_t          i_cmd_stamp,
    input ctx_t            i_cmd_ctx,
    input logic            i_cmd_ctx_valid,
    input logic     [31:0] i_counter_value,

    output logic [31:0] o_stored_value,
    output logic [31:0] o_read_value,
    output logic        o_mapped,
    output logic        o_read_only,
    output logic        o_static,
    output logic        o_in_quantum,
    output logic        o_in_quota
);

  localparam int QPN_BITS = qpn_bits(BUILD);
  localparam int LINE_BITS = ceil_log2(cache_lines(BUILD));
  localparam logic [31:0] ID_VALUE = 32'h4756_4343;
  localparam logic [5:0] CNT_LAST = 6'($bits(cnt_ev_t) - 1);
  localparam int CTX_WORDS = (CTX_W + 31) / 32;
  localparam logic [2:0] DATA_LAST = 3'(CTX_WORDS - 1);

  logic                       in_quantum;
  logic                       in_quota;
  logic                       in_counters;
  logic                       in_cmd_data;
  logic [          2:0]       tc_index;
  logic [          2:0]       data_index;
  logic [CTX_WORDS-1:0][31:0] cmd_ctx_words;
  logic [         15:0]       quantum_value;
  logic [         12:0]       quota_value;
  logic [         31:0]       cmd_data_value;

  // Address decode
  assign in_quantum = (i_addr[11:5] == ADDR_QUANTUM[11:5]);
  assign in_quota = (i_addr[11:5] == ADDR_NODE_QUOTA[11:5]);
  assign in_counters = (i_addr[11:8] == ADDR_COUNTERS[11:8]) && (i_addr[7:2] <= CNT_LAST);
  assign in_cmd_data = (i_addr[11:5] == ADDR_CMD_DATA[11:5]) && (i_addr[4:2] <= DATA_LAST);
  assign tc_index = i_addr[4:2];
  assign data_index = i_addr[4:2];
  assign cmd_ctx_words = (CTX_WORDS * 32)'(i_cmd_ctx);

  // Read of the indexed groups, as AND-OR trees
  always_comb begin
    quantum_value = '0;
    quota_value   = '0;
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      if (tc_index == 3'(tc)) begin
        quantum_value = quantum_value | i_cfg.quantum[tc];
        quota_value   = quota_value | i_cfg.node_quota[tc];
      end
    end
  end

  always_comb begin
    cmd_data_value = '0;
    for (int word = 0; word < CTX_WORDS; word++) begin
      if (i_cmd_ctx_valid && (data_index == 3'(word))) begin
        cmd_data_value = cmd_data_value | cmd_ctx_words[word];
      end
    end
  end

  // Configuration registers, which are also the old value for the write rules
  always_comb begin
    o_stored_value = '0;
    case (i_addr)
      ADDR_TB_SHIFT: o_stored_value[3:0] = i_cfg.tb_shift;
      ADDR_TIMER: o_stored_value[15:0] = i_cfg.timer;
      ADDR_ALPHA_GAIN: o_stored_value[3:0] = i_cfg.alpha_gain;
      ADDR_STAGE_F: o_stored_value[TSTAGE_W-1:0] = i_cfg.stage_f;
      ADDR_RATE_AI: o_stored_value[RATE_W-1:0] = i_cfg.rate_ai;
      ADDR_RATE_HAI: o_stored_value[RATE_W-1:0] = i_cfg.rate_hai;
      ADDR_RATE_MIN: o_stored_value[RATE_W-1:0] = i_cfg.rate_min;
      ADDR_RATE_MAX: o_stored_value[RATE_W-1:0] = i_cfg.rate_max;
      ADDR_QP_COUNT: o_stored_value[QPN_W:0] = i_cfg.qp_count;
      ADDR_CTX_BASE_LO: o_stored_value = i_cfg.ctx_base[31:0];
      ADDR_CTX_BASE_HI: o_stored_value[7:0] = i_cfg.ctx_base[39:32];
      ADDR_NP_INTERVAL: o_stored_value[15:0] = i_cfg.np_interval;
      ADDR_HOLDOFF: o_stored_value[15:0] = i_cfg.holdoff;
      ADDR_RATE_INIT: o_stored_value[RATE_W-1:0] = i_cfg.rate_init;
      ADDR_ALPHA_INIT: o_stored_value[ALPHA_W-1:0] = i_cfg.alpha_init;
      ADDR_BYTE_THRESH: o_stored_value[BYTES_W-1:0] = i_cfg.byte_thresh;
      ADDR_TPB: o_stored_value = i_cfg.tpb;
      ADDR_SLACK: o_stored_value[15:0] = i_cfg.slack;
      ADDR_GRANT_BYTES: o_stored_value[15:0] = i_cfg.grant_bytes;
      ADDR_ALLOW_MIN: o_stored_value[ALLOW_W-1:0] = i_cfg.allow_min;
      ADDR_CNP_TC: o_stored_value[TC_W-1:0] = i_cfg.cnp_tc;
      ADDR_SWEEP_INTERVAL: o_stored_value[23:0] = i_cfg.sweep_interval;
      default: begin
        if (in_quantum) o_stored_value[15:0] = quantum_value;
        if (in_quota) o_stored_value[12:0] = quota_value;
      end
    endcase
  end

  // Read values and register classes
  always_comb begin
    o_read_value = '0;
    o_mapped = 1'b1;
    o_read_only = 1'b0;
    o_static = 1'b0;
    case (i_addr)
      ADDR_ID: begin
        o_read_value = ID_VALUE;
        o_read_only  = 1'b1;
      end
      ADDR_BUILD: begin
        o_read_value[4:0] = 5'(QPN_BITS);
        o_read_value[8] = (BUILD == BUILD_LARGE);
        o_read_value[23:16] = 8'(LINE_BITS);
        o_read_only = 1'b1;
      end
      ADDR_CTRL: o_read_value[0] = i_cfg.enable;
      ADDR_STATUS: begin
        o_read_value[5:0] = i_status;
        o_read_only = 1'b1;
      end
      ADDR_IRQ_STATUS: o_read_value[IRQ_W-1:0] = i_irq_status;
      ADDR_IRQ_ENABLE: o_read_value[IRQ_W-1:0] = i_irq_enable;
      ADDR_ERR_ADDR_LO: begin
        o_read_value = i_err_addr[31:0];
        o_read_only  = 1'b1;
      end
      ADDR_ERR_ADDR_HI: begin
        o_read_value[7:0] = i_err_addr[39:32];
        o_read_only = 1'b1;
      end
      ADDR_ERR_INFO: begin
        o_read_value[QPN_W-1:0] = i_err_qpn;
        o_read_value[24] = i_err_write;
        o_read_value[26:25] = i_err_resp;
        o_read_only = 1'b1;
      end
      ADDR_TB_SHIFT: begin
        o_read_value = o_stored_value;
        o_static = 1'b1;
      end
      ADDR_TIMER: begin
        o_read_value = o_stored_value;
        o_static = 1'b1;
      end
      ADDR_ALPHA_GAIN: begin
        o_read_value = o_stored_value;
        o_static = 1'b1;
      end
      ADDR_STAGE_F: begin
        o_read_value = o_stored_value;
        o_static = 1'b1;
      end
      ADDR_RATE_AI: begin
        o_read_value = o_stored_value;
        o_static = 1'b1;
      end
      ADDR_RATE_HAI: begin
        o_read_value = o_stored_value;
        o_static = 1'b1;
      end
      ADDR_RATE_MIN: begin
        o_read_value = o_stored_value;
        o_static = 1'b1;
      end
      ADDR_RATE_MAX: begin
        o_read_value = o_stored_value;
        o_static = 1'b1;
      end
      ADDR_QP_COUNT: begin
        o_read_value = o_stored_value;
        o_static = 1'b1;
      end
      ADDR_CTX_BASE_LO: begin
        o_read_value = o_stored_value;
        o_static = 1'b1;
      end
      ADDR_CTX_BASE_HI: begin
        o_read_value = o_stored_value;
        o_static = 1'b1;
      end
      ADDR_NP_INTERVAL: o_read_value = o_stored_value;
      ADDR_HOLDOFF: o_read_value = o_stored_value;
      ADDR_RATE_INIT: o_read_value = o_stored_value;
      ADDR_ALPHA_INIT: o_read_value = o_stored_value;
      ADDR_BYTE_THRESH: o_read_value = o_stored_value;
      ADDR_TPB: o_read_value = o_stored_value;
      ADDR_SLACK: o_read_value = o_stored_value;
      ADDR_GRANT_BYTES: o_read_value = o_stored_value;
      ADDR_ALLOW_MIN: o_read_value = o_stored_value;
      ADDR_CNP_TC: o_read_value = o_stored_value;
      ADDR_SWEEP_INTERVAL: o_read_value = o_stored_value;
      ADDR_CMD_QPN: o_read_value[QPN_W-1:0] = i_cmd_qpn;
      ADDR_CMD_ARG: begin
        o_read_value[TC_W-1:0] = i_cmd_arg.tc;
        o_read_value[8] = i_cmd_arg.set_tc;
        o_read_value[9] = i_cmd_arg.set_rate;
      end
      ADDR_CMD_RATE: o_read_value[RATE_W-1:0] = i_cmd_arg.rate;
      ADDR_CMD: ;
      ADDR_CMD_STATUS: begin
        o_read_value[0] = i_cmd_busy;
        o_read_value[1] = i_cmd_done;
        o_read_value[7:4] = i_cmd_err;
        o_read_only = 1'b1;
      end
      ADDR_CMD_STAMP: begin
        o_read_value = i_cmd_stamp;
        o_read_only  = 1'b1;
      end
      default: begin
        if (in_quantum || in_quota) begin
          o_read_value = o_stored_value;
        end else if (in_counters) begin
          o_read_value = i_counter_value;
          o_read_only  = 1'b1;
        end else if (in_cmd_data) begin
          o_read_value = cmd_data_value;
          o_read_only  = 1'b1;
        end else begin
          o_mapped = 1'b0;
        end
      end
    endcase
  end

  assign o_in_quantum = in_quantum;
  assign o_in_quota   = in_quota;

  // The reciprocal travels in the configuration but is no register
  logic recip_unused;
  assign recip_unused = ^i_cfg.timer_recip;

endmodule
