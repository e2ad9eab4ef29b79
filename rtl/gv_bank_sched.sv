// Bank port scheduler for the RP and TX arrays. Each issuing slot asks for
// its reads in the issue cycle and for writes a fixed number of cycles later,
// and a table per bank and array remembers the writes already promised.
// Lane F's cut path goes first unless the main slot has waited two cycles;
// the light slot goes last until it has waited four.
module gv_bank_sched
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    localparam int REQUESTERS = 3,
    localparam int HORIZON = 1 << OFFSET_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input  bank_req_t [REQUESTERS-1:0] i_req,
    output logic      [REQUESTERS-1:0] o_grant,

    // Writes due this cycle, for the write-side assertions
    output logic [WAYS-1:0] o_rp_write_due,
    output logic [WAYS-1:0] o_tx_write_due
);

  localparam int REQ_F = 0;
  localparam int REQ_MAIN = 1;
  localparam int REQ_LIGHT = 2;
  localparam int AGE_W = 3;
  localparam int MAIN_AGE_LIMIT = 2;
  localparam int LIGHT_AGE_LIMIT = 4;

  logic [WAYS-1:0][HORIZON-1:0] rp_table_r;
  logic [WAYS-1:0][HORIZON-1:0] rp_table_nxt;
  logic [WAYS-1:0][HORIZON-1:0] tx_table_r;
  logic [WAYS-1:0][HORIZON-1:0] tx_table_nxt;
  logic [AGE_W-1:0] main_wait_r;
  logic [AGE_W-1:0] light_wait_r;
  logic main_aged;
  logic light_aged;
  logic [REQUESTERS-1:0] table_ok;
  logic [REQUESTERS-1:0][1:0] order;

  function automatic logic clash(bank_req_t first, bank_req_t second);
    logic same_bank;
    same_bank = first.valid && second.valid && (first.bank == second.bank);
    return (same_bank && first.rp_read && second.rp_read)
        || (same_bank && first.tx_read && second.tx_read)
        || (first.valid && second.valid && first.np2_read && second.np2_read)
        || (same_bank && first.rp_write && second.rp_write
            && (first.rp_offset == second.rp_offset))
        || (same_bank && first.tx_write && second.tx_write
            && (first.tx_offset == second.tx_offset));
  endfunction

  assign main_aged  = (main_wait_r >= AGE_W'(MAIN_AGE_LIMIT));
  assign light_aged = (light_wait_r >= AGE_W'(LIGHT_AGE_LIMIT));

  // Promised writes
  always_comb begin
    for (int req = 0; req < REQUESTERS; req++) begin
      table_ok[req] = !(i_req[req].rp_write && rp_table_r[i_req[req].bank][i_req[req].rp_offset])
          && !(i_req[req].tx_write && tx_table_r[i_req[req].bank][i_req[req].tx_offset]);
    end
  end

  // Priority order
  always_comb begin
    if (light_aged) begin
      order[0] = 2'(REQ_LIGHT);
      order[1] = main_aged ? 2'(REQ_MAIN) : 2'(REQ_F);
      order[2] = main_aged ? 2'(REQ_F) : 2'(REQ_MAIN);
    end else begin
      order[0] = main_aged ? 2'(REQ_MAIN) : 2'(REQ_F);
      order[1] = main_aged ? 2'(REQ_F) : 2'(REQ_MAIN);
      order[2] = 2'(REQ_LIGHT);
    end
  end

  always_comb begin
    o_grant = '0;
    for (int rank = 0; rank < REQUESTERS; rank++) begin
      logic free;
      free = i_req[order[rank]].valid && table_ok[order[rank]];
      for (int earlier = 0; earlier < rank; earlier++) begin
        if (o_grant[order[earlier]] && clash(i_req[order[earlier]], i_req[order[rank]])) begin
          free = 1'b0;
        end
      end
      o_grant[order[rank]] = free;
    end
  end

  // Tables advance one cycle
  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      rp_table_nxt[bank] = rp_table_r[bank] >> 1;
      tx_table_nxt[bank] = tx_table_r[bank] >> 1;
    end
    for (int req = 0; req < REQUESTERS; req++) begin
      if (o_grant[req] && i_req[req].rp_write) begin
        rp_table_nxt[i_req[req].bank][i_req[req].rp_offset-1'b1] = 1'b1;
      end
      if (o_grant[req] && i_req[req].tx_write) begin
        tx_table_nxt[i_req[req].bank][i_req[req].tx_offset-1'b1] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rp_table_r   <= '0;
      tx_table_r   <= '0;
      main_wait_r  <= '0;
      light_wait_r <= '0;
    end else begin
      rp_table_r <= rp_table_nxt;
      tx_table_r <= tx_table_nxt;
      if (o_grant[REQ_MAIN] || !i_req[REQ_MAIN].valid) begin
        main_wait_r <= '0;
      end else if (!main_aged) begin
        main_wait_r <= main_wait_r + 1'b1;
      end
      if (o_grant[REQ_LIGHT] || !i_req[REQ_LIGHT].valid) begin
        light_wait_r <= '0;
      end else if (!light_aged) begin
        light_wait_r <= light_wait_r + 1'b1;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      o_rp_write_due[bank] = rp_table_r[bank][0];
      o_tx_write_due[bank] = tx_table_r[bank][0];
    end
  end

`ifndef SYNTHESIS
  // Writes are never scheduled for the issue cycle itself
  for (genvar req = 0; req < REQUESTERS; req++) begin : g_check
    a_rp_offset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[req].valid && i_req[req].rp_write |-> i_req[req].rp_offset != '0);
    a_tx_offset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[req].valid && i_req[req].tx_write |-> i_req[req].tx_offset != '0);
    a_grant_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant[req] |-> i_req[req].valid);
  end
`endif

endmodule
