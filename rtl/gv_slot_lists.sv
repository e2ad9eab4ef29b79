// Per-slot node lists for one wheel level. A push appends a node to its slot's list. A take
// detaches a slot's whole list as a chain {head, tail} and empties the slot, and the caller then
// walks the chain through the link port. Occupancy is kept in 32-slot words with one summary bit
// per word, so a search reads the summary and one word, and an update touches one word.
module gv_slot_lists #(
    parameter  int NODES        = 4096,
    parameter  int SLOTS        = 1024,
    parameter  int WORD_W       = 5,
    localparam int NODE_BITS    = $clog2(NODES),
    localparam int SLOT_W       = $clog2(SLOTS),
    localparam int WORD_SIZE    = 1 << WORD_W,
    localparam int WORDS        = SLOTS / WORD_SIZE,
    localparam int WORD_INDEX_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Append
    input logic                 i_push_valid,
    input logic [   SLOT_W-1:0] i_push_slot,
    input logic [NODE_BITS-1:0] i_push_node,

    // Detach a slot's list, chain returned the next cycle. The slot lies in the word read below.
    input  logic                 i_take_valid,
    input  logic [   SLOT_W-1:0] i_take_slot,
    output logic                 o_chain_valid,
    output logic [NODE_BITS-1:0] o_chain_head,
    output logic [NODE_BITS-1:0] o_chain_tail,

    // Chain walk, next pointer returned the next cycle
    input  logic                 i_link_read,
    input  logic [NODE_BITS-1:0] i_link_node,
    output logic [NODE_BITS-1:0] o_link_next,

    // Occupancy: one word read by index, and the summary of non-empty words
    input  logic [WORD_INDEX_W-1:0] i_word_index,
    output logic [   WORD_SIZE-1:0] o_word,
    output logic [       WORDS-1:0] o_summary
);

  typedef logic [WORD_SIZE-1:0] word_t;

  word_t [WORDS-1:0] words_r;
  word_t [WORDS-1:0] words_nxt;
  logic [WORDS-1:0] summary_r;
  logic [WORDS-1:0] summary_nxt;

  // Slot addresses split into word and bit
  logic [WORD_INDEX_W-1:0] push_word;
  logic [WORD_INDEX_W-1:0] take_word;
  logic [WORD_W-1:0] push_bit;
  logic [WORD_W-1:0] take_bit;

  if (WORDS > 1) begin : g_words
    assign push_word = i_push_slot[SLOT_W-1:WORD_W];
    assign take_word = i_take_slot[SLOT_W-1:WORD_W];
  end else begin : g_one_word
    assign push_word = '0;
    assign take_word = '0;
  end

  assign push_bit = i_push_slot[WORD_W-1:0];
  assign take_bit = i_take_slot[WORD_W-1:0];

  // Word read port
  assign o_word = words_r[i_word_index];
  assign o_summary = summary_r;

  // A push in the cycle of a take on its slot starts a new list
  logic take_same_slot;
  logic push_occupied;
  logic push_to_list;
  logic push_first;

  assign take_same_slot = i_take_valid && (i_take_slot == i_push_slot);
  assign push_occupied = words_r[push_word][push_bit];
  assign push_to_list = i_push_valid && push_occupied && !take_same_slot;
  assign push_first = i_push_valid && !push_to_list;

  // Occupancy update. Only a take clears bits, and the take's word is the one on the read port,
  // so a single reduction tells whether the word empties.
  word_t take_mask;
  word_t push_mask;
  logic take_leaves_bits;

  assign take_mask = i_take_valid ? (word_t'(1) << take_bit) : '0;
  assign push_mask = i_push_valid ? (word_t'(1) << push_bit) : '0;
  assign take_leaves_bits = |(o_word & ~take_mask);

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      logic push_here;
      logic take_here;
      push_here = (push_word == WORD_INDEX_W'(word));
      take_here = (take_word == WORD_INDEX_W'(word));
      words_nxt[word] = words_r[word];
      summary_nxt[word] = summary_r[word];
      if (take_here) begin
        words_nxt[word] = words_nxt[word] & ~take_mask;
        summary_nxt[word] = summary_r[word] && !(i_take_valid && !take_leaves_bits);
      end
      if (push_here) begin
        words_nxt[word] = words_nxt[word] | push_mask;
        summary_nxt[word] = summary_nxt[word] || i_push_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_r   <= '0;
      summary_r <= '0;
    end else begin
      words_r   <= words_nxt;
      summary_r <= summary_nxt;
    end
  end

  // Head, written only by a push into an empty slot
  gv_ram_1r1w #(
      .WIDTH(NODE_BITS),
      .DEPTH(SLOTS)
  ) u_head (
      .i_clk  (i_clk),
      .i_we   (push_first),
      .i_waddr(i_push_slot),
      .i_wdata(i_push_node),
      .i_re   (i_take_valid),
      .i_raddr(i_take_slot),
      .o_rdata(o_chain_head)
  );

  // Tail copy for appends: read and written in the same cycle, the read returns the old tail
  logic [NODE_BITS-1:0] old_tail;

  gv_ram_1r1w #(
      .WIDTH(NODE_BITS),
      .DEPTH(SLOTS)
  ) u_tail_push (
      .i_clk  (i_clk),
      .i_we   (i_push_valid),
      .i_waddr(i_push_slot),
      .i_wdata(i_push_node),
      .i_re   (push_to_list),
      .i_raddr(i_push_slot),
      .o_rdata(old_tail)
  );

  // Tail copy for takes
  gv_ram_1r1w #(
      .WIDTH(NODE_BITS),
      .DEPTH(SLOTS)
  ) u_tail_take (
      .i_clk  (i_clk),
      .i_we   (i_push_valid),
      .i_waddr(i_push_slot),
      .i_wdata(i_push_node),
      .i_re   (i_take_valid),
      .i_raddr(i_take_slot),
      .o_rdata(o_chain_tail)
  );

  // Link of the old tail, written the cycle after the append
  logic link_write_r;
  logic [NODE_BITS-1:0] link_node_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_write_r <= 1'b0;
    end else begin
      link_write_r <= push_to_list;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_to_list) begin
      link_node_r <= i_push_node;
    end
  end

  gv_ram_1r1w #(
      .WIDTH(NODE_BITS),
      .DEPTH(NODES)
  ) u_link (
      .i_clk  (i_clk),
      .i_we   (link_write_r),
      .i_waddr(old_tail),
      .i_wdata(link_node_r),
      .i_re   (i_link_read),
      .i_raddr(i_link_node),
      .o_rdata(o_link_next)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_chain_valid <= 1'b0;
    end else begin
      o_chain_valid <= i_take_valid;
    end
  end

`ifndef SYNTHESIS
  a_take_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take_valid |-> words_r[take_word][take_bit])
  else $error("take of an empty slot");

  a_take_in_read_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_valid |-> (take_word == i_word_index));

  // A summary bit is set exactly when its word has an occupied slot
  for (genvar word = 0; word < WORDS; word++) begin : g_summary_check
    a_summary_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) summary_r[word] == (words_r[word] != '0));
  end

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_push_valid, i_take_valid, i_link_read}
  ));
`endif

endmodule
