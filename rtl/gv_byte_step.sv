// Byte counter step of a completion after its catch-up, in three stages
// with one add each: count the bytes, fire the byte stage at the threshold,
// then raise rt by phase and move rc halfway toward it.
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

  typedef struct packed {
    rp_ctx_t          rp;
    logic             cpl;
    logic [BYTES_W:0] sum;
    logic [RATE_W:0]  raised_ai;
    logic [RATE_W:0]  raised_hai;
    logic             t_past;
    bstage_t          b_next;
    logic             b_past_next;
  } step1_t;

  typedef struct packed {
    rp_ctx_t          rp;
    logic             cpl;
    logic             fire;
    logic [BYTES_W:0] count;
    logic [RATE_W:0]  rt_capped;
    bstage_t          b_next;
  } step2_t;

  step1_t step1_nxt;
  step1_t step1_r;
  step2_t step2_nxt;
  step2_t step2_r;
  rp_ctx_t step3_nxt;
  logic step3_half;
  bytes_t thresh_less_one_r;

  always_ff @(posedge i_clk) begin
    thresh_less_one_r <= i_cfg.byte_thresh - 1'b1;
  end

  always_comb begin
    rp_ctx_t caught;
    caught = i_rp;
    step1_nxt.rp = caught;
    step1_nxt.cpl = i_cpl;
    step1_nxt.sum = {1'b0, caught.byte_count} + {1'b0, i_bytes};
    step1_nxt.raised_ai = {1'b0, caught.rt} + {1'b0, i_cfg.rate_ai};
    step1_nxt.raised_hai = {1'b0, caught.rt} + {1'b0, i_cfg.rate_hai};
    step1_nxt.t_past = (caught.t_stage > i_cfg.stage_f);
    step1_nxt.b_next = (caught.b_stage == bstage_t'(BSTAGE_MAX)) ? caught.b_stage
        : caught.b_stage + 1'b1;
    step1_nxt.b_past_next = (tstage_t'(step1_nxt.b_next) > i_cfg.stage_f);
  end

  always_comb begin
    logic [BYTES_W+1:0] over;
    logic [RATE_W:0] raised;
    over = {1'b0, step1_r.sum} - {2'b0, i_cfg.byte_thresh};
    step2_nxt.rp = step1_r.rp;
    step2_nxt.cpl = step1_r.cpl;
    step2_nxt.fire = step1_r.cpl && !over[BYTES_W+1];
    step2_nxt.count = step2_nxt.fire ? over[BYTES_W:0] : step1_r.sum;
    if (step1_r.t_past && step1_r.b_past_next) begin
      raised = step1_r.raised_hai;
    end else if (step1_r.t_past || step1_r.b_past_next) begin
      raised = step1_r.raised_ai;
    end else begin
      raised = {1'b0, step1_r.rp.rt};
    end
    step2_nxt.rt_capped = (raised > {1'b0, i_cfg.rate_max}) ? {1'b0, i_cfg.rate_max} : raised;
    step2_nxt.b_next = step1_r.b_next;
  end

  always_comb begin
    logic [  RATE_W:0] sum;
    logic [RATE_W-1:0] mean;
    sum = {1'b0, step2_r.rp.rc} + step2_r.rt_capped;
    mean = sum[RATE_W:1];
    step3_half = sum[0];
    step3_nxt = step2_r.rp;
    if (step2_r.fire) begin
      step3_nxt.rc = mean;
      step3_nxt.rt = rate_t'(step2_r.rt_capped);
      step3_nxt.b_stage = step2_r.b_next;
    end
    if (step2_r.cpl) begin
      step3_nxt.byte_count = (step2_r.count > {1'b0, thresh_less_one_r}) ? thresh_less_one_r
          : bytes_t'(step2_r.count);
    end
  end

  always_ff @(posedge i_clk) begin
    step1_r <= step1_nxt;
    step2_r <= step2_nxt;
    o_rp <= step3_nxt;
  end

  // Bit 0 of the rate sum is the dropped half
  logic unused_bits;
  assign unused_bits = ^{step3_half, i_cfg};

endmodule
