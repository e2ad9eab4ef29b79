// Chain link of gv_rp_cut. It gives a chained cut its pre-cut rc and alpha from the cut it
// follows, whose context afterwards is rt = P, rc = C = max(RMIN, P - drop) with the stage counts
// at zero, so k timer firings give rc = floor((C + S) / 2^k) with S = sum of rt_i * 2^(i-1), where
// rt_i depends on P alone. We form X = P + S beside the predecessor's multiply, take
// (X - drop) >> k or (RMIN + S) >> k in its cut stage, and decay the alpha up to two steps a cycle.
module gv_cut_link
  import gv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Predecessor's multiply stage
    input rate_t    i_rate,
    input alpha_t   i_alpha,
    input firings_t i_firings,

    // Predecessor's cut stage
    input rate_t i_drop,
    input rate_t i_headroom,

    // Follower's operand, loaded the cycle before its multiply stage
    input  logic                    i_load,
    input  distance_t               i_distance,
    output rate_t                   o_rc,
    output alpha_t                  o_alpha,
    output logic      [ALPHA_W+1:0] o_triple
);

  localparam int SUM_W = RATE_W + CHAIN_FIRINGS_MAX;
  localparam int STEP_W = RATE_W + 3;
  localparam int TRIPLE_W = ALPHA_W + 2;
  localparam int FIRST_STAGE = 2;
  localparam int LAST_STAGE = CHAIN_DISTANCE_MAX;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [TRIPLE_W-1:0] triple_t;

  typedef logic [ALPHA_W:0] shift_t;

  typedef struct packed {
    rate_t    rc;
    alpha_t   alpha;
    triple_t  triple;
    firings_t left;
  } link_t;

  // Sklansky prefix adder, because a ripple carry over these widths would not fit the cycle.
  // Narrower operands leave the upper bits constant, and synthesis drops them.
  function automatic sum_t add_fast(sum_t left, sum_t right, logic carry_in);
    sum_t generate_bits;
    sum_t propagate_bits;
    sum_t group_generate;
    sum_t group_propagate;
    generate_bits   = left & right;
    propagate_bits  = left ^ right;
    group_generate  = {generate_bits[SUM_W-1:1], generate_bits[0] | (propagate_bits[0] & carry_in)};
    group_propagate = propagate_bits;
    for (int level = 0; (1 << level) < SUM_W; level++) begin
      for (int index = SUM_W - 1; index >= 0; index--) begin
        if (((index >> level) & 1) == 1) begin
          group_generate[index] = group_generate[index] |
              (group_propagate[index] & group_generate[((index>>level)<<level)-1]);
          group_propagate[index] = group_propagate[index] &
              group_propagate[((index>>level)<<level)-1];
        end
      end
    end
    return propagate_bits ^ {group_generate[SUM_W-2:0], carry_in};
  endfunction

  // Carry-save step of three rows into two
  function automatic sum_t [1:0] compress(sum_t first, sum_t second, sum_t third);
    sum_t [1:0] words;
    logic [SUM_W-2:0] majority;
    majority = (first[SUM_W-2:0] & second[SUM_W-2:0]) | (first[SUM_W-2:0] & third[SUM_W-2:0])
        | (second[SUM_W-2:0] & third[SUM_W-2:0]);
    words[0] = first ^ second ^ third;
    words[1] = {majority, 1'b0};
    return words;
  endfunction

  // left >= right, the carry out of left - right from a tree of carry groups
  function automatic logic rate_at_least(rate_t left, rate_t right);
    logic [31:0] group_generate;
    logic [31:0] group_propagate;
    group_generate = '0;
    group_propagate = '1;
    group_generate[RATE_W-1:0] = left & ~right;
    group_propagate[RATE_W-1:0] = left | ~right;
    for (int span = 1; span < 32; span = span * 2) begin
      for (int index = 0; index < 32; index = index + 2 * span) begin
        group_generate[index+2*span-1] = group_generate[index+2*span-1]
            | (group_propagate[index+2*span-1] & group_generate[index+span-1]);
        group_propagate[index+2*span-1] = group_propagate[index+2*span-1]
            & group_propagate[index+span-1];
      end
    end
    return group_generate[31] | group_propagate[31];
  endfunction

  // alpha >> J with J one-hot, so the static shift costs an AND-OR level and not a mux tree
  function automatic alpha_t shift_by(alpha_t alpha, shift_t gain);
    alpha_t shifted;
    shifted = '0;
    for (int amount = 0; amount <= ALPHA_W; amount++) begin
      if (gain[amount]) shifted = shifted | (alpha >> amount);
    end
    return shifted;
  endfunction

  // One decay step alpha - ceil(alpha / 2^J), taken as alpha - (alpha >> J) - (any bit shifted
  // out), on alpha alone
  function automatic alpha_t decay_alpha(alpha_t alpha, shift_t gain, alpha_t mask);
    return alpha_t'(add_fast(sum_t'(alpha), sum_t'({~shift_by(alpha, gain)}), !(|(alpha & mask))));
  endfunction

  // The same step on alpha and on three times alpha, so that the triple needs no add of its own
  function automatic link_t decay(link_t link, shift_t gain, alpha_t mask);
    link_t result;
    triple_t kept;
    triple_t correction;
    logic shifted_out;
    sum_t [1:0] words;
    sum_t [1:0] rows;
    result = link;
    kept = {2'b00, shift_by(link.alpha, gain)};
    shifted_out = |(link.alpha & mask);
    result.alpha = alpha_t'(add_fast(sum_t'(link.alpha), sum_t'({~alpha_t'(kept)}), !shifted_out));
    // 3a - 3s - 3b as 3a + ~s + ~2s + (2 - 3b), since each ~ stands for a negation less one
    words = compress(sum_t'(link.triple), sum_t'({~kept}), sum_t'({~triple_t'(kept << 1)}));
    correction = shifted_out ? '1 : triple_t'(2);
    rows = compress(words[0], words[1], sum_t'(correction));
    result.triple = triple_t'(add_fast(rows[0], rows[1], 1'b0));
    result.left = (link.left != '0) ? link.left - 1'b1 : '0;
    return result;
  endfunction

  function automatic link_t decay_up_to(link_t link, shift_t gain, alpha_t mask);
    return (link.left != '0) ? decay(link, gain, mask) : link;
  endfunction

  // Static configuration, one cycle behind i_cfg: the steps RATE_AI * max(0, i - STAGE_F)
  // for firings 1 to 8 and RMAX less each, and a copy of the gain for every link stage
  rate_t rate_ai_r;
  tstage_t stage_f_r;
  step_t [CHAIN_FIRINGS_MAX:0] multiple;
  step_t [CHAIN_FIRINGS_MAX:1] step_r;
  logic [CHAIN_FIRINGS_MAX:1] step_over_r;
  rate_t [CHAIN_FIRINGS_MAX:1] step_limit_r;
  rate_t rate_min_r;
  rate_t rate_max_r;
  shift_t gain_r;
  alpha_t mask_r;
  shift_t [LAST_STAGE-1:FIRST_STAGE] stage_gain_r;
  alpha_t [LAST_STAGE-1:FIRST_STAGE] stage_mask_r;

  always_comb begin
    step_t single;
    single = step_t'(rate_ai_r);
    multiple[0] = '0;
    multiple[1] = single;
    multiple[2] = single << 1;
    multiple[3] = single + (single << 1);
    multiple[4] = single << 2;
    multiple[5] = single + (single << 2);
    multiple[6] = (single << 1) + (single << 2);
    multiple[7] = (single << 3) - single;
    multiple[8] = single << 3;
  end

  always_ff @(posedge i_clk) begin
    rate_ai_r <= i_cfg.rate_ai;
    stage_f_r <= i_cfg.stage_f;
    for (int firing = 1; firing <= CHAIN_FIRINGS_MAX; firing++) begin
      if (stage_f_r >= tstage_t'(firing)) step_r[firing] <= '0;
      else step_r[firing] <= multiple[firing-int'(stage_f_r)];
      step_over_r[firing]  <= (step_r[firing] > step_t'(rate_max_r));
      step_limit_r[firing] <= rate_max_r - rate_t'(step_r[firing]);
    end
    rate_min_r <= i_cfg.rate_min;
    rate_max_r <= i_cfg.rate_max;
    gain_r <= shift_t'(1) << i_cfg.alpha_gain;
    mask_r <= alpha_t'((ALPHA_W + 1)'(1) << i_cfg.alpha_gain) - 1'b1;
    for (int stage = FIRST_STAGE; stage < LAST_STAGE; stage++) begin
      stage_gain_r[stage] <= shift_t'(1) << i_cfg.alpha_gain;
      stage_mask_r[stage] <= alpha_t'((ALPHA_W + 1)'(1) << i_cfg.alpha_gain) - 1'b1;
    end
  end

  // Multiply stage: P * 2^k and (rt_i - P) * 2^(i-1) for the k firings, kept in carry-save form
  rate_t to_max;
  sum_t [CHAIN_FIRINGS_MAX:0] rows;
  sum_t [5:0] level_one;
  sum_t [3:0] level_two;
  sum_t [2:0] level_three;
  sum_t [1:0] level_four;

  always_comb begin
    to_max  = rate_t'(add_fast(sum_t'(rate_max_r), sum_t'({~i_rate}), 1'b1));
    rows[0] = sum_t'(i_rate) << i_firings;
    for (int firing = 1; firing <= CHAIN_FIRINGS_MAX; firing++) begin
      rate_t raise;
      raise = (step_over_r[firing] || !rate_at_least(step_limit_r[firing], i_rate)) ? to_max :
          rate_t'(step_r[firing]);
      rows[firing] = (i_firings >= firings_t'(firing)) ? (sum_t'(raise) << (firing - 1)) : '0;
    end
    level_one[1:0] = compress(rows[0], rows[1], rows[2]);
    level_one[3:2] = compress(rows[3], rows[4], rows[5]);
    level_one[5:4] = compress(rows[6], rows[7], rows[8]);
    level_two[1:0] = compress(level_one[0], level_one[1], level_one[2]);
    level_two[3:2] = compress(level_one[3], level_one[4], level_one[5]);
    level_three[1:0] = compress(level_two[0], level_two[1], level_two[2]);
    level_three[2] = level_two[3];
    level_four = compress(level_three[0], level_three[1], level_three[2]);
  end

  // The predecessor's new alpha_cut min(1023, a + ((1024 - a) >> J)), as its cut stage will form
  // it, and the first decay step of the follower already here
  sum_t   updated_sum;
  alpha_t updated;
  alpha_t first_decay;

  // (1024 - a) >> J is (~a >> J), plus one when no bit of a is shifted out
  always_comb begin
    updated_sum =
        add_fast(sum_t'(i_alpha), sum_t'(shift_by(~i_alpha, gain_r)), !(|(i_alpha & mask_r)));
    updated = updated_sum[ALPHA_W] ? alpha_t'(ALPHA_MAX) : alpha_t'(updated_sum);
    first_decay = (i_firings != '0) ? decay_alpha(updated, gain_r, mask_r) : updated;
  end

  sum_t [1:0] x_r;
  rate_t rate_r;
  firings_t firings_r;
  firings_t left_r;
  alpha_t first_decay_r;

  always_ff @(posedge i_clk) begin
    x_r <= level_four;
    rate_r <= i_rate;
    firings_r <= i_firings;
    left_r <= (i_firings != '0) ? i_firings - 1'b1 : '0;
    first_decay_r <= first_decay;
  end

  // Cut stage: (X - drop) >> k, or (X - P + RMIN) >> k when the predecessor's cut was clamped
  logic clamp;
  sum_t [1:0] less_drop_rows;
  sum_t [1:0] floor_rows;
  sum_t [1:0] floor_words;
  sum_t less_drop;
  sum_t floor_sum;
  rate_t picked;
  link_t start;
  link_t [LAST_STAGE:FIRST_STAGE] link_nxt;
  link_t [LAST_STAGE-1:FIRST_STAGE] link_r;

  always_comb begin
    clamp = !rate_at_least(i_headroom, i_drop);
    less_drop_rows = compress(x_r[0], x_r[1], ~sum_t'(i_drop));
    less_drop = add_fast(less_drop_rows[0], less_drop_rows[1], 1'b1);
    floor_words = compress(x_r[0], x_r[1], sum_t'(rate_min_r));
    floor_rows = compress(floor_words[0], floor_words[1], ~sum_t'(rate_r));
    floor_sum = add_fast(floor_rows[0], floor_rows[1], 1'b1);
    picked = clamp ? rate_t'(floor_sum >> firings_r) : rate_t'(less_drop >> firings_r);
    start = '{
        rc: picked,
        alpha: first_decay_r,
        triple: triple_t'(add_fast(sum_t'(first_decay_r), sum_t'(first_decay_r) << 1, 1'b0)),
        left: left_r
    };
    link_nxt[FIRST_STAGE] = decay_up_to(start, gain_r, mask_r);
    for (int stage = FIRST_STAGE + 1; stage < LAST_STAGE; stage++) begin
      link_nxt[stage] = decay_up_to(
        decay_up_to(
          link_r[stage-1], stage_gain_r[stage-1], stage_mask_r[stage-1]
        ),
        stage_gain_r[stage-1],
        stage_mask_r[stage-1]
      );
    end
    // Eight steps are done by the last stage
    link_nxt[LAST_STAGE] = link_r[LAST_STAGE-1];
  end

  always_ff @(posedge i_clk) begin
    link_r <= link_nxt[LAST_STAGE-1:FIRST_STAGE];
  end

  // Operand of the follower
  link_t operand;
  link_t operand_r;

  always_comb begin
    operand = link_nxt[FIRST_STAGE];
    for (int stage = FIRST_STAGE + 1; stage <= LAST_STAGE; stage++) begin
      if (i_distance == distance_t'(stage)) operand = link_nxt[stage];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) operand_r <= operand;
  end

  assign o_rc = operand_r.rc;
  assign o_alpha = operand_r.alpha;
  assign o_triple = operand_r.triple;

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_rst_n, operand_r.left};

`ifndef SYNTHESIS
  // Full-width reference: the k firings and decays one at a time on the predecessor's result
  link_t reference_nxt;
  link_t [LAST_STAGE-1:FIRST_STAGE] reference_r;
  link_t reference_operand;
  alpha_t alpha_in_r;

  always_ff @(posedge i_clk) alpha_in_r <= i_alpha;

  always_comb begin
    rp_ctx_t context_ref;
    alpha_t  alpha_ref;
    context_ref = '0;
    context_ref.rt = rate_r;
    context_ref.rc = (i_drop > i_headroom) ? i_cfg.rate_min : rate_r - i_drop;
    alpha_ref = alpha_cut_update(alpha_in_r, i_cfg.alpha_gain);
    for (int firing = 1; firing <= CHAIN_FIRINGS_MAX; firing++) begin
      if (firing <= int'(firings_r)) begin
        context_ref.t_stage = tstage_t'(firing);
        context_ref = recovery_apply(context_ref, i_cfg.stage_f, i_cfg.rate_ai, i_cfg.rate_hai,
                                     i_cfg.rate_max);
        alpha_ref = alpha_decay_step(alpha_ref, i_cfg.alpha_gain);
      end
    end
    reference_nxt = '{rc: context_ref.rc, alpha: alpha_ref, triple: 3 * alpha_ref, left: '0};
    reference_operand = reference_nxt;
    for (int stage = FIRST_STAGE + 1; stage <= LAST_STAGE; stage++) begin
      if (i_distance == distance_t'(stage)) reference_operand = reference_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    reference_r <= {reference_r[LAST_STAGE-2:FIRST_STAGE], reference_nxt};
  end

  a_distance_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> (i_distance >= distance_t'(FIRST_STAGE)) && (i_distance <= distance_t'(LAST_STAGE)));

  a_link_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> operand == reference_operand)
  else
    $error(
        "chain link gives rc %0d alpha %0d triple %0d, firings one at a time give %0d %0d",
        operand.rc,
        operand.alpha,
        operand.triple,
        reference_operand.rc,
        reference_operand.alpha
    );

  a_link_firings :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_firings <= firings_t'(CHAIN_FIRINGS_MAX));
`endif

endmodule
