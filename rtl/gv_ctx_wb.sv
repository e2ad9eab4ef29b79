// Write-back buffer and AXI write path. Victims and scrub zeroes take a write slot, queue for the
// AW and W channels as one beat each, and hold the slot until their BRESP, with AWID = ID_BASE + slot.
// A miss slot whose QPN still has a write in flight registers here as the write's waiter and is
// released when the BRESP arrives, so its read never overtakes the write.
module gv_ctx_wb
  import gv_pkg::*;
#(
    parameter int SLOTS = EVENT_MSHRS + SWEEP_SLOTS,
    parameter int ID_BASE = EVENT_MSHRS + SWEEP_SLOTS,
    parameter int WB_SLOTS = (1 << AXI_ID_W) - ID_BASE,
    parameter int QUEUE_DEPTH = 4,
    localparam int SLOT_W = $clog2(SLOTS),
    localparam int WB_W = $clog2(WB_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [AXI_ADDR_W-1:SLOT_SHIFT] i_ctx_base,
    input logic [AXI_ADDR_W-SLOT_SHIFT-QPN_W-1:0] i_base_high_next,
    input logic [QPN_W:0] i_qp_count,
    input logic i_stop,
    input logic i_read_error,

    // Victim from an install
    output logic o_evict_ready,
    input  logic i_evict_valid,
    input  qpn_t i_evict_qpn,
    input  ctx_t i_evict_ctx,

    // Pending-write lookup for a slot being allocated
    input  qpn_t              i_lookup_qpn,
    output logic              o_lookup_hit,
    input  logic              i_wait_valid,
    input  logic [SLOT_W-1:0] i_wait_slot,

    // Waiting slot released by its BRESP
    output logic              o_release_valid,
    output logic [SLOT_W-1:0] o_release_slot,

    // Scrub
    input  logic i_scrub_req,
    output logic o_scrub_done,
    output logic o_scrub_err,

    // Write error
    output logic       o_err_valid,
    output qpn_t       o_err_qpn,
    output logic [1:0] o_err_resp,
    output logic       o_idle,

    // AXI4 write channels
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready
);

  localparam int HIGH_W = AXI_ADDR_W - SLOT_SHIFT - QPN_W;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef logic [WB_W-1:0] wb_index_t;
  typedef logic [WB_SLOTS-1:0] wb_set_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    wb_index_t index;
    qpn_t      qpn;
  } write_t;

  function automatic logic [AXI_ADDR_W-1:0] slot_address(
      logic [AXI_ADDR_W-1:SLOT_SHIFT] base, logic [HIGH_W-1:0] base_high_next, qpn_t qpn);
    logic [QPN_W:0] low;
    logic [HIGH_W-1:0] high;
    low  = {1'b0, base[SLOT_SHIFT+QPN_W-1:SLOT_SHIFT]} + {1'b0, qpn};
    high = low[QPN_W] ? base_high_next : base[AXI_ADDR_W-1:SLOT_SHIFT+QPN_W];
    return {high, low[QPN_W-1:0], SLOT_SHIFT'(0)};
  endfunction

  // Index of a one-hot (or empty) vector
  function automatic wb_index_t wb_index(wb_set_t onehot);
    wb_index_t index;
    index = '0;
    for (int w = 0; w < WB_SLOTS; w++) index |= onehot[w] ? wb_index_t'(w) : '0;
    return index;
  endfunction

  // Write slot table: QPNs in flops for the lookup, contexts in a RAM
  wb_set_t busy_r;
  qpn_t qpn_r[WB_SLOTS];
  wb_set_t waiter_valid_r;
  slot_t waiter_r[WB_SLOTS];
  logic run_r;

  // Allocation
  wb_set_t free;
  wb_set_t free_below;
  wb_set_t free_first;
  logic have_free;
  wb_index_t free_index;
  logic alloc;
  logic alloc_scrub;
  qpn_t alloc_qpn;
  ctx_t alloc_ctx;
  write_t queue_wdata;
  write_t queue_rdata;
  logic queue_full;
  logic queue_empty;
  logic queue_pop;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  ctx_t out_ctx;

  // Output beat
  logic aw_valid_r;
  logic w_valid_r;
  wb_index_t out_index_r;
  logic [AXI_ADDR_W-1:0] out_addr_r;
  logic out_free;

  // Responses
  logic b_fire;
  wb_index_t b_index;
  wb_set_t b_onehot;
  wb_set_t b_done;
  wb_set_t lookup_set;
  logic lookup_match;
  wb_set_t wait_set;
  logic lookup_on_evict;

  // Scrub
  logic scrub_active_r;
  logic [QPN_W:0] scrub_next_r;
  logic scrub_issue;
  logic scrub_done;
  logic scrub_done_r;
  logic scrub_err_r;
  logic halt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) run_r <= 1'b0;
    else run_r <= 1'b1;
  end

  // Lowest free write slot, through a log-depth prefix OR
  always_comb begin
    free = ~busy_r;
    free_below = free << 1;
    for (int d = 1; d < WB_SLOTS; d *= 2) free_below |= free_below << d;
    free_first = free & ~free_below;
    have_free  = |free;
    free_index = wb_index(free_first);
  end

  // After a fatal error victims are taken and dropped, because no write may start any more
  assign halt = i_stop || i_read_error || o_err_valid;
  assign o_evict_ready = run_r && (i_stop || (have_free && !queue_full));
  assign scrub_issue = scrub_active_r && !halt && !i_evict_valid && have_free && !queue_full &&
      (scrub_next_r < i_qp_count);
  assign alloc_scrub = scrub_issue;
  assign alloc = (i_evict_valid && !halt) || alloc_scrub;
  assign alloc_qpn = i_evict_valid ? i_evict_qpn : qpn_t'(scrub_next_r);
  assign alloc_ctx = i_evict_valid ? i_evict_ctx : '0;

  gv_ram_1r1w #(
      .WIDTH(CTX_W),
      .DEPTH(WB_SLOTS)
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_we   (alloc),
      .i_waddr(free_index),
      .i_wdata(alloc_ctx),
      .i_re   (queue_pop),
      .i_raddr(queue_rdata.index),
      .o_rdata(out_ctx)
  );

  // The queue carries the QPN as well, which is cheaper than a second read port on the QPN flops
  assign queue_wdata.index = free_index;
  assign queue_wdata.qpn   = alloc_qpn;

  gv_fifo #(
      .WIDTH($bits(write_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (alloc),
      .i_wdata(queue_wdata),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_rdata(queue_rdata),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  // AW and W beat. The data RAM is read as the beat is loaded and holds its output until the next
  // pop, which waits for both handshakes.
  assign out_free  = (!aw_valid_r || i_axi_awready) && (!w_valid_r || i_axi_wready);
  assign queue_pop = out_free && !queue_empty && !halt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
    end else if (queue_pop) begin
      aw_valid_r <= 1'b1;
      w_valid_r  <= 1'b1;
    end else begin
      if (i_axi_awready) aw_valid_r <= 1'b0;
      if (i_axi_wready) w_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      out_index_r <= queue_rdata.index;
      out_addr_r  <= slot_address(i_ctx_base, i_base_high_next, queue_rdata.qpn);
    end
  end

  assign o_axi_awid = AXI_ID_W'(ID_BASE) + AXI_ID_W'(out_index_r);
  assign o_axi_awaddr = out_addr_r;
  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_wdata = ctx_to_slot(out_ctx);
  assign o_axi_wvalid = w_valid_r;

  // Write responses
  assign o_axi_bready = run_r;
  assign b_fire = i_axi_bvalid && run_r;
  assign b_index = wb_index_t'(i_axi_bid - AXI_ID_W'(ID_BASE));

  // The BID is decoded once, and every table read by it is an AND-OR over the decoded slots. A
  // binary select would put the BID bits on the select of every mux, and the long buffer chains
  // behind them would not fit between the BID input and the outputs that depend on it.
  always_comb begin
    for (int w = 0; w < WB_SLOTS; w++) b_onehot[w] = (i_axi_bid == AXI_ID_W'(ID_BASE + w));
    b_done = b_fire ? b_onehot : '0;
  end

  always_comb begin
    o_release_slot = '0;
    o_err_qpn = '0;
    for (int w = 0; w < WB_SLOTS; w++) begin
      o_release_slot |= b_onehot[w] ? waiter_r[w] : '0;
      o_err_qpn |= b_onehot[w] ? qpn_r[w] : '0;
    end
  end

  assign o_release_valid = b_fire && ((b_onehot & waiter_valid_r) != '0);
  assign o_err_valid = b_fire && (i_axi_bresp != RESP_OKAY);
  assign o_err_resp = i_axi_bresp;

  // A write finishing this cycle no longer holds back a read, and a victim arriving this cycle does.
  // A QPN has at most one write in flight that a read can wait for, so the match is one-hot.
  always_comb begin
    for (int w = 0; w < WB_SLOTS; w++) begin
      lookup_set[w] = busy_r[w] && !b_done[w] && (qpn_r[w] == i_lookup_qpn);
    end
    lookup_match = |lookup_set;
    lookup_on_evict = i_evict_valid && !halt && (i_evict_qpn == i_lookup_qpn);
    o_lookup_hit = lookup_match || lookup_on_evict;
    wait_set = i_wait_valid ? (lookup_on_evict ? free_first : lookup_set) : '0;
  end

  // Slot table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      waiter_valid_r <= '0;
    end else begin
      busy_r <= (busy_r & ~b_done) | (alloc ? free_first : '0);
      waiter_valid_r <= (waiter_valid_r & ~b_done) | wait_set;
    end
  end

  // A free slot takes the QPN on offer in every cycle, and a slot without a waiter the wait slot on
  // offer, so each write enable is a flop of the slot. Both values are read only while the slot is
  // busy or has its waiter, and they hold from the cycle that sets the flag.
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WB_SLOTS; w++) begin
      if (!busy_r[w]) qpn_r[w] <= alloc_qpn;
      if (!waiter_valid_r[w]) waiter_r[w] <= i_wait_slot;
    end
  end

  // Scrub walk
  assign scrub_done = scrub_active_r && (i_stop || ((scrub_next_r >= i_qp_count) &&
      (busy_r == '0) && queue_empty && !aw_valid_r && !w_valid_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_active_r <= 1'b0;
      scrub_next_r <= '0;
      scrub_done_r <= 1'b0;
      scrub_err_r <= 1'b0;
    end else begin
      scrub_done_r <= scrub_done;
      scrub_err_r  <= scrub_done && i_stop;
      if (i_scrub_req && !scrub_active_r) begin
        scrub_active_r <= 1'b1;
        scrub_next_r   <= '0;
      end else if (scrub_done) begin
        scrub_active_r <= 1'b0;
      end else if (scrub_issue) begin
        scrub_next_r <= scrub_next_r + 1'b1;
      end
    end
  end

  assign o_scrub_done = scrub_done_r;
  assign o_scrub_err = scrub_err_r;
  assign o_idle = (busy_r == '0) && queue_empty && !aw_valid_r && !w_valid_r && !scrub_active_r;

`ifndef SYNTHESIS
  logic [WB_SLOTS-1:0] sent_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_q <= '0;
    end else begin
      if (queue_pop) sent_q[queue_rdata.index] <= 1'b1;
      if (b_fire) sent_q[b_index] <= 1'b0;
    end
  end

  // AXI handshakes
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awid
  ) && $stable(
      o_axi_awaddr
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ));
  a_bid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_bvalid |-> (int'(i_axi_bid) >= ID_BASE) && (int'(i_axi_bid) < ID_BASE + WB_SLOTS));
  a_bid_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_fire |-> busy_r[b_index] && sent_q[b_index]);
  a_awid_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_pop |-> busy_r[queue_rdata.index] && !sent_q[queue_rdata.index]);

  // Write slots
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> have_free && !queue_full);
  a_evict_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evict_valid |-> o_evict_ready);
  a_wait_has_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wait_valid |-> o_lookup_hit);
  a_wait_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wait_valid && !lookup_on_evict |-> (lookup_set & waiter_valid_r) == '0);
  a_lookup_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lookup_set));
  a_waiter_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (waiter_valid_r & ~busy_r) == '0);
  a_slots_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      busy_r
  ) == 32'(queue_count) + $countones(
      sent_q
  ));
  a_scrub_req_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scrub_req |-> !scrub_active_r);

  // A zero write never shares the buffer with a victim, which could land after it
  a_scrub_from_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scrub_req |-> (busy_r == '0) && queue_empty && !aw_valid_r && !w_valid_r);
  a_no_victim_in_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_active_r |-> !i_evict_valid);
`endif

endmodule
