// Counter strobes of the block, gathered into one vector per source for the register file
module gv_cnt_sources
  import gv_pkg::*;
#(
    localparam int CNT_SRC = 5
) (
    // Receive intake
    input logic i_ce_rx,
    input logic i_cnp_rx,
    input logic i_rx_range_drop,
    input logic i_rx_other,

    // Transmit ports, out-of-range completions and doorbells
    input logic i_cpl_drop,
    input logic i_db_drop,

    // Lanes
    input cnt_ev_t i_lane_f,
    input cnt_ev_t i_lane_t,
    input cnt_ev_t i_light,

    // Arbiter
    input logic i_grant,
    input logic i_cnp_sent,

    output cnt_ev_t o_cnt_ev[CNT_SRC]
);

  localparam int CNT_INTAKE = 0;
  localparam int CNT_LANE_F = 1;
  localparam int CNT_LANE_T = 2;
  localparam int CNT_LIGHT = 3;
  localparam int CNT_ARB = 4;

  // A dropped completion or doorbell counts as taken and as stray
  always_comb begin
    o_cnt_ev[CNT_INTAKE] = '0;
    o_cnt_ev[CNT_INTAKE].ce_rx = i_ce_rx;
    o_cnt_ev[CNT_INTAKE].cnp_rx = i_cnp_rx;
    o_cnt_ev[CNT_INTAKE].rx_range_drop = i_rx_range_drop;
    o_cnt_ev[CNT_INTAKE].rx_other = i_rx_other;
    o_cnt_ev[CNT_INTAKE].completion = i_cpl_drop;
    o_cnt_ev[CNT_INTAKE].cpl_stray = i_cpl_drop;
    o_cnt_ev[CNT_INTAKE].doorbell = i_db_drop;
    o_cnt_ev[CNT_INTAKE].db_invalid = i_db_drop;
    o_cnt_ev[CNT_LANE_F] = i_lane_f;
    o_cnt_ev[CNT_LANE_T] = i_lane_t;
    o_cnt_ev[CNT_LIGHT] = i_light;
    o_cnt_ev[CNT_ARB] = '0;
    o_cnt_ev[CNT_ARB].grant = i_grant;
    o_cnt_ev[CNT_ARB].cnp_sent = i_cnp_sent;
  end

endmodule
