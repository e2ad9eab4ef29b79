// Random legal stimulus for the proof harness, so its properties also run as concurrent SVA
module gv_order_queue_formal_tb #(
    parameter int LISTS     = 2,
    parameter int ENTRIES   = 4,
    parameter int RESERVE   = 1,
    parameter int OUT_DEPTH = 1
);

  localparam int LIST_W = $clog2(LISTS);
  localparam int CYCLES = 100000;
  localparam int PHASE = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic append_valid;
  logic append_lane;
  logic [LIST_W-1:0] append_list;
  logic append_new;
  logic [LISTS-1:0] go;
  logic [1:0] rpl_ready;
  logic [1:0] share_ok;
  logic [LISTS-1:0] live;
  logic [LISTS-1:0] started;
  logic [1:0] taken;
  int cycle;
  int appends;
  int replays;
  int both_taken;
  int refused;
  int resets;

  gv_order_queue_formal #(
      .LISTS    (LISTS),
      .ENTRIES  (ENTRIES),
      .RESERVE  (RESERVE),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_harness (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_append_valid(append_valid),
      .i_append_lane (append_lane),
      .i_append_list (append_list),
      .i_append_new  (append_new),
      .i_go          (go),
      .i_rpl_ready   (rpl_ready),
      .o_share_ok    (share_ok),
      .o_live        (live),
      .o_started     (started),
      .o_taken       (taken)
  );

  always #1 clk = !clk;

  // Activity counts, so a quiet run cannot pass
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      appends <= appends + int'(append_valid);
      replays <= replays + int'(taken[0]) + int'(taken[1]);
      both_taken <= both_taken + int'(taken == 2'b11);
      refused <= refused + int'(share_ok != 2'b11);
    end
  end

  // Drive on the falling edge. The load changes by phase, so the store fills up, drains and
  // recycles its entries, and a reset comes now and then in mid-traffic.
  always @(negedge clk) begin
    int append_percent;
    int ready_percent;
    int go_percent;
    int pick;
    case ((cycle / PHASE) % 4)
      0: begin
        append_percent = 40;
        ready_percent = 90;
        go_percent = 30;
      end
      1: begin
        append_percent = 95;
        ready_percent = 40;
        go_percent = 5;
      end
      2: begin
        append_percent = 80;
        ready_percent = 80;
        go_percent = 60;
      end
      default: begin
        append_percent = 10;
        ready_percent = 95;
        go_percent = 50;
      end
    endcase
    pick = $urandom_range(LISTS - 1);
    append_lane = 1'($urandom_range(1));
    append_list = LIST_W'(pick);
    append_new = !live[pick];
    append_valid = rst_n && share_ok[append_lane] && ($urandom_range(99) < append_percent);
    for (int s = 0; s < LISTS; s++) begin
      go[s] = rst_n && live[s] && !started[s] && ($urandom_range(99) < go_percent);
    end
    if (append_valid && append_new && ($urandom_range(99) < go_percent)) go[pick] = 1'b1;
    rpl_ready[0] = ($urandom_range(99) < ready_percent);
    rpl_ready[1] = ($urandom_range(99) < ready_percent);
    if (rst_n && ($urandom_range(PHASE * 4 - 1) == 0)) begin
      rst_n = 1'b0;
      resets++;
    end else if (!rst_n && (cycle > 4) && ($urandom_range(3) == 0)) begin
      rst_n = 1'b1;
    end
  end

  initial begin
    append_valid = 1'b0;
    append_lane = 1'b0;
    append_list = '0;
    append_new = 1'b0;
    go = '0;
    rpl_ready = '0;
    cycle = 0;
    appends = 0;
    replays = 0;
    both_taken = 0;
    refused = 0;
    resets = 0;
    repeat (CYCLES) @(posedge clk);
    $display("gv_order_queue_formal_tb: %0d lists, %0d entries, %0d cycles, %0d appends,", LISTS,
             ENTRIES, CYCLES, appends, " %0d replays, %0d with both streams,", replays, both_taken,
             " %0d cycles with a lane refused, %0d resets", refused, resets);
    if (replays < CYCLES / 5 || both_taken == 0 || refused == 0) $fatal(1, "stimulus too weak");
    $finish;
  end

endmodule
