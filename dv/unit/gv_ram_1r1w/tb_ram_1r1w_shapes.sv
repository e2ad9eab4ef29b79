// One gv_ram_1r1w per test case, side by side, on shared padded buses
module tb_ram_1r1w_shapes #(
    parameter int CASES = 7,
    parameter int WIDTH_MAX = 300,
    parameter int ADDR_MAX_W = 10
) (
    input  logic                             i_clk,
    input  logic [CASES-1:0]                 i_we,
    input  logic [CASES-1:0][ADDR_MAX_W-1:0] i_waddr,
    input  logic [CASES-1:0][ WIDTH_MAX-1:0] i_wdata,
    input  logic [CASES-1:0]                 i_re,
    input  logic [CASES-1:0][ADDR_MAX_W-1:0] i_raddr,
    output logic [CASES-1:0][ WIDTH_MAX-1:0] o_rdata
);

  typedef struct packed {
    int width;
    int depth;
  } case_t;

  // Every register-file shape, one that stays in flops and one too wide for flops
  localparam case_t CASE[CASES] = '{
      '{width: 60, depth: 32},
      '{width: 30, depth: 40},
      '{width: 100, depth: 40},
      '{width: 38, depth: 700},
      '{width: 130, depth: 100},
      '{width: 24, depth: 20},
      '{width: 300, depth: 16}
  };

  for (genvar index = 0; index < CASES; index++) begin : g_case
    localparam int WIDTH = CASE[index].width;
    localparam int DEPTH = CASE[index].depth;
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic [WIDTH-1:0] rdata;

    gv_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_we[index]),
        .i_waddr(i_waddr[index][ADDR_W-1:0]),
        .i_wdata(i_wdata[index][WIDTH-1:0]),
        .i_re   (i_re[index]),
        .i_raddr(i_raddr[index][ADDR_W-1:0]),
        .o_rdata(rdata)
    );

    assign o_rdata[index] = WIDTH_MAX'(rdata);
  end

endmodule
