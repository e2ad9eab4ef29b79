// Background sweeper over QPN 0 to QP_COUNT - 1. A free-running interval counter makes one visit
// due every SWEEP_INTERVAL cycles and counts the visits owed, so a visit that lane T holds up is
// made up later and never moves the rest of the pass. We time each visit from its due time and each
// pass from the due time of the previous pass's last visit, and pulse o_sweep_late when a context
// could go unvisited for longer than its stored ticks allow.
module gv_sweeper
  import gv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    output logic o_visit_valid,
    input  logic i_visit_ready,
    output qpn_t o_visit_qpn,

    output logic o_sweep_late
);

  localparam int INTERVAL_W = $bits(i_cfg.sweep_interval);
  localparam int OWED_W = QPN_W + 1;
  localparam int WAIT_W = INTERVAL_W + 1;
  localparam int PASS_W = 26;
  localparam int MARGIN_SHIFT = 12;

  localparam logic [OWED_W-1:0] OWED_MAX = '1;
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;
  localparam logic [PASS_W-1:0] PASS_MAX = '1;

  // Configuration terms, registered to keep the register file's paths short
  logic running_r;
  logic [INTERVAL_W-1:0] interval_last_r;
  logic [QPN_W:0] qpn_last_r;
  logic [TB_SHIFT_MAX:0] scale_r;
  logic [3:0] shift;

  assign shift = (i_cfg.tb_shift > 4'(TB_SHIFT_MAX)) ? 4'(TB_SHIFT_MAX) : i_cfg.tb_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= i_cfg.enable;
    end
  end

  // An interval or QP count of zero behaves as one. The scale is 2^TB_SHIFT, one-hot.
  always_ff @(posedge i_clk) begin
    interval_last_r <= (i_cfg.sweep_interval == '0) ? '0 : i_cfg.sweep_interval - 1'b1;
    qpn_last_r <= (i_cfg.qp_count == '0) ? '0 : i_cfg.qp_count - 1'b1;
    scale_r <= (TB_SHIFT_MAX + 1)'(1) << shift;
  end

  // A visit may wait 2^(12 + TB_SHIFT) cycles past its due time, and a pass may end
  // 7 * 2^(12 + TB_SHIFT) cycles after the previous one
  logic [WAIT_W-1:0] wait_limit;
  logic [PASS_W-1:0] pass_limit;

  assign wait_limit = WAIT_W'({scale_r, MARGIN_SHIFT'(0)});
  assign pass_limit = PASS_W'({scale_r, 2'b00, MARGIN_SHIFT'(0)})
      | PASS_W'({scale_r, 1'b0, MARGIN_SHIFT'(0)}) | PASS_W'({scale_r, MARGIN_SHIFT'(0)});

  // Interval counter, one visit due at its last cycle. A lowered interval ends the current one
  // at once, where an equality compare would count on to the wrap and stall the sweep.
  logic [INTERVAL_W-1:0] phase_r;
  logic due;

  assign due = (phase_r >= interval_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running_r) begin
      phase_r <= '0;
    end else begin
      phase_r <= due ? '0 : phase_r + 1'b1;
    end
  end

  // Handshake. Only two flops see i_visit_ready, because it comes late from the lanes. The
  // sweeper applies a taken visit in the next cycle and offers nothing in that cycle.
  logic visit_valid_r;
  logic taken_r;
  logic accepted;

  assign accepted = visit_valid_r && i_visit_ready;

  // Visits owed, the offered one included
  logic [OWED_W-1:0] owed_r;
  logic [OWED_W-1:0] owed_left;
  logic [OWED_W-1:0] owed_next;
  qpn_t qpn_r;
  logic last_qpn;

  assign owed_left = owed_r - OWED_W'(taken_r);
  assign owed_next = owed_left + OWED_W'(due && (owed_left != OWED_MAX));
  assign last_qpn = ({1'b0, qpn_r} >= qpn_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running_r) begin
      visit_valid_r <= 1'b0;
      taken_r <= 1'b0;
    end else begin
      visit_valid_r <= !accepted && (owed_next != '0);
      taken_r <= accepted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running_r) begin
      owed_r <= '0;
      qpn_r  <= '0;
    end else begin
      owed_r <= owed_next;
      if (taken_r) begin
        qpn_r <= last_qpn ? '0 : qpn_r + 1'b1;
      end else if (!visit_valid_r && ({1'b0, qpn_r} > qpn_last_r)) begin
        // A QP_COUNT lowered below the next QPN restarts the pass
        qpn_r <= '0;
      end
    end
  end

  // Wait of the oldest visit owed, zero in the cycle it is first offered. The next one fell due
  // one interval after it.
  logic [WAIT_W-1:0] wait_r;
  logic [WAIT_W:0] wait_after;

  assign wait_after = {1'b0, wait_r} - (WAIT_W + 1)'(interval_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running_r || (owed_left == '0)) begin
      wait_r <= '0;
    end else if (taken_r) begin
      wait_r <= wait_after[WAIT_W] ? '0 : wait_after[WAIT_W-1:0];
    end else if (wait_r != WAIT_MAX) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // Pass time since the last visit of the previous pass fell due, or since the sweep started.
  // The visits of the first pass have no earlier visit to count from, so that pass is timed
  // only as a whole.
  logic [PASS_W-1:0] pass_r;
  logic first_pass_r;
  logic pass_end;

  assign pass_end = taken_r && last_qpn;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running_r) begin
      pass_r <= '0;
      first_pass_r <= 1'b1;
    end else if (pass_end) begin
      pass_r <= PASS_W'(wait_r) + PASS_W'(1);
      first_pass_r <= 1'b0;
    end else if (pass_r != PASS_MAX) begin
      pass_r <= pass_r + 1'b1;
    end
  end

  // Late flag, one pulse as either limit is crossed
  logic visit_late;
  logic pass_late;
  logic late_r;
  logic late_pulse_r;

  assign visit_late = visit_valid_r && !first_pass_r && (wait_r > wait_limit);
  assign pass_late = !pass_end && (pass_r > pass_limit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running_r) begin
      late_r <= 1'b0;
      late_pulse_r <= 1'b0;
    end else begin
      late_r <= visit_late || pass_late;
      late_pulse_r <= (visit_late || pass_late) && !late_r;
    end
  end

  assign o_visit_valid = visit_valid_r;
  assign o_visit_qpn   = qpn_r;
  assign o_sweep_late  = late_pulse_r;

  logic unused;
  assign unused = ^i_cfg;

`ifndef SYNTHESIS
  a_visit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !running_r)
      o_visit_valid && !i_visit_ready |=> o_visit_valid && $stable(
      o_visit_qpn
  ));

  a_valid_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_visit_valid == (!taken_r && (owed_r != '0)));

  a_qpn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !running_r) $rose(
      o_visit_valid
  ) |-> ({1'b0, o_visit_qpn} <= qpn_last_r));

  a_one_due_per_interval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !running_r)
      due && (interval_last_r != '0) |=> !due);

  a_late_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sweep_late |=> !o_sweep_late);
`endif

endmodule
