// Background sweeper over QPN 0 to QP_COUNT - 1. A free-running interval counter makes one visit
// due every SWEEP_INTERVAL cycles and counts the visits owed, so a visit that lane T holds up is
// made up later and never moves the rest of the pass. Every decision that depends on
// i_visit_ready is a final select between values prepared from flops, because the ready comes
// late from the lanes.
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
  localparam int PASS_W = 27;
  localparam int PASS_LIMIT_SHIFT = 13;

  localparam logic [OWED_W-1:0] OWED_MAX = '1;
  localparam logic [PASS_W-1:0] PASS_MAX = '1;

  // Configuration terms, registered to keep the register file's paths short
  logic running_r;
  logic [INTERVAL_W-1:0] interval_last_r;
  logic [QPN_W:0] qpn_last_r;
  logic [PASS_W-1:0] pass_limit_r;
  logic [3:0] shift;

  assign shift = (i_cfg.tb_shift > 4'(TB_SHIFT_MAX)) ? 4'(TB_SHIFT_MAX) : i_cfg.tb_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= i_cfg.enable;
    end
  end

  // An interval or QP count of zero behaves as one
  always_ff @(posedge i_clk) begin
    interval_last_r <= (i_cfg.sweep_interval == '0) ? '0 : i_cfg.sweep_interval - 1'b1;
    qpn_last_r <= (i_cfg.qp_count == '0) ? '0 : i_cfg.qp_count - 1'b1;
    pass_limit_r <= (PASS_W'(3) << PASS_LIMIT_SHIFT) << shift;
  end

  // Interval counter, one visit due at its last cycle
  logic [INTERVAL_W-1:0] phase_r;
  logic due;

  assign due = (phase_r == interval_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running_r) begin
      phase_r <= '0;
    end else begin
      phase_r <= due ? '0 : phase_r + 1'b1;
    end
  end

  // Visits owed, the offered one included
  logic [OWED_W-1:0] owed_r;
  logic visit_valid_r;
  qpn_t qpn_r;
  logic last_qpn;
  logic accepted;
  logic [OWED_W-1:0] owed_if_accepted;
  logic [OWED_W-1:0] owed_if_refused;
  logic valid_if_accepted;
  logic valid_if_refused;
  qpn_t qpn_following;

  assign accepted = visit_valid_r && i_visit_ready;
  assign last_qpn = ({1'b0, qpn_r} >= qpn_last_r);
  assign qpn_following = last_qpn ? '0 : qpn_r + 1'b1;

  always_comb begin
    owed_if_refused = owed_r;
    if (due && (owed_r != OWED_MAX)) begin
      owed_if_refused = owed_r + 1'b1;
    end
    owed_if_accepted  = due ? owed_r : owed_r - 1'b1;
    valid_if_refused  = (owed_r != '0) || due;
    valid_if_accepted = (owed_r != OWED_W'(1)) || due;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running_r) begin
      owed_r <= '0;
      visit_valid_r <= 1'b0;
      qpn_r <= '0;
    end else if (accepted) begin
      owed_r <= owed_if_accepted;
      visit_valid_r <= valid_if_accepted;
      qpn_r <= qpn_following;
    end else begin
      owed_r <= owed_if_refused;
      visit_valid_r <= valid_if_refused;
      // A QP_COUNT lowered below the next QPN restarts the pass
      if (!visit_valid_r && ({1'b0, qpn_r} > qpn_last_r)) begin
        qpn_r <= '0;
      end
    end
  end

  // Pass time since the last QPN was accepted, or since the sweep started
  logic [PASS_W-1:0] pass_r;
  logic late_r;
  logic late_pulse_r;
  logic over_limit;

  assign over_limit = (pass_r == pass_limit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running_r) begin
      pass_r <= '0;
      late_r <= 1'b0;
      late_pulse_r <= 1'b0;
    end else if (accepted && last_qpn) begin
      pass_r <= PASS_W'(1);
      late_r <= 1'b0;
      late_pulse_r <= 1'b0;
    end else begin
      if (pass_r != PASS_MAX) begin
        pass_r <= pass_r + 1'b1;
      end
      late_r <= late_r || over_limit;
      late_pulse_r <= !late_r && over_limit;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_visit_valid == (owed_r != '0));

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
