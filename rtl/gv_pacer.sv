// Pacing plug-in for lane T. Each op returns t_next = max(t_next, now - SLACK) + interval with
// interval = bytes * TPB * 2^12 / rc in 16.16 ticks, and the grant allowance for rc. We normalize
// the three operands, take 1/rc from a 128-entry seed and one Newton step, and form the product
// from 16-bit partial products, so the interval never exceeds the exact value and falls short of
// it by less than 2^-14 relative plus one LSB.
module gv_pacer
  import gv_pkg::*;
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

  localparam int SEED_INDEX_W = 7;
  localparam int SEED_W = 12;
  localparam int SEED_ENTRIES = 1 << SEED_INDEX_W;
  localparam int TPB_W = 32;
  localparam int SHIFT_W = 5;
  localparam int EXP_W = 8;
  localparam int ALLOW_DELAY = PACER_LAT - 1 - ALLOW_LAT;
  localparam logic [31:0] INTERVAL_MAX = 32'h7FFF_FFFF;

  typedef logic [SEED_W-1:0] seed_t;

  // Reciprocal seeds: entry i covers rc mantissas [1 + i/128, 1 + (i+1)/128) and holds
  // round(2^12 / midpoint). The table is built at elaboration.
  function automatic seed_t seed_value(int index);
    int denominator;
    denominator = 2 * SEED_ENTRIES + 1 + 2 * index;
    return seed_t'(((1 << 21) / denominator + 1) / 2);
  endfunction

  function automatic seed_t seed_lookup(logic [SEED_INDEX_W-1:0] index);
    seed_t table_value[SEED_ENTRIES];
    for (int entry = 0; entry < SEED_ENTRIES; entry++) begin
      table_value[entry] = seed_value(entry);
    end
    return table_value[index];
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

  // Modular stamp order: a is before b
  function automatic logic stamp_before(stamp_t a, stamp_t b);
    logic [31:0] difference;
    difference = b - a;
    return !difference[31] && (difference != '0);
  endfunction

  // TPB normalized in the background
  logic [TPB_W-1:0] tpb_mant_r;
  logic [SHIFT_W-1:0] tpb_shift_r;
  logic tpb_zero_r;
  logic [SHIFT_W-1:0] tpb_shift_nxt;

  assign tpb_shift_nxt = leading_zeros_32(i_cfg.tpb);

  always_ff @(posedge i_clk) begin
    tpb_mant_r  <= i_cfg.tpb << tpb_shift_nxt;
    tpb_shift_r <= tpb_shift_nxt;
    tpb_zero_r  <= (i_cfg.tpb == '0);
  end

  // Stage 1: normalize rate and bytes, slack floor
  rate_t rate_nonzero;
  logic [SHIFT_W-1:0] rate_shift_nxt;
  logic [SHIFT_W-1:0] bytes_shift_nxt;

  logic s1_valid_r;
  logic [TAG_W-1:0] s1_tag_r;
  rate_t s1_rate_mant_r;
  logic [SHIFT_W-1:0] s1_rate_shift_r;
  bytes_t s1_bytes_mant_r;
  logic [SHIFT_W-1:0] s1_bytes_shift_r;
  logic [TPB_W-1:0] s1_tpb_mant_r;
  logic [SHIFT_W-1:0] s1_tpb_shift_r;
  logic s1_zero_r;
  rate_t s1_rate_r;
  stamp_t s1_t_next_r;
  stamp_t s1_floor_r;

  assign rate_nonzero = (i_rc == '0) ? rate_t'(1) : i_rc;
  assign rate_shift_nxt = leading_zeros_20(rate_nonzero);
  assign bytes_shift_nxt = leading_zeros_24(i_bytes);

  always_ff @(posedge i_clk) begin
    s1_tag_r <= i_tag;
    s1_rate_mant_r <= rate_nonzero << rate_shift_nxt;
    s1_rate_shift_r <= rate_shift_nxt;
    s1_bytes_mant_r <= i_bytes << bytes_shift_nxt;
    s1_bytes_shift_r <= bytes_shift_nxt;
    s1_tpb_mant_r <= tpb_mant_r;
    s1_tpb_shift_r <= tpb_shift_r;
    s1_zero_r <= (i_bytes == '0) || tpb_zero_r;
    s1_rate_r <= rate_nonzero;
    s1_t_next_r <= i_t_next;
    s1_floor_r <= '{tick: i_now.tick - i_cfg.slack, frac: i_now.frac};
  end

  // Stage 2: seed, partial products of bytes * TPB, base
  logic s2_valid_r;
  logic [TAG_W-1:0] s2_tag_r;
  rate_t s2_rate_mant_r;
  seed_t s2_seed_r;
  logic [31:0] s2_product_high_r;
  logic [23:0] s2_product_lh_r;
  logic signed [EXP_W-1:0] s2_exponent_r;
  logic s2_zero_r;
  stamp_t s2_base_r;

  always_ff @(posedge i_clk) begin
    s2_tag_r <= s1_tag_r;
    s2_rate_mant_r <= s1_rate_mant_r;
    s2_seed_r <= seed_lookup(s1_rate_mant_r[RATE_W-2-:SEED_INDEX_W]);
    s2_product_high_r <= 32'((48'(s1_bytes_mant_r[23:8]) * 48'(s1_tpb_mant_r)) >> 16);
    s2_product_lh_r <= s1_bytes_mant_r[7:0] * s1_tpb_mant_r[31:16];
    s2_exponent_r <= EXP_W'(17) + EXP_W'(s1_rate_shift_r) - EXP_W'(s1_bytes_shift_r)
        - EXP_W'(s1_tpb_shift_r);
    s2_zero_r <= s1_zero_r;
    s2_base_r <= stamp_before(s1_t_next_r, s1_floor_r) ? s1_floor_r : s1_t_next_r;
  end

  // Stage 3: first Newton product, bytes * TPB top word
  logic s3_valid_r;
  logic [TAG_W-1:0] s3_tag_r;
  seed_t s3_seed_r;
  logic [31:0] s3_estimate_r;
  logic [31:0] s3_product_r;
  logic signed [EXP_W-1:0] s3_exponent_r;
  logic s3_zero_r;
  stamp_t s3_base_r;

  always_ff @(posedge i_clk) begin
    s3_tag_r <= s2_tag_r;
    s3_seed_r <= s2_seed_r;
    s3_estimate_r <= s2_rate_mant_r * s2_seed_r;
    s3_product_r <= s2_product_high_r + 32'(s2_product_lh_r >> 8);
    s3_exponent_r <= s2_exponent_r;
    s3_zero_r <= s2_zero_r;
    s3_base_r <= s2_base_r;
  end

  // Stage 4: Newton correction. The one's complement stands in for 2 - d and keeps
  // the reciprocal below 1/rc.
  logic [19:0] correction_top;
  logic [31:0] reciprocal_wide;

  logic s4_valid_r;
  logic [TAG_W-1:0] s4_tag_r;
  logic [19:0] s4_reciprocal_r;
  logic [31:0] s4_product_r;
  logic signed [EXP_W-1:0] s4_exponent_r;
  logic s4_zero_r;
  stamp_t s4_base_r;

  assign correction_top  = ~s3_estimate_r[31:12];
  assign reciprocal_wide = s3_seed_r * correction_top;

  always_ff @(posedge i_clk) begin
    s4_tag_r <= s3_tag_r;
    s4_reciprocal_r <= reciprocal_wide[30:11];
    s4_product_r <= s3_product_r[31] ? s3_product_r : (s3_product_r << 1);
    s4_exponent_r <= s3_product_r[31] ? s3_exponent_r : (s3_exponent_r - EXP_W'(1));
    s4_zero_r <= s3_zero_r;
    s4_base_r <= s3_base_r;
  end

  // Stage 5: partial products of the quotient
  logic s5_valid_r;
  logic [TAG_W-1:0] s5_tag_r;
  logic [31:0] s5_quotient_high_r;
  logic [31:0] s5_quotient_lh_r;
  logic signed [EXP_W-1:0] s5_exponent_r;
  logic s5_zero_r;
  stamp_t s5_base_r;

  always_ff @(posedge i_clk) begin
    s5_tag_r <= s4_tag_r;
    s5_quotient_high_r <= 32'((36'(s4_product_r[31:16]) * 36'(s4_reciprocal_r)) >> 4);
    s5_quotient_lh_r <= s4_product_r[15:0] * s4_reciprocal_r[19:4];
    s5_exponent_r <= s4_exponent_r;
    s5_zero_r <= s4_zero_r;
    s5_base_r <= s4_base_r;
  end

  // Stage 6: quotient sum
  logic s6_valid_r;
  logic [TAG_W-1:0] s6_tag_r;
  logic [31:0] s6_quotient_r;
  logic signed [EXP_W-1:0] s6_exponent_r;
  logic s6_zero_r;
  stamp_t s6_base_r;

  always_ff @(posedge i_clk) begin
    s6_tag_r <= s5_tag_r;
    s6_quotient_r <= s5_quotient_high_r + (s5_quotient_lh_r >> 16);
    s6_exponent_r <= s5_exponent_r;
    s6_zero_r <= s5_zero_r;
    s6_base_r <= s5_base_r;
  end

  // Stage 7: scale, saturate and add. The interval is quotient * 2^exponent, and the
  // quotient is at least 2^30, so any positive exponent saturates.
  logic [EXP_W-1:0] right_shift;
  logic saturate;
  logic [31:0] interval;

  logic s7_valid_r;
  logic [TAG_W-1:0] s7_tag_r;
  stamp_t s7_t_next_r;

  assign right_shift = EXP_W'(-s6_exponent_r);
  assign saturate = (s6_exponent_r > 0) || ((s6_exponent_r == 0) && s6_quotient_r[31]);

  always_comb begin
    if (s6_zero_r) begin
      interval = '0;
    end else if (saturate) begin
      interval = INTERVAL_MAX;
    end else if (right_shift >= EXP_W'(32)) begin
      interval = '0;
    end else begin
      interval = s6_quotient_r >> right_shift[4:0];
    end
  end

  always_ff @(posedge i_clk) begin
    s7_tag_r <= s6_tag_r;
    s7_t_next_r <= s6_base_r + interval;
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
  assign unused = ^{i_cfg, s3_estimate_r[11:0], reciprocal_wide[31], reciprocal_wide[10:0]};

  assign o_valid = s7_valid_r;
  assign o_t_next = s7_t_next_r;
  assign o_allowance = allowance_delay_r[ALLOW_DELAY-1];
  assign o_tag = s7_tag_r;

`ifndef SYNTHESIS
  // The Newton step lands in [2^18, 2^20)
  a_reciprocal_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> !reciprocal_wide[31] && (reciprocal_wide[30] || reciprocal_wide[29]));

  a_product_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r && !s4_zero_r |-> s4_product_r[31]);

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_t_next, o_allowance, o_tag}
  ));
`endif

endmodule
