// Context arrays of the cache. The NP array sits in four banks by way, each
// with two copies (one read by lane F, one by sweeps and evictions), and two
// side entries hold fill and sweep updates until a cycle in which lane F
// writes another bank. An entry that has waited 32 cycles claims a cycle in
// which lane F takes nothing. The RP and TX arrays each sit in four banks and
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
    output logic      o_np_claim,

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

  // An entry claims a cycle at this age, and lands by BOUND_AGE at the latest
  localparam int AGE_W = 6;
  localparam int CLAIM_AGE = 32;
  localparam int BOUND_AGE = 46;
  localparam int CLAIM_SPACING = 4;

  typedef logic [AGE_W-1:0] age_t;

  function automatic logic [LINE_BITS-1:0] line_index(line_t line);
    return {line.way, line.set[SET_BITS-1:0]};
  endfunction

  function automatic logic same_line(line_t a, line_t b);
    return line_index(a) == line_index(b);
  endfunction

  // Side entries. An entry is pending until it lands, and it is written from
  // its own register in the cycle after, where readers still forward from it.
  np_write_t fill_entry_r;
  np_write_t sweep_entry_r;
  logic fill_writing_r;
  logic sweep_writing_r;
  age_t fill_age_r;
  age_t sweep_age_r;
  logic [2:0] claim_wait_r;
  logic fill_blocked;
  logic sweep_blocked;
  logic sweep_first;
  logic land_fill;
  logic land_sweep;
  logic fill_dropped;
  logic sweep_dropped;
  logic sweep_written;
  logic sweep_refilled;
  logic fill_pending_nxt;
  logic sweep_pending_nxt;

  assign fill_blocked = i_np_write.valid && (i_np_write.line.way == fill_entry_r.line.way);
  assign sweep_blocked = i_np_write.valid && (i_np_write.line.way == sweep_entry_r.line.way);

  // The older entry goes first in a bank. Only a sweep posted behind a fill
  // of its line needs this order, and the fill is then always the older.
  assign sweep_first = sweep_entry_r.valid && (!fill_entry_r.valid || (sweep_age_r > fill_age_r));
  assign land_fill = fill_entry_r.valid && !fill_blocked
      && !(sweep_first && (sweep_entry_r.line.way == fill_entry_r.line.way));
  assign land_sweep = sweep_entry_r.valid && !sweep_blocked
      && !(!sweep_first && fill_entry_r.valid && (fill_entry_r.line.way == sweep_entry_r.line.way));

  // A lane F write of the line already holds the entry's word. A new fill
  // of the line makes the sweep result stale, even while it lands.
  assign fill_dropped = i_np_write.valid && same_line(i_np_write.line, fill_entry_r.line);
  assign sweep_written = i_np_write.valid && same_line(i_np_write.line, sweep_entry_r.line);
  assign sweep_refilled = i_np_fill.valid && same_line(i_np_fill.line, sweep_entry_r.line);
  assign sweep_dropped = sweep_written || sweep_refilled;
  assign fill_pending_nxt = i_np_fill.valid || (fill_entry_r.valid && !land_fill && !fill_dropped);
  assign sweep_pending_nxt = i_np_sweep.valid
      || (sweep_entry_r.valid && !land_sweep && !sweep_dropped);

  // Claim a lane F bubble for an old entry, at most once in five cycles,
  // because a claim takes four cycles to empty lane F's decide stage
  logic overdue;

  assign overdue = (fill_entry_r.valid && (fill_age_r >= AGE_W'(CLAIM_AGE)))
      || (sweep_entry_r.valid && (sweep_age_r >= AGE_W'(CLAIM_AGE)));
  assign o_np_claim = overdue && (claim_wait_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_entry_r.valid <= 1'b0;
      sweep_entry_r.valid <= 1'b0;
      fill_writing_r <= 1'b0;
      sweep_writing_r <= 1'b0;
      fill_age_r <= '0;
      sweep_age_r <= '0;
      claim_wait_r <= '0;
    end else begin
      fill_entry_r.valid <= fill_pending_nxt;
      sweep_entry_r.valid <= sweep_pending_nxt;
      fill_writing_r <= land_fill;
      sweep_writing_r <= land_sweep && !sweep_dropped;

      // A fill replacing a pending entry of its line keeps the entry's age
      if (!fill_pending_nxt || !fill_entry_r.valid || land_fill || fill_dropped) begin
        fill_age_r <= '0;
      end else if (fill_age_r != '1) begin
        fill_age_r <= fill_age_r + 1'b1;
      end
      if (!sweep_pending_nxt || !sweep_entry_r.valid) begin
        sweep_age_r <= '0;
      end else if (sweep_age_r != '1) begin
        sweep_age_r <= sweep_age_r + 1'b1;
      end

      if (o_np_claim) begin
        claim_wait_r <= 3'(CLAIM_SPACING);
      end else if (claim_wait_r != '0) begin
        claim_wait_r <= claim_wait_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_np_fill.valid) begin
      fill_entry_r.line  <= i_np_fill.line;
      fill_entry_r.entry <= i_np_fill.entry;
    end
    if (i_np_sweep.valid) begin
      sweep_entry_r.line  <= i_np_sweep.line;
      sweep_entry_r.entry <= i_np_sweep.entry;
    end
  end

  always_comb begin
    o_np_fill_entry = fill_entry_r;
    o_np_fill_entry.valid = fill_entry_r.valid || fill_writing_r;
    o_np_sweep_entry = sweep_entry_r;
    o_np_sweep_entry.valid = sweep_entry_r.valid || sweep_writing_r;
  end

  // Write register of lane F and commands, seen by the lanes as o_np_last
  np_write_t last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r.valid <= 1'b0;
    end else begin
      last_r.valid <= i_np_write.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    last_r.line  <= i_np_write.line;
    last_r.entry <= i_np_write.entry;
  end

  assign o_np_last = last_r;

  // Bank write ports. The landing rules leave at most one writer per bank.
  logic [WAYS-1:0][2:0] np_write_hit;
  logic [WAYS-1:0] np_we;
  logic [WAYS-1:0][SET_BITS-1:0] np_waddr;
  logic [WAYS-1:0][NP_ENTRY_W-1:0] np_wdata;

  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      np_write_hit[bank][0] = last_r.valid && (last_r.line.way == WAY_W'(bank));
      np_write_hit[bank][1] = fill_writing_r && (fill_entry_r.line.way == WAY_W'(bank));
      np_write_hit[bank][2] = sweep_writing_r && (sweep_entry_r.line.way == WAY_W'(bank));
      np_we[bank] = |np_write_hit[bank];
      np_waddr[bank] = ({SET_BITS{np_write_hit[bank][0]}} & last_r.line.set[SET_BITS-1:0])
          | ({SET_BITS{np_write_hit[bank][1]}} & fill_entry_r.line.set[SET_BITS-1:0])
          | ({SET_BITS{np_write_hit[bank][2]}} & sweep_entry_r.line.set[SET_BITS-1:0]);
      np_wdata[bank] = ({NP_ENTRY_W{np_write_hit[bank][0]}} & last_r.entry)
          | ({NP_ENTRY_W{np_write_hit[bank][1]}} & fill_entry_r.entry)
          | ({NP_ENTRY_W{np_write_hit[bank][2]}} & sweep_entry_r.entry);
    end
  end

  // NP copies. A read of the word written in its own cycle takes the bank's
  // landed_r a cycle later. All selects of an output are flops, so that an
  // output bit is a single AND-OR.
  logic [WAYS-1:0] np1_fresh;
  logic [WAYS-1:0] np2_fresh;
  logic [WAYS-1:0] np1_fresh_r;
  logic [WAYS-1:0] np2_fresh_r;
  logic [WAYS-1:0] np1_stale_r;
  logic [WAYS-1:0] np2_stale_r;
  logic [WAYS-1:0][NP_ENTRY_W-1:0] landed_r;
  logic [WAYS-1:0][NP_ENTRY_W-1:0] np1_ram_data;
  logic [WAYS-1:0][NP_ENTRY_W-1:0] np2_ram_data;

  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      np1_fresh[bank] = np_we[bank] && (np_waddr[bank] == i_np1_line.set[SET_BITS-1:0]);
      np2_fresh[bank] = np_we[bank] && (np_waddr[bank] == i_np2_line.set[SET_BITS-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      np1_fresh_r <= '0;
      np2_fresh_r <= '0;
      np1_stale_r <= '0;
      np2_stale_r <= '0;
    end else begin
      for (int bank = 0; bank < WAYS; bank++) begin
        np1_fresh_r[bank] <= (i_np1_line.way == WAY_W'(bank)) && np1_fresh[bank];
        np1_stale_r[bank] <= (i_np1_line.way == WAY_W'(bank)) && !np1_fresh[bank];
        np2_fresh_r[bank] <= (i_np2_line.way == WAY_W'(bank)) && np2_fresh[bank];
        np2_stale_r[bank] <= (i_np2_line.way == WAY_W'(bank)) && !np2_fresh[bank];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    landed_r <= np_wdata;
  end

  for (genvar bank = 0; bank < WAYS; bank++) begin : g_np_bank
    gv_ram_1r1w #(
        .WIDTH(NP_ENTRY_W),
        .DEPTH(SETS)
    ) u_np_lane_f (
        .i_clk  (i_clk),
        .i_we   (np_we[bank]),
        .i_waddr(np_waddr[bank]),
        .i_wdata(np_wdata[bank]),
        .i_re   (i_np1_re && (i_np1_line.way == WAY_W'(bank))),
        .i_raddr(i_np1_line.set[SET_BITS-1:0]),
        .o_rdata(np1_ram_data[bank])
    );

    gv_ram_1r1w #(
        .WIDTH(NP_ENTRY_W),
        .DEPTH(SETS)
    ) u_np_sweep (
        .i_clk  (i_clk),
        .i_we   (np_we[bank]),
        .i_waddr(np_waddr[bank]),
        .i_wdata(np_wdata[bank]),
        .i_re   (i_np2_re && (i_np2_line.way == WAY_W'(bank))),
        .i_raddr(i_np2_line.set[SET_BITS-1:0]),
        .o_rdata(np2_ram_data[bank])
    );

`ifndef SYNTHESIS
    a_np_write_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(np_write_hit[bank]))
    else $error("two NP writes to bank %0d", bank);
`endif
  end

  always_comb begin
    o_np1_data = '0;
    o_np2_data = '0;
    for (int bank = 0; bank < WAYS; bank++) begin
      o_np1_data |= ({NP_ENTRY_W{np1_fresh_r[bank]}} & landed_r[bank])
          | ({NP_ENTRY_W{np1_stale_r[bank]}} & np1_ram_data[bank]);
      o_np2_data |= ({NP_ENTRY_W{np2_fresh_r[bank]}} & landed_r[bank])
          | ({NP_ENTRY_W{np2_stale_r[bank]}} & np2_ram_data[bank]);
    end
  end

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
  // A fill entry is only replaced by a fill of its own line, and a sweep
  // posts only into an empty entry
  a_fill_entry_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_np_fill.valid && (fill_entry_r.valid || fill_writing_r)
      |-> same_line(
      i_np_fill.line, fill_entry_r.line
  ));

  a_sweep_entry_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_np_sweep.valid |-> !sweep_entry_r.valid && !sweep_writing_r);

  // A posted update lands within the bound whatever lane F does
  a_fill_entry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_entry_r.valid |-> fill_age_r <= AGE_W'(BOUND_AGE))
  else
    $error(
        "NP fill entry for line %0h waits %0d cycles", line_index(fill_entry_r.line), fill_age_r
    );

  a_sweep_entry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_entry_r.valid |-> sweep_age_r <= AGE_W'(BOUND_AGE))
  else
    $error(
        "NP sweep entry for line %0h waits %0d cycles", line_index(sweep_entry_r.line), sweep_age_r
    );

  a_np_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_np_write.valid, i_np_fill.valid, i_np_sweep.valid, i_np1_re, i_np2_re}
  ));
`endif

endmodule
