// One-read one-write RAM wrapper.
// Arrays up to 4,096 bits are flops. Larger arrays are built from 128x64
// register-file tiles when GV_ASAP7_MACROS is defined. A read returns the
// data stored before a write in the same cycle, and o_rdata holds until the
// next read.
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
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACROS = (WIDTH * DEPTH > FLOP_LIMIT_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro

    // Register-file tiles
    localparam int TILE_DEPTH = 128;
    localparam int TILE_WIDTH = 64;
    localparam int TILE_ADDR_W = 7;
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int FULL_ADDR_W = TILE_ADDR_W + ROW_W;
    localparam int PADDED_W = COLUMNS * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0] waddr_full;
    logic [FULL_ADDR_W-1:0] raddr_full;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] rrow_r;
    logic [PADDED_W-1:0] wdata_padded;
    logic [ROWS-1:0][PADDED_W-1:0] row_rdata;
    logic [PADDED_W-1:0] rdata_padded;

    assign waddr_full = FULL_ADDR_W'(i_waddr);
    assign raddr_full = FULL_ADDR_W'(i_raddr);
    assign wrow = waddr_full[FULL_ADDR_W-1-:ROW_W];
    assign rrow = raddr_full[FULL_ADDR_W-1-:ROW_W];
    assign wdata_padded = PADDED_W'(i_wdata);

    // Row select follows the read into the output cycle
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rrow_r <= rrow;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_tile (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_re && (rrow == ROW_W'(row))),
            .raddr_in (raddr_full[TILE_ADDR_W-1:0]),
            .rdata_out(row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .wen_in   (i_we && (wrow == ROW_W'(row))),
            .waddr_in (waddr_full[TILE_ADDR_W-1:0]),
            .wdata_in (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end
    end

    assign rdata_padded = row_rdata[rrow_r];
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
  // Addresses in range
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH))
  else $error("write address %0d out of range", i_waddr);

  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH))
  else $error("read address %0d out of range", i_raddr);

  a_control_known :
  assert property (@(posedge i_clk) !$isunknown({i_we, i_re}));
`endif

endmodule
