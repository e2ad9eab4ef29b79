// One fakeregfile macro of the shape chosen by gv_ram_1r1w
module gv_ram_1r1w_tile #(
    parameter  int TILE_DEPTH  = 128,
    parameter  int TILE_WIDTH  = 64,
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH)
) (
    input  logic                   i_clk,
    input  logic                   i_we,
    input  logic [TILE_ADDR_W-1:0] i_waddr,
    input  logic [ TILE_WIDTH-1:0] i_wdata,
    input  logic                   i_re,
    input  logic [TILE_ADDR_W-1:0] i_raddr,
    output logic [ TILE_WIDTH-1:0] o_rdata
);

  if ((TILE_DEPTH == 32) && (TILE_WIDTH == 46)) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in ({TILE_WIDTH{1'b1}})
    );
  end else if ((TILE_DEPTH == 64) && (TILE_WIDTH == 64)) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in ({TILE_WIDTH{1'b1}})
    );
  end else if ((TILE_DEPTH == 128) && (TILE_WIDTH == 64)) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in ({TILE_WIDTH{1'b1}})
    );
  end else begin : g_no_macro
    $error("no fakeregfile macro of %0d x %0d", TILE_DEPTH, TILE_WIDTH);
  end

endmodule
