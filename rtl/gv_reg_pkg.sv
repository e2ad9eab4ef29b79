// Register map offsets and write-rule limits
package gv_reg_pkg;

  // Byte addresses
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_BUILD = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] ADDR_ERR_ADDR_LO = 12'h018;
  localparam logic [11:0] ADDR_ERR_ADDR_HI = 12'h01C;
  localparam logic [11:0] ADDR_ERR_INFO = 12'h020;
  localparam logic [11:0] ADDR_TB_SHIFT = 12'h040;
  localparam logic [11:0] ADDR_TIMER = 12'h044;
  localparam logic [11:0] ADDR_ALPHA_GAIN = 12'h048;
  localparam logic [11:0] ADDR_STAGE_F = 12'h04C;
  localparam logic [11:0] ADDR_RATE_AI = 12'h050;
  localparam logic [11:0] ADDR_RATE_HAI = 12'h054;
  localparam logic [11:0] ADDR_RATE_MIN = 12'h058;
  localparam logic [11:0] ADDR_RATE_MAX = 12'h05C;
  localparam logic [11:0] ADDR_QP_COUNT = 12'h060;
  localparam logic [11:0] ADDR_CTX_BASE_LO = 12'h064;
  localparam logic [11:0] ADDR_CTX_BASE_HI = 12'h068;
  localparam logic [11:0] ADDR_NP_INTERVAL = 12'h080;
  localparam logic [11:0] ADDR_HOLDOFF = 12'h084;
  localparam logic [11:0] ADDR_RATE_INIT = 12'h088;
  localparam logic [11:0] ADDR_ALPHA_INIT = 12'h08C;
  localparam logic [11:0] ADDR_BYTE_THRESH = 12'h090;
  localparam logic [11:0] ADDR_TPB = 12'h094;
  localparam logic [11:0] ADDR_SLACK = 12'h098;
  localparam logic [11:0] ADDR_GRANT_BYTES = 12'h09C;
  localparam logic [11:0] ADDR_ALLOW_MIN = 12'h0A0;
  localparam logic [11:0] ADDR_CNP_TC = 12'h0A4;
  localparam logic [11:0] ADDR_SWEEP_INTERVAL = 12'h0A8;
  localparam logic [11:0] ADDR_QUANTUM = 12'h0C0;
  localparam logic [11:0] ADDR_NODE_QUOTA = 12'h0E0;
  localparam logic [11:0] ADDR_COUNTERS = 12'h100;
  localparam logic [11:0] ADDR_CMD_QPN = 12'h200;
  localparam logic [11:0] ADDR_CMD_ARG = 12'h204;
  localparam logic [11:0] ADDR_CMD_RATE = 12'h208;
  localparam logic [11:0] ADDR_CMD = 12'h20C;
  localparam logic [11:0] ADDR_CMD_STATUS = 12'h210;
  localparam logic [11:0] ADDR_CMD_DATA = 12'h220;
  localparam logic [11:0] ADDR_CMD_STAMP = 12'h234;

  // Rule limits
  localparam logic [15:0] SLACK_LIMIT = 16'd4096;
  // A QP is touched again within half the tick wrap, so TIMER is capped at
  // 2^15 to keep the leftover age plus that gap below the wrap.
  localparam logic [15:0] TIMER_MAX = 16'h8000;
  localparam logic [3:0] ALPHA_GAIN_MAX = 4'd10;
  // A visit sets np_stale only while the CNP age is below 2^15, and a QP is visited within
  // 7 * 2^12 ticks, so a visit falls between the interval and 2^15 only up to 2^15 - 7 * 2^12.
  localparam logic [15:0] NP_INTERVAL_MAX = 16'd4096;

  // Interrupt bits
  localparam int IRQ_FATAL = 0;
  localparam int IRQ_CMD_DONE = 1;
  localparam int IRQ_SWEEP_LATE = 2;
  localparam int IRQ_W = 3;

  // Command opcodes
  localparam logic [2:0] OP_CREATE = 3'd1;
  localparam logic [2:0] OP_SCRUB = 3'd5;

endpackage
