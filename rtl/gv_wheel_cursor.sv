// Level-0 cursor of the timing wheel. The cursor walks wheel time up to the current cycle and
// takes every occupied level-0 slot it stands on. Empty stretches are skipped in one cycle: to
// the next occupied slot in the cursor's 32-slot word, else to the start of the next occupied
// word, the current cycle, or the period end. It enters the next period only once level 1 has
// cascaded that period into level 0.
module gv_wheel_cursor #(
    parameter  int SLOT_BITS   = 10,
    parameter  int PERIOD_BITS = 16,
    localparam int SLOTS       = 1 << SLOT_BITS,
    localparam int RING_W      = SLOT_BITS + 1,
    localparam int TIME_W      = PERIOD_BITS + SLOT_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Level-0 occupancy over both pages, and this cycle's level-0 push
    input logic [2*SLOTS-1:0] i_occupied,
    input logic               i_push_valid,
    input logic [ RING_W-1:0] i_push_slot,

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

  localparam int WORD_W = (SLOT_BITS < 5) ? SLOT_BITS : 5;
  localparam int WORD_SIZE = 1 << WORD_W;
  localparam int WORDS = SLOTS / WORD_SIZE;
  localparam int WORD_INDEX_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  typedef logic [SLOT_BITS-1:0] offset_t;

  logic [PERIOD_BITS-1:0] period_r;
  offset_t offset_r;
  logic [TIME_W-1:0] now_r;

  function automatic logic [WORD_W-1:0] lowest_word_bit(logic [WORD_SIZE-1:0] bits);
    logic [WORD_W-1:0] index;
    index = '0;
    for (int bit_index = WORD_SIZE - 1; bit_index >= 0; bit_index--) begin
      if (bits[bit_index]) index = WORD_W'(bit_index);
    end
    return index;
  endfunction

  function automatic logic [WORD_INDEX_W-1:0] lowest_word(logic [WORDS-1:0] bits);
    logic [WORD_INDEX_W-1:0] index;
    index = '0;
    for (int word_index = WORDS - 1; word_index >= 0; word_index--) begin
      if (bits[word_index]) index = WORD_INDEX_W'(word_index);
    end
    return index;
  endfunction

  // Cursor slot
  logic [SLOTS-1:0] page_bits;
  logic [RING_W-1:0] slot;
  logic here;
  logic take;
  logic stay;

  assign slot = {period_r[0], offset_r};
  assign here = page_bits[offset_r];
  assign take = here && i_chain_room;
  assign stay = (here && !take) || (i_push_valid && (i_push_slot == slot));

  // Next occupied slot after the cursor in its page
  logic [WORDS-1:0] word_occupied;
  logic [WORD_SIZE-1:0] word_bits;
  logic [WORD_SIZE-1:0] word_above;
  logic [WORDS-1:0] words_above;
  logic [WORD_W-1:0] bit_offset;
  logic [WORD_INDEX_W-1:0] word_offset;
  logic found_valid;
  offset_t found;

  assign page_bits  = i_occupied[period_r[0]*SLOTS+:SLOTS];
  assign bit_offset = offset_r[WORD_W-1:0];

  always_comb begin
    for (int word_index = 0; word_index < WORDS; word_index++) begin
      word_occupied[word_index] = |page_bits[word_index*WORD_SIZE+:WORD_SIZE];
    end
  end

  if (WORDS > 1) begin : g_words
    assign word_offset = offset_r[SLOT_BITS-1:WORD_W];
    assign word_bits   = page_bits[word_offset*WORD_SIZE+:WORD_SIZE];
    assign words_above = word_occupied & ~((WORDS'(2) << word_offset) - WORDS'(1));
  end else begin : g_one_word
    assign word_offset = '0;
    assign word_bits   = page_bits;
    assign words_above = '0;
  end

  assign word_above = word_bits & ~((WORD_SIZE'(2) << bit_offset) - WORD_SIZE'(1));

  always_comb begin
    found_valid = 1'b1;
    found = '0;
    if (word_above != '0) begin
      found = offset_t'({word_offset, lowest_word_bit(word_above)});
    end else if (words_above != '0) begin
      found = offset_t'({lowest_word(words_above), WORD_W'(0)});
    end else begin
      found_valid = 1'b0;
    end
  end

  // Stops: occupied slot, current cycle, pushed slot
  logic now_here;
  logic push_ahead;
  offset_t target;
  logic target_valid;

  assign now_here = (now_r[TIME_W-1:SLOT_BITS] == period_r);
  assign push_ahead = i_push_valid && (i_push_slot[SLOT_BITS] == period_r[0]) &&
      (i_push_slot[SLOT_BITS-1:0] > offset_r);

  always_comb begin
    target_valid = found_valid || now_here || push_ahead;
    target = {SLOT_BITS{1'b1}};
    if (found_valid) begin
      target = found;
    end
    if (now_here && (now_r[SLOT_BITS-1:0] < target)) begin
      target = now_r[SLOT_BITS-1:0];
    end
    if (push_ahead && (i_push_slot[SLOT_BITS-1:0] < target)) begin
      target = i_push_slot[SLOT_BITS-1:0];
    end
  end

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
`endif

endmodule
