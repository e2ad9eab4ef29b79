// Cut product and chain link of gv_rp_cut. The multiply stage forms 2048 P + 2047 - P a from
// Booth rows, which gives the cut max(RMIN, P - (P a >> 11)) and, with one more row for the first
// firing's target, the operand of a follower one cycle behind. A follower two to seven cycles
// behind gets rc = floor((C + S) / 2^k), with S = sum of rt_i * 2^(i-1) formed beside the multiply,
// and its alpha decay^k(upd(alpha)) at up to two decay steps a cycle.
module gv_cut_link
  import gv_pkg::*;
#(
    parameter int ROW_COPIES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Multiply stage: the caught-up operands in, the operands multiplied out
    input  rate_t    i_rate,
    input  alpha_t   i_alpha,
    input  alpha_t   [ROW_COPIES-1:0] i_alpha_rows,
    input  firings_t i_firings,
    output rate_t    o_rate,
    output alpha_t   o_alpha,

    // Cut stage
    output rate_t  o_cut_rc,
    output alpha_t o_alpha_cut,

    // Follower's operand, loaded the cycle before its multiply stage
    input logic      i_load,
    input distance_t i_distance
);

  localparam int CUT_SHIFT = ALPHA_W + 1;
  localparam int SUM_W = RATE_W + CUT_SHIFT + 2;
  localparam int STEP_W = RATE_W + 3;
  localparam int DIGITS = ALPHA_W / 2;
  localparam int ROWS = DIGITS + 1;
  localparam int FIELD_W = RATE_W + 1;
  localparam int FIRST_STAGE = 2;
  localparam int LAST_STAGE = CHAIN_DISTANCE_MAX;
  localparam int DECAY_LAST = FIRST_STAGE + (CHAIN_FIRINGS_MAX - 1) / 2;
  localparam int WORD_SELECTS = 4;
  localparam int SELECT_COPIES = WORD_SELECTS + 5;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [FIELD_W-1:0] field_t;

  typedef logic [ALPHA_W:0] shift_t;

  typedef struct packed {
    rate_t    rc;
    alpha_t   alpha;
    firings_t left;
  } link_t;

  typedef struct packed {
    logic [DIGITS-1:0] one;
    logic [DIGITS-1:0] two;
    logic [DIGITS-1:0] negative;
    logic              top;
  } digits_t;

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

  function automatic link_t decay_up_to(link_t link, shift_t gain, alpha_t mask);
    link_t result;
    result = link;
    if (link.left != '0) begin
      result.alpha = decay_alpha(link.alpha, gain, mask);
      result.left  = link.left - 1'b1;
    end
    return result;
  endfunction

  // Radix-4 Booth digits of a with their sign turned, so that the rows below add up to -P a.
  // The top digit of a is 0 or 1 and is kept as the bit a[9].
  function automatic digits_t turned_digits(alpha_t alpha);
    digits_t digits;
    logic [ALPHA_W+1:0] bits;
    bits = {1'b0, alpha, 1'b0};
    for (int digit = 0; digit < DIGITS; digit++) begin
      logic low;
      logic middle;
      logic high;
      low = bits[2*digit];
      middle = bits[2*digit+1];
      high = bits[2*digit+2];
      digits.one[digit] = middle ^ low;
      digits.two[digit] = (high & !middle & !low) | (!high & middle & low);
      digits.negative[digit] = !high & (middle | low);
    end
    digits.top = alpha[ALPHA_W-1];
    return digits;
  endfunction

  // 2048 P - P a in six rows of 0, +-P or +-2P. A negative row is inverted and its missing one
  // sits in the low bits of the next row. The top digit merges with 2048 P into (2 - a[9]) P.
  // The sign extensions are folded into constant bits above the rows, and the two top bits of
  // the first row cancel the 2^31 they leave.
  function automatic sum_t [ROWS-1:0] cut_rows(rate_t rate, digits_t digits);
    sum_t [ROWS-1:0] rows;
    field_t magnitude;
    field_t field;
    logic negative;
    for (int digit = 0; digit < DIGITS; digit++) begin
      negative = digits.negative[digit];
      magnitude = digits.one[digit] ? field_t'(rate) :
          (digits.two[digit] ? field_t'(rate) << 1 : '0);
      field = magnitude ^ {FIELD_W{negative}};
      if (digit == 0) begin
        rows[digit] = {2'b11, (SUM_W - FIELD_W - 5)'(0), !negative, {2{negative}}, field};
      end else begin
        rows[digit] = (sum_t'({2'b01, !negative, field}) << (2 * digit))
            | (sum_t'(digits.negative[digit-1]) << (2 * digit - 2));
      end
    end
    magnitude = digits.top ? field_t'(rate) : field_t'(rate) << 1;
    rows[DIGITS] = (sum_t'(magnitude) << (2 * DIGITS))
        | (sum_t'(digits.negative[DIGITS-1]) << (2 * DIGITS - 2));
    return rows;
  endfunction

  // The rows with each slice of columns taken from its own copy of the digits
  function automatic sum_t [ROWS-1:0] sliced_rows(rate_t rate, digits_t [ROW_COPIES-1:0] digits);
    sum_t [ROWS-1:0] rows;
    sum_t [ROWS-1:0] part;
    rows = '0;
    for (int copy = 0; copy < ROW_COPIES; copy++) begin
      part = cut_rows(rate, digits[copy]);
      for (int row = 0; row < ROWS; row++) begin
        for (int index = 0; index < SUM_W; index++) begin
          if (index * ROW_COPIES / SUM_W == copy) rows[row][index] = part[row][index];
        end
      end
    end
    return rows;
  endfunction

  function automatic sum_t [1:0] reduce_rows(sum_t [ROWS-1:0] rows);
    sum_t [1:0] first;
    sum_t [1:0] second;
    sum_t [1:0] third;
    first = compress(rows[0], rows[1], rows[2]);
    second = compress(rows[3], rows[4], rows[5]);
    third = compress(first[0], first[1], second[0]);
    return compress(third[0], third[1], second[1]);
  endfunction

  // Static configuration, a few cycles behind i_cfg: the steps RATE_AI * max(0, i - STAGE_F)
  // for firings 1 to 8 and RMAX less each, the RMIN terms of the one-cycle operand, and a copy
  // of the gain for every decay stage
  rate_t rate_ai_r;
  tstage_t stage_f_r;
  step_t [CHAIN_FIRINGS_MAX:0] multiple;
  step_t [CHAIN_FIRINGS_MAX:1] step_r;
  logic [CHAIN_FIRINGS_MAX:1] step_over_r;
  rate_t [CHAIN_FIRINGS_MAX:1] step_limit_r;
  rate_t rate_min_r;
  rate_t rate_max_r;
  sum_t least_row_r;
  sum_t least_step_r;
  rate_t least_mean_r;
  logic gain_zero_r;
  shift_t gain_r;
  alpha_t mask_r;
  shift_t [DECAY_LAST-1:FIRST_STAGE] stage_gain_r;
  alpha_t [DECAY_LAST-1:FIRST_STAGE] stage_mask_r;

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
    least_row_r <= sum_t'((1 << CUT_SHIFT) - 1) - (sum_t'(rate_min_r) << CUT_SHIFT);
    least_step_r <= sum_t'(rate_min_r) + sum_t'(step_r[1]);
    least_mean_r <= rate_t'((sum_t'(rate_min_r) + sum_t'(rate_max_r)) >> 1);
    gain_zero_r <= (i_cfg.alpha_gain == '0);
    gain_r <= shift_t'(1) << i_cfg.alpha_gain;
    mask_r <= alpha_t'((ALPHA_W + 1)'(1) << i_cfg.alpha_gain) - 1'b1;
    for (int stage = FIRST_STAGE; stage < DECAY_LAST; stage++) begin
      stage_gain_r[stage] <= shift_t'(1) << i_cfg.alpha_gain;
      stage_mask_r[stage] <= alpha_t'((ALPHA_W + 1)'(1) << i_cfg.alpha_gain) - 1'b1;
    end
  end

  // Operand select. A chained cut takes the operand loaded for it in the cycle before. The
  // rows of the cut are formed from both operands, the loaded one from its Booth digits
  // registered beside it, and the select comes after the carry-save reduction, so that the
  // one-cycle loop sees neither a select nor its fanout. Every group of consumers has its own
  // select flop, and the keep attribute stops synthesis from merging the copies.
  link_t operand_r;
  digits_t [ROW_COPIES-1:0] operand_digits_r;
  digits_t [ROW_COPIES-1:0] caught_digits;
  logic [SELECT_COPIES-1:0] chained_r;
  alpha_t alpha_for_update;
  rate_t rate_for_target;
  rate_t rate_in;
  alpha_t alpha_in;

  for (genvar copy = 0; copy < SELECT_COPIES; copy++) begin : g_select
    (* keep *)
    always_ff @(posedge i_clk) begin
      chained_r[copy] <= i_load;
    end
  end

  assign alpha_for_update = chained_r[WORD_SELECTS] ? operand_r.alpha : i_alpha;
  assign rate_for_target[RATE_W/2-1:0] = chained_r[WORD_SELECTS+1] ?
      operand_r.rc[RATE_W/2-1:0] : i_rate[RATE_W/2-1:0];
  assign rate_for_target[RATE_W-1:RATE_W/2] = chained_r[WORD_SELECTS+2] ?
      operand_r.rc[RATE_W-1:RATE_W/2] : i_rate[RATE_W-1:RATE_W/2];
  assign rate_in = chained_r[WORD_SELECTS+3] ? operand_r.rc : i_rate;
  assign alpha_in = chained_r[WORD_SELECTS+4] ? operand_r.alpha : i_alpha;

  assign o_rate = rate_in;
  assign o_alpha = alpha_in;

  // Multiply stage: the cut rows in carry-save form
  sum_t [1:0] caught_words;
  sum_t [1:0] loaded_words;
  sum_t [1:0] cut_words;

  always_comb begin
    for (int copy = 0; copy < ROW_COPIES; copy++) begin
      caught_digits[copy] = turned_digits(i_alpha_rows[copy]);
    end
    caught_words = reduce_rows(sliced_rows(i_rate, caught_digits));
    loaded_words = reduce_rows(sliced_rows(operand_r.rc, operand_digits_r));
    for (int word = 0; word < 2; word++) begin
      for (int index = 0; index < SUM_W; index++) begin
        cut_words[word][index] = chained_r[(word * SUM_W + index) % WORD_SELECTS] ?
            loaded_words[word][index] : caught_words[word][index];
      end
    end
  end

  // The cut C' = floor((2048 P + 2047 - P a) / 2048), and whether it falls below RMIN
  sum_t [1:0] quotient_rows;
  sum_t [1:0] least_rows;
  sum_t quotient_sum;
  sum_t least_sum;
  rate_t quotient;
  logic clamp;

  always_comb begin
    quotient_rows = compress(cut_words[0], cut_words[1], sum_t'((1 << CUT_SHIFT) - 1));
    quotient_sum = add_fast(quotient_rows[0], quotient_rows[1], 1'b0);
    quotient = quotient_sum[CUT_SHIFT+:RATE_W];
    least_rows = compress(cut_words[0], cut_words[1], least_row_r);
    least_sum = add_fast(least_rows[0], least_rows[1], 1'b0);
    clamp = least_sum[SUM_W-1];
  end

  // Follower one cycle behind, at most one firing: floor((C' + T) / 2) with the first target
  // T = min(RMAX, P + step), or floor((RMIN + T) / 2) when the cut is clamped
  logic capped;
  rate_t target;
  rate_t least_mean;
  sum_t [1:0] mean_rows;
  sum_t mean_sum;
  rate_t mean;
  rate_t next_rc;

  always_comb begin
    capped = step_over_r[1] || !rate_at_least(step_limit_r[1], rate_for_target);
    target = capped ? rate_max_r :
        rate_t'(add_fast(sum_t'(rate_for_target), sum_t'(step_r[1]), 1'b0));
    least_mean = capped ? least_mean_r :
        rate_t'(add_fast(sum_t'(rate_for_target), least_step_r, 1'b0) >> 1);
    mean_rows = compress(cut_words[0], cut_words[1],
                         (sum_t'(target) << CUT_SHIFT) | sum_t'((1 << CUT_SHIFT) - 1));
    mean_sum = add_fast(mean_rows[0], mean_rows[1], 1'b0);
    mean = mean_sum[CUT_SHIFT+1+:RATE_W];
    if (i_firings == '0) next_rc = clamp ? rate_min_r : quotient;
    else next_rc = clamp ? least_mean : mean;
  end

  // Rows of X = P * 2^k + sum of (rt_i - P) * 2^(i-1) for the k firings, kept in carry-save form
  rate_t to_max;
  sum_t [CHAIN_FIRINGS_MAX:0] rows;
  sum_t [5:0] level_one;
  sum_t [3:0] level_two;
  sum_t [2:0] level_three;
  sum_t [1:0] level_four;

  always_comb begin
    to_max  = rate_t'(add_fast(sum_t'(rate_max_r), sum_t'({~rate_in}), 1'b1));
    rows[0] = sum_t'(rate_in) << i_firings;
    for (int firing = 1; firing <= CHAIN_FIRINGS_MAX; firing++) begin
      rate_t raise;
      raise = (step_over_r[firing] || !rate_at_least(step_limit_r[firing], rate_in)) ? to_max :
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

  // The new alpha_cut min(1023, a + ((1024 - a) >> J)) and the first decay step of the follower.
  // (1024 - a) >> J is (~a >> J), plus one when no bit of a is shifted out. The sum only
  // exceeds 1023 at J = 0, so the saturation is selected by the gain and not by the carry.
  sum_t   updated_sum;
  alpha_t updated;
  alpha_t first_decay;

  always_comb begin
    updated_sum =
        add_fast(sum_t'(alpha_for_update), sum_t'(shift_by(~alpha_for_update, gain_r)),
                 !(|(alpha_for_update & mask_r)));
    updated = alpha_t'(updated_sum) | {ALPHA_W{gain_zero_r}};
    first_decay = (i_firings != '0) ? decay_alpha(updated, gain_r, mask_r) : updated;
  end

  sum_t [1:0] x_r;
  rate_t rate_r;
  firings_t firings_r;
  firings_t left_r;
  alpha_t first_decay_r;
  rate_t quotient_r;
  logic clamp_r;
  alpha_t updated_r;

  always_ff @(posedge i_clk) begin
    x_r <= level_four;
    rate_r <= rate_in;
    firings_r <= i_firings;
    left_r <= (i_firings != '0) ? i_firings - 1'b1 : '0;
    first_decay_r <= first_decay;
    quotient_r <= quotient;
    clamp_r <= clamp;
    updated_r <= updated;
  end

  // Cut stage: C = max(RMIN, C'), then (X - P + C) >> k for a follower two or more cycles behind
  rate_t cut_rc;
  sum_t [1:0] less_rate_rows;
  sum_t [1:0] chain_rows;
  sum_t chain_sum;
  link_t start;
  link_t [LAST_STAGE:FIRST_STAGE] link_nxt;
  link_t [LAST_STAGE-1:FIRST_STAGE] link_r;

  always_comb begin
    cut_rc = clamp_r ? rate_min_r : quotient_r;
    less_rate_rows = compress(x_r[0], x_r[1], ~sum_t'(rate_r));
    chain_rows = compress(less_rate_rows[0], less_rate_rows[1], sum_t'(cut_rc));
    chain_sum = add_fast(chain_rows[0], chain_rows[1], 1'b1);
    start = '{rc: rate_t'(chain_sum >> firings_r), alpha: first_decay_r, left: left_r};
    link_nxt[FIRST_STAGE] = decay_up_to(start, gain_r, mask_r);
    for (int stage = FIRST_STAGE + 1; stage <= DECAY_LAST; stage++) begin
      link_nxt[stage] = decay_up_to(
        decay_up_to(
          link_r[stage-1], stage_gain_r[stage-1], stage_mask_r[stage-1]
        ),
        stage_gain_r[stage-1],
        stage_mask_r[stage-1]
      );
    end

    // Every decay step is done by DECAY_LAST, and the later stages only hold the operand
    for (int stage = DECAY_LAST + 1; stage <= LAST_STAGE; stage++) begin
      link_nxt[stage] = link_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    link_r <= link_nxt[LAST_STAGE-1:FIRST_STAGE];
  end

  assign o_cut_rc = cut_rc;
  assign o_alpha_cut = updated_r;

  // Operand of the follower. The one-cycle operand is picked last and the register has no
  // enable, because both would otherwise add a gate to the loop through the next multiply.
  link_t operand;

  always_comb begin
    operand = link_nxt[FIRST_STAGE];
    for (int stage = FIRST_STAGE + 1; stage <= LAST_STAGE; stage++) begin
      if (i_distance == distance_t'(stage)) operand = link_nxt[stage];
    end
    if (i_distance == distance_t'(1)) operand = '{rc: next_rc, alpha: first_decay, left: '0};
  end

  always_ff @(posedge i_clk) begin
    operand_r <= operand;
  end

  // Every alpha bit reaches about 40 partial product bits once synthesis folds the Booth
  // recoding into them, so each slice of columns gets its own copy of the digits
  for (genvar copy = 0; copy < ROW_COPIES; copy++) begin : g_digits
    (* keep *)
    always_ff @(posedge i_clk) begin
      operand_digits_r[copy] <= turned_digits(operand.alpha);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_rst_n, operand_r.left, quotient_sum, least_sum,
                           mean_sum, updated_sum, chain_sum};

`ifndef SYNTHESIS
  // Full-width reference: the cut, then the k firings and decays one at a time
  // verilator lint_off UNUSEDSIGNAL
  function automatic link_t chained(rate_t rate, alpha_t alpha, firings_t firings, cfg_t cfg);
    rp_ctx_t context_ref;
    alpha_t  alpha_ref;
    logic [RATE_W+ALPHA_W-1:0] drop;
    drop = ((RATE_W + ALPHA_W)'(rate) * (RATE_W + ALPHA_W)'(alpha)) >> CUT_SHIFT;
    context_ref = '0;
    context_ref.rt = rate;
    context_ref.rc = (int'(rate) - int'(drop) < int'(cfg.rate_min)) ? cfg.rate_min :
        rate - rate_t'(drop);
    alpha_ref = alpha_cut_update(alpha, cfg.alpha_gain);
    for (int firing = 1; firing <= CHAIN_FIRINGS_MAX; firing++) begin
      if (firing <= int'(firings)) begin
        context_ref.t_stage = tstage_t'(firing);
        context_ref = recovery_apply(context_ref, cfg.stage_f, cfg.rate_ai, cfg.rate_hai,
                                     cfg.rate_max);
        alpha_ref = alpha_decay_step(alpha_ref, cfg.alpha_gain);
      end
    end
    return '{rc: context_ref.rc, alpha: alpha_ref, left: '0};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  link_t reference_nxt;
  link_t [LAST_STAGE-1:1] reference_r;
  link_t reference_operand;

  always_comb begin
    reference_nxt = chained(rate_in, alpha_in, i_firings, i_cfg);
    reference_operand = reference_nxt;
    for (int stage = FIRST_STAGE; stage <= LAST_STAGE; stage++) begin
      if (i_distance == distance_t'(stage)) reference_operand = reference_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    reference_r <= {reference_r[LAST_STAGE-2:1], reference_nxt};
  end

  // Seven is the widest distance_t holds, so only zero is out of range
  a_distance_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (i_distance != '0));

  a_one_cycle_firings :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load && (i_distance == distance_t'(1)) |-> (i_firings <= firings_t'(1)));

  a_link_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> operand == reference_operand)
  else
    $error(
        "chain link at distance %0d gives rc %0d alpha %0d, firings one at a time give %0d %0d",
        i_distance,
        operand.rc,
        operand.alpha,
        reference_operand.rc,
        reference_operand.alpha
    );

  a_link_firings :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_firings <= firings_t'(CHAIN_FIRINGS_MAX));

  a_decay_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_nxt[DECAY_LAST].left == '0);
`endif

endmodule
