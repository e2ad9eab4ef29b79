// Wheel proof harness: numbered nodes with ghost state, checked at the ready heads. A cascade
// move that reaches level 0 after its due cycle counts as due in the slot it is placed in, and a
// node still in level 1 is not yet due for the order check.
module gv_wheel_formal
  import gv_pkg::*;
#(
    parameter  int NODES       = 4,
    parameter  int SLOT_BITS   = 3,
    parameter  int PERIOD_BITS = 6,
    parameter  int AHEAD_MAX   = 40,
    parameter  int BEHIND_MAX  = 6,
    parameter  int PROGRESS    = 40,
    localparam int NODE_BITS   = $clog2(NODES),
    localparam int TIME_W      = 26,
    localparam int CLASSES     = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_alloc_valid,
    input logic i_alloc_class,

    input logic [1:0]                i_ins_valid,
    input logic [1:0][NODE_BITS-1:0] i_ins_tag,
    input logic [1:0][          7:0] i_ins_offset,
    input logic [1:0][          5:0] i_ins_fraction,

    input logic                 i_free_valid,
    input logic [NODE_BITS-1:0] i_free_tag,

    input logic i_discard_request,

    // Ghost state for a simulation driver
    output logic [    NODES-1:0][1:0] o_tag_state,
    output logic [          1:0]      o_ins_ready,
    output logic                      o_alloc_ok,
    output logic [NODE_BITS-1:0]      o_alloc_tag
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] HELD = 2'd1;
  localparam logic [1:0] QUEUED = 2'd2;
  // Acceptance at the two insert ports to placement: two FIFOs taking turns and the pipeline
  localparam int SKEW = 10;

  typedef logic [TIME_W-1:0] time_t;
  typedef logic signed [TIME_W-1:0] time_delta_t;

  // Wheel time is modulo 2^26 cycles, as the stamps are
  function automatic logic later(time_t a, time_t b, int margin);
    return time_delta_t'(a - b) > time_delta_t'(margin);
  endfunction

  // Harness state. Set by the first reset; the solver starts every trace in reset.
  logic started_r = 1'b0;
  time_t now_r;
  logic [NODES-1:0][1:0] state_r;
  time_t [NODES-1:0] due_r;
  time_t [NODES-1:0] accepted_r;
  logic [NODES-1:0] class_r;
  time_t [NODES-1:0] effective_r;
  logic [NODES-1:0] level1_r;

  // Configuration: TB_SHIFT 10, so a stamp is the cycle count times 64
  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.tb_shift = 4'd10;
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      cfg.quantum[tc] = 16'd4096;
      cfg.node_quota[tc] = 13'(NODES);
    end
  end

  // Insert payload
  node_t [1:0] ins_node;
  time_t [1:0] ins_due;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      ins_due[port] = now_r + time_t'($signed(i_ins_offset[port]));
      ins_node[port] = '0;
      ins_node[port].qpn = qpn_t'(i_ins_tag[port]);
      ins_node[port].tc = tc_t'(class_r[i_ins_tag[port]]);
      ins_node[port].due = {ins_due[port], i_ins_fraction[port]};
    end
  end

  // Eager arbiter: grant the lowest class with a head, discard the other on request
  logic [TC_COUNT-1:0] head_valid;
  logic [TC_COUNT-1:0][NODE_BITS-1:0] head_tag;
  qpn_t [TC_COUNT-1:0] head_qpn;
  logic [TC_COUNT-1:0] head_incarnation;
  allow_t [TC_COUNT-1:0] head_allowance;
  logic [TC_COUNT-1:0] backlog;
  logic [TC_COUNT-1:0] head_dead;
  qpn_t check_qpn;
  logic check_incarnation;
  logic grant_pop;
  tc_t grant_tc;
  logic discard_pop;
  logic discard_ready;
  logic corr_valid;
  tc_t corr_tc;
  logic signed [BYTES_W:0] corr_delta;
  logic [1:0] ins_ready;
  logic alloc_ok;
  logic [NODE_BITS-1:0] alloc_tag;

  assign grant_pop = head_valid[0] || head_valid[1];
  assign grant_tc = head_valid[0] ? tc_t'(0) : tc_t'(1);
  assign discard_pop = i_discard_request && discard_ready && head_valid[0] && head_valid[1];

  gv_wheel #(
      .NODES      (NODES),
      .SLOT_BITS  (SLOT_BITS),
      .PERIOD_BITS(PERIOD_BITS)
  ) u_wheel (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_cfg                   (cfg),
      .i_now                   ({now_r, 6'd0}),
      .i_xoff                  ('0),
      .i_alloc_valid           (i_alloc_valid),
      .i_alloc_tc              (tc_t'(i_alloc_class)),
      .o_alloc_ok              (alloc_ok),
      .o_alloc_tag             (alloc_tag),
      .i_ins_valid             (i_ins_valid),
      .i_ins_node              (ins_node),
      .i_ins_tag               (i_ins_tag),
      .o_ins_ready             (ins_ready),
      .i_free_valid            (i_free_valid),
      .i_free_tag              (i_free_tag),
      .i_cpl_valid             (1'b0),
      .i_cpl_tc                ('0),
      .i_cpl_tag               ('0),
      .i_cpl_bytes             ('0),
      .o_corr_valid            (corr_valid),
      .o_corr_tc               (corr_tc),
      .o_corr_delta            (corr_delta),
      .o_head_valid            (head_valid),
      .o_head_qpn              (head_qpn),
      .o_head_incarnation      (head_incarnation),
      .o_head_allowance        (head_allowance),
      .o_head_tag              (head_tag),
      .o_head_dead             (head_dead),
      .o_class_backlog         (backlog),
      .i_grant_pop             (grant_pop),
      .i_grant_tc              (grant_tc),
      .i_discard_pop           (discard_pop),
      .i_discard_tc            (tc_t'(1)),
      .o_discard_ready         (discard_ready),
      .i_tomb_ins_valid        (1'b0),
      .i_tomb_ins_qpn          ('0),
      .i_tomb_ins_incarnation  (1'b0),
      .o_tomb_check_qpn        (check_qpn),
      .o_tomb_check_incarnation(check_incarnation),
      .i_tomb_check_hit        (1'b0)
  );

  assign o_tag_state = state_r;
  assign o_ins_ready = ins_ready;
  assign o_alloc_ok  = alloc_ok;
  assign o_alloc_tag = alloc_tag;

  // Ghost state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b1;
      now_r <= '0;
      state_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
      if (i_alloc_valid && alloc_ok) begin
        state_r[alloc_tag] <= HELD;
        class_r[alloc_tag] <= i_alloc_class;
      end
      for (int port = 0; port < 2; port++) begin
        if (i_ins_valid[port] && ins_ready[port]) begin
          state_r[i_ins_tag[port]] <= QUEUED;
          // Eligible in the first cycle whose stamp is not before the due stamp
          due_r[i_ins_tag[port]] <= ins_due[port] + time_t'(i_ins_fraction[port] != '0);
          effective_r[i_ins_tag[port]] <= ins_due[port] + time_t'(i_ins_fraction[port] != '0);
          level1_r[i_ins_tag[port]] <= 1'b0;
          accepted_r[i_ins_tag[port]] <= now_r;
        end
      end
      if (i_free_valid) begin
        state_r[i_free_tag] <= FREE;
      end
      if (u_wheel.insert_level1) begin
        level1_r[u_wheel.x_tag_r] <= 1'b1;
      end
      if (u_wheel.move_level0) begin
        level1_r[u_wheel.move_node] <= 1'b0;
        if (u_wheel.move_place.late) begin
          effective_r[u_wheel.move_node] <= now_r + 1'b1;
        end
      end
      if (grant_pop) begin
        state_r[head_tag[grant_tc]] <= HELD;
      end
      if (discard_pop) begin
        state_r[head_tag[1]] <= FREE;
      end
    end
  end

  // Checks on the heads
  function automatic logic overtaken(logic [NODE_BITS-1:0] tag);
    logic found;
    found = 1'b0;
    for (int other = 0; other < NODES; other++) begin
      if ((other != int'(tag)) && (state_r[other] == QUEUED) && !level1_r[other] &&
          (class_r[other] == class_r[tag]) && later(
              effective_r[tag], effective_r[other], 0
          ) && later(
              accepted_r[tag], accepted_r[other], SKEW
          )) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic stuck();
    logic found;
    found = 1'b0;
    for (int tag = 0; tag < NODES; tag++) begin
      if ((state_r[tag] == QUEUED) && later(
              now_r, effective_r[tag], PROGRESS
          ) && later(
              now_r, accepted_r[tag], PROGRESS
          )) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic [CLASSES-1:0] head_ghost_ok;
  logic [CLASSES-1:0] head_due_ok;
  logic [CLASSES-1:0] head_order_ok;
  logic alloc_fresh_ok;

  always_comb begin
    for (int tc = 0; tc < CLASSES; tc++) begin
      head_ghost_ok[tc] = !head_valid[tc] ||
          ((state_r[head_tag[tc]] == QUEUED) && (class_r[head_tag[tc]] == 1'(tc)));
      head_due_ok[tc] = !head_valid[tc] || !later(due_r[head_tag[tc]], now_r, 0);
      head_order_ok[tc] = !head_valid[tc] || !overtaken(head_tag[tc]);
    end
    alloc_fresh_ok = !(i_alloc_valid && alloc_ok) || (state_r[alloc_tag] == FREE);
  end

`ifdef FORMAL
  // Environment: lane T's side of the ports
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    for (int port = 0; port < 2; port++) begin
      if (i_ins_valid[port]) begin
        assume (ins_ready[port]);
        assume (state_r[i_ins_tag[port]] == HELD);
        assume (($signed(
            i_ins_offset[port]
        ) >= -BEHIND_MAX) && ($signed(
            i_ins_offset[port]
        ) <= AHEAD_MAX));
        assume (!(i_alloc_valid && alloc_ok && (alloc_tag == i_ins_tag[port])));
      end
    end
    if (i_ins_valid == 2'b11) assume (i_ins_tag[0] != i_ins_tag[1]);
    if (i_free_valid) begin
      assume (state_r[i_free_tag] == HELD);
      for (int port = 0; port < 2; port++) begin
        assume (!(i_ins_valid[port] && (i_ins_tag[port] == i_free_tag)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // Nothing duplicated or invented: every head is a queued node of its class
      assert (head_ghost_ok == '1);
      // Never early
      assert (head_due_ok == '1);
      // In due order within a class
      assert (head_order_ok == '1);
      // The pool hands out free nodes only
      assert (alloc_fresh_ok);
      // Nothing lost: every queued node reaches a head within the bound
      assert (!stuck());
    end
  end
`else
  a_head_ghost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_ghost_ok == '1);

  a_head_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_due_ok == '1);

  a_head_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_order_ok == '1);

  a_alloc_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_fresh_ok);

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stuck());

  // The driver keeps to the environment rules
  for (genvar port = 0; port < 2; port++) begin : g_driver
    a_insert_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ins_valid[port] |-> ins_ready[port] && (state_r[i_ins_tag[port]] == HELD));
  end

  a_free_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> state_r[i_free_tag] == HELD);
`endif

  logic unused;
  assign unused = ^{corr_valid, corr_tc, corr_delta, head_qpn, head_incarnation, head_allowance,
                    backlog, head_valid[TC_COUNT-1:CLASSES], head_tag[TC_COUNT-1:CLASSES],
                    head_dead, check_qpn, check_incarnation};

endmodule
