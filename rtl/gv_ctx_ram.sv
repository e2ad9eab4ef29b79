// Banked context array (RP or TX), one bank per way. Every requester's write
// is registered before it reaches its bank, so the macros see write pins
// straight from flops, and a read of a word still held in a write register
// returns that word a cycle later from a copy of the register. Read data is
// valid in the cycle after the read only.
module gv_ctx_ram
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter  int WIDTH      = 32,
    parameter  int SETS       = 64,
    parameter  int REQUESTERS = 3,
    localparam int SET_BITS   = ceil_log2(SETS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic  [REQUESTERS-1:0]            i_re,
    input  line_t [REQUESTERS-1:0]            i_rline,
    output logic  [REQUESTERS-1:0][WIDTH-1:0] o_rdata,
    input  logic  [REQUESTERS-1:0]            i_we,
    input  line_t [REQUESTERS-1:0]            i_wline,
    input  logic  [REQUESTERS-1:0][WIDTH-1:0] i_wdata
);

  // Write registers, one per requester
  logic [REQUESTERS-1:0][WAYS-1:0] wbank_r;
  logic [REQUESTERS-1:0][SET_BITS-1:0] wset_r;
  logic [REQUESTERS-1:0][WIDTH-1:0] wdata_r;
  logic [REQUESTERS-1:0][WIDTH-1:0] landed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbank_r <= '0;
    end else begin
      for (int req = 0; req < REQUESTERS; req++) begin
        for (int bank = 0; bank < WAYS; bank++) begin
          wbank_r[req][bank] <= i_we[req] && (i_wline[req].way == WAY_W'(bank));
        end
      end
    end
  end

  // The data registers load in every cycle. A word matters only while its
  // bank bit is set, and landed_r only in the cycle after that.
  always_ff @(posedge i_clk) begin
    for (int req = 0; req < REQUESTERS; req++) begin
      wset_r[req] <= i_wline[req].set[SET_BITS-1:0];
    end
    wdata_r  <= i_wdata;
    landed_r <= wdata_r;
  end

  // Read routing
  logic [WAYS-1:0][REQUESTERS-1:0] read_hit;
  logic [REQUESTERS-1:0][REQUESTERS-1:0] bypass;
  logic [REQUESTERS-1:0][REQUESTERS-1:0] bypass_r;
  logic [REQUESTERS-1:0][WAYS-1:0] bank_r;
  logic [WAYS-1:0][WIDTH-1:0] bank_rdata;

  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      for (int req = 0; req < REQUESTERS; req++) begin
        read_hit[bank][req] = i_re[req] && (i_rline[req].way == WAY_W'(bank));
      end
    end
  end

  // Match against the write registers, so that the read returns the word
  // landing in its own cycle
  always_comb begin
    for (int req = 0; req < REQUESTERS; req++) begin
      for (int writer = 0; writer < REQUESTERS; writer++) begin
        bypass[req][writer] = wbank_r[writer][i_rline[req].way]
            && (wset_r[writer] == i_rline[req].set[SET_BITS-1:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_r <= '0;
      bank_r   <= '0;
    end else begin
      for (int req = 0; req < REQUESTERS; req++) begin
        bypass_r[req] <= bypass[req];
        for (int bank = 0; bank < WAYS; bank++) begin
          bank_r[req][bank] <= (i_rline[req].way == WAY_W'(bank)) && !(|bypass[req]);
        end
      end
    end
  end

  always_comb begin
    for (int req = 0; req < REQUESTERS; req++) begin
      o_rdata[req] = '0;
      for (int writer = 0; writer < REQUESTERS; writer++) begin
        o_rdata[req] |= {WIDTH{bypass_r[req][writer]}} & landed_r[writer];
      end
      for (int bank = 0; bank < WAYS; bank++) begin
        o_rdata[req] |= {WIDTH{bank_r[req][bank]}} & bank_rdata[bank];
      end
    end
  end

  // Banks
  for (genvar bank = 0; bank < WAYS; bank++) begin : g_bank
    logic [REQUESTERS-1:0] write_hit;
    logic [  SET_BITS-1:0] waddr;
    logic [     WIDTH-1:0] wdata;
    logic [  SET_BITS-1:0] raddr;

    always_comb begin
      waddr = '0;
      wdata = '0;
      raddr = '0;
      for (int req = 0; req < REQUESTERS; req++) begin
        write_hit[req] = wbank_r[req][bank];
        waddr |= {SET_BITS{write_hit[req]}} & wset_r[req];
        wdata |= {WIDTH{write_hit[req]}} & wdata_r[req];
        raddr |= {SET_BITS{read_hit[bank][req]}} & i_rline[req].set[SET_BITS-1:0];
      end
    end

    gv_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(SETS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (|write_hit),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_re   (|read_hit[bank]),
        .i_raddr(raddr),
        .o_rdata(bank_rdata[bank])
    );

`ifndef SYNTHESIS
    // One user per port and bank
    a_read_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(read_hit[bank]))
    else $error("two reads of bank %0d", bank);

    a_write_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write_hit))
    else $error("two writes to bank %0d", bank);
`endif
  end

`ifndef SYNTHESIS
  // Bank bits are one-hot, and a read matches one write register at most
  for (genvar req = 0; req < REQUESTERS; req++) begin : g_check
    a_write_bank_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wbank_r[req]));

    a_bypass_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re[req] |-> $onehot0(bypass[req]));
  end

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_we, i_re}));
`endif

endmodule
