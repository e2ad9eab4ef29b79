// Receive intake: accepts one parser event per cycle, stamps and classifies it,
// and hands CE marks and CNPs for provisioned QPs to lane F in the same cycle.
// A CNP flag wins over the ECN bits, an out-of-range QPN is dropped whatever
// its kind, and the rest is counted and dropped. The ready is our own flop
// (enable and block ready) together with lane F's credit, which is a flop as
// well, so lane F takes every event the port accepts. The completion and
// doorbell ports are gated here too: they open with the enable, and an event
// with a QPN at or above QP_COUNT is taken with the port's ready and dropped.
module gv_rx_intake
  import gv_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int QPN_BITS = qpn_bits(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Parser events
    input  logic                i_rx_valid,
    output logic                o_rx_ready,
    input  logic [QPN_BITS-1:0] i_rx_qpn,
    input  logic [         1:0] i_rx_ecn,
    input  logic                i_rx_cnp,
    input  logic [    TC_W-1:0] i_rx_tc,
    input  logic [        15:0] i_rx_len,

    input  stamp_t i_stamp,
    input  seq_t   i_seq,
    input  cfg_t   i_cfg,
    input  logic   i_init_busy,
    input  logic   i_rx_hold,
    input  logic   i_order_hold,
    input  logic   i_fatal,
    output logic   o_rx_accept,

    // Completion and doorbell ports, ahead of the cache
    input  logic                i_cpl_valid,
    input  logic [QPN_BITS-1:0] i_cpl_qpn,
    input  logic                i_cpl_ready,
    output logic                o_cpl_valid,
    output logic                o_cpl_open,
    output logic                o_cpl_drop,
    input  logic                i_db_valid,
    input  logic [QPN_BITS-1:0] i_db_qpn,
    input  logic                i_db_ready,
    output logic                o_db_valid,
    output logic                o_db_open,
    output logic                o_db_drop,

    // Events to lane F, under its credit
    output logic o_ev_valid,
    input  logic i_ev_ready,
    output fev_t o_ev,

    // Counter strobes
    output logic o_cnt_ce_rx,
    output logic o_cnt_cnp_rx,
    output logic o_cnt_range_drop,
    output logic o_cnt_other
);

  localparam logic [1:0] ECN_CE = 2'b11;

  logic accept;
  logic in_range;
  logic is_cnp;
  logic is_ce;
  logic forward;
  fev_t incoming;

  logic ready_r;

  logic cnt_ce_rx_r;
  logic cnt_cnp_rx_r;
  logic cnt_range_drop_r;
  logic cnt_other_r;

  logic block_ready;

  assign block_ready = !i_init_busy && !i_fatal && !i_rx_hold && !i_order_hold;

  // Acceptance
  // The order hold and the fatal flag are registers that can rise while
  // ready_r is still set, so they also close the port directly: the hold's
  // first cycle must be free of events, and after an AXI error the port must
  // close in the cycle the flag rises.
  assign o_rx_ready = ready_r && i_ev_ready && !i_order_hold && !i_fatal;
  assign accept = i_rx_valid && o_rx_ready;
  assign o_rx_accept = accept;

  // Classification
  assign in_range = {1'b0, QPN_W'(i_rx_qpn)} < i_cfg.qp_count;
  assign is_cnp = i_rx_cnp;
  assign is_ce = !i_rx_cnp && (i_rx_ecn == ECN_CE);
  assign forward = accept && in_range && (is_cnp || is_ce);

  always_comb begin
    incoming = '0;
    incoming.kind = is_cnp ? FEV_CNP : FEV_CE;
    incoming.qpn = QPN_W'(i_rx_qpn);
    incoming.stamp = i_stamp;
    incoming.seq = i_seq;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      cnt_ce_rx_r <= 1'b0;
      cnt_cnp_rx_r <= 1'b0;
      cnt_range_drop_r <= 1'b0;
      cnt_other_r <= 1'b0;
    end else begin
      ready_r <= i_cfg.enable && block_ready;
      cnt_ce_rx_r <= accept && in_range && is_ce;
      cnt_cnp_rx_r <= accept && in_range && is_cnp;
      cnt_range_drop_r <= accept && !in_range;
      cnt_other_r <= accept && in_range && !is_cnp && !is_ce;
    end
  end

  // Completion and doorbell gates
  logic port_open;
  logic cpl_in_range;
  logic db_in_range;

  assign port_open = !i_init_busy && !i_fatal && i_cfg.enable;
  assign cpl_in_range = {1'b0, QPN_W'(i_cpl_qpn)} < i_cfg.qp_count;
  assign db_in_range = {1'b0, QPN_W'(i_db_qpn)} < i_cfg.qp_count;
  assign o_cpl_valid = i_cpl_valid && port_open && cpl_in_range;
  assign o_cpl_open = i_cpl_ready && port_open;
  assign o_cpl_drop = i_cpl_valid && o_cpl_open && !cpl_in_range;
  assign o_db_valid = i_db_valid && port_open && db_in_range;
  assign o_db_open = i_db_ready && port_open;
  assign o_db_drop = i_db_valid && o_db_open && !db_in_range;

  assign o_ev_valid = forward;
  assign o_ev = incoming;

  assign o_cnt_ce_rx = cnt_ce_rx_r;
  assign o_cnt_cnp_rx = cnt_cnp_rx_r;
  assign o_cnt_range_drop = cnt_range_drop_r;
  assign o_cnt_other = cnt_other_r;

  // Class and length are not used by the congestion logic
  logic rx_fields_unused;
  logic cfg_unused;
  assign rx_fields_unused = ^{i_rx_tc, i_rx_len};
  assign cfg_unused = ^i_cfg;

`ifndef SYNTHESIS
  logic checked_q;
  logic gate_q;
  logic accept_q;
  logic rx_wait_q;
  logic [QPN_BITS+TC_W+18:0] rx_payload;
  logic [QPN_BITS+TC_W+18:0] rx_q;
  logic [3:0] count_strobes;

  assign rx_payload = {i_rx_qpn, i_rx_ecn, i_rx_cnp, i_rx_tc, i_rx_len};
  assign count_strobes = {o_cnt_ce_rx, o_cnt_cnp_rx, o_cnt_range_drop, o_cnt_other};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_q <= 1'b0;
      gate_q    <= 1'b0;
      accept_q  <= 1'b0;
      rx_wait_q <= 1'b0;
    end else begin
      checked_q <= 1'b1;
      gate_q    <= i_cfg.enable && block_ready;
      accept_q  <= accept;
      rx_wait_q <= i_rx_valid && !o_rx_ready;
    end
    rx_q <= rx_payload;
  end

  // Parser side handshake
  a_rx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rx_wait_q |-> i_rx_valid && (rx_payload == rx_q));
  a_rx_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_ready |-> checked_q && gate_q);

  // Lane F takes every event in its acceptance cycle
  a_ev_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_valid |-> i_ev_ready && accept);
  a_ev_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ev_valid |-> o_ev.kind inside {FEV_CE, FEV_CNP});

  // Exactly one counter per accepted event
  a_one_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   checked_q |-> (count_strobes != '0) == accept_q);
  a_count_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(count_strobes));
`endif

endmodule
