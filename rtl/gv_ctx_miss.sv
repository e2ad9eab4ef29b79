// Miss handling for the context cache. Every parked event waits a cycle in the stage of its lane,
// then looks its QPN up in the slot table of 64 event MSHRs and 8 sweep fetch slots. A hit appends
// the event to that slot's list in the order queue, a miss allocates a slot, whose context the read
// side fetches once any write-back of the same QPN has completed. The fetched context is offered
// as a fill, the victim goes to the write-back path, and the slot replays its list until drained.
module gv_ctx_miss
  import gv_pkg::*;
  import gv_miss_pkg::*;
#(
    parameter int PARK_W = $bits(tev_t),
    parameter int CAM_PORTS = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Pending lookups
    input  qpn_t [CAM_PORTS-1:0] i_cam_qpn,
    output logic [CAM_PORTS-1:0] o_cam_hit,

    // Park an event
    input  logic              i_park_valid,
    output logic              o_park_ready,
    input  logic              i_park_lane,
    input  logic              i_park_resident,
    input  logic              i_park_sweep,
    input  qpn_t              i_park_qpn,
    input  logic [PARK_W-1:0] i_park_ev,

    // Free sweep slots, and a sweeper visit leaving its park stage
    output logic [$clog2(SWEEP_SLOTS+1)-1:0] o_sweep_free,
    output logic                             o_sweep_parked,

    // Fill and victim
    output logic o_fill_valid,
    input  logic i_fill_ready,
    input  logic i_fill_retry,
    output qpn_t o_fill_qpn,
    output ctx_t o_fill_ctx,
    output logic o_fill_sweep,
    input  logic i_evict_valid,
    input  qpn_t i_evict_qpn,
    input  ctx_t i_evict_ctx,

    // Replay streams
    output logic [1:0]             o_rpl_valid,
    input  logic [1:0]             i_rpl_ready,
    output logic [1:0][PARK_W-1:0] o_rpl_ev,

    // Scrub
    input  logic i_scrub_req,
    output logic o_scrub_done,
    output logic o_scrub_err,

    // Fatal error capture
    output logic                  o_fatal,
    output logic [AXI_ADDR_W-1:0] o_fatal_addr,
    output qpn_t                  o_fatal_qpn,
    output logic                  o_fatal_write,
    output logic [           1:0] o_fatal_resp,
    output logic                  o_idle,

    // AXI4 master
    output logic [    AXI_ID_W-1:0] o_axi_awid,
    output logic [  AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [             7:0] o_axi_awlen,
    output logic [             2:0] o_axi_awsize,
    output logic [             1:0] o_axi_awburst,
    output logic                    o_axi_awlock,
    output logic [             3:0] o_axi_awcache,
    output logic [             2:0] o_axi_awprot,
    output logic                    o_axi_awvalid,
    input  logic                    i_axi_awready,
    output logic [  AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic                    o_axi_wlast,
    output logic                    o_axi_wvalid,
    input  logic                    i_axi_wready,
    input  logic [    AXI_ID_W-1:0] i_axi_bid,
    input  logic [             1:0] i_axi_bresp,
    input  logic                    i_axi_bvalid,
    output logic                    o_axi_bready,
    output logic [    AXI_ID_W-1:0] o_axi_arid,
    output logic [  AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [             7:0] o_axi_arlen,
    output logic [             2:0] o_axi_arsize,
    output logic [             1:0] o_axi_arburst,
    output logic                    o_axi_arlock,
    output logic [             3:0] o_axi_arcache,
    output logic [             2:0] o_axi_arprot,
    output logic                    o_axi_arvalid,
    input  logic                    i_axi_arready,
    input  logic [    AXI_ID_W-1:0] i_axi_rid,
    input  logic [  AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [             1:0] i_axi_rresp,
    input  logic                    i_axi_rlast,
    input  logic                    i_axi_rvalid,
    output logic                    o_axi_rready
);

  localparam int SLOTS = MISS_SLOTS;

  logic run_r;
  base_high_t base_high_next_r;
  slot_base_t ctx_base;

  // Park stages, one per lane
  logic [1:0] stage_valid_r;
  logic [1:0] stage_resident_r;
  logic [1:0] stage_sweep_r;
  qpn_t [1:0] stage_qpn_r;
  logic [1:0][PARK_W-1:0] stage_ev_r;
  logic stage_older_r;
  logic stage_older_nxt;
  logic stage_sel_r;
  logic stage_sel_nxt;
  logic same_qpn_nxt;
  qpn_t [1:0] stage_qpn_nxt;
  qpn_t stage_qpn_sel_r;
  logic [1:0] stage_load;
  logic [1:0] stage_leave;
  logic [1:0] stage_valid_nxt;
  logic same_qpn;
  logic stage_sel;
  logic stage_resident;
  logic stage_sweep;
  qpn_t stage_qpn;
  logic [1:0] stage_room;
  logic [1:0] stage_fits;

  // Slot table
  logic [CAM_PORTS-1:0] table_hit;
  miss_set_t park_match;
  logic park_hit;
  miss_slot_t park_slot;
  logic have_event_slot;
  miss_slot_t event_free;
  logic have_sweep_slot;
  miss_slot_t sweep_free;
  miss_set_t ar_request;
  miss_set_t pick_onehot;
  logic all_free;
  slot_state_e [SLOTS-1:0] slot_state;

  // Park
  miss_slot_t new_slot;
  logic park_fire;
  logic alloc;
  miss_slot_t append_list;
  logic [1:0] share_ok;

  // Order queue
  miss_set_t go;
  miss_set_t done;
  miss_set_t drained;
  logic [1:0] queue_rpl_valid;
  logic [1:0] queue_rpl_ready;
  logic [1:0] rpl_offered_r;
  miss_set_t queue_done;
  logic queue_empty;

  // Read side
  logic read_valid;
  miss_slot_t read_slot;
  logic read_error;
  qpn_t read_error_qpn;
  logic fill_fire;
  miss_slot_t fill_slot;
  logic read_idle;

  // Write-back path
  logic wb_lookup_hit;
  logic wb_wait;
  logic wb_release_valid;
  miss_slot_t wb_release_slot;
  logic wb_evict_ready;
  logic wb_err_valid;
  qpn_t wb_err_qpn;
  logic [1:0] wb_err_resp;
  logic wb_idle;

  // Error capture
  logic captured_r;
  qpn_t write_qpn_r;
  logic captured_write_r;
  logic [1:0] captured_resp_r;
  qpn_t captured_qpn;
  logic fatal_r;
  logic [AXI_ADDR_W-1:0] fatal_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) run_r <= 1'b0;
    else run_r <= 1'b1;
  end

  assign ctx_base = i_cfg.ctx_base[AXI_ADDR_W-1:SLOT_SHIFT];

  always_ff @(posedge i_clk) begin
    base_high_next_r <= i_cfg.ctx_base[AXI_ADDR_W-1:SLOT_SHIFT+QPN_W] + 1'b1;
  end

  // Pending lookups, staged parks included
  always_comb begin
    for (int p = 0; p < CAM_PORTS; p++) begin
      logic [1:0] staged;
      for (int l = 0; l < 2; l++) staged[l] = stage_valid_r[l] && (stage_qpn_r[l] == i_cam_qpn[p]);
      o_cam_hit[p] = table_hit[p] || (|staged);
    end
  end

  // A park is taken into the stage of its lane and looked up in the next cycle, which keeps the
  // CAM and the order queue off the park port. The older stage goes first, and the younger may pass
  // it only when the older lane has no share left and the QPNs differ. The choice is registered,
  // because the share flags come late from the order queue.
  assign same_qpn = (stage_qpn_r[0] == stage_qpn_r[1]);
  assign stage_sel = stage_sel_r;

  assign stage_resident = stage_resident_r[stage_sel];
  assign stage_sweep = stage_sweep_r[stage_sel];
  assign stage_qpn = stage_qpn_sel_r;

  // A stage with a free slot of its kind always leaves, so the park port can be offered from
  // registers. Without one it leaves only on a CAM hit, and the port waits a cycle.
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      stage_fits[l] = share_ok[l] && (stage_sweep_r[l] ? have_sweep_slot : have_event_slot);
      stage_room[l] = !stage_valid_r[l] || ((stage_sel == 1'(l)) && stage_fits[l]);
    end
  end

  assign new_slot = stage_sweep ? sweep_free : event_free;

  assign o_park_ready = run_r && !captured_r && share_ok[i_park_lane] && stage_room[i_park_lane];
  assign park_fire = stage_valid_r[stage_sel] && run_r && !captured_r && share_ok[stage_sel] &&
      (park_hit || (stage_sweep ? have_sweep_slot : have_event_slot));
  assign alloc = park_fire && !park_hit;
  assign o_sweep_parked = park_fire && stage_sweep;
  assign append_list = park_hit ? park_slot : new_slot;
  assign wb_wait = alloc && !stage_resident && wb_lookup_hit;

  // Stage registers
  assign stage_load = (i_park_valid && o_park_ready) ? (i_park_lane ? 2'b10 : 2'b01) : 2'b00;
  assign stage_leave = park_fire ? (stage_sel ? 2'b10 : 2'b01) : 2'b00;
  assign stage_valid_nxt = (stage_valid_r & ~stage_leave) | stage_load;

  always_comb begin
    stage_older_nxt = stage_older_r;
    if (stage_valid_nxt == 2'b01) stage_older_nxt = 1'b0;
    else if (stage_valid_nxt == 2'b10) stage_older_nxt = 1'b1;
    else if (stage_load != '0) stage_older_nxt = !stage_load[1];

    for (int l = 0; l < 2; l++) stage_qpn_nxt[l] = stage_load[l] ? i_park_qpn : stage_qpn_r[l];
    same_qpn_nxt = (stage_qpn_nxt[0] == stage_qpn_nxt[1]);
    if (stage_valid_nxt == 2'b11) begin
      stage_sel_nxt = (share_ok[stage_older_nxt] || same_qpn_nxt) ? stage_older_nxt :
          !stage_older_nxt;
    end else begin
      stage_sel_nxt = stage_valid_nxt[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      stage_older_r <= 1'b0;
      stage_sel_r   <= 1'b0;
    end else begin
      stage_valid_r <= stage_valid_nxt;
      stage_older_r <= stage_older_nxt;
      stage_sel_r   <= stage_sel_nxt;
    end
  end

  // The selected QPN has its own register, which keeps the select mux off the CAM inputs
  always_ff @(posedge i_clk) begin
    stage_qpn_sel_r <= stage_qpn_nxt[stage_sel_nxt];
  end

  // A staged event takes over the fill of its QPN, as the park queues do. Its list may drain before
  // the stage is looked up, and the event must then find the line resident instead of reading it.
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 2; l++) begin
      if (stage_load[l]) begin
        stage_resident_r[l] <= i_park_resident || (fill_fire && (o_fill_qpn == i_park_qpn));
        stage_sweep_r[l] <= i_park_sweep;
        stage_qpn_r[l] <= i_park_qpn;
        stage_ev_r[l] <= i_park_ev;
      end else if (fill_fire && (o_fill_qpn == stage_qpn_r[l])) begin
        stage_resident_r[l] <= 1'b1;
      end
    end
  end

  gv_miss_table #(
      .CAM_PORTS(CAM_PORTS)
  ) u_table (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cam_qpn         (i_cam_qpn),
      .o_cam_hit         (table_hit),
      .i_park_qpn        (stage_qpn),
      .o_park_match      (park_match),
      .o_park_hit        (park_hit),
      .o_park_slot       (park_slot),
      .o_event_free_valid(have_event_slot),
      .o_event_free      (event_free),
      .o_sweep_free_valid(have_sweep_slot),
      .o_sweep_free_slot (sweep_free),
      .o_sweep_free      (o_sweep_free),
      .i_alloc           (alloc),
      .i_alloc_sweep     (stage_sweep),
      .i_alloc_slot      (new_slot),
      .i_alloc_resident  (stage_resident),
      .i_alloc_wait      (wb_lookup_hit),
      .i_release_valid   (wb_release_valid),
      .i_release_slot    (wb_release_slot),
      .i_pick            (pick_onehot),
      .i_read_valid      (read_valid),
      .i_read_slot       (read_slot),
      .i_fill_valid      (fill_fire),
      .i_fill_slot       (fill_slot),
      .i_done            (done),
      .o_ar_request      (ar_request),
      .o_all_free        (all_free),
      .o_state           (slot_state)
  );

  // After a fatal error no new replay is offered, so waiting events are not applied. A replay
  // already offered stays offered, because the lanes require it to be held until taken.
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      o_rpl_valid[l] = queue_rpl_valid[l] && (!captured_r || rpl_offered_r[l]);
      queue_rpl_ready[l] = i_rpl_ready[l] && (!captured_r || rpl_offered_r[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rpl_offered_r <= '0;
    else rpl_offered_r <= o_rpl_valid & ~i_rpl_ready;
  end

  // A list drained before this cycle is done unless the stage appends to it now. Only a CAM hit can
  // append to a drained list, so the one-hot match stands in for the queue's own list compare.
  assign done = drained & ~(park_fire ? park_match : '0);

  // Replay starts once the fill is installed, or at once when the context is already resident
  assign go   = slot_decode(fill_fire, fill_slot) | slot_decode(alloc && stage_resident, new_slot);

  gv_order_queue #(
      .PARK_W(PARK_W),
      .LISTS (SLOTS)
  ) u_order_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_append_valid(park_fire),
      .i_append_lane (stage_sel),
      .i_append_list (append_list),
      .i_append_new  (alloc),
      .i_append_ev   (stage_ev_r[stage_sel]),
      .o_share_ok    (share_ok),
      .i_go          (go),
      .o_rpl_valid   (queue_rpl_valid),
      .i_rpl_ready   (queue_rpl_ready),
      .o_rpl_ev      (o_rpl_ev),
      .o_done        (queue_done),
      .o_drained     (drained),
      .o_empty       (queue_empty)
  );

  gv_miss_read u_read (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run           (run_r),
      .i_ctx_base      (ctx_base),
      .i_base_high_next(base_high_next_r),
      .i_stop          (captured_r),
      .i_write_error   (wb_err_valid),
      .i_ar_request    (ar_request),
      .o_pick          (pick_onehot),
      .i_alloc         (alloc),
      .i_alloc_slot    (new_slot),
      .i_alloc_qpn     (stage_qpn),
      .o_read_valid    (read_valid),
      .o_read_slot     (read_slot),
      .o_read_error    (read_error),
      .o_error_qpn     (read_error_qpn),
      .o_fill_valid    (o_fill_valid),
      .i_fill_ready    (i_fill_ready),
      .i_fill_retry    (i_fill_retry),
      .i_evict_ready   (wb_evict_ready),
      .o_fill_qpn      (o_fill_qpn),
      .o_fill_ctx      (o_fill_ctx),
      .o_fill_sweep    (o_fill_sweep),
      .o_fill_slot     (fill_slot),
      .o_idle          (read_idle),
      .o_axi_arid      (o_axi_arid),
      .o_axi_araddr    (o_axi_araddr),
      .o_axi_arvalid   (o_axi_arvalid),
      .i_axi_arready   (i_axi_arready),
      .i_axi_rid       (i_axi_rid),
      .i_axi_rdata     (i_axi_rdata),
      .i_axi_rresp     (i_axi_rresp),
      .i_axi_rlast     (i_axi_rlast),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (o_axi_rready)
  );

  assign fill_fire = o_fill_valid && i_fill_ready;

  assign o_axi_arlen = 8'd0;
  assign o_axi_arsize = 3'(SLOT_SHIFT);
  assign o_axi_arburst = 2'b01;
  assign o_axi_arlock = 1'b0;
  assign o_axi_arcache = 4'b0011;
  assign o_axi_arprot = 3'b000;

  gv_ctx_wb #(
      .SLOTS  (SLOTS),
      .ID_BASE(SLOTS)
  ) u_wb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx_base      (ctx_base),
      .i_base_high_next(base_high_next_r),
      .i_qp_count      (i_cfg.qp_count),
      .i_stop          (captured_r),
      .i_read_error    (read_error),
      .o_evict_ready   (wb_evict_ready),
      .i_evict_valid   (i_evict_valid),
      .i_evict_qpn     (i_evict_qpn),
      .i_evict_ctx     (i_evict_ctx),
      .i_lookup_qpn    (stage_qpn),
      .o_lookup_hit    (wb_lookup_hit),
      .i_wait_valid    (wb_wait),
      .i_wait_slot     (new_slot),
      .o_release_valid (wb_release_valid),
      .o_release_slot  (wb_release_slot),
      .i_scrub_req     (i_scrub_req),
      .o_scrub_done    (o_scrub_done),
      .o_scrub_err     (o_scrub_err),
      .o_err_valid     (wb_err_valid),
      .o_err_qpn       (wb_err_qpn),
      .o_err_resp      (wb_err_resp),
      .o_idle          (wb_idle),
      .o_axi_awid      (o_axi_awid),
      .o_axi_awaddr    (o_axi_awaddr),
      .o_axi_awvalid   (o_axi_awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_wdata     (o_axi_wdata),
      .o_axi_wvalid    (o_axi_wvalid),
      .i_axi_wready    (i_axi_wready),
      .i_axi_bid       (i_axi_bid),
      .i_axi_bresp     (i_axi_bresp),
      .i_axi_bvalid    (i_axi_bvalid),
      .o_axi_bready    (o_axi_bready)
  );

  assign o_axi_awlen   = 8'd0;
  assign o_axi_awsize  = 3'(SLOT_SHIFT);
  assign o_axi_awburst = 2'b01;
  assign o_axi_awlock  = 1'b0;
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot  = 3'b000;
  assign o_axi_wstrb   = '1;
  assign o_axi_wlast   = 1'b1;

  // Fatal error capture, first error only. The QPN of a read error is read from the read side's
  // QPN copy in the error cycle and held there, so only a write error's QPN needs a register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      captured_r <= 1'b0;
      write_qpn_r <= '0;
      captured_write_r <= 1'b0;
      captured_resp_r <= RESP_OKAY;
      fatal_r <= 1'b0;
      fatal_addr_r <= '0;
    end else begin
      if (!captured_r && read_error) begin
        captured_r <= 1'b1;
        captured_write_r <= 1'b0;
        captured_resp_r <= i_axi_rresp;
      end else if (!captured_r && wb_err_valid) begin
        captured_r <= 1'b1;
        write_qpn_r <= wb_err_qpn;
        captured_write_r <= 1'b1;
        captured_resp_r <= wb_err_resp;
      end
      if (captured_r && !fatal_r) begin
        fatal_r <= 1'b1;
        fatal_addr_r <= slot_address(ctx_base, base_high_next_r, captured_qpn);
      end
    end
  end

  assign captured_qpn = (captured_r && !captured_write_r) ? read_error_qpn : write_qpn_r;

  assign o_fatal = fatal_r;
  assign o_fatal_addr = fatal_addr_r;
  assign o_fatal_qpn = captured_qpn;
  assign o_fatal_write = captured_write_r;
  assign o_fatal_resp = captured_resp_r;
  assign o_idle = all_free && (stage_valid_r == '0) && queue_empty && read_idle && wb_idle;

  // Configuration fields this unit does not use
  logic cfg_unused;
  assign cfg_unused = ^i_cfg;

`ifndef SYNTHESIS
  int   fill_slots;
  qpn_t read_slot_qpn;

  assign read_slot_qpn = u_table.qpn_r[read_slot];

  always_comb begin
    fill_slots = 0;
    for (int s = 0; s < SLOTS; s++) fill_slots += int'(slot_state[s] == SLOT_FILL);
  end

  // Slot states seen from the AXI read side
  a_ar_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && i_axi_arready |-> slot_state[o_axi_arid] == SLOT_READ);
  a_r_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid && o_axi_rready |-> slot_state[i_axi_rid] == SLOT_READ);
  a_fill_slot_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_valid && !captured_r |-> slot_state[fill_slot] == SLOT_FILL);

  // Park and victim handshakes
  a_evict_with_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evict_valid |-> fill_fire);

  // After a fatal error, fills are dropped and their slots stay until reset
  a_fill_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !captured_r |-> 32'(u_read.fill_count) + 32'(u_read.fill_out_valid_r) +
      32'(u_read.fill_retry_r) == fill_slots);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    a_replay_after_install :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        go[s] |-> (slot_state[s] == SLOT_FILL) || (alloc && (new_slot == miss_slot_t'(s))));
  end

  // Park stages
  a_stage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      park_fire && (stage_valid_r == 2'b11) && same_qpn |-> stage_sel == stage_older_r);
  a_stage_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[stage_sel] && stage_fits[stage_sel] && run_r && !captured_r |-> park_fire);
  a_done_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done == queue_done);
  a_stage_qpn_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[stage_sel] |-> stage_qpn_sel_r == stage_qpn_r[stage_sel]);
  a_stage_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_load != '0 |-> ((stage_valid_r & ~stage_leave & stage_load) == '0));

  // The read error's QPN is the QPN of its slot
  a_error_qpn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !captured_r && read_error |=> o_fatal_qpn == $past(
      read_slot_qpn
  ));

  a_fatal_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fatal |=> o_fatal);
  a_fatal_stops_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fatal |-> !o_park_ready);
`endif

endmodule
