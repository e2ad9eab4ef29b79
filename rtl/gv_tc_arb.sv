// Traffic-class arbiter. One output register holds either a CNP request or a data grant until it
// is taken, so at most one transfer leaves per cycle. CNP requests go first unless their class is
// paused. Data grants share by deficit round robin with byte quanta: a grant charges its
// allowance, the completion returns allowance - bytes, and when no eligible class has credit left,
// every eligible class earns its quantum. Tombstoned heads are discarded in any class.
module gv_tc_arb
  import gv_pkg::*;
#(
    parameter int NODE_BITS = 12
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input cfg_t                i_cfg,
    input logic [TC_COUNT-1:0] i_xoff,

    // CNP request queue head
    input  logic i_cnp_req_valid,
    input  qpn_t i_cnp_req_qpn,
    output logic o_cnp_req_ready,

    // Ready heads
    input  logic   [TC_COUNT-1:0]                i_head_valid,
    input  qpn_t   [TC_COUNT-1:0]                i_head_qpn,
    input  logic   [TC_COUNT-1:0]                i_head_incarnation,
    input  allow_t [TC_COUNT-1:0]                i_head_allowance,
    input  logic   [TC_COUNT-1:0][NODE_BITS-1:0] i_head_tag,
    input  logic   [TC_COUNT-1:0]                i_class_backlog,
    input  logic   [TC_COUNT-1:0]                i_head_dead,
    output logic                                 o_grant_pop,
    output tc_t                                  o_grant_tc,
    output logic                                 o_discard_pop,
    output tc_t                                  o_discard_tc,
    input  logic                                 i_discard_ready,

    // Tombstone clear on discard
    output logic o_tomb_clr_valid,
    output qpn_t o_tomb_clr_qpn,
    output logic o_tomb_clr_incarnation,

    // Completion correction
    input logic                    i_corr_valid,
    input tc_t                     i_corr_tc,
    input logic signed [BYTES_W:0] i_corr_delta,

    // Data grants
    output logic                   o_gnt_valid,
    input  logic                   i_gnt_ready,
    output qpn_t                   o_gnt_qpn,
    output logic   [NODE_BITS-1:0] o_gnt_tag,
    output logic                   o_gnt_incarnation,
    output tc_t                    o_gnt_tc,
    output allow_t                 o_gnt_allowance,

    // CNP requests
    output logic o_cnp_valid,
    input  logic i_cnp_ready,
    output qpn_t o_cnp_qpn,

    // Counter strobes
    output logic o_cnt_grant,
    output logic o_cnt_cnp_sent
);

  localparam int DEFICIT_W = 26;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  localparam deficit_t DEFICIT_MAX = {1'b0, {(DEFICIT_W - 1) {1'b1}}};
  localparam deficit_t DEFICIT_MIN = {1'b1, {(DEFICIT_W - 1) {1'b0}}};

  // First set bit at or after a start position, rotating
  function automatic logic [TC_W:0] first_from(logic [TC_COUNT-1:0] bits, tc_t start);
    logic [TC_W:0] found;
    found = '0;
    for (int step = TC_COUNT - 1; step >= 0; step--) begin
      tc_t tc;
      tc = start + tc_t'(step);
      if (bits[tc]) found = {1'b1, tc};
    end
    return found;
  endfunction

  function automatic deficit_t saturate(logic signed [DEFICIT_W+1:0] value);
    if (value > (DEFICIT_W + 2)'(DEFICIT_MAX)) return DEFICIT_MAX;
    if (value < (DEFICIT_W + 2)'(DEFICIT_MIN)) return DEFICIT_MIN;
    return deficit_t'(value);
  endfunction

  // Output register
  logic out_valid_r;
  logic out_cnp_r;
  qpn_t out_qpn_r;
  logic [NODE_BITS-1:0] out_tag_r;
  logic out_incarnation_r;
  tc_t out_tc_r;
  allow_t out_allowance_r;
  logic taken;
  logic load_free;

  // Nothing is loaded or popped in reset or in the cycle it ends
  logic ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign taken = out_valid_r && (out_cnp_r ? i_cnp_ready : i_gnt_ready);
  assign load_free = ready_r && (!out_valid_r || taken);

  // Deficits with their sign flags for this cycle's decision
  deficit_t [TC_COUNT-1:0] deficit_r;
  logic [TC_COUNT-1:0] positive_r;
  logic [TC_COUNT-1:0] positive_after_round_r;
  tc_t turn_r;

  // Eligible classes and the decision
  logic [TC_COUNT-1:0] eligible;
  logic [TC_COUNT-1:0] dead;
  logic [TC_W:0] dead_pick;
  logic [TC_W:0] credit_pick;
  logic [TC_W:0] round_pick;
  logic send_cnp;
  logic round;
  logic grant;
  tc_t grant_tc;

  assign eligible = i_head_valid & ~i_xoff & ~i_head_dead;
  assign dead = i_head_valid & i_head_dead;
  assign dead_pick = first_from(dead, '0);
  assign credit_pick = first_from(eligible & positive_r, turn_r);
  assign round_pick = first_from(eligible & positive_after_round_r, turn_r);

  assign send_cnp = load_free && i_cnp_req_valid && !i_xoff[i_cfg.cnp_tc];
  assign round = load_free && !send_cnp && (eligible != '0) && !credit_pick[TC_W];
  assign grant = load_free && !send_cnp && (credit_pick[TC_W] || round_pick[TC_W]);
  assign grant_tc = credit_pick[TC_W] ? credit_pick[TC_W-1:0] : round_pick[TC_W-1:0];

  assign o_cnp_req_ready = send_cnp;
  assign o_grant_pop = grant;
  assign o_grant_tc = grant_tc;

  // Discard: any class, paused or not
  assign o_discard_pop = ready_r && dead_pick[TC_W] && i_discard_ready;
  assign o_discard_tc = dead_pick[TC_W-1:0];
  assign o_tomb_clr_valid = o_discard_pop;
  assign o_tomb_clr_qpn = i_head_qpn[o_discard_tc];
  assign o_tomb_clr_incarnation = i_head_incarnation[o_discard_tc];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_cnp_r <= 1'b0;
      turn_r <= '0;
    end else begin
      if (send_cnp || grant) begin
        out_valid_r <= 1'b1;
        out_cnp_r   <= send_cnp;
      end else if (taken) begin
        out_valid_r <= 1'b0;
      end
      if (grant) begin
        turn_r <= grant_tc;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_cnp) begin
      out_qpn_r <= i_cnp_req_qpn;
    end else if (grant) begin
      out_qpn_r <= i_head_qpn[grant_tc];
      out_tag_r <= i_head_tag[grant_tc];
      out_incarnation_r <= i_head_incarnation[grant_tc];
      out_tc_r <= grant_tc;
      out_allowance_r <= i_head_allowance[grant_tc];
    end
  end

  // Deficit update: quantum on a round, allowance at grant, correction at completion. The
  // flags for the next decision come from parallel sums of the same terms, so no add waits
  // on another.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r <= '0;
      positive_r <= '0;
      positive_after_round_r <= '1;
    end else begin
      for (int tc = 0; tc < TC_COUNT; tc++) begin
        logic signed [DEFICIT_W+1:0] earned;
        logic signed [DEFICIT_W+1:0] charged;
        logic signed [DEFICIT_W+1:0] corrected;
        logic signed [DEFICIT_W+1:0] quantum;
        logic signed [DEFICIT_W+1:0] sum;
        logic signed [DEFICIT_W+1:0] sum_after_round;
        quantum = (DEFICIT_W + 2)'({1'b0, i_cfg.quantum[tc]});
        earned = (round && eligible[tc]) ? quantum : '0;
        charged = (grant && (grant_tc == tc_t'(tc))) ?
            (DEFICIT_W + 2)'({1'b0, i_head_allowance[tc]}) : '0;
        corrected = (i_corr_valid && (i_corr_tc == tc_t'(tc))) ?
            (DEFICIT_W + 2)'(i_corr_delta) : '0;
        sum = (DEFICIT_W + 2)'(deficit_r[tc]) + earned - charged + corrected;
        sum_after_round = (DEFICIT_W + 2)'(deficit_r[tc]) + earned - charged + corrected + quantum;
        if (!i_class_backlog[tc]) begin
          // An empty class holds no credit
          deficit_r[tc] <= '0;
          positive_r[tc] <= 1'b0;
          positive_after_round_r[tc] <= (i_cfg.quantum[tc] != '0);
        end else begin
          deficit_r[tc] <= saturate(sum);
          positive_r[tc] <= (sum > 0);
          positive_after_round_r[tc] <= (sum_after_round > 0);
        end
      end
    end
  end

  // Ports
  assign o_gnt_valid = out_valid_r && !out_cnp_r;
  assign o_gnt_qpn = out_qpn_r;
  assign o_gnt_tag = out_tag_r;
  assign o_gnt_incarnation = out_incarnation_r;
  assign o_gnt_tc = out_tc_r;
  assign o_gnt_allowance = out_allowance_r;
  assign o_cnp_valid = out_valid_r && out_cnp_r;
  assign o_cnp_qpn = out_qpn_r;
  assign o_cnt_grant = o_gnt_valid && i_gnt_ready;
  assign o_cnt_cnp_sent = o_cnp_valid && i_cnp_ready;

  logic unused;
  assign unused = ^i_cfg;

`ifndef SYNTHESIS
  // Valid and payload hold until taken
  a_gnt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gnt_valid && !i_gnt_ready |=> o_gnt_valid && $stable(
      {o_gnt_qpn, o_gnt_tag, o_gnt_incarnation, o_gnt_tc, o_gnt_allowance}
  ));

  a_cnp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cnp_valid && !i_cnp_ready |=> o_cnp_valid && $stable(
      o_cnp_qpn
  ));

  a_one_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_gnt_valid && o_cnp_valid));

  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_pop |-> i_head_valid[o_grant_tc] && !i_xoff[o_grant_tc] && !i_head_dead[o_grant_tc]);

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_gnt_ready, i_cnp_ready, i_cnp_req_valid, i_head_valid, i_corr_valid}
  ));
`endif

endmodule
