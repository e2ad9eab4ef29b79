// One fakeram macro of the shape chosen by gv_ram_1rw
module gv_ram_1rw_tile #(
    parameter  int TILE_DEPTH  = 256,
    parameter  int TILE_WIDTH  = 32,
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH)
) (
    input  logic                   i_clk,
    input  logic                   i_en,
    input  logic                   i_we,
    input  logic [TILE_ADDR_W-1:0] i_addr,
    input  logic [ TILE_WIDTH-1:0] i_wdata,
    output logic [ TILE_WIDTH-1:0] o_rdata
);

  if ((TILE_DEPTH == 32) && (TILE_WIDTH == 46)) begin : g_32x46
    fakeram_32x46 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if ((TILE_DEPTH == 64) && (TILE_WIDTH == 20)) begin : g_64x20
    fakeram_64x20 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if ((TILE_DEPTH == 64) && (TILE_WIDTH == 21)) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if ((TILE_DEPTH == 64) && (TILE_WIDTH == 22)) begin : g_64x22
    fakeram_64x22 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if ((TILE_DEPTH == 64) && (TILE_WIDTH == 25)) begin : g_64x25
    fakeram7_64x25 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if ((TILE_DEPTH == 64) && (TILE_WIDTH == 28)) begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if ((TILE_DEPTH == 128) && (TILE_WIDTH == 64)) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if ((TILE_DEPTH == 256) && (TILE_WIDTH == 32)) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if ((TILE_DEPTH == 256) && (TILE_WIDTH == 34)) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if ((TILE_DEPTH == 256) && (TILE_WIDTH == 64)) begin : g_256x64
    fakeram_256x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if ((TILE_DEPTH == 256) && (TILE_WIDTH == 128)) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if ((TILE_DEPTH == 256) && (TILE_WIDTH == 256)) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if ((TILE_DEPTH == 512) && (TILE_WIDTH == 8)) begin : g_512x8
    fakeram_512x8 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if ((TILE_DEPTH == 2048) && (TILE_WIDTH == 39)) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else begin : g_no_macro
    $error("no fakeram macro of %0d x %0d", TILE_DEPTH, TILE_WIDTH);
  end

endmodule
