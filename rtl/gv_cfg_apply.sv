// Configuration the lanes run on: the written registers with the last finished TIMER and reciprocal
module gv_cfg_apply
  import gv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // From the register file
    input  cfg_t        i_cfg_written,
    input  logic        i_timer_written,
    output logic [31:0] o_timer_recip,

    // Initialisation of the cache and of the reciprocal
    input  logic i_cache_init_busy,
    output logic o_init_busy,

    output cfg_t o_cfg
);

  tick_t        timer_applied;
  logic  [31:0] timer_recip;
  logic         recip_busy;

  // Reciprocal of the recovery timer
  gv_timer_recip u_timer_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_timer_written),
      .i_timer(i_cfg_written.timer),
      .o_timer(timer_applied),
      .o_recip(timer_recip),
      .o_busy (recip_busy)
  );

  assign o_timer_recip = timer_recip;
  assign o_init_busy   = i_cache_init_busy || recip_busy;

  // The register file returns the same reciprocal in its timer_recip field, and we take it from
  // the divider here as well, so the pair is built in one place.
  always_comb begin
    o_cfg = i_cfg_written;
    o_cfg.timer = timer_applied;
    o_cfg.timer_recip = timer_recip;
  end

`ifndef SYNTHESIS
  // A written TIMER holds the block busy until its reciprocal is ready
  a_write_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_timer_written |=> o_init_busy);

  // The applied TIMER moves only in the cycle its reciprocal is done
  a_timer_with_recip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$stable(
      o_cfg.timer
  ) |-> $past(
      recip_busy
  ) && !recip_busy);

  a_recip_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg_written.timer_recip == timer_recip);
`endif

endmodule
