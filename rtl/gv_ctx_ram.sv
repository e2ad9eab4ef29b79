// Banked context array (RP or TX), one bank per way. Every requester's write
// is registered before it reaches its bank, so the macros see write pins
// straight from flops. A read of the word that lands in its own cycle gets
// that word a cycle later from a copy kept per bank. Read data is valid in
// the cycle after the read only.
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

  // A word matters only while its bank bit is set
  always_ff @(posedge i_clk) begin
    for (int req = 0; req < REQUESTERS; req++) begin
      wset_r[req] <= i_wline[req].set[SET_BITS-1:0];
    end
    wdata_r <= i_wdata;
  end

  // Bank ports. The scheduler lets one requester read and one write a bank in
  // a cycle, so every port select is a plain AND-OR.
  logic [WAYS-1:0][REQUESTERS-1:0] read_hit;
  logic [WAYS-1:0][REQUESTERS-1:0] write_hit;
  logic [WAYS-1:0][SET_BITS-1:0] bank_waddr;
  logic [WAYS-1:0][WIDTH-1:0] bank_wdata;
  logic [WAYS-1:0][SET_BITS-1:0] bank_raddr;

  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      bank_waddr[bank] = '0;
      bank_wdata[bank] = '0;
      bank_raddr[bank] = '0;
      for (int req = 0; req < REQUESTERS; req++) begin
        read_hit[bank][req]  = i_re[req] && (i_rline[req].way == WAY_W'(bank));
        write_hit[bank][req] = wbank_r[req][bank];
        bank_waddr[bank] |= {SET_BITS{write_hit[bank][req]}} & wset_r[req];
        bank_wdata[bank] |= {WIDTH{write_hit[bank][req]}} & wdata_r[req];
        bank_raddr[bank] |= {SET_BITS{read_hit[bank][req]}} & i_rline[req].set[SET_BITS-1:0];
      end
    end
  end

  // Fresh reads: a read of the word that lands in the same cycle returns
  // the landed copy, because the macro still returns the old word. The read
  // and write addresses are registered and compared in the output cycle,
  // which keeps the late read requests off everything but the macro pins.
  logic [WAYS-1:0] read_any_r;
  logic [WAYS-1:0] write_any_r;
  logic [WAYS-1:0][SET_BITS-1:0] raddr_r;
  logic [WAYS-1:0][SET_BITS-1:0] waddr_r;
  logic words_valid_r;
  logic [WAYS-1:0] fresh;
  logic [WAYS-1:0] stale;
  logic [WAYS-1:0][WIDTH-1:0] landed_r;
  logic [WAYS-1:0][WIDTH-1:0] bank_rdata;
  logic [WAYS-1:0][WIDTH-1:0] bank_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_any_r <= '0;
      write_any_r <= '0;
      words_valid_r <= 1'b0;
    end else begin
      for (int bank = 0; bank < WAYS; bank++) begin
        read_any_r[bank]  <= |read_hit[bank];
        write_any_r[bank] <= |write_hit[bank];
      end
      words_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    raddr_r <= bank_raddr;
    waddr_r <= bank_waddr;
  end

  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      fresh[bank] = read_any_r[bank] && write_any_r[bank] && (raddr_r[bank] == waddr_r[bank]);
      stale[bank] = words_valid_r && !fresh[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    landed_r <= bank_wdata;
  end

  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      bank_word[bank] = ({WIDTH{fresh[bank]}} & landed_r[bank])
          | ({WIDTH{stale[bank]}} & bank_rdata[bank]);
    end
  end

  for (genvar bank = 0; bank < WAYS; bank++) begin : g_bank
    gv_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(SETS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (|write_hit[bank]),
        .i_waddr(bank_waddr[bank]),
        .i_wdata(bank_wdata[bank]),
        .i_re   (|read_hit[bank]),
        .i_raddr(bank_raddr[bank]),
        .o_rdata(bank_rdata[bank])
    );

`ifndef SYNTHESIS
    // One user per port and bank
    a_read_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(read_hit[bank]))
    else $error("two reads of bank %0d", bank);

    a_write_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write_hit[bank]))
    else $error("two writes to bank %0d", bank);
`endif
  end

  // Read data, from the bank that the read went to
  logic [REQUESTERS-1:0][WAYS-1:0] bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r <= '0;
    end else begin
      for (int req = 0; req < REQUESTERS; req++) begin
        for (int bank = 0; bank < WAYS; bank++) begin
          bank_r[req][bank] <= (i_rline[req].way == WAY_W'(bank));
        end
      end
    end
  end

  always_comb begin
    for (int req = 0; req < REQUESTERS; req++) begin
      o_rdata[req] = '0;
      for (int bank = 0; bank < WAYS; bank++) begin
        o_rdata[req] |= {WIDTH{bank_r[req][bank]}} & bank_word[bank];
      end
    end
  end

`ifndef SYNTHESIS
  // Bank bits are one-hot
  for (genvar req = 0; req < REQUESTERS; req++) begin : g_check
    a_write_bank_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wbank_r[req]));
  end

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_we, i_re}));
`endif

endmodule
