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
  logic alloc_valid;
  logic alloc_class;
  logic [1:0] ins_valid;
  logic [1:0][NODE_BITS-1:0] ins_tag;
  logic [1:0][7:0] ins_offset;
  logic [1:0][5:0] ins_fraction;
  logic free_valid;
  logic [NODE_BITS-1:0] free_tag;
  logic discard_request;
  logic [NODES-1:0][1:0] tag_state;
  logic [1:0] ins_ready;
  logic alloc_ok;
  logic [NODE_BITS-1:0] alloc_tag;
  int pops;
  int parked;

  gv_wheel_formal #(
      .NODES      (NODES),
      .SLOT_BITS  (SLOT_BITS),
      .PERIOD_BITS(PERIOD_BITS),
      .PROGRESS   (PROGRESS)
  ) u_harness (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_class    (alloc_class),
      .i_ins_valid      (ins_valid),
      .i_ins_tag        (ins_tag),
      .i_ins_offset     (ins_offset),
      .i_ins_fraction   (ins_fraction),
      .i_free_valid     (free_valid),
      .i_free_tag       (free_tag),
      .i_discard_request(discard_request),
      .o_tag_state      (tag_state),
      .o_ins_ready      (ins_ready),
      .o_alloc_ok       (alloc_ok),
      .o_alloc_tag      (alloc_tag)
  );

  always #1 clk = !clk;

  // Activity counts, so a quiet run cannot pass
  always @(posedge clk) begin
    if (rst_n) begin
      pops <= pops + int'(u_harness.grant_pop) + int'(u_harness.discard_pop);
      if (u_harness.u_wheel.insert_level1 && u_harness.u_wheel.insert_place.beyond) begin
        parked <= parked + 1;
      end
    end
  end

  // Drive on the falling edge: held tags are inserted or freed, never both
  always @(negedge clk) begin
    logic [NODES-1:0] used;
    used = '0;
    alloc_valid = ($urandom_range(3) != 0);
    alloc_class = 1'($urandom_range(1));
    #0;
    if (alloc_valid && alloc_ok) used[alloc_tag] = 1'b1;
    ins_valid = '0;
    for (int port = 0; port < 2; port++) begin
      int pick;
      pick = $urandom_range(NODES - 1);
      ins_tag[port] = NODE_BITS'(pick);
      ins_fraction[port] = 6'($urandom);
      ins_offset[port] = ($urandom_range(3) == 0) ? 8'($signed(-$urandom_range(6))) :
          8'($urandom_range(120));
      if ((tag_state[pick] == 2'd1) && !used[pick] && ins_ready[port] && ($urandom_range(
              1
          ) == 0)) begin
        ins_valid[port] = 1'b1;
        used[pick] = 1'b1;
      end
    end
    free_valid = 1'b0;
    free_tag   = NODE_BITS'($urandom_range(NODES - 1));
    if ((tag_state[free_tag] == 2'd1) && !used[free_tag] && ($urandom_range(7) == 0)) begin
      free_valid = 1'b1;
    end
    discard_request = ($urandom_range(15) == 0);
  end

  initial begin
    alloc_valid = 1'b0;
    alloc_class = 1'b0;
    ins_valid = '0;
    ins_tag = '0;
    ins_offset = '0;
    ins_fraction = '0;
    free_valid = 1'b0;
    free_tag = '0;
    discard_request = 1'b0;
    pops = 0;
    parked = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("gv_wheel_formal_tb: %0d cycles, %0d nodes out, %0d placed beyond the horizon",
             CYCLES, pops, parked);
    if (pops < CYCLES / 20 || parked == 0) $fatal(1, "stimulus too weak");
    $finish;
  end

endmodule
