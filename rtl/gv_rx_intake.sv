// Receive intake: accepts one parser event per cycle, stamps and classifies it,
// and forwards CE marks and CNPs for provisioned QPs to lane F. A CNP flag wins
// over the ECN bits, an out-of-range QPN is dropped whatever its kind, and the
// rest is counted and dropped. A two-entry buffer keeps both the ready to the
// parser and the event to lane F registered without losing a cycle. The ready
// is a flop, so a drop of enable or block ready reaches the parser one cycle
// later, and the event taken in that cycle waits in the buffer.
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

    input stamp_t i_stamp,
    input seq_t   i_seq,
    input cfg_t   i_cfg,
    input logic   i_block_ready,
    input logic   i_order_hold,
    input logic   i_fatal,

    // Events to lane F
    output logic o_ev_valid,
    input  logic i_ev_ready,
    output fev_t o_ev,

    // Second entry, so lane T can see every receive event not yet taken
    output logic o_skid_valid,
    output fev_t o_skid,

    // The event taken this cycle is a CE mark for lane F
    output logic o_accept_ce,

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
  logic ready_nxt;
  logic head_valid_r;
  logic head_valid_nxt;
  logic skid_valid_r;
  logic skid_valid_nxt;
  logic head_index_r;
  logic head_index_nxt;
  logic write_index;
  fev_t [1:0] entry_r;

  logic cnt_ce_rx_r;
  logic cnt_cnp_rx_r;
  logic cnt_range_drop_r;
  logic cnt_other_r;

  // Acceptance
  // The order hold and the fatal flag are registers that can rise while
  // ready_r is still set, so they also close the port directly: the hold's
  // first cycle must be free of events, and after an AXI error the port must
  // close in the cycle the flag rises.
  assign o_rx_ready = ready_r && !i_order_hold && !i_fatal;
  assign accept = i_rx_valid && o_rx_ready;

  // Classification
  assign in_range = {1'b0, QPN_W'(i_rx_qpn)} < i_cfg.qp_count;
  assign is_cnp = i_rx_cnp;
  assign is_ce = !i_rx_cnp && (i_rx_ecn == ECN_CE);
  assign forward = accept && in_range && (is_cnp || is_ce);
  assign o_accept_ce = accept && in_range && is_ce;

  always_comb begin
    incoming = '0;
    incoming.kind = is_cnp ? FEV_CNP : FEV_CE;
    incoming.qpn = QPN_W'(i_rx_qpn);
    incoming.stamp = i_stamp;
    incoming.seq = i_seq;
  end

  // Event buffer. The two entries never move: an event is written behind the
  // head and read where the head points. Lane F's ready comes late in the
  // cycle, so it only selects between the next states of the four control
  // flops, each formed for a taken and for a held head.
  assign write_index = head_valid_r ? !head_index_r : head_index_r;

  assign head_valid_nxt = i_ev_ready ? (skid_valid_r || forward) : (head_valid_r || forward);
  assign skid_valid_nxt = i_ev_ready ? 1'b0 : (head_valid_r && (skid_valid_r || forward));
  assign head_index_nxt = i_ev_ready ? (head_index_r ^ head_valid_r) : head_index_r;

  // Ready for the next cycle, when the second entry will be free
  assign ready_nxt = i_ev_ready ? (i_cfg.enable && i_block_ready)
      : (i_cfg.enable && i_block_ready && !(head_valid_r && (skid_valid_r || forward)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      head_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
      head_index_r <= 1'b0;
      cnt_ce_rx_r <= 1'b0;
      cnt_cnp_rx_r <= 1'b0;
      cnt_range_drop_r <= 1'b0;
      cnt_other_r <= 1'b0;
    end else begin
      ready_r <= ready_nxt;
      head_valid_r <= head_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
      head_index_r <= head_index_nxt;
      cnt_ce_rx_r <= accept && in_range && is_ce;
      cnt_cnp_rx_r <= accept && in_range && is_cnp;
      cnt_range_drop_r <= accept && !in_range;
      cnt_other_r <= accept && in_range && !is_cnp && !is_ce;
    end
  end

  // Payload registers carry no control state
  always_ff @(posedge i_clk) begin
    if (forward) entry_r[write_index] <= incoming;
  end

  assign o_ev_valid = head_valid_r;
  assign o_ev = entry_r[head_index_r];
  assign o_skid_valid = skid_valid_r;
  assign o_skid = entry_r[!head_index_r];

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
  logic ev_wait_q;
  logic [QPN_BITS+TC_W+18:0] rx_payload;
  logic [QPN_BITS+TC_W+18:0] rx_q;
  fev_t ev_q;
  logic [3:0] count_strobes;

  assign rx_payload = {i_rx_qpn, i_rx_ecn, i_rx_cnp, i_rx_tc, i_rx_len};
  assign count_strobes = {o_cnt_ce_rx, o_cnt_cnp_rx, o_cnt_range_drop, o_cnt_other};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_q <= 1'b0;
      gate_q    <= 1'b0;
      accept_q  <= 1'b0;
      rx_wait_q <= 1'b0;
      ev_wait_q <= 1'b0;
    end else begin
      checked_q <= 1'b1;
      gate_q    <= i_cfg.enable && i_block_ready;
      accept_q  <= accept;
      rx_wait_q <= i_rx_valid && !o_rx_ready;
      ev_wait_q <= o_ev_valid && !i_ev_ready;
    end
    rx_q <= rx_payload;
    ev_q <= o_ev;
  end

  // Parser side handshake
  a_rx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rx_wait_q |-> i_rx_valid && (rx_payload == rx_q));
  a_rx_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_ready |-> checked_q && gate_q);

  // Lane F side handshake
  a_ev_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ev_wait_q |-> o_ev_valid && (o_ev == ev_q));
  a_ev_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ev_valid |-> o_ev.kind inside {FEV_CE, FEV_CNP});

  // Skid buffer never overwritten
  a_skid_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !skid_valid_r);
  a_skid_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> head_valid_r);

  // Exactly one counter per accepted event
  a_one_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   checked_q |-> (count_strobes != '0) == accept_q);
  a_count_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(count_strobes));
`endif

endmodule
