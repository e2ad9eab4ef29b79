// Simulation model of a one-port fakeram7 macro (never synthesized)
module gv_macro_1rw_model #(
    parameter int BITS = 32,
    parameter int WORD_DEPTH = 256,
    parameter int ADDR_WIDTH = 8
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [      BITS-1:0] wd_in,
    output logic [      BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORD_DEPTH];

  // Read before write, output held while ce_in is low
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem[addr_in];
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
    end
  end

`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge clk) !$isunknown(ce_in) && !(ce_in && $isunknown({we_in, addr_in})));
`endif

endmodule
