// One fakeram7 macro of the shape chosen by gv_ram_1rw
module gv_ram_1rw_tile #(
    parameter int SHAPE = 0,
    parameter int TILE_WIDTH = 21,
    parameter int TILE_ADDR_W = 6
) (
    input  logic                   i_clk,
    input  logic                   i_en,
    input  logic                   i_we,
    input  logic [TILE_ADDR_W-1:0] i_addr,
    input  logic [ TILE_WIDTH-1:0] i_wdata,
    output logic [ TILE_WIDTH-1:0] o_rdata
);

  // Shape indexes match the table in gv_ram_1rw
  case (SHAPE)
    0: begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    1: begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    2: begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    3: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    4: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    5: begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    6: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    default:
    begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
  endcase

endmodule
