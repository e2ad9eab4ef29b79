// Acceptance sequence of the context cache and the order hold. Keys are
// compared modulo the 12-bit wrap, so we count the events not yet issued per
// quarter of the key space and stop the sequence at the start of a quarter
// while the quarter two back still has one; every pair of outstanding keys
// then stays less than half the wrap apart, whatever the memory latency.
module gv_ctx_order
  import gv_pkg::*;
#(
    parameter  int ENTERS    = 3,
    parameter  int LEAVES    = 4,
    parameter  int COUNT_W   = 10,
    // Longest hold once the backing store has answered every read
    parameter  int DRAIN_MAX = 2048,
    localparam int QUARTERS  = 4,
    localparam int QUARTER_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // A port or a command took an event this cycle, or a visit was offered
    input logic i_accept,

    // Events entering a lane (counted from then on) and leaving their last
    // order check
    input logic [ENTERS-1:0] i_enter_valid,
    input seq_t [ENTERS-1:0] i_enter_seq,
    input logic [LEAVES-1:0] i_leave_valid,
    input seq_t [LEAVES-1:0] i_leave_seq,

    // No read or fill outstanding in the miss unit
    input logic i_mem_idle,

    output seq_t o_seq,
    output logic o_hold,

    // Every event a lane took has issued
    output logic o_empty
);

  localparam int OFFSET_W = SEQ_W - QUARTER_W;

  function automatic logic [QUARTER_W-1:0] quarter_of(logic [SEQ_W-1:0] key);
    logic [OFFSET_W-1:0] unused_offset;
    unused_offset = key[OFFSET_W-1:0];
    return key[SEQ_W-1-:QUARTER_W];
  endfunction

  seq_t seq_r;
  seq_t seq_nxt;
  logic hold_r;
  logic hold_nxt;
  logic [QUARTERS-1:0][COUNT_W-1:0] count_r;
  logic [QUARTERS-1:0][COUNT_W-1:0] count_nxt;
  logic [QUARTERS-1:0][COUNT_W:0] count_up;
  logic [QUARTERS-1:0][COUNT_W:0] count_down;
  logic [ENTERS-1:0] enter_valid_r;
  seq_t [ENTERS-1:0] enter_seq_r;
  logic [LEAVES-1:0] leave_valid_r;
  seq_t [LEAVES-1:0] leave_seq_r;
  logic [QUARTERS-1:0] entering;
  logic [QUARTERS-1:0][COUNT_W-1:0] leaving;

  // Sequence: one step after every accepting cycle
  assign seq_nxt = seq_r + SEQ_W'(i_accept);

  // Counts per quarter. The lanes decide their enters and issues late in the
  // cycle, after the bank grant, so we register them and apply them to the
  // counts a cycle later. The hold takes the registered ones into account.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enter_valid_r <= '0;
      leave_valid_r <= '0;
    end else begin
      enter_valid_r <= i_enter_valid;
      leave_valid_r <= i_leave_valid;
    end
    enter_seq_r <= i_enter_seq;
    leave_seq_r <= i_leave_seq;
  end

  always_comb begin
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      count_up[quarter]   = {1'b0, count_r[quarter]};
      count_down[quarter] = '0;
      entering[quarter]   = 1'b0;
      for (int port = 0; port < ENTERS; port++) begin
        if (enter_valid_r[port] && (quarter_of(enter_seq_r[port]) == QUARTER_W'(quarter))) begin
          count_up[quarter] = count_up[quarter] + 1'b1;
          entering[quarter] = 1'b1;
        end
      end
      for (int port = 0; port < LEAVES; port++) begin
        if (leave_valid_r[port] && (quarter_of(leave_seq_r[port]) == QUARTER_W'(quarter))) begin
          count_down[quarter] = count_down[quarter] + 1'b1;
        end
      end
      count_nxt[quarter] = COUNT_W'(count_up[quarter] - count_down[quarter]);
      leaving[quarter] = COUNT_W'(count_down[quarter]);
    end
  end

  // Hold: the next key starts a quarter while the quarter two back is busy.
  // With the registered enters and issues, the counts are those of the last
  // cycle, which errs toward holding. Every event enters its lane in its
  // acceptance cycle, with a key of the current quarter, so nothing older is
  // outside the counts. The counts include every registered issue, so a
  // quarter is busy when an event enters it or its count exceeds its issues.
  logic [QUARTER_W-1:0] two_back;
  logic [QUARTERS-1:0] busy;

  assign two_back = quarter_of(seq_nxt) ^ QUARTER_W'(2);

  always_comb begin
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      busy[quarter] = entering[quarter] || (count_r[quarter] != leaving[quarter]);
    end
  end

  assign hold_nxt = (seq_nxt[OFFSET_W-1:0] == '0) && busy[two_back];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r   <= '0;
      hold_r  <= 1'b0;
      count_r <= '0;
    end else begin
      seq_r   <= seq_nxt;
      hold_r  <= hold_nxt;
      count_r <= count_nxt;
    end
  end

  assign o_seq   = seq_r;
  assign o_hold  = hold_r;
  assign o_empty = (count_r == '0) && (enter_valid_r == '0);

`ifndef SYNTHESIS
  // Nothing is accepted during a hold, so the sequence stays put
  a_no_accept_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> !i_accept);

  a_hold_at_quarter_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> seq_r[OFFSET_W-1:0] == '0);

  // Every key still compared lies less than half the wrap behind the newest
  function automatic logic recent(seq_t seq);
    seq_t behind;
    behind = seq_r - seq;
    return !behind[SEQ_W-1];
  endfunction

  // A hold stops the sequence on the first key of a quarter that no event carries yet, while
  // the events of the quarter two back drain. The first of those sits exactly half the wrap
  // behind, and it is accepted only then.
  localparam seq_t HALF_WRAP = seq_t'(1) << (SEQ_W - 1);

  function automatic logic recent_or_held(seq_t seq);
    return recent(seq) || (hold_r && ((seq_r - seq) == HALF_WRAP));
  endfunction

  for (genvar port = 0; port < ENTERS; port++) begin : g_enter
    a_enter_recent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enter_valid[port] |-> recent(
        i_enter_seq[port]
    ))
    else $error("event of key %0h enters a lane at sequence %0h", i_enter_seq[port], seq_r);
  end

  for (genvar port = 0; port < LEAVES; port++) begin : g_leave
    a_leave_recent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_leave_valid[port] |-> recent_or_held(
        i_leave_seq[port]
    ))
    else $error("event of key %0h issues at sequence %0h", i_leave_seq[port], seq_r);
  end

  // Each event leaves its quarter once, and the counts never wrap
  for (genvar quarter = 0; quarter < QUARTERS; quarter++) begin : g_count
    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_down[quarter] <= count_up[quarter])
    else $error("quarter %0d released more events than it holds", quarter);

    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !count_up[quarter][COUNT_W])
    else $error("quarter %0d count overflow", quarter);
  end

  // The hold sees the counts it would see with the enters and issues
  // applied in their own cycle
  logic [QUARTERS-1:0][COUNT_W-1:0] direct_r;
  logic [QUARTERS-1:0] direct_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      direct_r <= '0;
    end else begin
      for (int quarter = 0; quarter < QUARTERS; quarter++) begin
        logic [COUNT_W-1:0] count;
        count = direct_r[quarter];
        for (int port = 0; port < ENTERS; port++) begin
          if (i_enter_valid[port] && (quarter_of(i_enter_seq[port]) == QUARTER_W'(quarter))) begin
            count = count + 1'b1;
          end
        end
        for (int port = 0; port < LEAVES; port++) begin
          if (i_leave_valid[port] && (quarter_of(i_leave_seq[port]) == QUARTER_W'(quarter))) begin
            count = count - 1'b1;
          end
        end
        direct_r[quarter] <= count;
      end
    end
  end

  always_comb begin
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      direct_busy[quarter] = (direct_r[quarter] != '0);
    end
  end

  a_counts_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy == direct_busy)
  else $error("quarter counts %h disagree with the direct counts %h", busy, direct_busy);

  // With the store idle, the outstanding events only need the lanes, so a hold
  // must end within a bound
  logic [$clog2(DRAIN_MAX+1)-1:0] drain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !hold_r || !i_mem_idle) begin
      drain_r <= '0;
    end else if (drain_r != DRAIN_MAX[$bits(drain_r)-1:0]) begin
      drain_r <= drain_r + 1'b1;
    end
  end

  a_hold_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_r != DRAIN_MAX[$bits(drain_r)-1:0])
  else $error("order hold outlasts %0d cycles with the store idle", DRAIN_MAX);
`endif

endmodule
