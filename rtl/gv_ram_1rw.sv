// One-port RAM wrapper.
// Arrays up to 4,096 bits are flops. Larger arrays are tiled from the one-port
// fakeram7 macros when GV_ASAP7_MACROS is defined, using the macro shape with
// the least total area. An access returns the data stored before a write in
// the same cycle, and o_rdata holds until the next access.
module gv_ram_1rw #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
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
  localparam int SHAPES = 14;
  localparam gv_pkg::ram_shape_t SHAPE[SHAPES] = '{
      '{depth: 32, width: 46, area: 62},
      '{depth: 64, width: 20, area: 54},
      '{depth: 64, width: 21, area: 56},
      '{depth: 64, width: 22, area: 59},
      '{depth: 64, width: 25, area: 67},
      '{depth: 64, width: 28, area: 75},
      '{depth: 128, width: 64, area: 344},
      '{depth: 256, width: 32, area: 344},
      '{depth: 256, width: 34, area: 365},
      '{depth: 256, width: 64, area: 688},
      '{depth: 256, width: 128, area: 1376},
      '{depth: 256, width: 256, area: 2752},
      '{depth: 512, width: 8, area: 172},
      '{depth: 2048, width: 39, area: 3354}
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

    logic [FULL_ADDR_W-1:0] addr_full;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_r;
    logic [PADDED_W-1:0] wdata_padded;
    logic [ROWS-1:0][PADDED_W-1:0] row_rdata;
    logic [PADDED_W-1:0] rdata_padded;

    assign addr_full = FULL_ADDR_W'(i_addr);
    assign row_sel = addr_full[FULL_ADDR_W-1-:ROW_W];
    assign wdata_padded = PADDED_W'(i_wdata);

    // Row select follows the access into the output cycle
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        row_sel_r <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        gv_ram_1rw_tile #(
            .TILE_DEPTH(TILE_DEPTH),
            .TILE_WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk  (i_clk),
            .i_en   (i_en && (row_sel == ROW_W'(row))),
            .i_we   (i_we),
            .i_addr (addr_full[TILE_ADDR_W-1:0]),
            .i_wdata(wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .o_rdata(row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign rdata_padded = row_rdata[row_sel_r];
    assign o_rdata = rdata_padded[WIDTH-1:0];

    if (PADDED_W > WIDTH) begin : g_pad
      logic pad_unused;
      assign pad_unused = ^rdata_padded[PADDED_W-1:WIDTH];
    end

  end else begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        rdata_r <= mem[i_addr];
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

  a_addr_range :
  assert property (@(posedge i_clk) clocked && i_en |-> (32'(i_addr) < DEPTH))
  else $error("address %0d out of range", i_addr);

  a_control_known :
  assert property (@(posedge i_clk) clocked |-> !$isunknown(i_en) && !(i_en && $isunknown(i_we)));
`endif

endmodule
