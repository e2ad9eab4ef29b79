// Reset distribution. The pin is registered once, and that flop drives one registered copy per
// unit, so every unit sees the release of i_rst_n at the same edge, two edges after the pin.
// The port gate closes the block's handshakes from the edge that samples i_rst_n low until
// the units show their own reset values.
module gv_reset_tree #(
    parameter int COPIES = 1,
    parameter int GATED  = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic [COPIES-1:0] o_rst_n,

    // Handshakes and the interrupt, ahead of the port gate and at the ports
    input  logic [GATED-1:0] i_handshakes,
    output logic [GATED-1:0] o_handshakes
);

  logic              pin_r;
  logic              ports_live_r;
  logic [COPIES-1:0] copy_r;

  // Pin flop and port gate
  always_ff @(posedge i_clk) begin
    pin_r        <= i_rst_n;
    ports_live_r <= i_rst_n && pin_r;
  end

  // The copies are equal, and the keep attribute stops synthesis from merging them back
  // into one flop with the whole block as its fanout.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *)
    always_ff @(posedge i_clk) begin
      copy_r[copy] <= pin_r;
    end
  end

  assign o_rst_n      = copy_r;
  assign o_handshakes = i_handshakes & {GATED{ports_live_r}};

`ifndef SYNTHESIS
  // The units run for two edges after the pin falls, and a source reset by the pin may drop
  // its valid at once, which their stream checks would flag. The units also hold random state
  // at power-up until the first reset reaches them. Assertions are therefore off from power-up
  // and from every fall of the pin until an edge at which every unit samples its reset low.
  initial $assertoff;

  always @(negedge i_rst_n) $assertoff;

  always_ff @(posedge i_clk) begin
    if (copy_r == '0) $asserton;
  end

  // The gate stays closed until the copies have carried the reset to the units
  a_gate_closed :
  assert property (@(posedge i_clk) !i_rst_n |=> !ports_live_r [* 2]);
  a_copies_follow :
  assert property (@(posedge i_clk) !i_rst_n ##1 1'b1 |=> o_rst_n == '0);
`endif

endmodule
