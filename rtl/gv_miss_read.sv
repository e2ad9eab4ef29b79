// Read side of the miss unit. Slots waiting for their AR are picked in rotation, and the address is
// formed from a RAM copy of the slot QPNs, so the table flops are read by the CAM alone. Read data
// goes to the fill RAM at its slot and the slot index to a four-entry fill queue, whose head is
// read into the fill offer. A second QPN copy, read with the fill RAM, gives the fill's QPN.
module gv_miss_read
  import gv_pkg::*;
  import gv_miss_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_run,
    input slot_base_t i_ctx_base,
    input base_high_t i_base_high_next,
    input logic       i_stop,
    input logic       i_write_error,

    // Slots waiting for their AR, and the QPN of every allocation
    input  miss_set_t  i_ar_request,
    output miss_set_t  o_pick,
    input  logic       i_alloc,
    input  miss_slot_t i_alloc_slot,
    input  qpn_t       i_alloc_qpn,

    // Read data. The QPN of the first read error follows a cycle after it and holds while stopped.
    output logic       o_read_valid,
    output miss_slot_t o_read_slot,
    output logic       o_read_error,
    output qpn_t       o_error_qpn,

    // Fill offer
    output logic       o_fill_valid,
    input  logic       i_fill_ready,
    input  logic       i_fill_retry,
    input  logic       i_evict_ready,
    output qpn_t       o_fill_qpn,
    output ctx_t       o_fill_ctx,
    output logic       o_fill_sweep,
    output miss_slot_t o_fill_slot,
    output logic       o_idle,

    // AXI4 read channels
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready
);

  localparam int FILL_DEPTH = 4;

  // Read address pipeline
  miss_set_t ar_above;
  miss_set_t ar_first;
  miss_slot_t ar_ptr_r;
  logic pick_valid_r;
  miss_slot_t pick_slot_r;
  logic ar_valid_r;
  miss_slot_t ar_slot_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic ar_advance;
  logic ar_pick;
  miss_slot_t ar_pick_slot;
  logic qpn_read;
  miss_slot_t qpn_read_slot;
  qpn_t ar_qpn;

  // Read data and fills
  logic halt;
  logic r_fire;
  miss_slot_t r_slot;
  logic r_error;
  logic r_keep;
  logic fill_queue_full;
  logic fill_queue_empty;
  miss_slot_t fill_queue_slot;
  logic [$clog2(FILL_DEPTH+1)-1:0] fill_count;
  logic fill_load;
  logic fill_queue_pop;
  logic fill_out_valid_r;
  miss_slot_t fill_out_slot_r;
  logic fill_fire;
  logic fill_held_r;
  logic fill_retry_r;

  // An error response stops new reads in its own cycle. A read address already presented stays
  // presented, because AXI does not allow ARVALID to fall before ARREADY.
  assign halt = i_stop || r_error || i_write_error;
  assign ar_advance = pick_valid_r && (!ar_valid_r || i_axi_arready) && !halt;
  assign ar_pick = (i_ar_request != '0) && (!pick_valid_r || ar_advance) && !halt;

  // Round-robin pick from the pointer
  always_comb begin
    for (int s = 0; s < MISS_SLOTS; s++) begin
      ar_above[s] = i_ar_request[s] && (miss_slot_t'(s) >= ar_ptr_r);
    end
    ar_first = (ar_above != '0) ? lowest_slot(ar_above) : lowest_slot(i_ar_request);
    ar_pick_slot = slot_index(ar_first);
  end

  assign o_pick = ar_pick ? ar_first : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      ar_valid_r <= 1'b0;
      ar_ptr_r <= '0;
    end else begin
      if (ar_pick) begin
        pick_valid_r <= 1'b1;
        ar_ptr_r <= (ar_pick_slot == miss_slot_t'(MISS_SLOTS - 1)) ? '0 : ar_pick_slot + 1'b1;
      end else if (ar_advance) begin
        pick_valid_r <= 1'b0;
      end
      if (ar_advance) ar_valid_r <= 1'b1;
      else if (i_axi_arready) ar_valid_r <= 1'b0;
    end
  end

  // The QPN copy is read with the pick and holds it until the address stage takes it. Halt blocks
  // both, so the first read error reuses the port for its own QPN, and nothing reads it after.
  assign qpn_read = ar_pick || (r_error && !i_stop);
  assign qpn_read_slot = ar_pick ? ar_pick_slot : r_slot;

  gv_ram_1r1w #(
      .WIDTH(QPN_W),
      .DEPTH(MISS_SLOTS)
  ) u_ar_qpn_ram (
      .i_clk  (i_clk),
      .i_we   (i_alloc),
      .i_waddr(i_alloc_slot),
      .i_wdata(i_alloc_qpn),
      .i_re   (qpn_read),
      .i_raddr(qpn_read_slot),
      .o_rdata(ar_qpn)
  );

  always_ff @(posedge i_clk) begin
    if (ar_pick) pick_slot_r <= ar_pick_slot;
    if (ar_advance) begin
      ar_slot_r <= pick_slot_r;
      ar_addr_r <= slot_address(i_ctx_base, i_base_high_next, ar_qpn);
    end
  end

  assign o_axi_arid = AXI_ID_W'(ar_slot_r);
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arvalid = ar_valid_r;
  assign o_error_qpn = ar_qpn;

  // Read data goes to the fill RAM at its slot, and the slot index to the fill queue.
  // A fill whose set has every way pinned goes back to the end of the queue, so the fills behind it
  // can install and free the miss slots that the pinning parks wait for. One queue entry is kept
  // for the offered fill, and read data waits in the cycle of the return.
  assign o_axi_rready = i_run && (i_stop || (!fill_retry_r
      && (32'(fill_count) + 32'(fill_out_valid_r) < FILL_DEPTH)));
  assign r_fire = i_axi_rvalid && o_axi_rready;
  assign r_slot = miss_slot_t'(i_axi_rid);
  assign r_error = r_fire && (i_axi_rresp != RESP_OKAY);
  assign r_keep = r_fire && !halt;

  assign o_read_valid = r_fire && !r_error;
  assign o_read_slot = r_slot;
  assign o_read_error = r_error;

  gv_ram_1r1w #(
      .WIDTH(CTX_W),
      .DEPTH(MISS_SLOTS)
  ) u_fill_ram (
      .i_clk  (i_clk),
      .i_we   (r_keep),
      .i_waddr(r_slot),
      .i_wdata(slot_to_ctx(i_axi_rdata)),
      .i_re   (fill_load),
      .i_raddr(fill_queue_slot),
      .o_rdata(o_fill_ctx)
  );

  // The QPN of a slot does not change between its allocation and its release, so this copy read
  // beside the fill RAM gives the QPN the fill was fetched for.
  gv_ram_1r1w #(
      .WIDTH(QPN_W),
      .DEPTH(MISS_SLOTS)
  ) u_fill_qpn_ram (
      .i_clk  (i_clk),
      .i_we   (i_alloc),
      .i_waddr(i_alloc_slot),
      .i_wdata(i_alloc_qpn),
      .i_re   (fill_load),
      .i_raddr(fill_queue_slot),
      .o_rdata(o_fill_qpn)
  );

  gv_fifo #(
      .WIDTH(MISS_SLOT_W),
      .DEPTH(FILL_DEPTH)
  ) u_fill_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (r_keep || fill_retry_r),
      .i_wdata(fill_retry_r ? fill_out_slot_r : r_slot),
      .o_full (fill_queue_full),
      .i_pop  (fill_queue_pop),
      .o_rdata(fill_queue_slot),
      .o_empty(fill_queue_empty),
      .o_count(fill_count)
  );

  // Fill offer, read from the RAM into its output register a cycle ahead and held back until the
  // write-back path can take the victim. Lane T takes a fill into its pipe before the handshake,
  // so a fill once offered stays offered after a fatal error. Fills not yet offered are then
  // dropped and read data is no longer queued, so responses are still taken.
  assign fill_load = !fill_queue_empty && !i_stop && (!fill_out_valid_r || fill_fire);
  assign fill_queue_pop = fill_load || (i_stop && !fill_queue_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_out_valid_r <= 1'b0;
    end else if (i_stop && !fill_held_r) begin
      fill_out_valid_r <= 1'b0;
    end else if (i_fill_retry) begin
      fill_out_valid_r <= 1'b0;
    end else if (fill_load) begin
      fill_out_valid_r <= 1'b1;
    end else if (fill_fire) begin
      fill_out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_load) fill_out_slot_r <= fill_queue_slot;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_held_r  <= 1'b0;
      fill_retry_r <= 1'b0;
    end else begin
      fill_held_r  <= o_fill_valid && !i_fill_ready && !i_fill_retry;
      fill_retry_r <= i_fill_retry && fill_out_valid_r && !i_stop;
    end
  end

  assign o_fill_valid = i_run && fill_out_valid_r && i_evict_ready && (!i_stop || fill_held_r);
  assign o_fill_sweep = (int'(fill_out_slot_r) >= EVENT_MSHRS);
  assign o_fill_slot = fill_out_slot_r;
  assign fill_fire = o_fill_valid && i_fill_ready;

  assign o_idle = fill_queue_empty && !fill_out_valid_r && !fill_retry_r && !pick_valid_r &&
      !ar_valid_r;

`ifndef SYNTHESIS
  miss_set_t read_in_flight_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_in_flight_q <= '0;
    end else begin
      if (o_axi_arvalid && i_axi_arready) read_in_flight_q[ar_slot_r] <= 1'b1;
      if (r_fire) read_in_flight_q[r_slot] <= 1'b0;
    end
  end

  // AXI read handshakes and IDs
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_araddr
  ));
  a_arid_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && i_axi_arready |-> !read_in_flight_q[ar_slot_r]);
  a_rid_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_fire |-> (int'(i_axi_rid) < MISS_SLOTS) && read_in_flight_q[r_slot]);
  a_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> i_axi_rlast);

  // Fill handshakes
  a_fill_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_valid && !i_fill_ready && !i_fill_retry |=> o_fill_valid && $stable(
      o_fill_qpn
  ) && $stable(
      o_fill_ctx
  ));
  a_fill_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_keep || fill_retry_r |-> !fill_queue_full);
  a_retry_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_retry |-> o_fill_valid && !i_fill_ready);

  // The shared QPN port: a pick never meets the error read, and the error QPN holds once stopped
  a_qpn_port_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ar_pick && r_error));
  a_error_qpn_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop |-> !qpn_read);
`endif

endmodule
