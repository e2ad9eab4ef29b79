// Exhaustive check of gv_alpha_decay: every gain, alpha and t_stage against stepwise decay
module tb_alpha_exhaustive;
  import gv_pkg::*;

  localparam int NODES = 1 << ALPHA_W;
  localparam int QUERIES = NODES * NODES;
  localparam int STAGE_LAG = 2;
  localparam int ALPHA_LAT = 6;
  localparam int BUILD_LIMIT = 20000;
  localparam int ROW_COPIES = 2;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_rebuild = 1'b0;
  logic [3:0] i_gain = '0;
  logic o_busy;
  logic i_valid = 1'b0;
  alpha_t i_alpha = '0;
  tstage_t i_stage = '0;
  alpha_t o_alpha;
  alpha_t [ROW_COPIES-1:0] o_alpha_rows;
  alpha_t o_alpha_cut;

  always #5 i_clk = ~i_clk;

  gv_alpha_decay #(
      .ROW_COPIES(ROW_COPIES)
  ) dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rebuild(i_rebuild),
      .i_gain   (i_gain),
      .o_busy   (o_busy),
      .i_valid  (i_valid),
      .i_alpha  (i_alpha),
      .i_stage  (i_stage),
      .o_alpha  (o_alpha),
      .o_alpha_rows(o_alpha_rows),
      .o_alpha_cut(o_alpha_cut)
  );

  // Reference: decay applied t times, one step at a time
  alpha_t expected[QUERIES];

  task automatic build_reference(input logic [3:0] gain);
    for (int alpha = 0; alpha < NODES; alpha++) begin
      alpha_t value;
      value = alpha_t'(alpha);
      for (int stage = 0; stage < NODES; stage++) begin
        expected[alpha*NODES+stage] = value;
        value = alpha_decay_step(value, gain);
      end
    end
  endtask

  // Query n asks for alpha n / 1024 after n % 1024 firings
  function automatic alpha_t query_alpha(int index);
    return alpha_t'(index / NODES);
  endfunction

  function automatic tstage_t query_stage(int index);
    return tstage_t'(index % NODES);
  endfunction

  int errors = 0;
  int checked = 0;
  int build_cycles;

  initial begin
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    for (int gain = 0; gain <= ALPHA_W; gain++) begin
      build_reference(4'(gain));
      @(negedge i_clk);
      i_gain = 4'(gain);
      i_rebuild = 1'b1;
      @(negedge i_clk);
      i_rebuild = 1'b0;
      build_cycles = 0;
      while (o_busy) begin
        @(negedge i_clk);
        build_cycles++;
        if (build_cycles > BUILD_LIMIT) $fatal(1, "gain %0d: build did not finish", gain);
      end
      $display("gain %0d: tables built in %0d cycles", gain, build_cycles);

      for (int cycle = 0; cycle < QUERIES + ALPHA_LAT; cycle++) begin
        i_valid = (cycle < QUERIES);
        i_alpha = query_alpha(cycle);
        i_stage = (cycle >= STAGE_LAG) ? query_stage(cycle - STAGE_LAG) : '0;
        if (cycle >= ALPHA_LAT) begin
          int index;
          index = cycle - ALPHA_LAT;
          checked++;
          if (o_alpha !== expected[index] || o_alpha_rows !== {ROW_COPIES{expected[index]}} ||
              o_alpha_cut !== query_alpha(index)) begin
            errors++;
            if (errors <= 10) begin
              $display("FAIL gain %0d alpha %0d stage %0d: got %0d (queried %0d), want %0d",
                       gain, query_alpha(index), query_stage(index), o_alpha, o_alpha_cut,
                       expected[index]);
            end
          end
        end
        @(negedge i_clk);
      end
      i_valid = 1'b0;
    end

    if (errors == 0 && checked == (ALPHA_W + 1) * QUERIES) begin
      $display("PASS: %0d (gain, alpha, t_stage) queries exact", checked);
    end else begin
      $display("FAIL: %0d of %0d queries wrong", errors, checked);
      $fatal(1);
    end
    $finish;
  end

endmodule
