// Level-0 cursor of the timing wheel. The cursor walks wheel time up to the current cycle and
// takes every occupied level-0 slot it stands on. Empty stretches are skipped in one cycle: to
// the next occupied slot in the cursor's 32-slot word, else to the start of the next occupied
// word, the current cycle, or the period end. The search reads only registered state (the word
// under the cursor and the summary of its page). A node pushed into the cursor's page in this
// cycle is a stop like an occupied slot, and a push into the cursor's own slot holds it. It enters
// the next period only once level 1 has cascaded that period into level 0.
module gv_wheel_cursor #(
    parameter  int SLOT_BITS    = 10,
    parameter  int PERIOD_BITS  = 16,
    parameter  int STOPS        = 2,
    localparam int SLOTS        = 1 << SLOT_BITS,
    localparam int RING_W       = SLOT_BITS + 1,
    localparam int TIME_W       = PERIOD_BITS + SLOT_BITS,
    localparam int WORD_W       = (SLOT_BITS < 5) ? SLOT_BITS : 5,
    localparam int WORD_SIZE    = 1 << WORD_W,
    localparam int WORDS        = SLOTS / WORD_SIZE,
    localparam int WORD_INDEX_W = $clog2(2 * WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Level-0 occupancy: summary of both pages and the word under the cursor
    input  logic [     2*WORDS-1:0] i_summary,
    input  logic [   WORD_SIZE-1:0] i_word,
    output logic [WORD_INDEX_W-1:0] o_word_index,

    // Pushes into the cursor's page: stops ahead, and a hold for the cursor's slot
    input logic [STOPS-1:0]                i_stop_valid,
    input logic [STOPS-1:0][SLOT_BITS-1:0] i_stop_offset,
    input logic                            i_hold,

    input logic i_chain_room,
    input logic i_cascade_done,

    // Take of the cursor slot
    output logic              o_take_valid,
    output logic [RING_W-1:0] o_take_slot,

    // Cursor and current wheel time
    output logic [PERIOD_BITS-1:0] o_period,
    output logic [  SLOT_BITS-1:0] o_offset,
    output logic                   o_cross,
    output logic [     TIME_W-1:0] o_now
);

  localparam int PAGE_WORD_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  typedef logic [SLOT_BITS-1:0] offset_t;
  typedef logic [WORD_SIZE-1:0] word_t;
  typedef logic [WORDS-1:0] summary_t;

  logic [PERIOD_BITS-1:0] period_r;
  offset_t offset_r;
  logic [TIME_W-1:0] now_r;

  function automatic logic [WORD_W-1:0] lowest_bit(word_t bits);
    logic [WORD_W-1:0] index;
    index = '0;
    for (int bit_index = WORD_SIZE - 1; bit_index >= 0; bit_index--) begin
      if (bits[bit_index]) index = WORD_W'(bit_index);
    end
    return index;
  endfunction

  function automatic logic [PAGE_WORD_W-1:0] lowest_word(summary_t bits);
    logic [PAGE_WORD_W-1:0] index;
    index = '0;
    for (int word_index = WORDS - 1; word_index >= 0; word_index--) begin
      if (bits[word_index]) index = PAGE_WORD_W'(word_index);
    end
    return index;
  endfunction

  // Cursor slot
  logic [RING_W-1:0] slot;
  logic [WORD_W-1:0] bit_offset;
  logic [PAGE_WORD_W-1:0] word_offset;
  logic here;
  logic take;
  logic stay;

  assign slot = {period_r[0], offset_r};
  assign bit_offset = offset_r[WORD_W-1:0];
  assign here = i_word[bit_offset];
  assign take = here && i_chain_room;
  assign stay = (here && !take) || i_hold;

  // Current cycle in this period, as word and bit limits
  logic now_here;
  logic [WORD_W-1:0] now_bit;
  logic [PAGE_WORD_W-1:0] now_word;
  word_t bit_limit;

  assign now_here = (now_r[TIME_W-1:SLOT_BITS] == period_r);
  assign now_bit  = now_r[WORD_W-1:0];

  // Stops of this cycle's pushes
  word_t stop_bits;
  summary_t stop_words;

  always_comb begin
    stop_bits  = '0;
    stop_words = '0;
    for (int port = 0; port < STOPS; port++) begin
      int stop_word;
      logic [WORD_W-1:0] stop_bit;
      stop_word = 32'(i_stop_offset[port]) >> WORD_W;
      stop_bit  = i_stop_offset[port][WORD_W-1:0];
      if (i_stop_valid[port]) begin
        if (stop_word == (32'(offset_r) >> WORD_W)) begin
          stop_bits[stop_bit] = 1'b1;
        end
        stop_words[stop_word] = 1'b1;
      end
    end
  end

  // Next occupied slot after the cursor, not beyond the current cycle
  summary_t page_summary;
  word_t word_above;
  summary_t words_above;
  logic found_valid;
  offset_t found;

  assign page_summary = period_r[0] ? i_summary[2*WORDS-1:WORDS] : i_summary[WORDS-1:0];

  if (WORDS > 1) begin : g_words
    summary_t word_limit;

    assign word_offset = offset_r[SLOT_BITS-1:WORD_W];
    assign now_word = now_r[SLOT_BITS-1:WORD_W];
    assign word_limit = now_here ? ((summary_t'(2) << now_word) - 1'b1) : '1;
    assign words_above = (page_summary | stop_words) & ~((summary_t'(2) << word_offset) - 1'b1) &
        word_limit;
    assign o_word_index = {period_r[0], word_offset};
  end else begin : g_one_word
    assign word_offset = '0;
    assign now_word = '0;
    assign words_above = '0;

    logic stop_words_unused;
    assign stop_words_unused = ^stop_words;
    assign o_word_index = period_r[0];
  end

  assign bit_limit = (now_here && (now_word == word_offset)) ? ((word_t'(2) << now_bit) - 1'b1)
                                                              : '1;
  assign word_above = (i_word | stop_bits) & ~((word_t'(2) << bit_offset) - 1'b1) & bit_limit;

  always_comb begin
    found_valid = 1'b1;
    found = '0;
    if (word_above != '0) begin
      found = offset_t'({word_offset, lowest_bit(word_above)});
    end else if (words_above != '0) begin
      found = offset_t'({lowest_word(words_above), WORD_W'(0)});
    end else begin
      found_valid = 1'b0;
    end
  end

  // Stops: occupied slot, else the current cycle, else the period end
  offset_t target;
  logic target_valid;

  assign target_valid = found_valid || now_here;
  assign target = found_valid ? found : now_here ? now_r[SLOT_BITS-1:0] : {SLOT_BITS{1'b1}};

  assign o_cross = !stay && !target_valid && i_cascade_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_r <= '0;
      offset_r <= '0;
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
      if (o_cross) begin
        period_r <= period_r + 1'b1;
        offset_r <= '0;
      end else if (!stay) begin
        // Without a stop in this period, wait on its last slot for the cascade
        offset_r <= target;
      end
    end
  end

  assign o_take_valid = take;
  assign o_take_slot = slot;
  assign o_period = period_r;
  assign o_offset = offset_r;
  assign o_now = now_r;

`ifndef SYNTHESIS
  logic [TIME_W-1:0] lead;
  assign lead = now_r - {period_r, offset_r};

  // The cursor never passes the current cycle
  a_behind_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lead[TIME_W-1]);

  a_moves_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stay && !o_cross && target_valid |-> target >= offset_r);

  // The search never skips an occupied slot: nothing in the cursor's word between the cursor
  // and the target, no occupied word in between, and a target inside a word only when it is the
  // word's first slot or the word holds nothing
  logic [PAGE_WORD_W-1:0] target_word;
  word_t between_bits;
  summary_t between_words;
  logic target_word_clear;

  if (WORDS > 1) begin : g_target_word
    assign target_word = target[SLOT_BITS-1:WORD_W];
  end else begin : g_target_one_word
    assign target_word = '0;
  end

  always_comb begin
    for (int index = 0; index < WORD_SIZE; index++) begin
      between_bits[index] = (WORD_W'(index) > bit_offset) &&
          ((target_word != word_offset) || (WORD_W'(index) < target[WORD_W-1:0]));
    end
    for (int index = 0; index < WORDS; index++) begin
      between_words[index] = (PAGE_WORD_W'(index) > word_offset) &&
          (PAGE_WORD_W'(index) < target_word);
    end
  end

  assign target_word_clear = (target_word == word_offset) || (target[WORD_W-1:0] == '0) ||
      !page_summary[target_word];

  a_no_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stay && !o_cross && target_valid |-> ((i_word & between_bits) == '0) &&
      ((page_summary & between_words) == '0) && target_word_clear);
`endif

endmodule
