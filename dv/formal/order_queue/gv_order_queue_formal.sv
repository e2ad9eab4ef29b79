// Ordering queue proof harness: numbered events per list, checked as they replay
module gv_order_queue_formal #(
    parameter  int LISTS     = 2,
    parameter  int ENTRIES   = 4,
    parameter  int RESERVE   = 1,
    parameter  int OUT_DEPTH = 1,
    localparam int LIST_W    = $clog2(LISTS),
    localparam int SERIAL_W  = $clog2(ENTRIES + 1) + 1,
    localparam int PARK_W    = SERIAL_W + LIST_W + 1,
    localparam int PENDING_W = $clog2(ENTRIES + 2 * OUT_DEPTH + 4)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_append_valid,
    input logic i_append_lane,
    input logic [LIST_W-1:0] i_append_list,
    input logic i_append_new,
    input logic [LISTS-1:0] i_go,
    input logic [1:0] i_rpl_ready,

    // Ghost state for a simulation driver
    output logic [      1:0] o_share_ok,
    output logic [LISTS-1:0] o_live,
    output logic [LISTS-1:0] o_started,
    output logic [      1:0] o_taken
);

  typedef struct packed {
    logic [SERIAL_W-1:0] serial;
    logic [LIST_W-1:0]   list;
    logic                lane;
  } event_t;

  logic [1:0] share_ok;
  logic [1:0] rpl_valid;
  logic [1:0][PARK_W-1:0] rpl_ev;
  logic [LISTS-1:0] done;
  logic [LISTS-1:0] drained;
  logic empty;

  // Harness state
  // Set by the first reset; the solver starts every trace in reset
  logic started_r = 1'b0;
  logic [LISTS-1:0] live_r;
  logic [LISTS-1:0] go_r;
  logic [SERIAL_W-1:0] appended_r[LISTS];
  logic [SERIAL_W-1:0] replayed_r[LISTS];
  logic [PENDING_W-1:0] pending_r[2];
  event_t append_ev;
  event_t head[2];
  logic [1:0] taken;

  assign append_ev.serial = appended_r[i_append_list];
  assign append_ev.list   = i_append_list;
  assign append_ev.lane   = i_append_lane;

  gv_order_queue #(
      .PARK_W   (PARK_W),
      .LISTS    (LISTS),
      .ENTRIES  (ENTRIES),
      .RESERVE  (RESERVE),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_append_valid(i_append_valid),
      .i_append_lane (i_append_lane),
      .i_append_list (i_append_list),
      .i_append_new  (i_append_new),
      .i_append_ev   (append_ev),
      .o_share_ok    (share_ok),
      .i_go          (i_go),
      .o_rpl_valid   (rpl_valid),
      .i_rpl_ready   (i_rpl_ready),
      .o_rpl_ev      (rpl_ev),
      .o_done        (done),
      .o_drained     (drained),
      .o_empty       (empty)
  );

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      head[l]  = event_t'(rpl_ev[l]);
      taken[l] = rpl_valid[l] && i_rpl_ready[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b1;
      live_r <= '0;
      go_r <= '0;
      for (int s = 0; s < LISTS; s++) begin
        appended_r[s] <= '0;
        replayed_r[s] <= '0;
      end
      pending_r[0] <= '0;
      pending_r[1] <= '0;
    end else begin
      for (int s = 0; s < LISTS; s++) begin
        if (i_append_valid && (i_append_list == LIST_W'(s))) begin
          appended_r[s] <= appended_r[s] + 1'b1;
          live_r[s] <= 1'b1;
        end
        if (i_go[s]) go_r[s] <= 1'b1;
        if (done[s]) begin
          live_r[s] <= 1'b0;
          go_r[s]   <= 1'b0;
        end
      end
      for (int l = 0; l < 2; l++) begin
        if (taken[l]) replayed_r[head[l].list] <= replayed_r[head[l].list] + 1'b1;
        pending_r[l] <= pending_r[l] + PENDING_W'(i_append_valid && (i_append_lane == 1'(l)))
            - PENDING_W'(taken[l]);
      end
    end
  end

  assign o_share_ok = share_ok;
  assign o_live = live_r;
  assign o_started = go_r;
  assign o_taken = taken;

  // Environment: the miss unit's side of the protocol
  logic append_legal;
  logic [LISTS-1:0] go_legal;

  always_comb begin
    append_legal = !i_append_valid || ((int'(i_append_list) < LISTS) &&
        share_ok[i_append_lane] && (i_append_new == !live_r[i_append_list]));
    for (int s = 0; s < LISTS; s++) begin
      go_legal[s] = !i_go[s] || (live_r[s] && !go_r[s]) ||
          (i_append_valid && i_append_new && (i_append_list == LIST_W'(s)));
    end
  end

  // Properties
  logic [1:0] replay_ok;
  logic streams_apart;
  logic [LISTS-1:0] drain_ok;
  logic [1:0] reserve_ok;
  logic empty_ok;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      // Replays leave in append order on their own lane, only after the fill is in
      replay_ok[l] = !rpl_valid[l] || ((head[l].lane == 1'(l)) && (int'(head[l].list) < LISTS) &&
          go_r[head[l].list] && (head[l].serial == replayed_r[head[l].list]) &&
          (replayed_r[head[l].list] != appended_r[head[l].list]));
      // Each lane keeps its reserve
      reserve_ok[l] = (int'(pending_r[l]) >= RESERVE) || share_ok[l];
    end
    // A list never has events out on both streams
    streams_apart = (rpl_valid != 2'b11) || (head[0].list != head[1].list);
    for (int s = 0; s < LISTS; s++) begin
      // Nothing lost: a list drains only when every event was replayed, and the drain flag only
      // differs from done by this cycle's append
      drain_ok[s] = (!done[s] || ((appended_r[s] == replayed_r[s]) && go_r[s])) &&
          (!drained[s] || (appended_r[s] == replayed_r[s])) &&
          (done[s] == (drained[s] && !(i_append_valid && (i_append_list == LIST_W'(s)))));
    end
    empty_ok = !empty || ((pending_r[0] == '0) && (pending_r[1] == '0));
  end

`ifdef FORMAL
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (append_legal);
    assume (go_legal == '1);
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (replay_ok == 2'b11);
      assert (streams_apart);
      assert (drain_ok == '1);
      assert (reserve_ok == 2'b11);
      assert (empty_ok);

      // Reachability: a list drains after two replays, both streams move at once, both lanes
      // are full, and an entry is reused
      cover (done[0] && (replayed_r[0] >= 2));
      cover (taken[0] && taken[1]);
      cover ((share_ok == 2'b00) && (pending_r[0] != '0));
      cover (taken[1] && (int'(appended_r[0]) + int'(appended_r[1]) > ENTRIES));
    end
  end
`else
  for (genvar l = 0; l < 2; l++) begin : g_stream_check
    a_replay_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) replay_ok[l]);
    a_reserve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve_ok[l]);
  end
  a_streams_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) streams_apart);
  for (genvar s = 0; s < LISTS; s++) begin : g_list_check
    a_drain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_ok[s]);
  end
  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty_ok);

  // The driver keeps to the environment rules
  a_append_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) append_legal);
  a_go_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_legal == '1);
`endif

endmodule
