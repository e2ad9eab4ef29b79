// Lazy application of k recovery-timer firings, equal bit for bit to k single steps.
// The firings form at most two segments, split where t_stage passes F, and each raises rt
// by a fixed step until it reaches RMAX. The reciprocal multiply gives the length of the
// second segment directly, one more multiply gives rt at the end, and the cap is located
// among the last 19 firings by a two-level search. The gap rt - rc then follows from
// nested ceilings of halvings, which we evaluate with shifts.
module gv_catchup
  import gv_pkg::*;
  import gv_arith_pkg::*;
#(
    parameter int TAG_W = 1,
    // Without it alpha_cut is not carried and comes out as zero
    parameter bit CARRY_ALPHA = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_valid,
    input rp_ctx_t             i_rp,
    input tick_t               i_now,
    input logic    [TAG_W-1:0] i_tag,
    input cfg_t                i_cfg,

    // A cut sets t_ref to the stamp itself
    input logic i_restart,

    output logic                o_valid,
    output rp_ctx_t             o_rp,
    output logic    [TAG_W-1:0] o_tag,

    // New t_stage, two cycles after the op
    output tstage_t o_stage_early
);

  // Reciprocal format from gv_timer_recip
  localparam int MUL_W = TICK_W + 1;
  localparam int RSHIFT_W = 5;

  // Datapath widths
  localparam int COUNT_W = TICK_W + 1;
  localparam int QUOT_W = 2 * TICK_W + RATE_W / 2 + 1;
  localparam int HIGH_W = QUOT_W - TICK_W;
  localparam int SMALL_K_W = 4;
  localparam int FIRST_W = RATE_W + 5;
  localparam int DIST_W = RATE_W + 7;
  localparam int EXCESS_W = RATE_W + 1;
  localparam int INNER_W = RATE_W + 2;
  localparam int SUM_W = RATE_W + 3;
  localparam int RESID_W = RATE_W + 2;
  localparam int LANE_W = RATE_W + 6;
  localparam int TRIPLE_W = RATE_W + 2;
  localparam int CLAMP_W = 6;
  localparam int CLAMP_MAX = 63;
  localparam int SHIFT_W = 5;
  localparam int LEAD_W = 5;
  localparam int INNER_LIMIT = RATE_W + 1;

  // Cap search: z = 19 means saturation
  localparam int SAT_LANE = 19;
  localparam int COARSE_STEP = 4;
  localparam int COARSE_LANES = 4;
  localparam int COARSE_W = 3;
  localparam int FINE_LANES = 3;
  localparam int FINE_W = 2;

  typedef logic signed [COUNT_W-1:0] count_t;
  typedef logic signed [DIST_W-1:0] dist_t;
  typedef logic signed [INNER_W-1:0] inner_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic logic [CLAMP_W-1:0] clamp_count(logic [TICK_W-1:0] value);
    return (value > TICK_W'(CLAMP_MAX)) ? CLAMP_W'(CLAMP_MAX) : value[CLAMP_W-1:0];
  endfunction

  // Shifts of the inner term stop at INNER_LIMIT, past which ceil(y / 2^w) no longer changes
  function automatic logic [SHIFT_W-1:0] clamp_shift(logic signed [CLAMP_W:0] value);
    if (value < 0) return '0;
    return (value > (CLAMP_W + 1)'(INNER_LIMIT)) ? SHIFT_W'(INNER_LIMIT) : value[SHIFT_W-1:0];
  endfunction

  // Position of the leading one, zero for zero
  function automatic logic [LEAD_W-1:0] lead_one(logic [RATE_W-1:0] value);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int bit_index = 1; bit_index < RATE_W; bit_index++) begin
      if (value[bit_index]) position = LEAD_W'(bit_index);
    end
    return position;
  endfunction

  // Radix-4 Booth multiply and add, mod 2^QUOT_W, of a signed multiplier and an unsigned
  // multiplicand. Each digit of the multiplier picks 0, a, 2a, -a or -2a. A negative row is the inverted multiple plus one at its low bit, and its sign
  // extension is replaced by an inverted sign bit and one constant for all rows.
  function automatic logic [QUOT_W-1:0] booth_sum(count_t multiplier,
                                                  logic [RATE_W-1:0] multiplicand,
                                                  logic [QUOT_W-1:0] addend,
                                                  logic [QUOT_W-1:0] bias);
    logic [COUNT_W+1:0] digits;
    logic [QUOT_W-1:0] sum;
    logic [2:0] digit;
    logic one;
    logic two;
    logic negative;
    logic [RATE_W:0] multiple;
    logic [RATE_W+1:0] row;
    digits = {multiplier[COUNT_W-1], multiplier, 1'b0};
    sum = addend + bias;
    for (int index = 0; index <= COUNT_W / 2; index++) begin
      digit = digits[2*index+:3];
      one = digit[0] ^ digit[1];
      two = (digit == 3'b011) || (digit == 3'b100);
      negative = digit[2] && !(digit[1] && digit[0]);
      multiple = two ? {multiplicand, 1'b0} : (one ? {1'b0, multiplicand} : '0);
      row = {!negative, multiple ^ {(RATE_W + 1) {negative}}};
      sum = sum + (QUOT_W'(row) << (2 * index)) + (QUOT_W'(negative) << (2 * index)) -
          (QUOT_W'(1) << (RATE_W + 1 + 2 * index));
    end
    return sum;
  endfunction

  // age * m + addend, mod 2^QUOT_W, in radix-4 rows. m is static, so its triple is formed in the
  // background and every digit of age just picks 0, m, 2m or 3m.
  function automatic logic [QUOT_W-1:0] recip_sum(tick_t age, logic [MUL_W-1:0] single,
                                                  logic [MUL_W+1:0] triple,
                                                  logic [QUOT_W-1:0] addend);
    logic [QUOT_W-1:0] sum;
    logic [MUL_W+1:0] row;
    sum = addend;
    for (int digit = 0; digit < TICK_W / 2; digit++) begin
      case (age[2*digit+:2])
        2'd0: row = '0;
        2'd1: row = (MUL_W + 2)'(single);
        2'd2: row = (MUL_W + 2)'(single) << 1;
        default: row = triple;
      endcase
      sum = sum + (QUOT_W'(row) << (2 * digit));
    end
    return sum;
  endfunction

  // The rate product only matters below 2^20 + 19 * a. Past that the cap lies at least 19
  // firings back, which saturates the result. A product whose leading ones are bits i and j is
  // at least 2^(i + j), so it is past the bound once 2^(i + j) is.
  function automatic logic pair_counts(int row, int column);
    return (64'(1) << (row + column)) < (64'(1) << RATE_W) + 64'(SAT_LANE) * ((64'(2) << column) - 1);
  endfunction

  // The leading ones of count and step alone show a product past the bound. For each leading
  // one of the step this is a least leading one of the count, from a table of constants.
  function automatic logic product_far(logic [LEAD_W-1:0] count_lead, logic [LEAD_W-1:0] step_lead);
    logic [LEAD_W:0] least;
    least = '1;
    for (int column = 0; column < RATE_W; column++) begin
      if (step_lead == LEAD_W'(column)) begin
        for (int row = TICK_W - 1; row >= 0; row--) begin
          if (!pair_counts(row, column)) least = (LEAD_W + 1)'(row);
        end
      end
    end
    return (LEAD_W + 1)'(count_lead) >= least;
  endfunction

  // age - k * TIMER mod 2^16, with only the partial products where 2 * row + column < 16. Since
  // k < 2^(17 - l) and TIMER <= 2^l, every product bit below bit l comes from those alone.
  function automatic tick_t span_rest(tick_t age, tick_t count, tick_t timer);
    tick_t sum;
    tick_t keep;
    sum = age;
    for (int row = 0; 2 * row < TICK_W; row++) begin
      keep = tick_t'((1 << (TICK_W - 2 * row)) - 1);
      sum = sum - ((count[row] ? (timer & keep) : '0) << row);
    end
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Static configuration, one cycle behind i_cfg

  logic [TICK_W-1:0] recip_mul_r;
  logic [MUL_W+1:0] recip_triple_r;
  logic [RSHIFT_W-1:0] recip_shift_r;
  rate_t rate_ai_r;
  rate_t rate_hai_r;
  tick_t timer_r;
  logic never_past_r;
  logic ai_nonzero_r;

  always_ff @(posedge i_clk) begin
    recip_mul_r <= i_cfg.timer_recip[TICK_W-1:0];
    recip_triple_r <= (MUL_W + 2)'(i_cfg.timer_recip[MUL_W-1:0]) +
        ((MUL_W + 2)'(i_cfg.timer_recip[MUL_W-1:0]) << 1);
    recip_shift_r <= i_cfg.timer_recip[MUL_W+:RSHIFT_W];
    rate_ai_r <= i_cfg.rate_ai;
    rate_hai_r <= i_cfg.rate_hai;
    timer_r <= i_cfg.timer;
    never_past_r <= (i_cfg.stage_f == tstage_t'(TSTAGE_MAX));
    ai_nonzero_r <= (i_cfg.rate_ai != '0);
  end

  // Fields that ride along unchanged
  typedef struct packed {
    alpha_t alpha_cut;
    bstage_t b_stage;
    bytes_t byte_count;
    logic [TAG_W-1:0] tag;
  } carry_t;

  logic [CATCHUP_LAT-1:0] valid_r;

  // ---------------------------------------------------------------------------
  // Stage 1: age, gaps, thresholds and phase

  logic b_past;
  logic below_max;
  logic t_past;
  logic signed [EXCESS_W-1:0] to_max;
  logic signed [TSTAGE_W:0] to_f;

  // The signs of rt - RMAX and F - t_stage give the compares
  assign to_max = EXCESS_W'(fast_subtract(ARITH_W'(i_rp.rt), ARITH_W'(i_cfg.rate_max)));
  assign to_f = (TSTAGE_W + 1)'(i_cfg.stage_f) - (TSTAGE_W + 1)'(i_rp.t_stage);
  assign below_max = to_max[EXCESS_W-1];
  assign t_past = to_f[TSTAGE_W];
  assign b_past = (tstage_t'(i_rp.b_stage) > i_cfg.stage_f);

  carry_t s1_carry_r;
  tick_t s1_age_r;
  tick_t s1_now_r;
  logic s1_restart_r;
  tstage_t s1_thr_r;
  tstage_t s1_stage_base_r;
  logic s1_hyper_r;
  logic s1_additive_r;
  rate_t s1_gap_r;
  logic signed [EXCESS_W-1:0] s1_to_max_r;

  always_ff @(posedge i_clk) begin
    s1_carry_r <= '{
        alpha_cut: CARRY_ALPHA ? i_rp.alpha_cut : '0,
        b_stage: i_rp.b_stage,
        byte_count: i_rp.byte_count,
        tag: i_tag
    };
    s1_age_r <= i_now - i_rp.t_ref;
    s1_now_r <= i_now;
    s1_restart_r <= i_restart;
    // Firings before t_stage passes F, and max(t_stage, F)
    s1_thr_r <= t_past ? '0 : to_f[TSTAGE_W-1:0];
    s1_stage_base_r <= t_past ? i_rp.t_stage : i_cfg.stage_f;
    // Second-segment step: RATE_HAI with b_stage past F, else RATE_AI. The first segment
    // steps RATE_AI with b_stage past F, else not at all. Both are zero at RMAX.
    s1_hyper_r <= below_max && b_past;
    s1_additive_r <= below_max && !b_past;
    s1_gap_r <= rate_t'(fast_subtract(ARITH_W'(i_rp.rt), ARITH_W'(i_rp.rc)));
    s1_to_max_r <= to_max;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: length of the second segment and L(n1) - RMAX

  logic [SMALL_K_W-1:0] s2_first_count;
  logic signed [FIRST_W-1:0] first_sum;
  logic [HIGH_W-1:0] thr_scaled;
  logic signed [QUOT_W-1:0] quotient_wide;
  logic signed [HIGH_W-1:0] quotient_high;

  // A nonzero first step needs b_stage > F, so thr < 15 wherever it counts
  assign s2_first_count = s1_hyper_r ? s1_thr_r[SMALL_K_W-1:0] : '0;

  // L(n1) - RMAX, four rows and the addend in one sum
  always_comb begin
    first_sum = FIRST_W'(s1_to_max_r);
    for (int row = 0; row < SMALL_K_W; row++) begin
      first_sum = first_sum + (s2_first_count[row] ? (FIRST_W'(rate_ai_r) << row) : '0);
    end
  end

  // n2 = k - thr = (age * m - thr * 2^(16 + l)) >> (16 + l), one multiply with an addend
  assign thr_scaled = HIGH_W'(s1_thr_r) << recip_shift_r;
  assign quotient_wide = recip_sum(
      s1_age_r, {1'b1, recip_mul_r}, recip_triple_r,
      {~thr_scaled, TICK_W'(0)} + (QUOT_W'(1) << TICK_W)
  );
  assign quotient_high = quotient_wide[QUOT_W-1:TICK_W];

  carry_t s2_carry_r;
  count_t s2_count_r;
  logic signed [FIRST_W-1:0] s2_first_r;
  logic signed [EXCESS_W-1:0] s2_excess_r;
  tstage_t s2_thr_r;
  tstage_t s2_stage_base_r;
  logic s2_hyper_r;
  logic s2_additive_r;
  tick_t s2_age_r;
  tick_t s2_now_r;
  logic s2_restart_r;

  always_ff @(posedge i_clk) begin
    s2_carry_r <= s1_carry_r;
    s2_count_r <= count_t'(quotient_high >>> recip_shift_r);
    // L(n1) - RMAX
    s2_first_r <= first_sum;
    // Gap less the first step, less one. The inner term y is carried as y - 1 from here on, so
    // that each ceiling of it is a plain floor: ceil(y / 2^w) = floor((y - 1) / 2^w) + 1.
    s2_excess_r <= EXCESS_W'(s1_gap_r) + ~EXCESS_W'(s1_hyper_r ? rate_ai_r : '0);
    s2_thr_r <= s1_thr_r;
    s2_stage_base_r <= s1_stage_base_r;
    s2_hyper_r <= s1_hyper_r;
    s2_additive_r <= s1_additive_r;
    s2_age_r <= s1_age_r;
    s2_now_r <= s1_now_r;
    s2_restart_r <= s1_restart_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: segment split, rt at the end of the segment that holds the cap, and the gap
  // after the first segment

  rate_t s3_a1;
  rate_t s3_a2;
  logic single;
  logic case1;
  logic a1_nonzero;
  rate_t rate_step;
  rate_t search_step;
  logic big_nxt;
  logic [TICK_W-1:0] k_count;
  logic signed [COUNT_W:0] stage_sum;
  tstage_t stage_new;
  logic [SHIFT_W-1:0] thr_shift;
  inner_t excess_shifted;
  inner_t inner_two;
  logic [TICK_W-1:0] segment;

  assign s3_a1 = s2_hyper_r ? rate_ai_r : '0;
  assign s3_a2 = s2_hyper_r ? rate_hai_r : (s2_additive_r ? rate_ai_r : '0);
  assign a1_nonzero = s2_hyper_r && ai_nonzero_r;

  // One segment when k <= thr. When F is 1,023 t_stage never passes it.
  assign single = never_past_r || s2_count_r[COUNT_W-1] || (s2_count_r == '0);

  // The cap falls inside the first of two segments
  assign case1 = !single && a1_nonzero && !s2_first_r[FIRST_W-1];

  // D = D1 + n2 * a with a = a1 for one segment, since then D1 + n2 * a1 = L(k) - RMAX. With
  // two segments a is a2, or 0 when the cap is in the first and D is D1 itself. The select looks
  // at the sign of n2 only, because n2 = 0 leaves D1 either way.
  assign rate_step = (never_past_r || s2_count_r[COUNT_W-1]) ? s3_a1 :
      ((a1_nonzero && !s2_first_r[FIRST_W-1]) ? '0 : s3_a2);
  assign search_step = (single || case1) ? s3_a1 : s3_a2;

  // n2 * a2 past 2^20 + 19 * a2 puts the cap more than 19 firings back
  assign big_nxt = !single && !case1 &&
      product_far(lead_one(RATE_W'(s2_count_r[TICK_W-1:0])), lead_one(s3_a2));

  assign k_count = TICK_W'(s2_count_r) + TICK_W'(s2_thr_r);

  // t_stage + k = max(t_stage, F) + n2, saturated
  assign stage_sum = (COUNT_W + 1)'(s2_stage_base_r) + (COUNT_W + 1)'(s2_count_r);
  assign stage_new = (stage_sum > (COUNT_W + 1)'(TSTAGE_MAX)) ? tstage_t'(TSTAGE_MAX) :
      stage_sum[TSTAGE_W-1:0];

  // Gap after the first segment less a2, less one
  assign thr_shift = (s2_thr_r > tstage_t'(RATE_W)) ? SHIFT_W'(RATE_W) : s2_thr_r[SHIFT_W-1:0];
  assign excess_shifted = inner_t'(s2_excess_r) >>> thr_shift;
  assign inner_two = INNER_W'(s3_a1) - INNER_W'(s3_a2) + excess_shifted;

  // Length of the segment that holds the cap
  always_comb begin
    if (single) segment = k_count;
    else if (case1) segment = TICK_W'(s2_thr_r);
    else segment = s2_count_r[TICK_W-1:0];
  end

  carry_t s3_carry_r;
  dist_t s3_dist_r;
  rate_t s3_step_r;
  logic [TRIPLE_W-1:0] s3_step3_r;
  logic s3_step_nonzero_r;
  logic s3_big_r;
  logic s3_case1_r;
  logic [CLAMP_W-1:0] s3_segment_r;
  logic [CLAMP_W-1:0] s3_after_r;
  inner_t s3_inner_r;
  tick_t s3_k_r;
  tstage_t s3_t_stage_r;
  tick_t s3_age_r;
  tick_t s3_now_r;
  logic s3_restart_r;

  always_ff @(posedge i_clk) begin
    s3_carry_r <= s2_carry_r;
    s3_dist_r <= DIST_W'(booth_sum(s2_count_r, rate_step, QUOT_W'(s2_first_r), '0));
    s3_step_r <= search_step;
    s3_step3_r <= TRIPLE_W'(search_step) + (TRIPLE_W'(search_step) << 1);
    s3_step_nonzero_r <= (search_step != '0);
    s3_big_r <= big_nxt;
    s3_case1_r <= case1;
    s3_segment_r <= clamp_count(segment);
    s3_after_r <= clamp_count(s2_count_r[TICK_W-1:0]);
    s3_inner_r <= (single || case1) ? inner_t'(s2_excess_r) : inner_two;
    s3_k_r <= k_count;
    s3_t_stage_r <= stage_new;
    s3_age_r <= s2_age_r;
    s3_now_r <= s2_now_r;
    s3_restart_r <= s2_restart_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: locate the cap, coarse lanes then fine lanes

  logic capped;
  logic far_dist;
  logic [LANE_W-1:0] coarse_sum[COARSE_LANES+1];
  logic [COARSE_LANES+1:0] coarse_ge;
  logic [COARSE_LANES:0] coarse_hit;
  logic [COARSE_W-1:0] coarse_count;
  logic [RESID_W-1:0] residual;
  logic residual_over;
  logic [RESID_W-1:0] fine_step[1:FINE_LANES];
  logic [FINE_LANES+1:0] fine_ge;
  logic signed [CLAMP_W:0] wa_base;
  logic [SHIFT_W-1:0] wa_group[FINE_LANES+1];
  logic [SHIFT_W-1:0] pre_group[COARSE_LANES+1];
  logic [SHIFT_W-1:0] pre_shift;
  logic [FINE_W-1:0] rest_group[FINE_LANES+1];
  tick_t span_low;
  tick_t span_mask;

  // D = L - RMAX at the end of the segment. The cap lies z = floor(D / a) firings before it.
  assign capped = s3_step_nonzero_r && (s3_big_r || !s3_dist_r[DIST_W-1]);

  // z = min(19, floor(D / a)) in two steps. Coarse lane m tests D >= 4m*a, and the fine lanes
  // test the residual D - 4q*a against a, 2a and 3a.
  // A D of 2^25 or more is past 19 * a for any step, so the lanes need only 25 bits of it
  assign far_dist = s3_dist_r[LANE_W-1];
  assign coarse_sum[0] = LANE_W'(s3_dist_r[LANE_W-2:0]);
  assign coarse_ge[0] = 1'b1;
  assign coarse_ge[COARSE_LANES+1] = 1'b0;

  for (genvar lane = 1; lane <= COARSE_LANES; lane++) begin : g_coarse
    logic [LANE_W-1:0] step;
    assign step = (lane == 3) ? (LANE_W'(s3_step3_r) << 2) :
        (LANE_W'(s3_step_r) << (2 + $clog2(lane)));
    assign coarse_sum[lane] = coarse_sum[0] - step;
    assign coarse_ge[lane] = !coarse_sum[lane][LANE_W-1];
  end

  // The lanes read as a thermometer, so the last one set picks the residual
  always_comb begin
    coarse_count = '0;
    residual = '0;
    for (int lane = 0; lane <= COARSE_LANES; lane++) begin
      coarse_hit[lane] = coarse_ge[lane] && !coarse_ge[lane+1];
      if (coarse_hit[lane]) coarse_count = COARSE_W'(lane);
      residual = residual | (coarse_sum[lane][RESID_W-1:0] & {RESID_W{coarse_hit[lane]}});
    end
    // Below the last lane the residual is under 4a. Past it, a residual too wide for its
    // register is past 3a as well.
    residual_over = coarse_hit[COARSE_LANES] &&
        (coarse_sum[COARSE_LANES][LANE_W-2:RESID_W] != '0);
  end

  assign fine_step[1] = RESID_W'(s3_step_r);
  assign fine_step[2] = RESID_W'(s3_step_r) << 1;
  assign fine_step[3] = RESID_W'(s3_step3_r);

  assign fine_ge[0] = 1'b1;
  assign fine_ge[FINE_LANES+1] = 1'b0;

  for (genvar lane = 1; lane <= FINE_LANES; lane++) begin : g_fine
    assign fine_ge[lane] = residual_over || (residual >= fine_step[lane]);
  end

  // Shift before the cap for each fine count, grouped by the coarse count. Uncapped, the whole
  // segment halves the inner term.
  assign wa_base = (CLAMP_W + 1)'(s3_segment_r) - (CLAMP_W + 1)'(1);

  always_comb begin
    for (int fine = 0; fine <= FINE_LANES; fine++) begin
      wa_group[fine] = clamp_shift((CLAMP_W + 1)'(s3_segment_r));
      if (capped) begin
        wa_group[fine] = '0;
        for (int lane = 0; lane <= COARSE_LANES; lane++) begin
          if (coarse_hit[lane] && (COARSE_STEP * lane + fine < SAT_LANE)) begin
            wa_group[fine] = clamp_shift(wa_base - (CLAMP_W + 1)'(COARSE_STEP * lane + fine));
          end
        end
      end
    end
  end

  // The inner term is shifted here by the least of the four amounts, picked by the coarse
  // lanes, so that stage 5 has at most three halvings left.
  always_comb begin
    for (int lane = 0; lane <= COARSE_LANES; lane++) begin
      pre_group[lane] = capped ?
          clamp_shift(wa_base - (CLAMP_W + 1)'(COARSE_STEP * lane + FINE_LANES)) :
          clamp_shift((CLAMP_W + 1)'(s3_segment_r));
    end
    pre_shift = '0;
    for (int lane = 0; lane <= COARSE_LANES; lane++) begin
      pre_shift = pre_shift | (pre_group[lane] & {SHIFT_W{coarse_hit[lane]}});
    end
    for (int fine = 0; fine <= FINE_LANES; fine++) begin
      rest_group[fine] = FINE_W'(wa_group[fine] - pre_shift);
    end
  end


  // k * TIMER below bit l, then t_ref + k * TIMER = now - (age - k * TIMER)
  assign span_low = span_rest(s3_age_r, s3_k_r, timer_r);
  assign span_mask = s3_restart_r ? '0 : tick_t'((MUL_W'(1) << recip_shift_r) - 1'b1);

  carry_t s4_carry_r;
  logic s4_capped_r;
  logic s4_sat_big_r;
  logic s4_sat_coarse_r;
  logic [COARSE_W-1:0] s4_coarse_r;
  logic [FINE_LANES:1] s4_fine_ge_r;
  logic [FINE_W-1:0] s4_rest_r[FINE_LANES+1];
  logic [CLAMP_W:0] s4_wb_base_r;
  rate_t s4_step_r;
  logic [RESID_W-1:0] s4_residual_r;
  inner_t s4_inner_r;
  rate_t s4_rt_r;
  tstage_t s4_t_stage_r;
  tick_t s4_t_ref_r;

  // The fine lanes end the stage at their compare bits. Stage 5 picks z, the shift and the
  // multiple of a from them.
  always_ff @(posedge i_clk) begin
    s4_carry_r <= s3_carry_r;
    s4_capped_r <= capped;
    s4_sat_big_r <= capped && (s3_big_r || far_dist);
    s4_sat_coarse_r <= capped && coarse_hit[COARSE_LANES];
    s4_coarse_r <= capped ? coarse_count : '0;
    s4_fine_ge_r <= fine_ge[FINE_LANES:1];
    s4_rest_r <= rest_group;
    // Shift after the cap: z + 1, plus every second-segment firing when the cap is in the first
    if (!capped) s4_wb_base_r <= '0;
    else if (s3_case1_r) s4_wb_base_r <= (CLAMP_W + 1)'(s3_after_r) + 1'b1;
    else s4_wb_base_r <= (CLAMP_W + 1)'(1);
    s4_step_r <= s3_step_r;
    // Capped: the residual D - 4q*a. Uncapped: a, so that stage 5 forms a - 1 + ceil(y / 2^w).
    s4_residual_r <= capped ? residual : RESID_W'(s3_step_r);
    s4_inner_r <= s3_inner_r >>> pre_shift;
    s4_rt_r <= capped ? i_cfg.rate_max : rate_t'(i_cfg.rate_max + rate_t'(s3_dist_r));
    s4_t_stage_r <= s3_t_stage_r;
    s4_t_ref_r <= s3_now_r - (span_low & span_mask);
  end

  // ---------------------------------------------------------------------------
  // Stage 5: gap just before the cap (or final gap), less one

  logic [FINE_LANES+1:0] fine_ge_r;
  logic [FINE_LANES:0] fine_hit;
  logic [FINE_W-1:0] fine_count;
  logic [FINE_W-1:0] fine_pick;
  logic [FINE_W-1:0] rest_shift;
  inner_t inner_shifted;
  sum_t multiple_even;
  sum_t multiple_odd;

  assign fine_ge_r = {1'b0, s4_fine_ge_r, 1'b1};

  always_comb begin
    fine_count = '0;
    for (int fine = 0; fine <= FINE_LANES; fine++) begin
      fine_hit[fine] = fine_ge_r[fine] && !fine_ge_r[fine+1];
      if (fine_hit[fine]) fine_count = FINE_W'(fine);
    end
  end

  assign fine_pick = s4_capped_r ? fine_count : '0;
  assign rest_shift = s4_rest_r[fine_count];
  assign inner_shifted = s4_inner_r >>> rest_shift;

  // (r + 2) * a as 2a or 4a, plus a for odd r
  assign multiple_even = fine_pick[1] ? (sum_t'(s4_step_r) <<< 2) : (sum_t'(s4_step_r) <<< 1);
  assign multiple_odd = fine_pick[0] ? sum_t'(s4_step_r) : '0;

  carry_t s5_carry_r;
  logic s5_sat_r;
  logic [CLAMP_W:0] s5_wb_r;
  sum_t s5_sum_r;
  rate_t s5_rt_r;
  tstage_t s5_t_stage_r;
  tick_t s5_t_ref_r;

  always_ff @(posedge i_clk) begin
    s5_carry_r <= s4_carry_r;
    s5_sat_r <= s4_sat_big_r || (s4_sat_coarse_r && s4_fine_ge_r[FINE_LANES]);
    s5_wb_r <= s4_wb_base_r + (CLAMP_W + 1)'({s4_coarse_r, fine_pick});
    s5_sum_r <= multiple_even + multiple_odd - sum_t'(s4_residual_r) + sum_t'(inner_shifted);
    s5_rt_r <= s4_rt_r;
    s5_t_stage_r <= s4_t_stage_r;
    s5_t_ref_r <= s4_t_ref_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: rc = rt - ceil((sum + 1) / 2^wb)

  logic [SHIFT_W-1:0] wb;
  sum_t rc_wide;
  rate_t rc_new;

  assign wb = (s5_wb_r > (CLAMP_W + 1)'(SUM_W - 1)) ? SHIFT_W'(SUM_W - 1) : s5_wb_r[SHIFT_W-1:0];
  assign rc_wide = sum_t'(s5_rt_r) + ~(s5_sum_r >>> wb);
  assign rc_new = s5_sat_r ? (i_cfg.rate_max - 1'b1) : rc_wide[RATE_W-1:0];

  rp_ctx_t out_rp_r;
  logic [TAG_W-1:0] out_tag_r;

  always_ff @(posedge i_clk) begin
    out_rp_r <= '{
        rc: rc_new,
        rt: s5_rt_r,
        alpha_cut: s5_carry_r.alpha_cut,
        t_stage: s5_t_stage_r,
        b_stage: s5_carry_r.b_stage,
        byte_count: s5_carry_r.byte_count,
        t_ref: s5_t_ref_r
    };
    out_tag_r <= s5_carry_r.tag;
  end

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[CATCHUP_LAT-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[CATCHUP_LAT-1];
  assign o_rp = out_rp_r;
  assign o_tag = out_tag_r;
  assign o_stage_early = stage_new;

  // Bits below the quotient, the reciprocal's fixed top bit and wrapped rc bits
  logic unused;
  assign unused = ^{quotient_wide[TICK_W-1:0], i_cfg, rc_wide[SUM_W-1:RATE_W]};

  // Stage widths are tied to the published latency
  if (CATCHUP_LAT != 6) begin : g_latency_check
    $error("gv_catchup is built as six stages");
  end

`ifndef SYNTHESIS
  // Rate order on entry, followed down the pipeline
  logic [CATCHUP_LAT-1:0] order_in_r;
  logic order_in;
  rp_ctx_t in_rp_r[CATCHUP_LAT];

  assign order_in = (i_cfg.rate_min <= i_rp.rc) && (i_rp.rc <= i_rp.rt) &&
      (i_rp.rt <= i_cfg.rate_max);

  always_ff @(posedge i_clk) begin
    order_in_r <= {order_in_r[CATCHUP_LAT-2:0], order_in};
    in_rp_r[0] <= i_rp;
    for (int stage = 1; stage < CATCHUP_LAT; stage++) in_rp_r[stage] <= in_rp_r[stage-1];
  end

  logic [CATCHUP_LAT:0] settled_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) settled_r <= '0;
    else settled_r <= {settled_r[CATCHUP_LAT-1:0], 1'b1};
  end

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   settled_r[CATCHUP_LAT] |-> (o_valid == $past(
      i_valid, CATCHUP_LAT
  )));

  a_recip_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_cfg.timer_recip[MUL_W-1]);

  // The second segment is at least -thr firings long, so k never goes negative
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[1] |-> (COUNT_W + 1)'(s2_count_r) + $signed(
      (COUNT_W + 1)'(s2_thr_r)
  ) >= 0);

  // RMIN <= rc <= rt <= RMAX holds after catch-up when it held before
  a_rate_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && order_in_r[CATCHUP_LAT-1] |->
                   (i_cfg.rate_min <= o_rp.rc) && (o_rp.rc <= o_rp.rt) &&
                   (o_rp.rt <= i_cfg.rate_max));

  // Recovery never lowers a rate or the stage count
  a_monotone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && order_in_r[CATCHUP_LAT-1] |->
                   (o_rp.rc >= in_rp_r[CATCHUP_LAT-1].rc) &&
                   (o_rp.rt >= in_rp_r[CATCHUP_LAT-1].rt) &&
                   (o_rp.t_stage >= in_rp_r[CATCHUP_LAT-1].t_stage));

  // Both lane groups read as thermometers whenever the cap is in range
  a_bank_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[2] && capped && !s3_big_r && !far_dist |->
                   ((coarse_ge & ~(coarse_ge << 1)) >> 1) == '0 &&
                   ((fine_ge & ~(fine_ge << 1)) >> 1) == '0);

  // Without the big flag the rate product fits its 27 bits, and the span keeps every product
  // bit below bit l
  logic signed [63:0] exact_dist_r;
  tick_t exact_t_ref_r;

  // TIMER may change only by a static write with no QP valid, which drops every result computed
  // across the change, so the exactness checks skip the events that saw it
  logic [CATCHUP_LAT:0] timer_moved_r;
  logic timer_steady;

  always_ff @(posedge i_clk) begin
    timer_moved_r <= {timer_moved_r[CATCHUP_LAT-1:0], i_cfg.timer != timer_r};
  end

  assign timer_steady = (timer_moved_r == '0);

  always_ff @(posedge i_clk) begin
    exact_dist_r <= 64'(s2_first_r) + 64'(s2_count_r) * 64'(rate_step);
    exact_t_ref_r <= s3_restart_r ? s3_now_r : (s3_now_r - s3_age_r + s3_k_r * timer_r);
  end

  a_product_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[2] && !s3_big_r && timer_steady |->
                   exact_dist_r == 64'(s3_dist_r));

  a_span_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[3] && timer_steady |-> s4_t_ref_r == exact_t_ref_r);
`endif

endmodule
