// Cache tags, 4-way set associative on a fold of the QPN, one copy per lookup
// port. A lookup reads its copy in the cycle before the compare, and the
// compare sees an install made in that read cycle or in the compare cycle
// itself. Only fills write tags, one whole set word at a time. After reset, and
// again on i_clear, a walk clears every set before the lanes may look anything
// up.
module gv_ctx_tags
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    parameter int PORTS = 3,
    localparam int QPN_BITS = qpn_bits(BUILD),
    localparam int SETS = cache_lines(BUILD) / WAYS,
    localparam int SET_BITS = ceil_log2(SETS),
    localparam int TAG_BITS = QPN_BITS - SET_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookups: the QPN that sits in the port's compare stage next cycle
    input  logic  [PORTS-1:0]           i_look_en,
    input  qpn_t  [PORTS-1:0]           i_look_qpn,
    output logic  [PORTS-1:0]           o_hit,
    output line_t [PORTS-1:0]           o_line,
    output logic  [PORTS-1:0][WAYS-1:0] o_way_valid,
    output qpn_t  [PORTS-1:0][WAYS-1:0] o_way_qpn,

    // Install of one set word
    input logic                 i_wr_valid,
    input logic [SET_MAX_W-1:0] i_wr_set,
    input logic [     WAYS-1:0] i_wr_way_valid,
    input qpn_t [     WAYS-1:0] i_wr_way_qpn,

    input  logic i_clear,
    output logic o_init_busy
);

  typedef struct packed {
    logic                valid;
    logic [TAG_BITS-1:0] tag;
  } tag_entry_t;

  localparam int ENTRY_W = $bits(tag_entry_t);
  localparam int WORD_W = WAYS * ENTRY_W;

  typedef tag_entry_t [WAYS-1:0] tag_word_t;

  // The fold of the build's QPN bits; qpn_t bits above them are zero
  function automatic logic [SET_BITS-1:0] set_of(logic [QPN_BITS-1:0] qpn);
    return qpn[SET_BITS-1:0] ^ SET_BITS'(qpn[QPN_BITS-1:SET_BITS]);
  endfunction

  function automatic qpn_t qpn_of(logic [TAG_BITS-1:0] tag, logic [SET_BITS-1:0] set);
    logic [SET_BITS-1:0] low;
    low = set ^ SET_BITS'(tag);
    return qpn_t'({tag, low});
  endfunction

  // Clearing walk
  logic init_busy_r;
  logic [SET_BITS-1:0] init_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_set_r  <= '0;
    end else if (i_clear) begin
      init_busy_r <= 1'b1;
      init_set_r  <= '0;
    end else if (init_busy_r) begin
      init_set_r <= init_set_r + 1'b1;
      if (init_set_r == SET_BITS'(SETS - 1)) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_busy = init_busy_r;

  // Write word
  logic wr_en;
  logic [SET_BITS-1:0] wr_set;
  tag_word_t wr_word;
  tag_word_t install_word;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      install_word[way].valid = i_wr_way_valid[way];
      install_word[way].tag   = i_wr_way_qpn[way][QPN_BITS-1:SET_BITS];
    end
  end

  assign wr_en   = init_busy_r || i_wr_valid;
  assign wr_set  = init_busy_r ? init_set_r : i_wr_set[SET_BITS-1:0];
  assign wr_word = init_busy_r ? '0 : install_word;

  // Write of the read cycle, forwarded into the compare
  logic wr_valid_r;
  logic [SET_BITS-1:0] wr_set_r;
  tag_word_t wr_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_set_r  <= wr_set;
    wr_word_r <= wr_word;
  end

  // One copy per port
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic [WORD_W-1:0] rdata;
    logic [SET_BITS-1:0] read_set;
    logic [SET_BITS-1:0] look_set_r;
    logic [TAG_BITS-1:0] look_tag_r;
    tag_word_t word;
    logic [WAYS-1:0] match;

    assign read_set = set_of(i_look_qpn[port][QPN_BITS-1:0]);

    gv_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(SETS)
    ) u_copy (
        .i_clk  (i_clk),
        .i_we   (wr_en),
        .i_waddr(wr_set),
        .i_wdata(wr_word),
        .i_re   (i_look_en[port]),
        .i_raddr(read_set),
        .o_rdata(rdata)
    );

    // The set and tag of the lookup, not its QPN, so the fold is worked out once
    always_ff @(posedge i_clk) begin
      if (i_look_en[port]) begin
        look_set_r <= read_set;
        look_tag_r <= i_look_qpn[port][QPN_BITS-1:SET_BITS];
      end
    end

    // Newest word of the set. An install of the compare cycle is taken from
    // the ports, without the walk's select, because the install set is the
    // latest input of the lookup. No lookup overlaps the walk.
    always_comb begin
      word = tag_word_t'(rdata);
      if (wr_valid_r && (wr_set_r == look_set_r)) word = wr_word_r;
      if (i_wr_valid && (i_wr_set[SET_BITS-1:0] == look_set_r)) word = install_word;
    end

    always_comb begin
      o_hit[port] = 1'b0;
      o_line[port].way = '0;
      o_line[port].set = SET_MAX_W'(look_set_r);
      for (int way = 0; way < WAYS; way++) begin
        match[way] = word[way].valid && (word[way].tag == look_tag_r);
        o_way_valid[port][way] = word[way].valid;
        o_way_qpn[port][way] = qpn_of(word[way].tag, look_set_r);
        // A QPN is in one way at most, so the way is an OR of the matches
        o_hit[port] |= match[way];
        o_line[port].way |= {WAY_W{match[way]}} & WAY_W'(way);
      end
    end

    if (QPN_BITS < QPN_W) begin : g_upper
      logic unused_upper;
      assign unused_upper = ^i_look_qpn[port][QPN_W-1:QPN_BITS];
    end

`ifndef SYNTHESIS
    a_one_way :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_busy_r) $onehot0(match))
    else $error("QPN %0h resident in two ways", qpn_of(look_tag_r, look_set_r));
`endif
  end

  if (QPN_BITS < QPN_W) begin : g_install_upper
    logic unused_upper;
    always_comb begin
      unused_upper = 1'b0;
      for (int way = 0; way < WAYS; way++) begin
        unused_upper ^= ^i_wr_way_qpn[way][QPN_W-1:QPN_BITS];
      end
    end
  end

`ifndef SYNTHESIS
  // Installs wait for the walk
  a_no_install_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_busy_r |-> !i_wr_valid);

  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !init_busy_r && !i_wr_valid);

  a_install_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_wr_valid));

  a_install_set_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> (32'(i_wr_set) < SETS));
`endif

endmodule
