// Issue window of a lane T slot. Looked-up operations wait here in age order
// until their checks pass. The oldest ready entry is offered first, and an
// entry never passes an older one of its own QP. With PREFER set, the oldest
// ready entry among those the slot prefers goes ahead of the others. With
// ALTERNATE set, the oldest ready entry on another bank is offered as well,
// so that a refused bank does not cost the slot its cycle. Each entry may carry
// flags from outside (i_flag), which go along with whichever entry is offered,
// and a mark that stays set from the cycle i_mark sets it until the entry issues.
// While an entry has i_first set, only such entries may be offered, and there
// is no alternate.
module gv_issue_window
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter  int WINDOW    = 4,
    parameter  bit ALTERNATE = 1'b1,
    parameter  bit PREFER    = 1'b0,
    parameter  int FLAG_W    = 1,
    localparam int PICK_W    = (WINDOW > 1) ? $clog2(WINDOW) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry from the compare stage
    input logic  i_push,
    input tev_t  i_push_ev,
    input line_t i_push_line,

    // Entries, and the checks of each entry from outside
    output logic        [WINDOW-1:0] o_valid,
    output logic        [  PICK_W:0] o_count,
    output order_view_t [WINDOW-1:0] o_views,
    output line_t       [WINDOW-1:0] o_lines,
    output tev_t        [WINDOW-1:0] o_events,
    output logic        [WINDOW-1:0] o_sweep,
    input  logic        [WINDOW-1:0] i_ready,
    input  logic        [WINDOW-1:0] i_prefer,
    input  logic        [WINDOW-1:0] i_first,
    output logic                     o_first_any,
    input  logic        [WINDOW-1:0][FLAG_W-1:0] i_flag,
    input  logic        [WINDOW-1:0] i_mark,
    output logic        [WINDOW-1:0] o_marked,

    // Offers to the bank scheduler and the issue
    output logic  o_pick_valid,
    output logic  [WAY_W-1:0] o_pick_bank,
    output line_t o_pick_line,
    output tev_t  o_pick_ev,
    output logic  [FLAG_W-1:0] o_pick_flag,
    output logic  o_alt_valid,
    output line_t o_alt_line,
    output logic  o_alt_sweep,
    output logic  [FLAG_W-1:0] o_alt_flag,
    input  logic  i_take_pick,
    input  logic  i_take_alt,
    output tev_t  o_issue_ev,
    output line_t o_issue_line,
    output logic  [FLAG_W-1:0] o_issue_flag
);

  typedef struct packed {
    tev_t  ev;
    line_t line;
  } entry_t;

  entry_t [WINDOW-1:0] window_r;
  logic [WINDOW-1:0] valid_r;
  logic [WINDOW-1:0] marked_r;
  logic [WINDOW-1:0] clear;
  logic [WINDOW-1:0] ready;
  logic [WINDOW-1:0] alt_ready;
  logic first_any;

  // The first flags come from flops, so they mask the late ready inputs with
  // no select after them. An entry with the flag that is not ready costs the
  // slot its cycle.
  assign first_any = |(valid_r & i_first);
  assign o_first_any = first_any;

  // Entry checks: ready from outside, and no older entry of the same QP
  always_comb begin
    for (int entry = 0; entry < WINDOW; entry++) begin
      clear[entry] = valid_r[entry] && i_ready[entry];
      for (int older = 0; older < entry; older++) begin
        if (valid_r[older] && (window_r[older].ev.qpn == window_r[entry].ev.qpn)) begin
          clear[entry] = 1'b0;
        end
      end
      ready[entry] = clear[entry] && (!first_any || i_first[entry]);
      o_views[entry].valid = valid_r[entry];
      o_views[entry].qpn = window_r[entry].ev.qpn;
      o_views[entry].key = tev_key(window_r[entry].ev.kind, window_r[entry].ev.seq);
      o_lines[entry] = window_r[entry].line;
      o_events[entry] = window_r[entry].ev;
      o_sweep[entry] = (window_r[entry].ev.kind == TEV_SWEEP);
    end
  end

  // The first entry with an older ready entry on another bank is the oldest
  // ready one on another bank, because every ready entry before it shares
  // the oldest one's bank
  always_comb begin
    for (int entry = 0; entry < WINDOW; entry++) begin
      alt_ready[entry] = 1'b0;
      for (int older = 0; older < entry; older++) begin
        if (ALTERNATE && ready[older]
            && (window_r[older].line.way != window_r[entry].line.way)) begin
          alt_ready[entry] = ready[entry];
        end
      end
    end
  end

  // Oldest ready entry
  logic [WINDOW-1:0] oldest_ready;

  always_comb begin
    logic ready_seen;
    ready_seen = 1'b0;
    for (int entry = 0; entry < WINDOW; entry++) begin
      oldest_ready[entry] = ready[entry] && !ready_seen;
      ready_seen = ready_seen || ready[entry];
    end
  end

  // Picks as AND-OR of one-hot selects, to keep the read address short
  // after the grant
  logic [WINDOW-1:0] pick_onehot;
  logic [WINDOW-1:0] alt_onehot;
  logic [PICK_W-1:0] pick;
  logic [PICK_W-1:0] alt_pick;
  logic [PICK_W-1:0] taken;
  entry_t primary;
  entry_t alternate;

  // The alternate relies on the pick being the oldest ready entry
  if (PREFER && ALTERNATE) begin : g_prefer_alternate
    $error("gv_issue_window: PREFER and ALTERNATE exclude each other");
  end

  // The oldest preferred entry is found beside the oldest ready one, so that
  // the preference adds a single select after the late ready inputs
  if (PREFER) begin : g_prefer
    logic [WINDOW-1:0] preferred;
    logic [WINDOW-1:0] oldest_preferred;

    assign preferred = ready & i_prefer;

    always_comb begin
      logic preferred_seen;
      preferred_seen = 1'b0;
      for (int entry = 0; entry < WINDOW; entry++) begin
        oldest_preferred[entry] = preferred[entry] && !preferred_seen;
        preferred_seen = preferred_seen || preferred[entry];
      end
    end

    assign pick_onehot = (preferred != '0) ? oldest_preferred : oldest_ready;

`ifndef SYNTHESIS
    a_pick_preferred :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (preferred != '0) |-> (pick_onehot & i_prefer) != '0);
`endif
  end else begin : g_oldest
    logic unused_prefer;

    assign pick_onehot = oldest_ready;
    assign unused_prefer = ^i_prefer;
  end

  always_comb begin
    logic alt_seen;
    alt_seen = 1'b0;
    primary = '0;
    alternate = '0;
    pick = '0;
    alt_pick = '0;
    o_pick_flag = '0;
    o_alt_flag = '0;
    for (int entry = 0; entry < WINDOW; entry++) begin
      alt_onehot[entry] = alt_ready[entry] && !alt_seen;
      alt_seen = alt_seen || alt_ready[entry];
      primary = primary | (window_r[entry] & {$bits(entry_t){pick_onehot[entry]}});
      alternate = alternate | (window_r[entry] & {$bits(entry_t){alt_onehot[entry]}});
      o_pick_flag = o_pick_flag | (i_flag[entry] & {FLAG_W{pick_onehot[entry]}});
      o_alt_flag = o_alt_flag | (i_flag[entry] & {FLAG_W{alt_onehot[entry]}});
      if (pick_onehot[entry]) pick = PICK_W'(entry);
      if (alt_onehot[entry]) alt_pick = PICK_W'(entry);
    end
  end

  // Bank of the pick, found apart from the wide entry select, since the bank
  // request only needs these bits and should not wait for that fan-out
  always_comb begin
    logic [WAY_W-1:0] ready_bank;
    logic [WAY_W-1:0] preferred_bank;
    logic preferred_any;
    ready_bank = '0;
    preferred_bank = '0;
    preferred_any = 1'b0;
    for (int entry = WINDOW - 1; entry >= 0; entry--) begin
      if (ready[entry]) ready_bank = window_r[entry].line.way;
      if (ready[entry] && i_prefer[entry]) begin
        preferred_bank = window_r[entry].line.way;
        preferred_any = 1'b1;
      end
    end
    o_pick_bank = (PREFER && preferred_any) ? preferred_bank : ready_bank;
  end

  assign o_pick_valid = |ready;
  assign o_pick_line = primary.line;
  assign o_pick_ev = primary.ev;
  assign o_alt_valid = |alt_ready;
  assign o_alt_line = alternate.line;
  assign o_alt_sweep = (alternate.ev.kind == TEV_SWEEP);

  // The grants select the issued entry; their valids stay out of the
  // window's own checks. The wide issue select follows the alternate's
  // grant, which comes a little later, so that the pick's grant does not fan
  // out to every bit of it on its way to the slot's read selects.
  assign taken = i_take_pick ? pick : alt_pick;
  assign o_issue_ev = i_take_alt ? alternate.ev : primary.ev;
  assign o_issue_line = i_take_alt ? alternate.line : primary.line;
  assign o_issue_flag = i_take_alt ? o_alt_flag : o_pick_flag;

  // Update: drop the issued entry, keep the age order, append behind
  logic issue;
  logic [WINDOW-1:0] kept_valid;
  logic [WINDOW-1:0] kept_marked;
  entry_t [WINDOW-1:0] kept;
  logic [PICK_W:0] kept_count;
  entry_t arriving;

  assign issue = i_take_pick || i_take_alt;
  assign arriving.ev = i_push_ev;
  assign arriving.line = i_push_line;

  always_comb begin
    kept_valid = valid_r;
    kept_marked = marked_r | i_mark;
    kept = window_r;
    if (issue) begin
      for (int entry = 0; entry < WINDOW - 1; entry++) begin
        if (entry >= int'(taken)) begin
          kept_valid[entry] = valid_r[entry+1];
          kept_marked[entry] = marked_r[entry+1] | i_mark[entry+1];
          kept[entry] = window_r[entry+1];
        end
      end
      kept_valid[WINDOW-1] = 1'b0;
    end
    kept_count = '0;
    for (int entry = 0; entry < WINDOW; entry++) begin
      kept_count = kept_count + (PICK_W + 1)'(kept_valid[entry]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= kept_valid;
      if (i_push) valid_r[kept_count[PICK_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marked_r <= '0;
    end else begin
      marked_r <= kept_marked & kept_valid;
      if (i_push) marked_r[kept_count[PICK_W-1:0]] <= 1'b0;
    end
  end

  assign o_marked = marked_r;

  always_ff @(posedge i_clk) begin
    window_r <= kept;
    if (i_push) window_r[kept_count[PICK_W-1:0]] <= arriving;
  end

  always_comb begin
    o_count = '0;
    for (int entry = 0; entry < WINDOW; entry++) begin
      o_count = o_count + (PICK_W + 1)'(valid_r[entry]);
    end
  end

  assign o_valid = valid_r;

`ifndef SYNTHESIS
  a_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((valid_r + 1'b1) & valid_r) == '0);

  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !valid_r[WINDOW-1] || issue)
  else $error("issue window overrun");

  a_takes_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_take_pick |-> o_pick_valid) and (i_take_alt |-> o_alt_valid && !i_take_pick));

  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(pick_onehot) && ((pick_onehot != '0) == o_pick_valid));

  // Entries with i_first share one line, so they are of one QP and only the
  // oldest of them can be ready
  a_one_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(ready & i_first) && !(first_any && o_alt_valid));

  a_pick_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pick_valid |-> o_pick_bank == o_pick_line.way);

  a_alt_other_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alt_valid |-> o_pick_valid && (o_alt_line.way != o_pick_line.way) && (alt_pick > pick));
`endif

endmodule
