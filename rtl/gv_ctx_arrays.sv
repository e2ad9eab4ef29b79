// Context arrays of the cache. The NP array has two copies behind one write
// register, one read by lane F and one by sweeps and evictions, and two side
// entries that hold fill and sweep updates until a cycle in which lane F
// writes nothing. The RP and TX arrays each sit in four banks, bank = way, and
// serve three requesters (0 lane F cut path, 1 lane T main slot, 2 lane T
// light slot) whose port use the bank scheduler has already made conflict free.
module gv_ctx_arrays
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int REQUESTERS = 3,
    localparam int LINES = cache_lines(BUILD),
    localparam int SETS = LINES / WAYS,
    localparam int SET_BITS = ceil_log2(SETS),
    localparam int LINE_BITS = ceil_log2(LINES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // NP writes
    input  np_write_t i_np_write,
    input  np_write_t i_np_fill,
    input  np_write_t i_np_sweep,
    output np_write_t o_np_last,
    output np_write_t o_np_fill_entry,
    output np_write_t o_np_sweep_entry,

    // NP reads
    input  logic      i_np1_re,
    input  line_t     i_np1_line,
    output np_entry_t o_np1_data,
    input  logic      i_np2_re,
    input  line_t     i_np2_line,
    output np_entry_t o_np2_data,

    // RP and TX banks
    input  logic    [REQUESTERS-1:0] i_rp_re,
    input  line_t   [REQUESTERS-1:0] i_rp_rline,
    output rp_ctx_t [REQUESTERS-1:0] o_rp_rdata,
    input  logic    [REQUESTERS-1:0] i_rp_we,
    input  line_t   [REQUESTERS-1:0] i_rp_wline,
    input  rp_ctx_t [REQUESTERS-1:0] i_rp_wdata,
    input  logic    [REQUESTERS-1:0] i_tx_re,
    input  line_t   [REQUESTERS-1:0] i_tx_rline,
    output tx_ctx_t [REQUESTERS-1:0] o_tx_rdata,
    input  logic    [REQUESTERS-1:0] i_tx_we,
    input  line_t   [REQUESTERS-1:0] i_tx_wline,
    input  tx_ctx_t [REQUESTERS-1:0] i_tx_wdata
);

  function automatic logic [LINE_BITS-1:0] line_index(line_t line);
    return {line.way, line.set[SET_BITS-1:0]};
  endfunction

  // Side entries
  np_write_t fill_entry_r;
  np_write_t fill_entry_nxt;
  np_write_t sweep_entry_r;
  np_write_t sweep_entry_nxt;
  np_write_t np_write;
  logic land_fill;
  logic land_sweep;

  assign land_fill  = !i_np_write.valid && fill_entry_r.valid;
  assign land_sweep = !i_np_write.valid && !fill_entry_r.valid && sweep_entry_r.valid;

  always_comb begin
    np_write = i_np_write;
    if (land_fill) np_write = fill_entry_r;
    if (land_sweep) np_write = sweep_entry_r;
  end

  always_comb begin
    fill_entry_nxt = fill_entry_r;
    if (land_fill) fill_entry_nxt.valid = 1'b0;
    if (i_np_write.valid && (line_index(i_np_write.line) == line_index(fill_entry_r.line)))
      fill_entry_nxt.valid = 1'b0;
    if (i_np_fill.valid) fill_entry_nxt = i_np_fill;

    // A lane F write or a new fill of the line makes the sweep result stale
    sweep_entry_nxt = sweep_entry_r;
    if (land_sweep) sweep_entry_nxt.valid = 1'b0;
    if (i_np_sweep.valid) sweep_entry_nxt = i_np_sweep;
    if (i_np_write.valid && (line_index(i_np_write.line) == line_index(sweep_entry_nxt.line))) begin
      sweep_entry_nxt.valid = 1'b0;
    end
    if (i_np_fill.valid && (line_index(i_np_fill.line) == line_index(sweep_entry_nxt.line))) begin
      sweep_entry_nxt.valid = 1'b0;
    end
  end

  // Write register, shared by both copies and seen by the lanes as o_np_last
  np_write_t last_r;
  np_entry_t landed_r;
  logic [LINE_BITS-1:0] last_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_entry_r.valid <= 1'b0;
      sweep_entry_r.valid <= 1'b0;
      last_r.valid <= 1'b0;
    end else begin
      fill_entry_r.valid <= fill_entry_nxt.valid;
      sweep_entry_r.valid <= sweep_entry_nxt.valid;
      last_r.valid <= np_write.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    fill_entry_r.line <= fill_entry_nxt.line;
    fill_entry_r.entry <= fill_entry_nxt.entry;
    sweep_entry_r.line <= sweep_entry_nxt.line;
    sweep_entry_r.entry <= sweep_entry_nxt.entry;
    last_r.line <= np_write.line;
    last_r.entry <= np_write.entry;
    landed_r <= last_r.entry;
  end

  assign last_index = line_index(last_r.line);
  assign o_np_last = last_r;
  assign o_np_fill_entry = fill_entry_r;
  assign o_np_sweep_entry = sweep_entry_r;

  // NP copies. A read of the line being written takes the word from
  // landed_r a cycle later. Both selects of each output are flops, so that
  // an output bit is a single AND-OR.
  logic np1_bypass;
  logic np2_bypass;
  logic np1_bypass_r;
  logic np2_bypass_r;
  logic np1_direct_r;
  logic np2_direct_r;
  np_entry_t np1_ram_data;
  np_entry_t np2_ram_data;

  assign np1_bypass = last_r.valid && (line_index(i_np1_line) == last_index);
  assign np2_bypass = last_r.valid && (line_index(i_np2_line) == last_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      np1_bypass_r <= 1'b0;
      np2_bypass_r <= 1'b0;
      np1_direct_r <= 1'b0;
      np2_direct_r <= 1'b0;
    end else begin
      np1_bypass_r <= np1_bypass;
      np2_bypass_r <= np2_bypass;
      np1_direct_r <= !np1_bypass;
      np2_direct_r <= !np2_bypass;
    end
  end

  gv_ram_1r1w #(
      .WIDTH(NP_ENTRY_W),
      .DEPTH(LINES)
  ) u_np_lane_f (
      .i_clk  (i_clk),
      .i_we   (last_r.valid),
      .i_waddr(last_index),
      .i_wdata(last_r.entry),
      .i_re   (i_np1_re),
      .i_raddr(line_index(i_np1_line)),
      .o_rdata(np1_ram_data)
  );

  gv_ram_1r1w #(
      .WIDTH(NP_ENTRY_W),
      .DEPTH(LINES)
  ) u_np_sweep (
      .i_clk  (i_clk),
      .i_we   (last_r.valid),
      .i_waddr(last_index),
      .i_wdata(last_r.entry),
      .i_re   (i_np2_re),
      .i_raddr(line_index(i_np2_line)),
      .o_rdata(np2_ram_data)
  );

  assign o_np1_data = ({NP_ENTRY_W{np1_bypass_r}} & landed_r)
      | ({NP_ENTRY_W{np1_direct_r}} & np1_ram_data);
  assign o_np2_data = ({NP_ENTRY_W{np2_bypass_r}} & landed_r)
      | ({NP_ENTRY_W{np2_direct_r}} & np2_ram_data);

  // RP and TX banks
  gv_ctx_ram #(
      .WIDTH     (RP_CTX_W),
      .SETS      (SETS),
      .REQUESTERS(REQUESTERS)
  ) u_rp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_rp_re),
      .i_rline(i_rp_rline),
      .o_rdata(o_rp_rdata),
      .i_we   (i_rp_we),
      .i_wline(i_rp_wline),
      .i_wdata(i_rp_wdata)
  );

  gv_ctx_ram #(
      .WIDTH     (TX_CTX_W),
      .SETS      (SETS),
      .REQUESTERS(REQUESTERS)
  ) u_tx (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_tx_re),
      .i_rline(i_tx_rline),
      .o_rdata(o_tx_rdata),
      .i_we   (i_tx_we),
      .i_wline(i_tx_wline),
      .i_wdata(i_tx_wdata)
  );

`ifndef SYNTHESIS
  // A side entry is only replaced by an update of its own line
  a_fill_entry_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_np_fill.valid && fill_entry_r.valid && !land_fill |-> i_np_fill.line == fill_entry_r.line);

  a_sweep_entry_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_np_sweep.valid |-> !sweep_entry_r.valid || land_sweep);

  a_np_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_np_write.valid, i_np_fill.valid, i_np_sweep.valid, i_np1_re, i_np2_re}
  ));
`endif

endmodule
