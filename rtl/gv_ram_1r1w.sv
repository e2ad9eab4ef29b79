// One-read one-write RAM wrapper.
// With GV_ASAP7_MACROS defined, arrays of 32 entries or more, and any array
// over 4,096 bits, are tiled from the fakeregfile macros, using the shape with
// the least total area and then the fewest tiles. Smaller arrays are flops. A
// read returns the data stored before a write in the same cycle, and o_rdata
// holds until the next read.
module gv_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef GV_ASAP7_MACROS
  localparam int MACRO_MIN_DEPTH = 32;
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH >= MACRO_MIN_DEPTH) || (WIDTH * DEPTH > FLOP_LIMIT_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Macro shapes. Areas are rounded to whole square microns, so that shapes
  // of the same area per bit are told apart by their tile count.
  localparam int SHAPES = 3;
  localparam gv_pkg::ram_shape_t SHAPE[SHAPES] = '{
      '{depth: 32, width: 46, area: 82},
      '{depth: 64, width: 64, area: 229},
      '{depth: 128, width: 64, area: 275}
  };

  // Least area first, then fewest tiles
  function automatic int best_shape();
    int best;
    int best_area;
    int best_tiles;
    best = 0;
    best_area = 0;
    best_tiles = 0;
    for (int shape = 0; shape < SHAPES; shape++) begin
      int tiles;
      int area;
      tiles = ((DEPTH + SHAPE[shape].depth - 1) / SHAPE[shape].depth) *
          ((WIDTH + SHAPE[shape].width - 1) / SHAPE[shape].width);
      area = tiles * SHAPE[shape].area;
      if ((shape == 0) || (area < best_area) || ((area == best_area) && (tiles < best_tiles))) begin
        best = shape;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  if (USE_MACROS) begin : g_macro

    localparam int CHOSEN = best_shape();
    localparam int TILE_DEPTH = SHAPE[CHOSEN].depth;
    localparam int TILE_WIDTH = SHAPE[CHOSEN].width;
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int FULL_ADDR_W = TILE_ADDR_W + ROW_W;
    localparam int PADDED_W = COLUMNS * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0] waddr_full;
    logic [FULL_ADDR_W-1:0] raddr_full;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [PADDED_W-1:0] wdata_padded;
    logic [ROWS-1:0][PADDED_W-1:0] row_rdata;
    logic [PADDED_W-1:0] rdata_padded;

    assign waddr_full = FULL_ADDR_W'(i_waddr);
    assign raddr_full = FULL_ADDR_W'(i_raddr);
    assign wrow = waddr_full[FULL_ADDR_W-1-:ROW_W];
    assign rrow = raddr_full[FULL_ADDR_W-1-:ROW_W];
    assign wdata_padded = PADDED_W'(i_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        gv_ram_1r1w_tile #(
            .TILE_DEPTH(TILE_DEPTH),
            .TILE_WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk  (i_clk),
            .i_we   (i_we && (wrow == ROW_W'(row))),
            .i_waddr(waddr_full[TILE_ADDR_W-1:0]),
            .i_wdata(wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .i_re   (i_re && (rrow == ROW_W'(row))),
            .i_raddr(raddr_full[TILE_ADDR_W-1:0]),
            .o_rdata(row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // The row of a read follows it into the output cycle one-hot, so that the
    // row multiplexer is one AND-OR level behind flops
    if (ROWS > 1) begin : g_rows
      logic [ROWS-1:0] rrow_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          for (int row = 0; row < ROWS; row++) begin
            rrow_r[row] <= (rrow == ROW_W'(row));
          end
        end
      end

      always_comb begin
        rdata_padded = '0;
        for (int row = 0; row < ROWS; row++) begin
          rdata_padded |= {PADDED_W{rrow_r[row]}} & row_rdata[row];
        end
      end
    end else begin : g_one_row
      assign rdata_padded = row_rdata[0];
    end

    assign o_rdata = rdata_padded[WIDTH-1:0];

    if (PADDED_W > WIDTH) begin : g_pad
      logic pad_unused;
      assign pad_unused = ^rdata_padded[PADDED_W-1:WIDTH];
    end

  end else begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end

`ifndef SYNTHESIS
  // The wrapper has no reset, so the checks wait for the first clock edge: before it the
  // users' enables come from flops that have not yet seen their reset
  // verilator lint_off PROCASSINIT
  logic clocked = 1'b0;
  // verilator lint_on PROCASSINIT
  always_ff @(posedge i_clk) clocked <= 1'b1;

  // Addresses in range
  a_waddr_range :
  assert property (@(posedge i_clk) clocked && i_we |-> (32'(i_waddr) < DEPTH))
  else $error("write address %0d out of range", i_waddr);

  a_raddr_range :
  assert property (@(posedge i_clk) clocked && i_re |-> (32'(i_raddr) < DEPTH))
  else $error("read address %0d out of range", i_raddr);

  a_control_known :
  assert property (@(posedge i_clk) clocked |-> !$isunknown({i_we, i_re}));
`endif

endmodule
