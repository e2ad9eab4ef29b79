// Context arrays of the cache. The NP array sits in four banks by way, each
// with two copies (one read by lane F, one by sweeps, fills and evictions).
// Sweeper visits never write it: they leave their change as a request in the
// stale array, which every reader applies to the NP word it reads. A fill's NP
// word waits in a side entry for a cycle in which lane F writes another bank,
// and claims a lane F bubble after 32 cycles. The RP and TX arrays each sit in
// four banks and serve three requesters (0 lane F cut path, 1 lane T main
// slot, 2 lane T light slot) whose port use the bank scheduler has already
// made conflict free.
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
    input  np_write_t i_np_f_write,
    input  logic      i_np_f_write_mark,
    input  np_write_t i_np_cmd_write,
    input  np_write_t i_np_fill,
    input  np_write_t i_np_sweep,
    output np_write_t o_np_last,
    output np_write_t o_np_fill_entry,
    output logic      o_np_claim,

    // NP reads
    input  logic        i_np1_re,
    input  line_t       i_np1_line,
    output np_entry_t   o_np1_data,
    output np_request_t o_np1_request,
    input  logic        i_np2_main_re,
    input  line_t       i_np2_main_line,
    input  logic        i_np2_light_re,
    input  line_t       i_np2_light_line,
    output np_entry_t   o_np2_data,
    output np_request_t o_np2_request,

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

  // The fill entry claims a cycle at this age, and lands by BOUND_AGE at the latest
  localparam int AGE_W = 6;
  localparam int CLAIM_AGE = 8;
  localparam int BOUND_AGE = 22;
  localparam int CLAIM_SPACING = 4;

  // Stale array geometry
  localparam int SLOT_BITS = 4;
  localparam int SLOTS = 1 << SLOT_BITS;
  localparam int REQUEST_WORDS = LINES / SLOTS;
  localparam int REQUEST_ADDR_W = LINE_BITS - SLOT_BITS;
  localparam int REQUEST_WORD_W = SLOTS * NP_REQUEST_W;

  typedef logic [AGE_W-1:0] age_t;
  typedef np_request_t [SLOTS-1:0] request_word_t;
  typedef logic [REQUEST_ADDR_W-1:0] request_addr_t;

  function automatic logic [LINE_BITS-1:0] line_index(line_t line);
    return {line.way, line.set[SET_BITS-1:0]};
  endfunction

  function automatic logic same_line(line_t a, line_t b);
    return line_index(a) == line_index(b);
  endfunction

  // A stale word holds 16 consecutive sets of one way
  function automatic request_addr_t request_addr(line_t line);
    return {line.way, line.set[SET_BITS-1:SLOT_BITS]};
  endfunction

  function automatic logic [SLOTS-1:0] request_slot(logic [SLOT_BITS-1:0] low_set);
    return SLOTS'(1) << low_set;
  endfunction

  // Lane F and command writes, and the two lane T readers of copy 2
  np_write_t np_write;
  logic np_write_mark;
  logic np2_re;
  line_t np2_line;

  assign np_write = i_np_cmd_write.valid ? i_np_cmd_write : i_np_f_write;
  assign np_write_mark = !i_np_cmd_write.valid && i_np_f_write_mark;
  assign np2_re = i_np2_main_re || i_np2_light_re;
  assign np2_line = i_np2_main_re ? i_np2_main_line : i_np2_light_line;

  // Fill entry. It is pending until it lands, and it is written from its
  // register in the cycle after, where readers still forward from it.
  np_write_t fill_entry_r;
  logic fill_writing_r;
  age_t fill_age_r;
  logic [2:0] claim_wait_r;
  logic land_fill;
  logic fill_dropped;
  logic fill_pending_nxt;

  // A lane F or command write of the line already holds the entry's word
  assign land_fill = fill_entry_r.valid
      && !(np_write.valid && (np_write.line.way == fill_entry_r.line.way));
  assign fill_dropped = np_write.valid && same_line(np_write.line, fill_entry_r.line);
  assign fill_pending_nxt = i_np_fill.valid || (fill_entry_r.valid && !land_fill && !fill_dropped);

  // Claim a lane F bubble for an old entry, at most once in five cycles,
  // because a claim takes four cycles to empty lane F's decide stage and a
  // command's NP write can take the free cycle
  assign o_np_claim = fill_entry_r.valid && (fill_age_r >= AGE_W'(CLAIM_AGE))
      && (claim_wait_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_entry_r.valid <= 1'b0;
      fill_writing_r <= 1'b0;
      fill_age_r <= '0;
      claim_wait_r <= '0;
    end else begin
      fill_entry_r.valid <= fill_pending_nxt;
      fill_writing_r <= land_fill;

      // A fill replacing a pending entry of its line keeps the entry's age
      if (!fill_pending_nxt || !fill_entry_r.valid || land_fill || fill_dropped) begin
        fill_age_r <= '0;
      end else if (fill_age_r != '1) begin
        fill_age_r <= fill_age_r + 1'b1;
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
  end

  always_comb begin
    o_np_fill_entry = fill_entry_r;
    o_np_fill_entry.valid = fill_entry_r.valid || fill_writing_r;
  end

  // Write register of lane F and commands, seen by the lanes as o_np_last
  np_write_t last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r.valid <= 1'b0;
    end else begin
      last_r.valid <= np_write.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    last_r.line  <= np_write.line;
    last_r.entry <= np_write.entry;
  end

  assign o_np_last = last_r;

  // Bank write ports. The fill entry lands only in a cycle without another
  // write to its bank.
  logic [WAYS-1:0][1:0] np_write_hit;
  logic [WAYS-1:0] np_we;
  logic [WAYS-1:0][SET_BITS-1:0] np_waddr;
  logic [WAYS-1:0][NP_ENTRY_W-1:0] np_wdata;

  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      np_write_hit[bank][0] = last_r.valid && (last_r.line.way == WAY_W'(bank));
      np_write_hit[bank][1] = fill_writing_r && (fill_entry_r.line.way == WAY_W'(bank));
      np_we[bank] = |np_write_hit[bank];
      np_waddr[bank] = ({SET_BITS{np_write_hit[bank][0]}} & last_r.line.set[SET_BITS-1:0])
          | ({SET_BITS{np_write_hit[bank][1]}} & fill_entry_r.line.set[SET_BITS-1:0]);
      np_wdata[bank] = ({NP_ENTRY_W{np_write_hit[bank][0]}} & last_r.entry)
          | ({NP_ENTRY_W{np_write_hit[bank][1]}} & fill_entry_r.entry);
    end
  end

  // NP copies. A read of the word written in its own cycle takes the bank's
  // landed_r a cycle later. Lane F's selects are flops. Copy 2 is read late
  // in the cycle by lane T, so its read set is only registered, and the
  // compare with the landed write is made in the output cycle, where it is
  // shorter than the macro's access time.
  logic [WAYS-1:0] np1_fresh;
  logic [WAYS-1:0] np1_fresh_r;
  logic [WAYS-1:0] np1_stale_r;
  logic [WAYS-1:0] np2_bank_r;
  line_t np2_line_r;
  logic [WAYS-1:0] np_we_r;
  logic [WAYS-1:0][SET_BITS-1:0] np_waddr_r;
  logic [WAYS-1:0] np2_landed;
  logic [WAYS-1:0] np2_fresh;
  logic [WAYS-1:0] np2_stale;
  logic [WAYS-1:0][NP_ENTRY_W-1:0] landed_r;
  logic [WAYS-1:0][NP_ENTRY_W-1:0] np1_ram_data;
  logic [WAYS-1:0][NP_ENTRY_W-1:0] np2_ram_data;

  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      np1_fresh[bank] = np_we[bank] && (np_waddr[bank] == i_np1_line.set[SET_BITS-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      np1_fresh_r <= '0;
      np1_stale_r <= '0;
      np2_bank_r  <= '0;
      np_we_r     <= '0;
    end else begin
      for (int bank = 0; bank < WAYS; bank++) begin
        np1_fresh_r[bank] <= (i_np1_line.way == WAY_W'(bank)) && np1_fresh[bank];
        np1_stale_r[bank] <= (i_np1_line.way == WAY_W'(bank)) && !np1_fresh[bank];
        np2_bank_r[bank]  <= (np2_line.way == WAY_W'(bank));
      end
      np_we_r <= np_we;
    end
  end

  always_ff @(posedge i_clk) begin
    np2_line_r <= np2_line;
    np_waddr_r <= np_waddr;
  end

  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      np2_landed[bank] = np_we_r[bank] && (np_waddr_r[bank] == np2_line_r.set[SET_BITS-1:0]);
      np2_fresh[bank]  = np2_bank_r[bank] && np2_landed[bank];
      np2_stale[bank]  = np2_bank_r[bank] && !np2_landed[bank];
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
        .i_re   (np2_re && (np2_line.way == WAY_W'(bank))),
        .i_raddr(np2_line.set[SET_BITS-1:0]),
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
      o_np2_data |= ({NP_ENTRY_W{np2_fresh[bank]}} & landed_r[bank])
          | ({NP_ENTRY_W{np2_stale[bank]}} & np2_ram_data[bank]);
    end
  end

  // Stale array. Sweeper visits write their requests and fills clear theirs.
  // Both read the word beside their NP copy 2 read a cycle before, which the
  // bank scheduler gives to one of them per cycle, merge their line into it
  // and write the whole word back. The word thus reaches both copies alike,
  // whatever their power-up contents. Reads forward the write register and
  // the landed word, so a read sees every request made up to its own cycle.
  // Lane F's address compares are made in the read cycle, and copy 2's in
  // the output cycle, like their NP selects.
  typedef struct packed {
    logic          valid;
    request_addr_t addr;
    request_word_t word;
  } request_write_t;

  request_write_t request_write_r;
  request_word_t request_write_word;
  request_word_t request_landed_r;
  logic [SLOTS-1:0] request_write_slot_r;
  logic rebase_r;
  logic rebase_mark_r;
  request_word_t request1_word;
  request_word_t request2_word;
  request_word_t request1_ram;
  request_word_t request2_ram;
  logic [SLOTS-1:0] request1_slot_r;
  logic [SLOTS-1:0] request2_slot;
  logic request1_fresh_r;
  logic request2_fresh;
  logic request1_last_r;
  logic request2_last;
  logic request_landed_valid_r;
  request_addr_t request_landed_addr_r;
  request_word_t request_merged;

  line_t request_line;
  np_request_t request_new;
  logic [SLOTS-1:0] request_new_slot;

  assign request_line = i_np_fill.valid ? i_np_fill.line : i_np_sweep.line;
  assign request_new = i_np_fill.valid ? '0 : np_request_of(i_np_sweep.entry);
  assign request_new_slot = request_slot(request_line.set[SLOT_BITS-1:0]);

  always_comb begin
    request_merged = request2_word;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (request_new_slot[slot]) request_merged[slot] = request_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_write_r.valid <= 1'b0;
      request1_fresh_r <= 1'b0;
      request_landed_valid_r <= 1'b0;
    end else begin
      request_write_r.valid <= i_np_sweep.valid || i_np_fill.valid;
      rebase_r <= i_np_sweep.valid && np_write.valid && same_line(np_write.line, i_np_sweep.line);
      request1_fresh_r <= request_write_r.valid && (request_write_r.addr == request_addr(
          i_np1_line
      ));
      request_landed_valid_r <= request_write_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    request_write_r.addr <= request_addr(request_line);
    request_write_r.word <= request_merged;
    request_write_slot_r <= request_new_slot;
    rebase_mark_r <= np_write_mark;
    request_landed_r <= request_write_word;
    request_landed_addr_r <= request_write_r.addr;
    request1_slot_r <= request_slot(i_np1_line.set[SLOT_BITS-1:0]);
    request1_last_r <= (request_addr(request_line) == request_addr(i_np1_line));
  end

  // A lane F write of the visit's line in the visit's own cycle was decided
  // from the same view, without the request. The request then moves onto
  // lane F's word, less the field that write replaced: a CE mark's write
  // ends a stale request, a handled CNP's hold write ends a kill request.
  always_comb begin
    request_write_word = request_write_r.word;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (rebase_r && request_write_slot_r[slot]) begin
        request_write_word[slot].gen   = last_r.entry.gen;
        request_write_word[slot].stale = request_write_r.word[slot].stale && !rebase_mark_r;
        request_write_word[slot].kill  = request_write_r.word[slot].kill && rebase_mark_r;
      end
    end
  end

  gv_ram_1r1w #(
      .WIDTH(REQUEST_WORD_W),
      .DEPTH(REQUEST_WORDS)
  ) u_request_lane_f (
      .i_clk  (i_clk),
      .i_we   (request_write_r.valid),
      .i_waddr(request_write_r.addr),
      .i_wdata(request_write_word),
      .i_re   (i_np1_re),
      .i_raddr(request_addr(i_np1_line)),
      .o_rdata(request1_ram)
  );

  gv_ram_1r1w #(
      .WIDTH(REQUEST_WORD_W),
      .DEPTH(REQUEST_WORDS)
  ) u_request_sweep (
      .i_clk  (i_clk),
      .i_we   (request_write_r.valid),
      .i_waddr(request_write_r.addr),
      .i_wdata(request_write_word),
      .i_re   (np2_re),
      .i_raddr(request_addr(np2_line)),
      .o_rdata(request2_ram)
  );

  // Copy 2's compares use its registered read line, as its NP selects do
  assign request2_fresh = request_landed_valid_r && (request_landed_addr_r == request_addr(
      np2_line_r
  ));
  assign request2_last = (request_write_r.addr == request_addr(np2_line_r));
  assign request2_slot = request_slot(np2_line_r.set[SLOT_BITS-1:0]);

  always_comb begin
    if (request_write_r.valid && request1_last_r) begin
      request1_word = request_write_word;
    end else if (request1_fresh_r) begin
      request1_word = request_landed_r;
    end else begin
      request1_word = request1_ram;
    end
    if (request_write_r.valid && request2_last) begin
      request2_word = request_write_word;
    end else if (request2_fresh) begin
      request2_word = request_landed_r;
    end else begin
      request2_word = request2_ram;
    end

    o_np1_request = '0;
    o_np2_request = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_np1_request |= {NP_REQUEST_W{request1_slot_r[slot]}} & request1_word[slot];
      o_np2_request |= {NP_REQUEST_W{request2_slot[slot]}} & request2_word[slot];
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
  // A fill entry is only replaced by a fill of its own line
  a_fill_entry_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_np_fill.valid && (fill_entry_r.valid || fill_writing_r)
      |-> same_line(
      i_np_fill.line, fill_entry_r.line
  ));

  // A fill's word lands within the bound whatever lane F does
  a_fill_entry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_entry_r.valid |-> fill_age_r <= AGE_W'(BOUND_AGE))
  else
    $error(
        "NP fill entry for line %0h waits %0d cycles", line_index(fill_entry_r.line), fill_age_r
    );

  a_claim_for_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_np_claim |-> fill_entry_r.valid);

  // A visit or fill merges into the word it read a cycle before
  a_request_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_np_sweep.valid || i_np_fill.valid |-> $past(
      np2_re
  ) && same_line(
      $past(np2_line), request_line
  ));

  a_request_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_np_sweep.valid && i_np_fill.valid));

  // A read in the cycle a request is made returns it, moved onto a lane F
  // write of that cycle if there was one
  a_request_seen_lane_f :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_np_sweep.valid && i_np1_re && same_line(
      i_np_sweep.line, i_np1_line
  ) |=> rebase_r ? (o_np1_request.gen == last_r.entry.gen) : (o_np1_request == $past(
      np_request_of(i_np_sweep.entry)
  )));

  a_request_seen_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_np_sweep.valid && np2_re && same_line(
      i_np_sweep.line, np2_line
  ) |=> o_np2_request == $past(
      np_request_of(i_np_sweep.entry)
  ));

  a_np_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {np_write.valid, i_np_fill.valid, i_np_sweep.valid, i_np1_re, np2_re}
  ));
`endif

endmodule
