// Context array with a registered write port. The write lands in the RAM a
// cycle after it is presented, and a read in that cycle takes the registered
// word instead, so readers see exactly the timing of an unregistered write.
module gv_ctx_ram #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  logic              we_r;
  logic [ADDR_W-1:0] waddr_r;
  logic [ WIDTH-1:0] wdata_r;
  logic              bypass;
  logic              bypass_r;
  logic [ WIDTH-1:0] bypass_data_r;
  logic [ WIDTH-1:0] ram_rdata;

  // Write register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      we_r <= 1'b0;
    end else begin
      we_r <= i_we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      waddr_r <= i_waddr;
      wdata_r <= i_wdata;
    end
  end

  gv_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (we_r),
      .i_waddr(waddr_r),
      .i_wdata(wdata_r),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(ram_rdata)
  );

  // Read of the word still in the write register
  assign bypass = we_r && (i_raddr == waddr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_r <= 1'b0;
    end else if (i_re) begin
      bypass_r <= bypass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_re && bypass) bypass_data_r <= wdata_r;
  end

  assign o_rdata = bypass_r ? bypass_data_r : ram_rdata;

`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_we, i_re}));
`endif

endmodule
