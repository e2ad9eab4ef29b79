// Simulation model of the fakeregfile one-read one-write macro (never synthesized)
module gv_macro_1r1w_model #(
    parameter int BITS = 64,
    parameter int WORD_DEPTH = 128,
    parameter int ADDR_WIDTH = 7
) (
    input  logic                  rclk,
    input  logic                  wclk,
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [      BITS-1:0] rdata_out,
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [      BITS-1:0] wdata_in,
    input  logic [      BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem[WORD_DEPTH];

  // A set mask bit enables the write of that bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Same-address read returns the old word, output held while ren_in is low
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge wclk) !$isunknown({wen_in, ren_in}));
`endif

endmodule
