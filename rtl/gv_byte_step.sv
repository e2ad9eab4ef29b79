// Byte counter step of a completion after its catch-up, in three stages with one add each:
// count the bytes, then fire the byte stage at the threshold while rt rises by phase, then
// move rc halfway toward rt. Only the fields a step changes are carried apart from the rest.
module gv_byte_step
  import gv_pkg::*;
(
    input  logic    i_clk,
    input  cfg_t    i_cfg,
    input  rp_ctx_t i_rp,
    input  logic    i_cpl,
    input  bytes_t  i_bytes,
    output rp_ctx_t o_rp
);

  // Fields no step changes
  typedef struct packed {
    alpha_t  alpha_cut;
    tstage_t t_stage;
    tick_t   t_ref;
  } still_t;

  typedef struct packed {
    still_t           still;
    rate_t            rc;
    rate_t            rt;
    bstage_t          b_stage;
    logic [BYTES_W:0] sum;
    logic             cpl;
    logic             hyper;
    logic             additive;
  } count_t;

  typedef struct packed {
    still_t  still;
    rate_t   rc;
    rate_t   rt;
    bstage_t b_stage;
    bytes_t  byte_count;
    logic    fire;
  } fire_t;

  count_t count_nxt;
  count_t count_r;
  fire_t fire_nxt;
  fire_t fire_r;
  rp_ctx_t out_nxt;

  // Count: a sweep adds nothing, so the sum is the old count
  always_comb begin
    bstage_t b_next;
    logic t_past;
    logic b_past_next;
    b_next = (i_rp.b_stage == bstage_t'(BSTAGE_MAX)) ? i_rp.b_stage : i_rp.b_stage + 1'b1;
    t_past = (i_rp.t_stage > i_cfg.stage_f);
    b_past_next = (tstage_t'(b_next) > i_cfg.stage_f);
    count_nxt.still = '{alpha_cut: i_rp.alpha_cut, t_stage: i_rp.t_stage, t_ref: i_rp.t_ref};
    count_nxt.rc = i_rp.rc;
    count_nxt.rt = i_rp.rt;
    count_nxt.b_stage = i_rp.b_stage;
    count_nxt.sum = {1'b0, i_rp.byte_count} + {1'b0, i_cpl ? i_bytes : '0};
    count_nxt.cpl = i_cpl;
    count_nxt.hyper = t_past && b_past_next;
    count_nxt.additive = t_past != b_past_next;
  end

  // Fire at the threshold. The count left over is capped at BYTE_THRESH - 1, which only a
  // sum of twice the threshold or more reaches.
  always_comb begin
    logic [BYTES_W+1:0] over;
    logic [BYTES_W+1:0] over_twice;
    rate_t step;
    logic [RATE_W:0] raised;
    over = {1'b0, count_r.sum} - {2'b0, i_cfg.byte_thresh};
    over_twice = {1'b0, count_r.sum} - {1'b0, i_cfg.byte_thresh, 1'b0};
    if (count_r.hyper) step = i_cfg.rate_hai;
    else if (count_r.additive) step = i_cfg.rate_ai;
    else step = '0;
    raised = {1'b0, count_r.rt} + {1'b0, step};
    fire_nxt.still = count_r.still;
    fire_nxt.rc = count_r.rc;
    fire_nxt.fire = count_r.cpl && !over[BYTES_W+1];
    fire_nxt.rt = count_r.rt;
    fire_nxt.b_stage = count_r.b_stage;
    fire_nxt.byte_count = count_r.sum[BYTES_W-1:0];
    if (fire_nxt.fire) begin
      fire_nxt.rt = (raised > {1'b0, i_cfg.rate_max}) ? i_cfg.rate_max : raised[RATE_W-1:0];
      if (count_r.b_stage != bstage_t'(BSTAGE_MAX)) fire_nxt.b_stage = count_r.b_stage + 1'b1;
      fire_nxt.byte_count = over_twice[BYTES_W+1] ? over[BYTES_W-1:0] :
          (i_cfg.byte_thresh - 1'b1);
    end
  end

  // Halfway step of rc
  logic [RATE_W:0] rate_total;

  assign rate_total = {1'b0, fire_r.rc} + {1'b0, fire_r.rt};

  always_comb begin
    out_nxt = '{
        rc: fire_r.fire ? rate_total[RATE_W:1] : fire_r.rc,
        rt: fire_r.rt,
        alpha_cut: fire_r.still.alpha_cut,
        t_stage: fire_r.still.t_stage,
        b_stage: fire_r.b_stage,
        byte_count: fire_r.byte_count,
        t_ref: fire_r.still.t_ref
    };
  end

  always_ff @(posedge i_clk) begin
    count_r <= count_nxt;
    fire_r <= fire_nxt;
    o_rp <= out_nxt;
  end

  // Bit 0 of the rate total is the dropped half
  logic unused_bits;
  assign unused_bits = ^{i_cfg, rate_total[0]};

endmodule
