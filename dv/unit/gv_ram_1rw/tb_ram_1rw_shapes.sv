// One gv_ram_1rw per test case, side by side, on shared padded buses
module tb_ram_1rw_shapes #(
    parameter int CASES = 16,
    parameter int WIDTH_MAX = 300,
    parameter int ADDR_MAX_W = 11
) (
    input  logic                             i_clk,
    input  logic [CASES-1:0]                 i_en,
    input  logic [CASES-1:0]                 i_we,
    input  logic [CASES-1:0][ADDR_MAX_W-1:0] i_addr,
    input  logic [CASES-1:0][ WIDTH_MAX-1:0] i_wdata,
    output logic [CASES-1:0][ WIDTH_MAX-1:0] o_rdata
);

  typedef struct packed {
    int width;
    int depth;
  } case_t;

  // One case per macro shape, one that stays in flops and one too wide for flops
  localparam case_t CASE[CASES] = '{
      '{width: 60, depth: 32},
      '{width: 34, depth: 40},
      '{width: 21, depth: 100},
      '{width: 64, depth: 48},
      '{width: 70, depth: 40},
      '{width: 28, depth: 200},
      '{width: 128, depth: 100},
      '{width: 30, depth: 400},
      '{width: 34, depth: 700},
      '{width: 64, depth: 512},
      '{width: 128, depth: 256},
      '{width: 256, depth: 256},
      '{width: 10, depth: 400},
      '{width: 39, depth: 2048},
      '{width: 16, depth: 20},
      '{width: 300, depth: 16}
  };

  for (genvar index = 0; index < CASES; index++) begin : g_case
    localparam int WIDTH = CASE[index].width;
    localparam int DEPTH = CASE[index].depth;
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic [WIDTH-1:0] rdata;

    gv_ram_1rw #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (i_en[index]),
        .i_we   (i_we[index]),
        .i_addr (i_addr[index][ADDR_W-1:0]),
        .i_wdata(i_wdata[index][WIDTH-1:0]),
        .o_rdata(rdata)
    );

    assign o_rdata[index] = WIDTH_MAX'(rdata);
  end

endmodule
