// Pacing plug-in for lane T. Each op returns t_next = max(t_next, now - SLACK) + interval, with
// interval = bytes * TPB * 2^12 / rc in 16.16 ticks, and the grant allowance for rc. We take
// 14-bit mantissas of bytes and TPB, a 14-bit 1/rc from a 64-entry seed and one Newton step, and
// truncate every step, so the interval never exceeds the exact value and falls short of it by less
// than 2^-10 relative plus one LSB. The fraction of t_next carries the rest forward.
module gv_pacer
  import gv_pkg::*;
  import gv_arith_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    input logic               i_valid,
    input rate_t              i_rc,
    input stamp_t             i_t_next,
    input bytes_t             i_bytes,
    input stamp_t             i_now,
    input logic   [TAG_W-1:0] i_tag,

    output logic               o_valid,
    output stamp_t             o_t_next,
    output allow_t             o_allowance,
    output logic   [TAG_W-1:0] o_tag
);

  localparam int MANT_W = 14;
  localparam int SEED_INDEX_W = 6;
  localparam int SEED_W = 9;
  localparam int SEED_ENTRIES = 1 << SEED_INDEX_W;
  localparam int PRODUCT_W = 2 * MANT_W;
  localparam int NEWTON_W = MANT_W + SEED_W;
  localparam int CORRECTION_W = MANT_W + 1;
  localparam int OFFSET_W = 9;
  localparam int RECIP_WIDE_W = SEED_W + CORRECTION_W;
  localparam int DROP_COLUMNS = 9;
  localparam int TPB_W = 32;
  localparam int SHIFT_W = 5;
  localparam int EXP_W = 7;
  localparam int SCALED_W = 33;
  localparam int ALLOW_DELAY = PACER_LAT - 1 - ALLOW_LAT;
  localparam logic [31:0] INTERVAL_MAX = 32'h7FFF_FFFF;

  typedef logic [MANT_W-1:0] mant_t;
  typedef logic [MANT_W+1:0] multiple_t;
  typedef logic [SEED_W-1:0] seed_t;
  typedef logic [SEED_W+1:0] seed_multiple_t;
  typedef logic signed [EXP_W-1:0] exp_t;

  // Entry i covers rate mantissas [1 + i/64, 1 + (i+1)/64) and holds 2^9 over the mean of the
  // two ends, rounded. Every entry lies in [257, 508]. The table is built at elaboration.
  function automatic seed_t seed_value(int index);
    return seed_t'(((1 << 17) / (2 * SEED_ENTRIES + 1 + 2 * index) + 1) / 2);
  endfunction

  function automatic seed_t seed_lookup(logic [SEED_INDEX_W-1:0] index);
    seed_t table_value[SEED_ENTRIES];
    for (int entry = 0; entry < SEED_ENTRIES; entry++) begin
      table_value[entry] = seed_value(entry);
    end
    return table_value[index];
  endfunction

  // Mantissa product from radix-4 rows of the multiplicand and its triple. The bits of the
  // lowest DROP_COLUMNS columns are left out. They add up to less than 7 * 2^9, so the product
  // falls short by less than 2^-14 of itself. The rows meet in carry-save form and one prefix
  // add, which synthesizes smaller and faster here than a chain of adds.
  function automatic logic [PRODUCT_W-1:0] truncated_product_radix4(mant_t a, multiple_t single,
                                                                    multiple_t triple);
    carry_save_t partial;
    multiple_t row;
    logic [PRODUCT_W-1:0] kept;
    partial = '0;
    for (int digit = 0; digit < MANT_W / 2; digit++) begin
      case (a[2*digit+:2])
        2'd0: row = '0;
        2'd1: row = single;
        2'd2: row = single << 1;
        default: row = triple;
      endcase
      kept = (PRODUCT_W'(row) << (2 * digit)) & ~PRODUCT_W'((1 << DROP_COLUMNS) - 1);
      partial = add_three(partial.sum, partial.carry, ARITH_W'(kept));
    end
    return PRODUCT_W'(fast_add(partial.sum, partial.carry, 1'b0));
  endfunction

  // Newton product (rate + 1) * seed, exact, with radix-4 rows of the seed
  function automatic logic [NEWTON_W-1:0] newton_product_radix4(mant_t rate, seed_multiple_t single,
                                                                seed_multiple_t triple);
    logic [NEWTON_W-1:0] sum;
    seed_multiple_t row;
    sum = NEWTON_W'(single);
    for (int digit = 0; digit < MANT_W / 2; digit++) begin
      case (rate[2*digit+:2])
        2'd0: row = '0;
        2'd1: row = single;
        2'd2: row = single << 1;
        default: row = triple;
      endcase
      sum += NEWTON_W'(row) << (2 * digit);
    end
    return sum;
  endfunction

  // Seed times the correction 16128 + offset, exact, with radix-4 rows for the offset
  function automatic logic [RECIP_WIDE_W-1:0] corrected_seed(
      seed_multiple_t single, seed_multiple_t triple, logic [OFFSET_W-1:0] offset);
    logic [RECIP_WIDE_W-1:0] sum;
    logic [OFFSET_W:0] offset_even;
    seed_multiple_t row;
    offset_even = {1'b0, offset};
    sum = ((RECIP_WIDE_W'(single) << 6) - RECIP_WIDE_W'(single)) << 8;
    for (int digit = 0; digit < (OFFSET_W + 1) / 2; digit++) begin
      case (offset_even[2*digit+:2])
        2'd0: row = '0;
        2'd1: row = single;
        2'd2: row = single << 1;
        default: row = triple;
      endcase
      sum += RECIP_WIDE_W'(row) << (2 * digit);
    end
    return sum;
  endfunction

  function automatic logic [SHIFT_W-1:0] leading_zeros_20(logic [19:0] value);
    logic [SHIFT_W-1:0] count;
    count = SHIFT_W'(19);
    for (int bit_index = 0; bit_index < 20; bit_index++) begin
      if (value[bit_index]) count = SHIFT_W'(19 - bit_index);
    end
    return count;
  endfunction

  function automatic logic [SHIFT_W-1:0] leading_zeros_24(logic [23:0] value);
    logic [SHIFT_W-1:0] count;
    count = SHIFT_W'(23);
    for (int bit_index = 0; bit_index < 24; bit_index++) begin
      if (value[bit_index]) count = SHIFT_W'(23 - bit_index);
    end
    return count;
  endfunction

  function automatic logic [SHIFT_W-1:0] leading_zeros_32(logic [31:0] value);
    logic [SHIFT_W-1:0] count;
    count = SHIFT_W'(31);
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (value[bit_index]) count = SHIFT_W'(31 - bit_index);
    end
    return count;
  endfunction

  // TPB mantissa and its triple, kept in the background
  logic [SHIFT_W-1:0] tpb_shift;
  logic [TPB_W-1:0] tpb_normal;
  mant_t tpb_mant_r;
  logic [SHIFT_W-1:0] tpb_shift_early_r;
  logic tpb_zero_early_r;
  multiple_t tpb_single_r;
  multiple_t tpb_triple_r;
  logic [SHIFT_W-1:0] tpb_shift_r;
  logic tpb_zero_r;

  assign tpb_shift  = leading_zeros_32(i_cfg.tpb);
  assign tpb_normal = i_cfg.tpb << tpb_shift;

  always_ff @(posedge i_clk) begin
    tpb_mant_r <= tpb_normal[TPB_W-1-:MANT_W];
    tpb_shift_early_r <= tpb_shift;
    tpb_zero_early_r <= (i_cfg.tpb == '0);
    tpb_single_r <= multiple_t'(tpb_mant_r);
    tpb_triple_r <= multiple_t'(tpb_mant_r) + (multiple_t'(tpb_mant_r) << 1);
    tpb_shift_r <= tpb_shift_early_r;
    tpb_zero_r <= tpb_zero_early_r;
  end

  // Stage 1: normalize rate and bytes, slack floor
  rate_t rate_nonzero;
  logic [SHIFT_W-1:0] rate_shift;
  logic [SHIFT_W-1:0] bytes_shift;
  rate_t rate_normal;
  bytes_t bytes_normal;

  logic s1_valid_r;
  logic [TAG_W-1:0] s1_tag_r;
  logic [RATE_W-2:RATE_W-MANT_W] s1_rate_mant_r;
  logic [SHIFT_W-1:0] s1_rate_shift_r;
  mant_t s1_bytes_mant_r;
  logic [SHIFT_W-1:0] s1_bytes_shift_r;
  logic s1_bytes_zero_r;
  rate_t s1_rate_r;
  stamp_t s1_t_next_r;
  stamp_t s1_floor_r;

  assign rate_nonzero = (i_rc == '0) ? rate_t'(1) : i_rc;
  assign rate_shift   = leading_zeros_20(rate_nonzero);
  assign bytes_shift  = leading_zeros_24(i_bytes);
  assign rate_normal  = rate_nonzero << rate_shift;
  assign bytes_normal = i_bytes << bytes_shift;

  always_ff @(posedge i_clk) begin
    s1_tag_r <= i_tag;
    s1_rate_mant_r <= rate_normal[RATE_W-2:RATE_W-MANT_W];
    s1_rate_shift_r <= rate_shift;
    s1_bytes_mant_r <= bytes_normal[BYTES_W-1-:MANT_W];
    s1_bytes_shift_r <= bytes_shift;
    s1_bytes_zero_r <= (i_bytes == '0);
    s1_rate_r <= rate_nonzero;
    s1_t_next_r <= i_t_next;
    s1_floor_r <= '{tick: i_now.tick - i_cfg.slack, frac: i_now.frac};
  end

  // Stage 2: seed, bytes * TPB, base
  seed_t seed;
  logic [31:0] floor_ahead;
  logic [PRODUCT_W-1:0] product;

  logic s2_valid_r;
  logic [TAG_W-1:0] s2_tag_r;
  mant_t s2_rate_mant_r;
  seed_t s2_seed_r;
  seed_multiple_t s2_seed_triple_r;
  mant_t s2_product_r;
  logic s2_product_top_r;
  exp_t s2_exponent_r;
  logic s2_zero_r;
  stamp_t s2_base_r;

  // A floor ahead of t_next by less than half the wrap wins, and an equal one gives the same base
  assign seed = seed_lookup(s1_rate_mant_r[RATE_W-2-:SEED_INDEX_W]);
  assign floor_ahead = s1_floor_r - s1_t_next_r;
  assign product = truncated_product_radix4(s1_bytes_mant_r, tpb_single_r, tpb_triple_r);

  always_ff @(posedge i_clk) begin
    s2_tag_r <= s1_tag_r;
    s2_rate_mant_r <= {1'b1, s1_rate_mant_r};
    s2_seed_r <= seed;
    s2_seed_triple_r <= seed_multiple_t'(seed) + (seed_multiple_t'(seed) << 1);
    s2_product_r <= product[PRODUCT_W-1] ? product[PRODUCT_W-1-:MANT_W] : product[PRODUCT_W-2-:MANT_W];
    s2_product_top_r <= product[PRODUCT_W-1];
    s2_exponent_r <= exp_t'(16) + exp_t'(s1_rate_shift_r) - exp_t'(s1_bytes_shift_r)
        - exp_t'(tpb_shift_r);
    s2_zero_r <= s1_bytes_zero_r || tpb_zero_r;
    s2_base_r <= floor_ahead[31] ? s1_t_next_r : s1_floor_r;
  end

  // Stage 3: Newton product. The rate mantissa is rounded up by one LSB so that the product is
  // never below rc * seed, which keeps the reciprocal under 1/rc.
  logic [NEWTON_W-1:0] newton_product;

  logic s3_valid_r;
  logic [TAG_W-1:0] s3_tag_r;
  seed_t s3_seed_r;
  seed_multiple_t s3_seed_triple_r;
  logic [NEWTON_W-1:0] s3_newton_r;
  mant_t s3_product_r;
  exp_t s3_exponent_r;
  logic s3_zero_r;
  stamp_t s3_base_r;

  assign newton_product = newton_product_radix4(
      s2_rate_mant_r, seed_multiple_t'(s2_seed_r), s2_seed_triple_r
  );

  always_ff @(posedge i_clk) begin
    s3_tag_r <= s2_tag_r;
    s3_seed_r <= s2_seed_r;
    s3_seed_triple_r <= s2_seed_triple_r;
    s3_newton_r <= newton_product;
    s3_product_r <= s2_product_r;
    s3_exponent_r <= s2_exponent_r + exp_t'(s2_product_top_r);
    s3_zero_r <= s2_zero_r;
    s3_base_r <= s2_base_r;
  end

  // Stage 4: Newton correction. The one's complement stands in for 2 - d. As d is within 2^-6
  // of one, the correction lies in [16128, 16640) and only its offset from 16128 needs rows.
  logic [CORRECTION_W-1:0] correction;
  logic [OFFSET_W-1:0] offset;
  logic [RECIP_WIDE_W-1:0] reciprocal_wide;

  logic s4_valid_r;
  logic [TAG_W-1:0] s4_tag_r;
  mant_t s4_reciprocal_r;
  mant_t s4_product_r;
  multiple_t s4_product_triple_r;
  exp_t s4_exponent_r;
  logic s4_zero_r;
  stamp_t s4_base_r;

  assign correction = ~s3_newton_r[NEWTON_W-1-:CORRECTION_W];
  assign offset = {~correction[OFFSET_W-1], correction[OFFSET_W-2:0]};
  assign reciprocal_wide = corrected_seed(seed_multiple_t'(s3_seed_r), s3_seed_triple_r, offset);

  always_ff @(posedge i_clk) begin
    s4_tag_r <= s3_tag_r;
    s4_reciprocal_r <= reciprocal_wide[RECIP_WIDE_W-2-:MANT_W];
    s4_product_r <= s3_product_r;
    s4_product_triple_r <= multiple_t'(s3_product_r) + (multiple_t'(s3_product_r) << 1);
    s4_exponent_r <= s3_exponent_r;
    s4_zero_r <= s3_zero_r;
    s4_base_r <= s3_base_r;
  end

  // Stage 5: quotient
  logic s5_valid_r;
  logic [TAG_W-1:0] s5_tag_r;
  logic [PRODUCT_W-1:0] s5_quotient_r;
  exp_t s5_exponent_r;
  logic s5_zero_r;
  stamp_t s5_base_r;

  always_ff @(posedge i_clk) begin
    s5_tag_r <= s4_tag_r;
    s5_quotient_r <= truncated_product_radix4(
        s4_reciprocal_r, multiple_t'(s4_product_r), s4_product_triple_r
    );
    s5_exponent_r <= s4_exponent_r;
    s5_zero_r <= s4_zero_r;
    s5_base_r <= s4_base_r;
  end

  // Stage 6: scale and saturate. The interval is quotient * 2^(exponent + 4) and the quotient
  // is just under 2^26 at least, so an exponent of 2 or more always saturates. A shift of 33 or
  // more clears every bit.
  logic [EXP_W-1:0] right_shift;
  logic [SCALED_W-1:0] scaled;
  logic [31:0] interval;

  logic s6_valid_r;
  logic [TAG_W-1:0] s6_tag_r;
  logic [31:0] s6_interval_r;
  stamp_t s6_base_r;

  assign right_shift = EXP_W'(1) - s5_exponent_r;
  assign scaled = {s5_quotient_r, 5'b0} >> right_shift;

  always_comb begin
    if (s5_zero_r) begin
      interval = '0;
    end else if (s5_exponent_r > exp_t'(1)) begin
      interval = INTERVAL_MAX;
    end else if (scaled[SCALED_W-1:31] != '0) begin
      interval = INTERVAL_MAX;
    end else begin
      interval = scaled[31:0];
    end
  end

  always_ff @(posedge i_clk) begin
    s6_tag_r <= s5_tag_r;
    s6_interval_r <= interval;
    s6_base_r <= s5_base_r;
  end

  // Stage 7: next eligible time
  logic s7_valid_r;
  logic [TAG_W-1:0] s7_tag_r;
  stamp_t s7_t_next_r;

  always_ff @(posedge i_clk) begin
    s7_tag_r <= s6_tag_r;
    s7_t_next_r <= s6_base_r + s6_interval_r;
  end

  // Valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
      s6_valid_r <= 1'b0;
      s7_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      s6_valid_r <= s5_valid_r;
      s7_valid_r <= s6_valid_r;
    end
  end

  // Allowance from the registered rate, delayed to the pacing result
  allow_t allowance;
  allow_t [ALLOW_DELAY-1:0] allowance_delay_r;

  gv_allowance u_allowance (
      .i_clk        (i_clk),
      .i_rc         (s1_rate_r),
      .i_grant_bytes(i_cfg.grant_bytes),
      .i_allow_min  (i_cfg.allow_min),
      .o_allowance  (allowance)
  );

  always_ff @(posedge i_clk) begin
    allowance_delay_r[0] <= allowance;
    for (int stage = 1; stage < ALLOW_DELAY; stage++) begin
      allowance_delay_r[stage] <= allowance_delay_r[stage-1];
    end
  end

  logic unused;
  assign unused = ^{
    i_cfg,
    rate_normal[RATE_W-1],
    rate_normal[RATE_W-MANT_W-1:0],
    bytes_normal[BYTES_W-MANT_W-1:0],
    tpb_normal[TPB_W-MANT_W-1:0],
    floor_ahead[30:0],
    s3_newton_r[NEWTON_W-CORRECTION_W-1:0],
    correction[CORRECTION_W-1:OFFSET_W],
    reciprocal_wide[RECIP_WIDE_W-1],
    reciprocal_wide[SEED_W-1:0]
  };

  assign o_valid = s7_valid_r;
  assign o_t_next = s7_t_next_r;
  assign o_allowance = allowance_delay_r[ALLOW_DELAY-1];
  assign o_tag = s7_tag_r;

`ifndef SYNTHESIS
  // The radix-4 rows against plain products
  a_product_truncation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> (product <= PRODUCT_W'(s1_bytes_mant_r) * PRODUCT_W'(tpb_single_r))
      && (product + PRODUCT_W'(7 * 512) > PRODUCT_W'(s1_bytes_mant_r) * PRODUCT_W'(tpb_single_r)));

  a_newton_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r |-> newton_product == (NEWTON_W'(s2_rate_mant_r) + 1) * NEWTON_W'(s2_seed_r));

  // The seed is within 2^-6 of 1/rc, so the Newton product sits near 1.0
  a_newton_near_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> (s3_newton_r >= NEWTON_W'(32'd4_128_768))
      && (s3_newton_r <= NEWTON_W'(32'd4_259_840)));

  // The correction stays within the offset's range and the reciprocal in [2^13 - 1, 2^14)
  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> (correction >= CORRECTION_W'(16_128)) && (correction <= CORRECTION_W'(16_639)));

  a_reciprocal_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r |-> s4_reciprocal_r >= mant_t'(8191));

  a_product_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && !s3_zero_r |-> s3_product_r[MANT_W-1]);

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_t_next, o_allowance, o_tag}
  ));
`endif

endmodule
