// Context arrays of the cache. The NP array has two copies, one read by lane
// F and one by sweeps and evictions, and two side entries that hold fill and
// sweep updates until a cycle in which lane F writes nothing. The RP and TX
// arrays each sit in four banks, bank = way, and serve three requesters
// (0 lane F cut path, 1 lane T main slot, 2 lane T light slot) whose port use
// the bank scheduler has already made conflict free.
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
    if (i_np_write.valid && (i_np_write.line == fill_entry_r.line)) fill_entry_nxt.valid = 1'b0;
    if (i_np_fill.valid) fill_entry_nxt = i_np_fill;

    // A lane F write or a new fill of the line makes the sweep result stale
    sweep_entry_nxt = sweep_entry_r;
    if (land_sweep) sweep_entry_nxt.valid = 1'b0;
    if (i_np_sweep.valid) sweep_entry_nxt = i_np_sweep;
    if (i_np_write.valid && (i_np_write.line == sweep_entry_nxt.line)) begin
      sweep_entry_nxt.valid = 1'b0;
    end
    if (i_np_fill.valid && (i_np_fill.line == sweep_entry_nxt.line)) sweep_entry_nxt.valid = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_entry_r.valid <= 1'b0;
      sweep_entry_r.valid <= 1'b0;
      o_np_last.valid <= 1'b0;
    end else begin
      fill_entry_r.valid <= fill_entry_nxt.valid;
      sweep_entry_r.valid <= sweep_entry_nxt.valid;
      o_np_last.valid <= np_write.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    fill_entry_r.line <= fill_entry_nxt.line;
    fill_entry_r.entry <= fill_entry_nxt.entry;
    sweep_entry_r.line <= sweep_entry_nxt.line;
    sweep_entry_r.entry <= sweep_entry_nxt.entry;
    o_np_last.line <= np_write.line;
    o_np_last.entry <= np_write.entry;
  end

  assign o_np_fill_entry  = fill_entry_r;
  assign o_np_sweep_entry = sweep_entry_r;

  // NP copies
  gv_ctx_ram #(
      .WIDTH(NP_ENTRY_W),
      .DEPTH(LINES)
  ) u_np_lane_f (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (np_write.valid),
      .i_waddr(line_index(np_write.line)),
      .i_wdata(np_write.entry),
      .i_re   (i_np1_re),
      .i_raddr(line_index(i_np1_line)),
      .o_rdata(o_np1_data)
  );

  gv_ctx_ram #(
      .WIDTH(NP_ENTRY_W),
      .DEPTH(LINES)
  ) u_np_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (np_write.valid),
      .i_waddr(line_index(np_write.line)),
      .i_wdata(np_write.entry),
      .i_re   (i_np2_re),
      .i_raddr(line_index(i_np2_line)),
      .o_rdata(o_np2_data)
  );

  // Requester to bank routing
  logic [WAYS-1:0][REQUESTERS-1:0] rp_read_hit;
  logic [WAYS-1:0][REQUESTERS-1:0] rp_write_hit;
  logic [WAYS-1:0][REQUESTERS-1:0] tx_read_hit;
  logic [WAYS-1:0][REQUESTERS-1:0] tx_write_hit;
  logic [REQUESTERS-1:0][WAY_W-1:0] rp_read_bank_r;
  logic [REQUESTERS-1:0][WAY_W-1:0] tx_read_bank_r;
  rp_ctx_t [WAYS-1:0] rp_bank_rdata;
  tx_ctx_t [WAYS-1:0] tx_bank_rdata;

  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      for (int req = 0; req < REQUESTERS; req++) begin
        rp_read_hit[bank][req]  = i_rp_re[req] && (i_rp_rline[req].way == WAY_W'(bank));
        rp_write_hit[bank][req] = i_rp_we[req] && (i_rp_wline[req].way == WAY_W'(bank));
        tx_read_hit[bank][req]  = i_tx_re[req] && (i_tx_rline[req].way == WAY_W'(bank));
        tx_write_hit[bank][req] = i_tx_we[req] && (i_tx_wline[req].way == WAY_W'(bank));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int req = 0; req < REQUESTERS; req++) begin
      if (i_rp_re[req]) rp_read_bank_r[req] <= i_rp_rline[req].way;
      if (i_tx_re[req]) tx_read_bank_r[req] <= i_tx_rline[req].way;
    end
  end

  always_comb begin
    for (int req = 0; req < REQUESTERS; req++) begin
      o_rp_rdata[req] = rp_bank_rdata[rp_read_bank_r[req]];
      o_tx_rdata[req] = tx_bank_rdata[tx_read_bank_r[req]];
    end
  end

  for (genvar bank = 0; bank < WAYS; bank++) begin : g_bank
    logic rp_re;
    logic rp_we;
    logic tx_re;
    logic tx_we;
    logic [SET_BITS-1:0] rp_raddr;
    logic [SET_BITS-1:0] rp_waddr;
    logic [SET_BITS-1:0] tx_raddr;
    logic [SET_BITS-1:0] tx_waddr;
    rp_ctx_t rp_wdata;
    tx_ctx_t tx_wdata;

    // Port muxes
    always_comb begin
      rp_raddr = '0;
      rp_waddr = '0;
      tx_raddr = '0;
      tx_waddr = '0;
      rp_wdata = '0;
      tx_wdata = '0;
      for (int req = 0; req < REQUESTERS; req++) begin
        if (rp_read_hit[bank][req]) rp_raddr = i_rp_rline[req].set[SET_BITS-1:0];
        if (rp_write_hit[bank][req]) begin
          rp_waddr = i_rp_wline[req].set[SET_BITS-1:0];
          rp_wdata = i_rp_wdata[req];
        end
        if (tx_read_hit[bank][req]) tx_raddr = i_tx_rline[req].set[SET_BITS-1:0];
        if (tx_write_hit[bank][req]) begin
          tx_waddr = i_tx_wline[req].set[SET_BITS-1:0];
          tx_wdata = i_tx_wdata[req];
        end
      end
    end

    assign rp_re = |rp_read_hit[bank];
    assign rp_we = |rp_write_hit[bank];
    assign tx_re = |tx_read_hit[bank];
    assign tx_we = |tx_write_hit[bank];

    gv_ctx_ram #(
        .WIDTH(RP_CTX_W),
        .DEPTH(SETS)
    ) u_rp (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (rp_we),
        .i_waddr(rp_waddr),
        .i_wdata(rp_wdata),
        .i_re   (rp_re),
        .i_raddr(rp_raddr),
        .o_rdata(rp_bank_rdata[bank])
    );

    gv_ctx_ram #(
        .WIDTH(TX_CTX_W),
        .DEPTH(SETS)
    ) u_tx (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (tx_we),
        .i_waddr(tx_waddr),
        .i_wdata(tx_wdata),
        .i_re   (tx_re),
        .i_raddr(tx_raddr),
        .o_rdata(tx_bank_rdata[bank])
    );

`ifndef SYNTHESIS
    // One user per port and bank
    a_rp_read_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rp_read_hit[bank]));
    a_rp_write_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rp_write_hit[bank]))
    else $error("two RP writes to bank %0d", bank);
    a_tx_read_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tx_read_hit[bank]));
    a_tx_write_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tx_write_hit[bank]))
    else $error("two TX writes to bank %0d", bank);
`endif
  end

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
