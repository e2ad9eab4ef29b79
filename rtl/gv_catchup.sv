// Lazy application of k recovery-timer firings, equal bit for bit to k single steps.
// The firings form at most two segments (either side of t_stage passing F), each
// raising rt by a fixed step until it reaches RMAX, and the gap rt - rc after them
// is a nested ceiling of halvings that we evaluate with shifts. Where rt reaches
// RMAX only matters within the last 19 firings, which a bank of 19 comparators finds.
module gv_catchup
  import gv_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_valid,
    input rp_ctx_t             i_rp,
    input tick_t               i_now,
    input logic    [TAG_W-1:0] i_tag,
    input cfg_t                i_cfg,

    output logic                o_valid,
    output rp_ctx_t             o_rp,
    output logic    [TAG_W-1:0] o_tag,

    // New t_stage, two cycles after the op
    output tstage_t o_stage_early
);

  // Reciprocal format from gv_timer_recip
  localparam int MUL_W = TICK_W + 1;
  localparam int RSHIFT_W = 5;
  localparam int AGE_PROD_W = TICK_W + MUL_W;

  // Datapath widths
  localparam int GAP_W = 24;
  localparam int WIDE_W = 38;
  localparam int THR_W = TSTAGE_W;
  localparam int SMALL_K_W = 4;
  localparam int LANE_W = 26;
  localparam int NEAR_W = 25;
  localparam int CLAMP_W = 6;
  localparam int CLAMP_MAX = 63;
  localparam int SHIFT_MAX = 23;
  localparam int SHIFT_W = 5;
  localparam int Z_W = 5;

  // Cap search: z reaches 19 at saturation
  localparam int SAT_LANE = 19;
  localparam int BIG_BIT = 25;
  localparam int COARSE_STEP = 4;
  localparam int COARSE_LANES = 4;
  localparam int COARSE_W = 3;
  localparam int FINE_LANES = 3;
  localparam int FINE_W = 2;
  localparam int BANK_A3_W = RATE_W + 2;

  typedef logic signed [GAP_W-1:0] gap_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [NEAR_W-1:0] near_t;

  // Ceiling of a signed value over 2^shift, as floor plus a sticky carry
  function automatic gap_t ceil_shift(gap_t value, logic [SHIFT_W-1:0] shift);
    gap_t mask;
    mask = ~(gap_t'(-1) <<< shift);
    return (value >>> shift) + gap_t'((value & mask) != '0);
  endfunction

  function automatic logic [CLAMP_W-1:0] clamp_small(logic [TICK_W:0] value);
    return (value > (TICK_W + 1)'(CLAMP_MAX)) ? CLAMP_W'(CLAMP_MAX) : value[CLAMP_W-1:0];
  endfunction

  // Static configuration views
  logic [MUL_W-1:0] recip_mul;
  logic [RSHIFT_W-1:0] recip_shift;
  logic never_past;

  assign recip_mul   = i_cfg.timer_recip[MUL_W-1:0];
  assign recip_shift = i_cfg.timer_recip[MUL_W+:RSHIFT_W];
  assign never_past  = (i_cfg.stage_f == tstage_t'(TSTAGE_MAX));

  // Fields that ride along unchanged
  typedef struct packed {
    alpha_t alpha_cut;
    bstage_t b_stage;
    bytes_t byte_count;
    logic [TAG_W-1:0] tag;
  } carry_t;

  logic [CATCHUP_LAT-1:0] valid_r;

  // ---------------------------------------------------------------------------
  // Stage 1: age, thresholds and segment selects

  logic b_past;
  logic below_max;

  assign b_past = (tstage_t'(i_rp.b_stage) > i_cfg.stage_f);
  assign below_max = (i_rp.rt < i_cfg.rate_max);

  carry_t s1_carry_r;
  tick_t s1_age_r;
  rate_t s1_a1_r;
  rate_t s1_a2_r;
  logic [MUL_W-1:0] s1_recip_mul_r;
  logic [RSHIFT_W-1:0] s1_recip_shift_r;
  logic [THR_W-1:0] s1_thr_r;
  tstage_t s1_t_stage_r;
  tick_t s1_t_ref_r;
  gap_t s1_gap_r;
  gap_t s1_to_max_r;

  always_ff @(posedge i_clk) begin
    s1_carry_r <= '{
        alpha_cut: i_rp.alpha_cut,
        b_stage: i_rp.b_stage,
        byte_count: i_rp.byte_count,
        tag: i_tag
    };
    s1_age_r <= i_now - i_rp.t_ref;
    // Segment steps and the reciprocal go down the pipe with the op, so that no
    // later stage starts from the configuration
    s1_a1_r <= (b_past && below_max) ? i_cfg.rate_ai : '0;
    s1_a2_r <= !below_max ? '0 : (b_past ? i_cfg.rate_hai : i_cfg.rate_ai);
    s1_recip_mul_r <= recip_mul;
    s1_recip_shift_r <= recip_shift;
    // Firings before t_stage passes F
    s1_thr_r <= (i_rp.t_stage > i_cfg.stage_f) ? '0 : (i_cfg.stage_f - i_rp.t_stage);
    s1_t_stage_r <= i_rp.t_stage;
    s1_t_ref_r <= i_rp.t_ref;
    s1_gap_r <= gap_t'({1'b0, i_rp.rt}) - gap_t'({1'b0, i_rp.rc});
    s1_to_max_r <= gap_t'({1'b0, i_rp.rt}) - gap_t'({1'b0, i_cfg.rate_max});
  end

  // ---------------------------------------------------------------------------
  // Stage 2: firing count k and first-segment terms

  logic [AGE_PROD_W-1:0] age_prod;
  logic [MUL_W-1:0] k_wide;
  rate_t s2_a1;
  rate_t s2_a2;
  logic [RATE_W+SMALL_K_W-1:0] first_grow;

  // k = (age * m) >> (16 + l) with a static shift
  assign age_prod = AGE_PROD_W'(s1_age_r) * AGE_PROD_W'(s1_recip_mul_r);
  assign k_wide = age_prod[TICK_W+:MUL_W] >> s1_recip_shift_r;
  assign s2_a1 = s1_a1_r;
  assign s2_a2 = s1_a2_r;

  // A nonzero first step needs b_stage > F, so thr < 16 wherever it counts
  assign first_grow = s1_thr_r[SMALL_K_W-1:0] * s2_a1;

  carry_t s2_carry_r;
  tick_t s2_k_r;
  rate_t s2_a1_r;
  rate_t s2_a2_r;
  logic [THR_W-1:0] s2_thr_r;
  logic [CLAMP_W-1:0] s2_thr_less_r;
  tstage_t s2_t_stage_r;
  tick_t s2_t_ref_r;
  gap_t s2_excess_r;
  gap_t s2_to_max_r;
  near_t s2_cut1_r;
  wide_t s2_base2_r;

  always_ff @(posedge i_clk) begin
    s2_carry_r <= s1_carry_r;
    s2_k_r <= k_wide[TICK_W-1:0];
    s2_a1_r <= s2_a1;
    s2_a2_r <= s2_a2;
    s2_thr_r <= s1_thr_r;
    s2_thr_less_r <= clamp_small((TICK_W + 1)'(s1_thr_r) - 1'b1);
    s2_t_stage_r <= s1_t_stage_r;
    s2_t_ref_r <= s1_t_ref_r;
    // Gap beyond the first step
    s2_excess_r <= s1_gap_r - gap_t'({1'b0, s2_a1});
    s2_to_max_r <= s1_to_max_r;
    // L(n1) - RMAX
    s2_cut1_r <= near_t'(s1_to_max_r) + near_t'(first_grow);
    // L(n1) - RMAX - thr*a2, completed in stage 3 by k*a2
    s2_base2_r <= wide_t'(s1_to_max_r) + wide_t'(first_grow) - wide_t'(s1_thr_r) * wide_t'(s2_a2);
  end

  // ---------------------------------------------------------------------------
  // Stage 3: segment split and the k products

  localparam int HALF_W = 16;

  rate_t s3_a1;
  rate_t s3_a2;
  logic s3_single_nxt;
  logic s3_case1_nxt;
  rate_t s3_bank_a;
  logic [SHIFT_W-1:0] thr_shift;
  logic [TICK_W:0] stage_sum;
  tstage_t stage_new;
  logic [TICK_W:0] after_less;
  logic [TICK_W:0] after_count;
  logic [TICK_W:0] k_less;

  assign s3_a1 = s2_a1_r;
  assign s3_a2 = s2_a2_r;
  assign s3_single_nxt = never_past || ({1'b0, s2_k_r} <= (TICK_W + 1)'(s2_thr_r));

  // Cap inside the first of two segments, and the step of the capped segment
  assign s3_case1_nxt = !s3_single_nxt && (s3_a1 != '0) && !s2_cut1_r[NEAR_W-1];
  assign s3_bank_a = (s3_case1_nxt || s3_single_nxt) ? s3_a1 : s3_a2;
  assign thr_shift = (s2_thr_r > THR_W'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : s2_thr_r[SHIFT_W-1:0];
  assign stage_sum = (TICK_W + 1)'(s2_t_stage_r) + (TICK_W + 1)'(s2_k_r);
  assign stage_new = (stage_sum > (TICK_W + 1)'(TSTAGE_MAX)) ? tstage_t'(TSTAGE_MAX) :
      stage_sum[TSTAGE_W-1:0];
  assign after_count = (TICK_W + 1)'(s2_k_r) - (TICK_W + 1)'(s2_thr_r);
  assign after_less = (TICK_W + 1)'(s2_k_r) + ~(TICK_W + 1)'(s2_thr_r);
  assign k_less = (TICK_W + 1)'(s2_k_r) - 1'b1;

  carry_t s3_carry_r;
  logic s3_single_r;
  logic s3_case1_r;
  rate_t s3_bank_a_r;
  logic [BANK_A3_W-1:0] s3_bank_a3_r;
  logic s3_a1_pos_r;
  logic s3_a2_pos_r;
  tstage_t s3_t_stage_r;
  tick_t s3_t_ref_r;
  tick_t s3_span_r;
  logic [CLAMP_W-1:0] s3_thr_less_r;
  logic [CLAMP_W-1:0] s3_seg2_r;
  logic [CLAMP_W-1:0] s3_seg2_less_r;
  logic [CLAMP_W-1:0] s3_after_r;
  gap_t s3_excess_r;
  gap_t s3_gap_far_r;
  rate_t s3_a1_r;
  rate_t s3_a2_r;
  near_t s3_cut1_r;
  near_t s3_single_d_r;
  wide_t s3_upper_r;
  logic [2*HALF_W-1:0] s3_lower_r;

  always_ff @(posedge i_clk) begin
    s3_carry_r <= s2_carry_r;
    s3_single_r <= s3_single_nxt;
    s3_case1_r <= s3_case1_nxt;
    s3_bank_a_r <= s3_bank_a;
    s3_bank_a3_r <= BANK_A3_W'(s3_bank_a) + (BANK_A3_W'(s3_bank_a) << 1);
    s3_a1_pos_r <= (s3_a1 != '0);
    s3_a2_pos_r <= (s3_a2 != '0);
    s3_t_stage_r <= stage_new;
    s3_t_ref_r <= s2_t_ref_r;
    s3_span_r <= s2_k_r * i_cfg.timer;
    s3_thr_less_r <= s2_thr_less_r;
    // Length of the last segment, clamped (the first segment is empty when single)
    s3_seg2_r <= s3_single_nxt ? clamp_small({1'b0, s2_k_r}) : clamp_small(after_count);
    s3_seg2_less_r <= s3_single_nxt ? clamp_small(k_less) : clamp_small(after_less);
    s3_after_r <= clamp_small(after_count);
    s3_excess_r <= s2_excess_r;
    // Gap after the first segment less a2
    s3_gap_far_r <= gap_t'({1'b0, s3_a1}) - gap_t'({1'b0, s3_a2}) + ceil_shift(
        s2_excess_r, thr_shift
    );
    s3_a1_r <= s3_a1;
    s3_a2_r <= s3_a2;
    s3_cut1_r <= s2_cut1_r;
    // Single segment: L(k) - RMAX, where k <= thr < 16 whenever a1 is nonzero
    s3_single_d_r <= near_t'(s2_to_max_r) + near_t'(s2_k_r[SMALL_K_W-1:0]) * near_t'(s3_a1);
    // Two segments: L(k) - RMAX = upper + lower, split to keep each product 16 bits wide
    s3_upper_r <= s2_base2_r + ((wide_t'(s2_k_r) * wide_t'(s3_a2[RATE_W-1:HALF_W])) <<< HALF_W);
    s3_lower_r <= (2 * HALF_W)'(s2_k_r) * (2 * HALF_W)'(s3_a2[HALF_W-1:0]);
  end

  // ---------------------------------------------------------------------------
  // Stage 4: locate the cap, coarse lanes then fine lanes

  logic case1;
  rate_t bank_a;
  logic [LANE_W-1:0] bank_a1;
  logic [LANE_W-1:0] bank_a2;
  logic [LANE_W-1:0] bank_a3;
  logic [LANE_W-1:0] bank_upper;
  logic [LANE_W-1:0] bank_lower;
  logic [LANE_W-1:0] bank_d;
  wide_t seg_d;
  logic seg_d_nonneg;
  logic seg_a_pos;
  logic case2;
  logic capped;
  logic big;
  logic [LANE_W-1:0] coarse_step[1:COARSE_LANES];
  logic [LANE_W-1:0] coarse_sum[COARSE_LANES+1];
  logic [COARSE_LANES+1:0] coarse_ge;
  logic [COARSE_LANES:0] coarse_hit;
  logic [COARSE_W-1:0] coarse_count;
  logic [LANE_W-1:0] residual;
  logic [LANE_W-1:0] fine_step[1:FINE_LANES];
  logic [FINE_LANES+1:0] fine_ge;
  logic [FINE_LANES:0] fine_hit;
  logic [FINE_W-1:0] fine_count;
  logic bank_sat;
  logic [Z_W-1:0] z_count;
  logic [CLAMP_W-1:0] wa_base;
  logic [SHIFT_W-1:0] wa_group[FINE_LANES+1];
  logic [SHIFT_W-1:0] wa_cap;
  logic [GAP_W-1:0] d_low;
  rate_t seg_a;

  function automatic logic [SHIFT_W-1:0] clamp_shift(logic [CLAMP_W-1:0] value);
    return (value > CLAMP_W'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : value[SHIFT_W-1:0];
  endfunction

  assign case1  = s3_case1_r;
  assign bank_a = s3_bank_a_r;

  // Distance D = L - RMAX at the end of the capped segment, as two terms
  always_comb begin
    if (s3_case1_r) begin
      bank_upper = LANE_W'(s3_cut1_r);
      bank_lower = '0;
    end else if (s3_single_r) begin
      bank_upper = LANE_W'(s3_single_d_r);
      bank_lower = '0;
    end else begin
      bank_upper = s3_upper_r[LANE_W-1:0];
      bank_lower = s3_lower_r[LANE_W-1:0];
    end
  end

  assign bank_d = bank_upper + bank_lower;
  assign d_low = bank_d[GAP_W-1:0];

  assign seg_d = s3_single_r ? wide_t'(s3_single_d_r) : (s3_upper_r + wide_t'(s3_lower_r));
  assign seg_d_nonneg = !seg_d[WIDE_W-1];
  assign seg_a_pos = s3_single_r ? s3_a1_pos_r : s3_a2_pos_r;
  assign seg_a = s3_single_r ? s3_a1_r : s3_a2_r;
  assign case2 = !case1 && seg_a_pos && seg_d_nonneg;
  assign capped = case1 || case2;

  // Only two segments can reach 2^25 (the first step is below 2^20 times 15)
  assign big = !case1 && !s3_single_r && (seg_d >= (wide_t'(1) <<< BIG_BIT));

  // z = min(19, floor(D / a)) in two steps. Coarse lane m tests D >= 4m*a, and the fine lanes
  // test the residual D - 4q*a against a, 2a and 3a. The sums use only the low bits, which is
  // exact while 0 <= D < 2^25.
  assign bank_a1 = LANE_W'(bank_a);
  assign bank_a2 = LANE_W'(bank_a) << 1;
  assign bank_a3 = LANE_W'(s3_bank_a3_r);

  assign coarse_step[1] = bank_a1 << 2;
  assign coarse_step[2] = bank_a2 << 2;
  assign coarse_step[3] = bank_a3 << 2;
  assign coarse_step[4] = bank_a1 << 4;

  assign coarse_sum[0] = bank_d;
  assign coarse_ge[0] = 1'b1;
  assign coarse_ge[COARSE_LANES+1] = 1'b0;

  for (genvar lane = 1; lane <= COARSE_LANES; lane++) begin : g_coarse
    assign coarse_sum[lane] = bank_upper + bank_lower - coarse_step[lane];
    assign coarse_ge[lane]  = !coarse_sum[lane][LANE_W-1];
  end

  // The lanes read as a thermometer, so the last one set picks the residual
  always_comb begin
    coarse_count = '0;
    residual = '0;
    for (int lane = 0; lane <= COARSE_LANES; lane++) begin
      coarse_hit[lane] = coarse_ge[lane] && !coarse_ge[lane+1];
      if (coarse_hit[lane]) coarse_count = COARSE_W'(lane);
      residual = residual | (coarse_sum[lane] & {LANE_W{coarse_hit[lane]}});
    end
  end

  assign fine_step[1] = bank_a1;
  assign fine_step[2] = bank_a2;
  assign fine_step[3] = bank_a3;

  assign fine_ge[0] = 1'b1;
  assign fine_ge[FINE_LANES+1] = 1'b0;

  for (genvar lane = 1; lane <= FINE_LANES; lane++) begin : g_fine
    logic [LANE_W-1:0] fine_sum;
    assign fine_sum = residual - fine_step[lane];
    assign fine_ge[lane] = !fine_sum[LANE_W-1];
  end

  // Shift before the cap for each z, grouped by the coarse count before the fine lanes settle.
  // z = 19 means saturation, where the shift reads zero.
  assign wa_base = case1 ? s3_thr_less_r : s3_seg2_less_r;

  always_comb begin
    for (int fine = 0; fine <= FINE_LANES; fine++) begin
      wa_group[fine] = '0;
      for (int lane = 0; lane <= COARSE_LANES; lane++) begin
        if (coarse_hit[lane] && (COARSE_STEP * lane + fine < SAT_LANE)) begin
          wa_group[fine] = clamp_shift(wa_base - CLAMP_W'(COARSE_STEP * lane + fine));
        end
      end
    end
  end

  always_comb begin
    fine_count = '0;
    wa_cap = '0;
    for (int fine = 0; fine <= FINE_LANES; fine++) begin
      fine_hit[fine] = fine_ge[fine] && !fine_ge[fine+1];
      if (fine_hit[fine]) begin
        fine_count = FINE_W'(fine);
        wa_cap = wa_group[fine];
      end
    end
  end

  // z firings after the cap. At saturation z reads zero.
  assign bank_sat = coarse_hit[COARSE_LANES] && fine_hit[FINE_LANES];
  assign z_count  = bank_sat ? '0 : {coarse_count, fine_count};

  carry_t s4_carry_r;
  logic s4_sat_r;
  logic [Z_W-1:0] s4_z_r;
  logic [SHIFT_W-1:0] s4_wa_r;
  logic [CLAMP_W:0] s4_wb_base_r;
  logic [Z_W-1:0] s4_mul_k_r;
  rate_t s4_mul_a_r;
  gap_t s4_d_not_r;
  gap_t s4_y_r;
  rate_t s4_rt_r;
  tstage_t s4_t_stage_r;
  tick_t s4_t_ref_r;

  always_ff @(posedge i_clk) begin
    s4_carry_r <= s3_carry_r;
    s4_sat_r <= capped && (big || bank_sat);
    s4_z_r <= capped ? z_count : '0;
    s4_wa_r <= capped ? wa_cap : clamp_shift(s3_seg2_r);
    s4_wb_base_r <= case1 ? ((CLAMP_W + 1)'(s3_after_r) + 1'b1) : (CLAMP_W + 1)'(case2);
    // Capped: (z + 2)*a - D - 1 in stage 5. Uncapped: a - 1.
    s4_mul_k_r <= capped ? (z_count + Z_W'(2)) : Z_W'(1);
    s4_mul_a_r <= capped ? bank_a : seg_a;
    s4_d_not_r <= capped ? ~d_low : '1;
    s4_y_r <= (case1 || s3_single_r) ? s3_excess_r : s3_gap_far_r;
    s4_rt_r <= capped ? i_cfg.rate_max : rate_t'(i_cfg.rate_max + rate_t'(seg_d));
    s4_t_stage_r <= s3_t_stage_r;
    s4_t_ref_r <= s3_t_ref_r + s3_span_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: gap just before the cap (or final gap less one)

  carry_t s5_carry_r;
  logic s5_sat_r;
  logic [CLAMP_W:0] s5_wb_r;
  gap_t s5_sum_r;
  rate_t s5_rt_r;
  tstage_t s5_t_stage_r;
  tick_t s5_t_ref_r;

  always_ff @(posedge i_clk) begin
    s5_carry_r <= s4_carry_r;
    s5_sat_r <= s4_sat_r;
    s5_wb_r <= s4_wb_base_r + (CLAMP_W + 1)'(s4_z_r);
    s5_sum_r <= gap_t'(GAP_W'(s4_mul_k_r) * GAP_W'(s4_mul_a_r)) + s4_d_not_r + ceil_shift(
        s4_y_r, s4_wa_r
    );
    s5_rt_r <= s4_rt_r;
    s5_t_stage_r <= s4_t_stage_r;
    s5_t_ref_r <= s4_t_ref_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: rc = rt - ceil((sum + 1) / 2^wb)

  logic [SHIFT_W-1:0] wb;
  gap_t rc_wide;
  rate_t rc_new;

  assign wb = (s5_wb_r > (CLAMP_W + 1)'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : s5_wb_r[SHIFT_W-1:0];
  assign rc_wide = gap_t'({1'b0, s5_rt_r}) + ~(s5_sum_r >>> wb);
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

  // Bits below the quotient, the spare top bit of k (k < 2^16) and wrapped rc bits
  logic unused;
  assign unused = ^{age_prod[TICK_W-1:0], k_wide[MUL_W-1], i_cfg, rc_wide[GAP_W-1:RATE_W]};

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> recip_mul[MUL_W-1]);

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

  // Both lane groups read as thermometers whenever the distance is in range
  a_bank_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[2] && capped && !big |->
                   ((coarse_ge & ~(coarse_ge << 1)) >> 1) == '0 &&
                   ((fine_ge & ~(fine_ge << 1)) >> 1) == '0);

  // A capped segment always has a nonzero step
  a_bank_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[2] && capped |-> bank_a != '0);
`endif

endmodule
