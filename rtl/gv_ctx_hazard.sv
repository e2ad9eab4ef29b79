// Cross-slot order and hazard checks of the context cache. An operation may
// issue when no older event of its QP is still ahead of issue in another
// slot and no older write to its line is pending; the victim of a fill must
// not be held by any operation or parked event. Every event reaches its
// compare stage in the cycle after its acceptance, so the views from the
// compare stages on hold every event that can be older. Cuts pass sweeper
// visits and soft RP writes, and a visit that a cut passed drops its own RP
// write.
module gv_ctx_hazard
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter int CUT_VIEWS = 20,
    parameter int CUT_STAGES = 8,
    parameter int MAIN_STAGES = 17,
    parameter int MAIN_FORWARD = 9,
    parameter int LIGHT_STAGES = 2,
    parameter int MAIN_WINDOW = 4,
    parameter int LIGHT_WINDOW = 1,
    parameter int CUT_LOOKAHEAD = 4
) (
    // Lane F front and cut path
    input order_view_t [              2:0] i_f_issue_views,
    input order_view_t [              2:0] i_f_ce_views,
    input line_view_t  [              1:0] i_f_line_views,
    input order_view_t [CUT_LOOKAHEAD-1:0] i_cut_heads,
    input line_t       [CUT_LOOKAHEAD-1:0] i_cut_head_lines,
    input logic        [CUT_LOOKAHEAD-1:0] i_cut_head_cmd,
    input logic        [CUT_LOOKAHEAD-1:0] i_cut_head_chain,
    input cut_view_t   [    CUT_VIEWS-1:0] i_cut_views,
    input line_view_t  [    CUT_VIEWS-1:0] i_cut_queue_lines,
    input line_view_t  [   CUT_STAGES-1:0] i_cut_pipe_lines,
    input key_t                            i_cut_first_key,

    // Lane T main slot: compare stage and issue window
    input order_view_t [MAIN_WINDOW:0] i_main_views,
    input line_t [MAIN_WINDOW-1:0] i_main_window_lines,
    input logic [MAIN_WINDOW-1:0] i_main_window_sweep,
    input logic [MAIN_WINDOW-1:0] i_main_window_marked,
    input line_view_t [MAIN_STAGES:0] i_main_lines,

    // Lane T light slot: compare stage and issue window
    input order_view_t [LIGHT_WINDOW:0] i_light_views,
    input line_t [LIGHT_WINDOW-1:0] i_light_window_lines,
    input line_view_t [LIGHT_STAGES:0] i_light_lines,

    // Victim candidate
    input  logic  i_victim_valid,
    input  qpn_t  i_victim_qpn,
    input  line_t i_victim_line,
    input  logic  i_victim_parked,
    output logic  o_victim_busy,
    output logic  o_victim_held,

    // Compare stages: a replay there holds its line, the others park at the install
    input  logic [2:0] i_compare_busy,
    input  qpn_t [2:0] i_compare_qpn,
    output logic [2:0] o_victim_wait,

    output logic [CUT_LOOKAHEAD-1:0] o_cut_ok,
    output logic [  MAIN_WINDOW-1:0] o_main_ok,
    output logic [  MAIN_WINDOW-1:0] o_main_drop,
    output logic [  MAIN_WINDOW-1:0] o_main_mark,
    output logic [ LIGHT_WINDOW-1:0] o_light_ok
);

  function automatic logic older_same_qp(order_view_t other, order_view_t self);
    return self.valid && other.valid && (other.qpn == self.qpn) && key_older(other.key, self.key);
  endfunction

  localparam int CUT_WRITE = CUT_STAGES - 1;

  // Cut path: older lane T events of the QP first, then wait for the line
  always_comb begin
    for (int slot = 0; slot < CUT_LOOKAHEAD; slot++) begin
      order_view_t head;
      line_t line;
      logic cmd;
      head = i_cut_heads[slot];
      line = i_cut_head_lines[slot];
      cmd = i_cut_head_cmd[slot];
      o_cut_ok[slot] = head.valid;

      // A visit only catches the word up, so a cut goes ahead of it; a
      // command still waits, since it writes TX as well
      for (int view = 0; view <= MAIN_WINDOW; view++) begin
        if (older_same_qp(i_main_views[view], head)
            && (cmd || (i_main_views[view].key.rank != RANK_SWEEP))) begin
          o_cut_ok[slot] = 1'b0;
        end
      end
      for (int view = 0; view <= LIGHT_WINDOW; view++) begin
        if (older_same_qp(i_light_views[view], head)) o_cut_ok[slot] = 1'b0;
      end
      // A chained cut does not need the writes of its chain in the cut pipe
      for (int stage = 0; stage < CUT_STAGES; stage++) begin
        if (!i_cut_head_chain[slot] && pending_on(i_cut_pipe_lines[stage], line, 1'b1)) begin
          o_cut_ok[slot] = 1'b0;
        end
      end
      // The cut path takes the RP word of the main slot stage that writes in
      // the next cycle from its write port, so a cut need not wait for it. A
      // soft write gives the cut the same result whether it lands first or not.
      for (int stage = 1; stage <= MAIN_STAGES; stage++) begin
        if (pending_on(i_main_lines[stage], line, cmd)
            && (cmd || ((stage != MAIN_FORWARD) && !i_main_lines[stage].rp_soft))) begin
          o_cut_ok[slot] = 1'b0;
        end
      end
      for (int stage = 1; stage <= LIGHT_STAGES; stage++) begin
        if (cmd && pending_on(i_light_lines[stage], line, 1'b1)) o_cut_ok[slot] = 1'b0;
      end

      // The bank scheduler refuses a cut whose write meets a main slot write
      // booked for the same cycle and bank. Such an entry waits a cycle, so
      // that another one can take the port. A marked visit books no RP write.
      if (i_main_lines[MAIN_FORWARD + 1 - CUT_STAGES].valid
          && i_main_lines[MAIN_FORWARD + 1 - CUT_STAGES].rp_pending
          && (i_main_lines[MAIN_FORWARD + 1 - CUT_STAGES].line.way == line.way)) begin
        o_cut_ok[slot] = 1'b0;
      end
      if (cmd && i_main_lines[MAIN_STAGES - CUT_STAGES].valid
          && (i_main_lines[MAIN_STAGES - CUT_STAGES].line.way == line.way)) begin
        o_cut_ok[slot] = 1'b0;
      end
    end
  end

  // Main and light views, compared once per pair. Their keys never match,
  // because completions and sweeps rank apart from doorbells, so one order
  // bit serves both directions.
  logic [MAIN_WINDOW:0][LIGHT_WINDOW:0] main_light_same;
  logic [MAIN_WINDOW:0][LIGHT_WINDOW:0] main_first;

  always_comb begin
    for (int main_view = 0; main_view <= MAIN_WINDOW; main_view++) begin
      for (int light_view = 0; light_view <= LIGHT_WINDOW; light_view++) begin
        main_light_same[main_view][light_view] = i_main_views[main_view].valid
            && i_light_views[light_view].valid
            && (i_main_views[main_view].qpn == i_light_views[light_view].qpn);
        main_first[main_view][light_view] =
            key_older(i_main_views[main_view].key, i_light_views[light_view].key);
      end
    end
  end

  // Lane T issue: shared part for both slots. The lane F views leave out CE
  // marks, which only a sweep has to wait for. An operation may issue in the
  // write cycle of a cut of its line and take the cut's result instead of its
  // read. A visit that a younger cut passed skips RP, so in the cut path it
  // waits for commands only.
  function automatic logic lane_t_clear(
      order_view_t self, line_t line, logic skip_rp, order_view_t [2:0] f_views,
      cut_view_t [CUT_VIEWS-1:0] cuts, line_view_t [CUT_STAGES-1:0] cut_pipe,
      line_view_t [MAIN_STAGES:0] main_lines, line_view_t [LIGHT_STAGES:0] light_lines);
    logic clear;
    clear = self.valid;
    for (int view = 0; view < 3; view++) begin
      if (older_same_qp(f_views[view], self)) clear = 1'b0;
    end
    for (int slot = 0; slot < CUT_VIEWS; slot++) begin
      if (cuts[slot].valid && (cuts[slot].line == line) && key_older(cuts[slot].key, self.key)) begin
        clear = 1'b0;
      end
    end
    for (int stage = 0; stage < CUT_STAGES; stage++) begin
      if (pending_on(cut_pipe[stage], line, 1'b1)
          && (cut_pipe[stage].tx_pending || (!skip_rp && (stage != CUT_WRITE)))) begin
        clear = 1'b0;
      end
    end
    for (int stage = 1; stage <= MAIN_STAGES; stage++) begin
      if (pending_on(main_lines[stage], line, 1'b1)) clear = 1'b0;
    end
    for (int stage = 1; stage <= LIGHT_STAGES; stage++) begin
      if (pending_on(light_lines[stage], line, 1'b1)) clear = 1'b0;
    end
    return clear;
  endfunction

  always_comb begin
    for (int entry = 0; entry < MAIN_WINDOW; entry++) begin
      o_main_ok[entry] = lane_t_clear(
        i_main_views[entry+1],
        i_main_window_lines[entry],
        o_main_drop[entry],
        i_f_issue_views,
        i_cut_views,
        i_cut_pipe_lines,
        i_main_lines,
        i_light_lines
      );

      // A sweep's NP update must not reach an older CE of its QP
      for (int view = 0; view < 3; view++) begin
        if (i_main_window_sweep[entry] && older_same_qp(i_f_ce_views[view], i_main_views[entry+1]))
          o_main_ok[entry] = 1'b0;
      end

      for (int view = 0; view <= LIGHT_WINDOW; view++) begin
        if (main_light_same[entry+1][view] && !main_first[entry+1][view]) o_main_ok[entry] = 1'b0;
      end
    end
    for (int entry = 0; entry < LIGHT_WINDOW; entry++) begin
      o_light_ok[entry] = lane_t_clear(
        i_light_views[entry+1],
        i_light_window_lines[entry],
        1'b0,
        i_f_issue_views,
        i_cut_views,
        i_cut_pipe_lines,
        i_main_lines,
        i_light_lines
      );
      for (int view = 0; view <= MAIN_WINDOW; view++) begin
        if (main_light_same[view][entry+1] && main_first[view][entry+1]) o_light_ok[entry] = 1'b0;
      end
    end
  end

  // A cut that issues while an older visit of its line waits in the window
  // marks the visit's entry. The cut's word carries a t_ref after the visit's
  // stamp, which the visit's catch-up would take for a wrap, and it holds
  // every change the visit would make, so the visit neither reads nor writes
  // RP. No doorbell can lie between the two, since the cut would wait for its
  // issue and the doorbell for the visit's.
  always_comb begin
    for (int entry = 0; entry < MAIN_WINDOW; entry++) begin
      o_main_mark[entry] = cut_of(i_cut_pipe_lines[0], i_main_window_lines[entry])
          && key_older(i_main_views[entry+1].key, i_cut_first_key);
      o_main_drop[entry] = i_main_window_sweep[entry] && i_main_window_marked[entry];
    end
  end

  // Victim held by an operation past its lookup; a compare-stage event or a
  // parked one also refuses the victim before its read
  always_comb begin
    o_victim_busy = o_victim_held || i_victim_parked;
    for (int port = 0; port < 3; port++) begin
      if (i_compare_busy[port] && (i_compare_qpn[port] == i_victim_qpn)) o_victim_busy = 1'b1;
    end
  end

  always_comb begin
    o_victim_held = 1'b0;
    for (int view = 0; view < 2; view++) begin
      if (i_f_line_views[view].valid && (i_f_line_views[view].line == i_victim_line)) begin
        o_victim_held = 1'b1;
      end
    end
    for (int slot = 0; slot < CUT_VIEWS; slot++) begin
      if (i_cut_queue_lines[slot].valid && (i_cut_queue_lines[slot].line == i_victim_line)) begin
        o_victim_held = 1'b1;
      end
    end
    for (int stage = 0; stage < CUT_STAGES; stage++) begin
      if (i_cut_pipe_lines[stage].valid && (i_cut_pipe_lines[stage].line == i_victim_line)) begin
        o_victim_held = 1'b1;
      end
    end
    for (int entry = 0; entry < MAIN_WINDOW; entry++) begin
      if (i_main_views[entry+1].valid && (i_main_window_lines[entry] == i_victim_line)) begin
        o_victim_held = 1'b1;
      end
    end
    for (int stage = 0; stage <= MAIN_STAGES; stage++) begin
      if (i_main_lines[stage].valid && (i_main_lines[stage].line == i_victim_line)) begin
        o_victim_held = 1'b1;
      end
    end
    for (int stage = 0; stage <= LIGHT_STAGES; stage++) begin
      if (i_light_lines[stage].valid && (i_light_lines[stage].line == i_victim_line)) begin
        o_victim_held = 1'b1;
      end
    end
    for (int entry = 0; entry < LIGHT_WINDOW; entry++) begin
      if (i_light_views[entry+1].valid && (i_light_window_lines[entry] == i_victim_line)) begin
        o_victim_held = 1'b1;
      end
    end
  end

  always_comb begin
    for (int port = 0; port < 3; port++) begin
      o_victim_wait[port] = i_victim_valid && (i_compare_qpn[port] == i_victim_qpn);
    end
  end

endmodule
