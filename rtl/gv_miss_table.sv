// Miss slot table: the state and QPN of the 64 event MSHRs and 8 sweep fetch slots. The QPNs are
// flops because every active slot is compared at once, for each lookup port of the lanes and for
// the staged park. Slot events arrive as one-hot vectors or indices and never meet on one slot, so
// each slot's next state is a short select. The free event MSHR is picked a cycle ahead.
module gv_miss_table
  import gv_pkg::*;
  import gv_miss_pkg::*;
#(
    parameter int CAM_PORTS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookups of the lanes and of the staged park
    input  qpn_t       [CAM_PORTS-1:0] i_cam_qpn,
    output logic       [CAM_PORTS-1:0] o_cam_hit,
    input  qpn_t                       i_park_qpn,
    output miss_set_t                  o_park_match,
    output logic                       o_park_hit,
    output miss_slot_t                 o_park_slot,

    // Free slots
    output logic                                   o_event_free_valid,
    output miss_slot_t                             o_event_free,
    output logic                                   o_sweep_free_valid,
    output miss_slot_t                             o_sweep_free_slot,
    output logic       [$clog2(SWEEP_SLOTS+1)-1:0] o_sweep_free,

    // Slot events. An allocation takes i_park_qpn.
    input logic       i_alloc,
    input logic       i_alloc_sweep,
    input miss_slot_t i_alloc_slot,
    input logic       i_alloc_resident,
    input logic       i_alloc_wait,
    input logic       i_release_valid,
    input miss_slot_t i_release_slot,
    input miss_set_t  i_pick,
    input logic       i_read_valid,
    input miss_slot_t i_read_slot,
    input logic       i_fill_valid,
    input miss_slot_t i_fill_slot,
    input miss_set_t  i_done,

    output miss_set_t                    o_ar_request,
    output logic                         o_all_free,
    output slot_state_e [MISS_SLOTS-1:0] o_state
);

  localparam int SLOTS = MISS_SLOTS;

  typedef logic [EVENT_MSHRS-1:0] event_set_t;

  function automatic event_set_t lowest_event(event_set_t request);
    event_set_t below;
    below = request << 1;
    for (int d = 1; d < EVENT_MSHRS; d *= 2) below |= below << d;
    return request & ~below;
  endfunction

  slot_state_e state_r[SLOTS];
  slot_state_e state_nxt[SLOTS];
  qpn_t qpn_r[SLOTS];
  miss_set_t active;
  miss_set_t idle_slot;

  // Free slots
  miss_slot_t event_free_r;
  logic event_free_valid_r;
  event_set_t event_free_onehot;
  event_set_t event_taken;
  event_set_t event_next;
  logic [SWEEP_SLOTS-1:0] sweep_idle;
  logic [SWEEP_SLOTS-1:0] sweep_first;

  // Slot events
  miss_set_t alloc_onehot;
  miss_set_t release_onehot;
  miss_set_t read_onehot;
  miss_set_t fill_onehot;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      active[s] = (state_r[s] != SLOT_FREE);
      idle_slot[s] = (state_r[s] == SLOT_FREE);
      o_ar_request[s] = (state_r[s] == SLOT_AR);
      o_state[s] = state_r[s];
    end
  end

  assign o_all_free = (idle_slot == '1);

  // Lookup ports
  always_comb begin
    for (int p = 0; p < CAM_PORTS; p++) begin
      miss_set_t match;
      for (int s = 0; s < SLOTS; s++) match[s] = active[s] && (qpn_r[s] == i_cam_qpn[p]);
      o_cam_hit[p] = |match;
    end
  end

  // Park lookup. QPNs in the table are unique, so the match is one-hot.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) o_park_match[s] = active[s] && (qpn_r[s] == i_park_qpn);
    o_park_hit  = |o_park_match;
    o_park_slot = slot_index(o_park_match);
  end

  // Free event MSHR, picked a cycle ahead from the registered states. The slot that an allocation
  // takes now is masked out of the pick, so the park only reads the result from a register.
  always_comb begin
    for (int e = 0; e < EVENT_MSHRS; e++) event_free_onehot[e] = (event_free_r == miss_slot_t'(e));
    event_taken = (i_alloc && !i_alloc_sweep) ? event_free_onehot : '0;
    event_next  = lowest_event(idle_slot[EVENT_MSHRS-1:0] & ~event_taken);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_free_valid_r <= 1'b0;
      event_free_r <= '0;
    end else begin
      event_free_valid_r <= |event_next;
      event_free_r <= slot_index(miss_set_t'(event_next));
    end
  end

  assign o_event_free_valid = event_free_valid_r;
  assign o_event_free = event_free_r;

  // Free sweep slot
  always_comb begin
    sweep_idle = idle_slot[SLOTS-1:EVENT_MSHRS];
    sweep_first = sweep_idle & ~(sweep_idle - 1'b1);
    o_sweep_free_slot = miss_slot_t'(EVENT_MSHRS);
    for (int s = 0; s < SWEEP_SLOTS; s++) begin
      o_sweep_free_slot |= sweep_first[s] ? miss_slot_t'(s) : '0;
    end
    o_sweep_free = '0;
    for (int s = 0; s < SWEEP_SLOTS; s++) o_sweep_free += $bits(o_sweep_free)'(sweep_idle[s]);
  end

  assign o_sweep_free_valid = |sweep_idle;

  // Slot events as one-hot vectors
  assign alloc_onehot = slot_decode(i_alloc, i_alloc_slot);
  assign release_onehot = slot_decode(i_release_valid, i_release_slot);
  assign read_onehot = slot_decode(i_read_valid, i_read_slot);
  assign fill_onehot = slot_decode(i_fill_valid, i_fill_slot);

  // Slot state. Each event applies to one state only, so they never meet on a slot. A drained list
  // is the last select because it arrives late, through the order queue.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      state_nxt[s] = state_r[s];
      if (alloc_onehot[s]) begin
        if (i_alloc_resident) state_nxt[s] = SLOT_LIVE;
        else if (i_alloc_wait) state_nxt[s] = SLOT_WAIT_WB;
        else state_nxt[s] = SLOT_AR;
      end
      if (release_onehot[s]) state_nxt[s] = SLOT_AR;
      if (i_pick[s]) state_nxt[s] = SLOT_READ;
      if (read_onehot[s]) state_nxt[s] = SLOT_FILL;
      if (fill_onehot[s]) state_nxt[s] = SLOT_LIVE;
      if (i_done[s]) state_nxt[s] = SLOT_FREE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SLOTS; s++) state_r[s] <= SLOT_FREE;
    end else begin
      for (int s = 0; s < SLOTS; s++) state_r[s] <= state_nxt[s];
    end
  end

  // A free slot follows the staged QPN, so it holds the right one from its allocation on, and the
  // write enable is its own state. The QPN of a free slot is never compared.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (idle_slot[s]) qpn_r[s] <= i_park_qpn;
    end
  end

`ifndef SYNTHESIS
  logic duplicate_qpn;

  always_comb begin
    duplicate_qpn = 1'b0;
    for (int a = 0; a < SLOTS; a++) begin
      for (int b = a + 1; b < SLOTS; b++) begin
        if (active[a] && active[b] && (qpn_r[a] == qpn_r[b])) duplicate_qpn = 1'b1;
      end
    end
  end

  a_event_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_free_valid_r |-> (int'(event_free_r) < EVENT_MSHRS) &&
      (state_r[event_free_r] == SLOT_FREE));
  a_qpn_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !duplicate_qpn);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> (int'(i_alloc_slot) < SLOTS) && (state_r[i_alloc_slot] == SLOT_FREE));
  a_release_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> state_r[i_release_slot] == SLOT_WAIT_WB);
  a_pick_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_pick & ~o_ar_request) == '0);
  a_read_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid |-> state_r[i_read_slot] == SLOT_READ);
  a_fill_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> state_r[i_fill_slot] == SLOT_FILL);
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    a_events_exclusive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {alloc_onehot[s], release_onehot[s], i_pick[s], read_onehot[s], fill_onehot[s], i_done[s]}
    ));
    a_done_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done[s] |-> state_r[s] == SLOT_LIVE);
  end
`endif

endmodule
