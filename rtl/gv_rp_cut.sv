// Lane F reaction-point plug-in: catch-up, current alpha, and the cut on a CNP.
// Every op is caught up to its stamp by gv_catchup while gv_alpha_decay looks up
// decay^t_stage(alpha_cut) for the new t_stage. A CUT then sets rt = rc,
// rc = max(RMIN, rc - (rc*alpha >> 11)) and the new alpha_cut, and restarts the
// stage counts at the stamp. A chained cut follows a cut of its QP by one to seven
// cycles with at most eight firings between their stamps (one cycle only across
// at most one firing), and multiplies the rc and alpha that gv_cut_link derives
// from that cut instead of its own caught-up context, so its i_rp is not used.
module gv_rp_cut
  import gv_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_valid,
    input rp_op_e              i_op,
    input logic                i_chain,
    input distance_t           i_chain_distance,
    input firings_t            i_chain_firings,

    // Mark for a follower seven cycles behind the op in the multiply stage, valid in that cycle,
    // because the follower itself enters a cycle too late to mark the op. Both default to zero
    // for a cut path that never chains at seven cycles.
    input logic     i_late_mark    = 1'b0,
    input firings_t i_late_firings = '0,

    input rp_ctx_t             i_rp,
    input tick_t               i_now,
    input logic    [TAG_W-1:0] i_tag,
    input cfg_t                i_cfg,

    output logic                o_valid,
    output rp_ctx_t             o_rp,
    output alpha_t              o_alpha,
    output logic    [TAG_W-1:0] o_tag,

    output logic o_busy,
    input  logic i_rebuild
);

  localparam int CUT_SHIFT = ALPHA_W + 1;
  localparam int ROW_COPIES = 4;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    rp_op_e op;
    logic chain;
  } ride_t;

  // Catch-up to the stamp. The alpha tables keep the stored alpha_cut beside the catch-up, which
  // never changes it, so the catch-up does not carry it.
  ride_t ride;
  logic caught_valid;
  rp_ctx_t caught_rp;
  ride_t caught_ride;
  tstage_t stage_new;

  assign ride = '{tag: i_tag, op: i_op, chain: i_chain};

  gv_catchup #(
      .TAG_W      ($bits(ride_t)),
      .CARRY_ALPHA(1'b0)
  ) u_catchup (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_rp         (i_rp),
      .i_now        (i_now),
      .i_tag        (ride),
      .i_cfg        (i_cfg),
      .i_restart    (i_op == RP_OP_CUT),
      .o_valid      (caught_valid),
      .o_rp         (caught_rp),
      .o_tag        (caught_ride),
      .o_stage_early(stage_new)
  );

  // Current alpha, ready with the caught-up context. The tables take the new
  // t_stage four cycles before catch-up ends, as soon as gv_catchup knows k.
  alpha_t alpha;
  alpha_t [ROW_COPIES-1:0] alpha_rows;
  alpha_t alpha_stored;

  gv_alpha_decay #(
      .ROW_COPIES(ROW_COPIES)
  ) u_alpha (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rebuild(i_rebuild),
      .i_gain   (i_cfg.alpha_gain),
      .o_busy   (o_busy),
      .i_valid  (i_valid),
      .i_alpha  (i_rp.alpha_cut),
      .i_stage  (stage_new),
      .o_alpha  (alpha),
      .o_alpha_rows(alpha_rows),
      .o_alpha_cut(alpha_stored)
  );

  // Chain bookkeeping. A follower marks the op that entered i_chain_distance
  // cycles before it, so its firing count reaches the link when that op enters
  // the multiply stage. The follower's own distance selects its operand a cycle
  // before its multiply stage.
  localparam int MARK_FIRST = 2;
  localparam int MARK_LAST = CATCHUP_LAT;
  localparam int PICK_AT = CATCHUP_LAT - 1;
  localparam int LATE_DISTANCE = CATCHUP_LAT + 1;

  logic [MARK_LAST:MARK_FIRST] mark_valid_r;
  firings_t [MARK_LAST:MARK_FIRST] mark_firings_r;
  logic [PICK_AT:1] follow_valid_r;
  distance_t [PICK_AT:1] follow_distance_r;
  logic link_valid;
  firings_t link_firings;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= '0;
      follow_valid_r <= '0;
    end else begin
      for (int stage = MARK_FIRST; stage <= MARK_LAST; stage++) begin
        if (i_valid && i_chain && (i_chain_distance == distance_t'(stage - 1))) begin
          mark_valid_r[stage] <= 1'b1;
        end else if (stage == MARK_FIRST) begin
          mark_valid_r[stage] <= 1'b0;
        end else begin
          mark_valid_r[stage] <= mark_valid_r[stage-1];
        end
      end
      follow_valid_r <= {follow_valid_r[PICK_AT-1:1], i_valid && i_chain};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int stage = MARK_FIRST; stage <= MARK_LAST; stage++) begin
      if (i_valid && i_chain && (i_chain_distance == distance_t'(stage - 1))) begin
        mark_firings_r[stage] <= i_chain_firings;
      end else if (stage > MARK_FIRST) begin
        mark_firings_r[stage] <= mark_firings_r[stage-1];
      end
    end
    follow_distance_r <= {follow_distance_r[PICK_AT-1:1], i_chain_distance};
  end

  // A follower six cycles behind marks the op in the multiply stage directly, and one seven
  // cycles behind comes with the late mark
  logic mark_direct;

  assign mark_direct = i_valid && i_chain && (i_chain_distance == distance_t'(MARK_LAST));

  always_comb begin
    link_valid = 1'b0;
    link_firings = '0;
    if (i_late_mark) begin
      link_valid = 1'b1;
      link_firings = i_late_firings;
    end
    if (mark_valid_r[MARK_LAST]) begin
      link_valid = 1'b1;
      link_firings = mark_firings_r[MARK_LAST];
    end
    if (mark_direct) begin
      link_valid = 1'b1;
      link_firings = i_chain_firings;
    end
  end

  // Multiply stage. The link selects the operands, the caught-up ones or those it formed for
  // a chained cut.
  rate_t rate_in;
  alpha_t alpha_in;

  logic mul_valid_r;
  rp_ctx_t mul_rp_r;
  ride_t mul_ride_r;
  alpha_t mul_alpha_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= 1'b0;
    end else begin
      mul_valid_r <= caught_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_rp_r <= caught_rp;
    mul_rp_r.rc <= rate_in;
    mul_rp_r.alpha_cut <= alpha_stored;
    mul_ride_r <= caught_ride;
    mul_alpha_r <= alpha_in;
  end

  // Cut stage. The link forms the cut and its clamp in the multiply stage, so that only one
  // select is left before the output.
  rate_t   rc_cut;
  alpha_t  alpha_cut;
  rp_ctx_t result;

  // A cut's t_ref is already its stamp, set by the catch-up
  always_comb begin
    result = mul_rp_r;
    if (mul_ride_r.op == RP_OP_CUT) begin
      result.rt = mul_rp_r.rc;
      result.rc = rc_cut;
      result.alpha_cut = alpha_cut;
      result.t_stage = '0;
      result.b_stage = '0;
      result.byte_count = '0;
    end
  end

  gv_cut_link #(
      .ROW_COPIES(ROW_COPIES)
  ) u_link (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_rate     (caught_rp.rc),
      .i_alpha    (alpha),
      .i_alpha_rows(alpha_rows),
      .i_firings  (link_firings),
      .o_rate     (rate_in),
      .o_alpha    (alpha_in),
      .o_cut_rc   (rc_cut),
      .o_alpha_cut(alpha_cut),
      .i_load     (follow_valid_r[PICK_AT]),
      .i_distance (follow_distance_r[PICK_AT])
  );

  // The cut result leaves unregistered. The array's write register is the
  // next flop, and a second one here would cost a cycle of CNP latency.
  assign o_valid = mul_valid_r;
  assign o_rp = result;
  assign o_alpha = mul_alpha_r;
  assign o_tag = mul_ride_r.tag;

  logic unused_chain;
  assign unused_chain = mul_ride_r.chain;

  if (CUT_PATH_LAT != CATCHUP_LAT + 1) begin : g_latency_check
    $error("gv_rp_cut adds one stage to catch-up");
  end

  if (CHAIN_DISTANCE_MAX != LATE_DISTANCE) begin : g_distance_check
    $error("the late mark covers the one distance past the multiply stage");
  end

`ifndef SYNTHESIS
  logic [CUT_PATH_LAT:0] settled_r;
  logic [CUT_PATH_LAT-1:0] order_in_r;
  logic order_in;
  logic order_operand;

  // A chained cut's i_rp can be anything, and its operand stands in for it
  assign order_in = !i_chain && (i_cfg.rate_min <= i_rp.rc) && (i_rp.rc <= i_rp.rt) &&
      (i_rp.rt <= i_cfg.rate_max);
  assign order_operand = mul_ride_r.chain && (i_cfg.rate_min <= mul_rp_r.rc) &&
      (mul_rp_r.rc <= i_cfg.rate_max);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) settled_r <= '0;
    else settled_r <= {settled_r[CUT_PATH_LAT-1:0], 1'b1};
    order_in_r <= {order_in_r[CUT_PATH_LAT-2:0], order_in};
  end

  // The Booth rows against the plain product
  logic [RATE_W+ALPHA_W-1:0] exact_drop;
  rate_t exact_rc_r;
  alpha_t exact_alpha_cut_r;

  assign exact_drop = ((RATE_W + ALPHA_W)'(rate_in) * (RATE_W + ALPHA_W)'(alpha_in)) >> CUT_SHIFT;

  always_ff @(posedge i_clk) begin
    exact_rc_r <= (int'(rate_in) - int'(exact_drop) < int'(i_cfg.rate_min)) ? i_cfg.rate_min :
        rate_in - rate_t'(exact_drop);
    exact_alpha_cut_r <= alpha_cut_update(alpha_in, i_cfg.alpha_gain);
  end

  a_cut_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mul_valid_r |-> (rc_cut == exact_rc_r) && (alpha_cut == exact_alpha_cut_r));

  // A chained cut multiplies the operand loaded for it, and its link started
  // from a cut in the multiply stage
  logic operand_loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) operand_loaded_r <= 1'b0;
    else operand_loaded_r <= follow_valid_r[PICK_AT];
  end

  a_chain_operand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      caught_valid |-> (caught_ride.chain == operand_loaded_r)
      && (!caught_ride.chain || (caught_ride.op == RP_OP_CUT)));

  a_link_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_valid |-> caught_valid && (caught_ride.op == RP_OP_CUT));

  // The late mark comes only for an op no nearer follower has marked, and a follower seven
  // cycles behind only after a late mark with its own firing count
  logic late_mark_r;
  firings_t late_firings_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) late_mark_r <= 1'b0;
    else late_mark_r <= i_late_mark;
    late_firings_r <= i_late_firings;
  end

  a_late_mark_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_late_mark |-> !mark_valid_r[MARK_LAST] && (!mark_direct || (i_chain_firings == i_late_firings)));

  a_late_follower :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_chain && (i_chain_distance == distance_t'(LATE_DISTANCE)) |->
      late_mark_r && (i_chain_firings == late_firings_r));

  a_chain_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_chain |-> (i_op == RP_OP_CUT)
      && (i_chain_distance >= chain_distance_min(i_chain_firings))
      && (i_chain_firings <= firings_t'(CHAIN_FIRINGS_MAX)));

  a_no_issue_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !o_busy);

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   settled_r[CUT_PATH_LAT] |-> (o_valid == $past(
      i_valid, CUT_PATH_LAT
  )));

  // RMIN <= rc <= rt <= RMAX after a cut or catch-up when it held before
  a_rate_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && (order_in_r[CUT_PATH_LAT-1] || order_operand) |->
                   (i_cfg.rate_min <= o_rp.rc) && (o_rp.rc <= o_rp.rt) &&
                   (o_rp.rt <= i_cfg.rate_max));

  // Both copies of the stage count agree
  a_stage_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   caught_valid |-> (caught_rp.t_stage == $past(
      stage_new, CATCHUP_LAT - 2
  )));
`endif

endmodule
