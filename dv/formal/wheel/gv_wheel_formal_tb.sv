// Random legal stimulus for the proof harness, so its properties also run as concurrent SVA
module gv_wheel_formal_tb #(
    parameter int SLOT_BITS   = 3,
    parameter int PERIOD_BITS = 6,
    parameter int PROGRESS    = 40
);

  localparam int NODES = 8;
  localparam int NODE_BITS = $clog2(NODES);
  localparam int CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic insert_valid;
  logic [NODE_BITS-1:0] insert_tag;
  logic insert_class;
  logic [7:0] insert_offset;
  logic [5:0] insert_fraction;
  logic release_ready;
  logic [NODES-1:0] queued;
  logic ready;
  int releases;
  int parked;
  int late_moves;

  gv_wheel_formal #(
      .NODES      (NODES),
      .SLOT_BITS  (SLOT_BITS),
      .PERIOD_BITS(PERIOD_BITS),
      .AHEAD_MAX  (120),
      .BEHIND_MAX (6),
      .PROGRESS   (PROGRESS)
  ) u_harness (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_insert_valid   (insert_valid),
      .i_insert_tag     (insert_tag),
      .i_insert_class   (insert_class),
      .i_insert_offset  (insert_offset),
      .i_insert_fraction(insert_fraction),
      .i_release_ready  (release_ready),
      .o_queued         (queued),
      .o_ready          (ready)
  );

  always #1 clk = !clk;

  // Activity counts, so a quiet run cannot pass
  always @(posedge clk) begin
    if (rst_n) begin
      releases <= releases + int'(u_harness.release_valid);
      parked <= parked + int'(u_harness.u_levels.insert_level1 &&
                              u_harness.u_levels.insert_place.beyond);
      late_moves <= late_moves + int'(u_harness.u_levels.late_take);
    end
  end

  // Drive on the falling edge: a free tag now and then, bursts into one period now and then
  always @(negedge clk) begin
    int pick;
    pick = $urandom_range(NODES - 1);
    insert_tag = NODE_BITS'(pick);
    insert_class = 1'($urandom_range(1));
    insert_fraction = 6'($urandom);
    insert_offset = ($urandom_range(3) == 0) ? 8'($signed(-$urandom_range(6))) :
        8'($urandom_range(120));
    insert_valid = ready && !queued[pick] && ($urandom_range(1) == 0);
    release_ready = !release_ready || ($urandom_range(7) != 0);
  end

  initial begin
    insert_valid = 1'b0;
    insert_tag = '0;
    insert_class = 1'b0;
    insert_offset = '0;
    insert_fraction = '0;
    release_ready = 1'b1;
    releases = 0;
    parked = 0;
    late_moves = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("gv_wheel_formal_tb: %0d cycles, %0d nodes out, %0d placed beyond the horizon, %0d",
             CYCLES, releases, parked, late_moves, " moved after their due cycle");
    if (releases < CYCLES / 20 || parked == 0) $fatal(1, "stimulus too weak");
    $finish;
  end

endmodule
