// Background sweeper over QPN 0 to QP_COUNT - 1, one visit per SWEEP_INTERVAL cycles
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

  localparam int WAIT_W = 24;
  localparam int PASS_W = 27;

  logic visit_valid_r;
  qpn_t qpn_r;
  logic [WAIT_W-1:0] wait_r;
  logic [PASS_W-1:0] pass_r;
  logic late_r;
  logic late_pulse_r;
  logic accepted;
  logic last_qpn;
  logic [PASS_W-1:0] pass_limit;

  assign accepted = visit_valid_r && i_visit_ready;
  assign last_qpn = ({1'b0, qpn_r} + 1'b1) >= i_cfg.qp_count;

  // 3 * 2^(13 + TB_SHIFT) cycles
  assign pass_limit = (PASS_W'(3) << 13) << ((i_cfg.tb_shift > 4'(TB_SHIFT_MAX)) ?
                                             4'(TB_SHIFT_MAX) : i_cfg.tb_shift);

  // The interval counts from the acceptance of the previous visit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_cfg.enable) begin
      visit_valid_r <= 1'b0;
      qpn_r <= '0;
      wait_r <= '0;
    end else if (accepted) begin
      visit_valid_r <= 1'b0;
      qpn_r <= last_qpn ? '0 : qpn_r + 1'b1;
      wait_r <= '0;
    end else if (!visit_valid_r) begin
      if ({1'b0, qpn_r} >= i_cfg.qp_count) begin
        qpn_r <= '0;
      end
      if ((wait_r + 1'b1) >= i_cfg.sweep_interval) begin
        visit_valid_r <= 1'b1;
      end else begin
        wait_r <= wait_r + 1'b1;
      end
    end
  end

  // Pass time between acceptances of the last QPN, flagged once per pass when over the limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_cfg.enable) begin
      pass_r <= '0;
      late_r <= 1'b0;
      late_pulse_r <= 1'b0;
    end else begin
      late_pulse_r <= 1'b0;
      if (accepted && last_qpn) begin
        pass_r <= '0;
        late_r <= 1'b0;
      end else begin
        if (pass_r != '1) begin
          pass_r <= pass_r + 1'b1;
        end
        if (!late_r && (pass_r >= pass_limit)) begin
          late_r <= 1'b1;
          late_pulse_r <= 1'b1;
        end
      end
    end
  end

  assign o_visit_valid = visit_valid_r;
  assign o_visit_qpn   = qpn_r;
  assign o_sweep_late  = late_pulse_r;

  logic unused;
  assign unused = ^i_cfg;

`ifndef SYNTHESIS
  a_visit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_cfg.enable)
      o_visit_valid && !i_visit_ready |=> o_visit_valid && $stable(
      o_visit_qpn
  ));

  a_qpn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_cfg.enable) $rose(
      o_visit_valid
  ) |-> ({1'b0, o_visit_qpn} < i_cfg.qp_count) || (i_cfg.qp_count == '0));

  a_late_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sweep_late |=> !o_sweep_late);
`endif

endmodule
