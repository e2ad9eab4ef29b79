// Miss handling for the context cache. Every parked event waits a cycle in the stage of its lane,
// then looks its QPN up among 64 event MSHRs and 8 sweep fetch slots. A hit appends the event to
// that slot's list, a miss allocates a slot that reads the context over AXI (ARID = slot index)
// once any write-back of the same QPN has completed. The returned beat is offered as a fill, the
// victim goes to the write-back path, and the slot replays its list until it has drained.
module gv_ctx_miss
  import gv_pkg::*;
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


  localparam int SLOTS = EVENT_MSHRS + SWEEP_SLOTS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int FILL_DEPTH = 4;
  localparam int HIGH_W = AXI_ADDR_W - SLOT_SHIFT - QPN_W;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Slot states
  localparam logic [2:0] SLOT_FREE = 3'd0;
  localparam logic [2:0] SLOT_WAIT_WB = 3'd1;
  localparam logic [2:0] SLOT_AR = 3'd2;
  localparam logic [2:0] SLOT_READ = 3'd3;
  localparam logic [2:0] SLOT_FILL = 3'd4;
  localparam logic [2:0] SLOT_LIVE = 3'd5;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOTS-1:0] slot_set_t;
  typedef logic [EVENT_MSHRS-1:0] event_set_t;
  typedef logic [AXI_ADDR_W-1:SLOT_SHIFT] slot_base_t;

  typedef struct packed {
    qpn_t qpn;
    ctx_t ctx;
  } fill_t;

  // The upper address bits take the carry of the QPN add from a registered base + 1, so the
  // ripple chain is only as long as the QPN.
  function automatic logic [AXI_ADDR_W-1:0] slot_address(
      slot_base_t base, logic [HIGH_W-1:0] base_high_next, qpn_t qpn);
    logic [QPN_W:0] low;
    logic [HIGH_W-1:0] high;
    low  = {1'b0, base[SLOT_SHIFT+QPN_W-1:SLOT_SHIFT]} + {1'b0, qpn};
    high = low[QPN_W] ? base_high_next : base[AXI_ADDR_W-1:SLOT_SHIFT+QPN_W];
    return {high, low[QPN_W-1:0], SLOT_SHIFT'(0)};
  endfunction

  // Lowest set bit as a one-hot vector, through a log-depth prefix OR
  function automatic slot_set_t lowest_slot(slot_set_t request);
    slot_set_t below;
    below = request << 1;
    for (int d = 1; d < SLOTS; d *= 2) below |= below << d;
    return request & ~below;
  endfunction

  function automatic event_set_t lowest_event(event_set_t request);
    event_set_t below;
    below = request << 1;
    for (int d = 1; d < EVENT_MSHRS; d *= 2) below |= below << d;
    return request & ~below;
  endfunction

  // Index of a one-hot (or empty) vector
  function automatic slot_t slot_index(slot_set_t onehot);
    slot_t index;
    index = '0;
    for (int s = 0; s < SLOTS; s++) index |= onehot[s] ? slot_t'(s) : '0;
    return index;
  endfunction

  function automatic slot_set_t slot_decode(logic valid, slot_t index);
    slot_set_t onehot;
    onehot = '0;
    onehot[index] = valid;
    return onehot;
  endfunction

  // Slot table
  logic [2:0] state_r[SLOTS];
  logic [2:0] state_nxt[SLOTS];
  qpn_t qpn_r[SLOTS];
  slot_set_t active;
  slot_set_t idle_slot;
  logic run_r;
  logic [HIGH_W-1:0] base_high_next_r;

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

  // Park
  slot_set_t park_match;
  logic park_hit;
  slot_t park_slot;
  slot_t event_free_r;
  logic event_free_valid_r;
  event_set_t event_free_onehot;
  event_set_t event_keep;
  event_set_t event_skip;
  logic [SWEEP_SLOTS-1:0] sweep_idle;
  logic [SWEEP_SLOTS-1:0] sweep_first;
  slot_t sweep_free;
  logic have_event_slot;
  logic have_sweep_slot;
  slot_t new_slot;
  logic park_fire;
  logic alloc;
  slot_t append_list;
  logic [1:0] share_ok;

  // Order queue
  slot_set_t go;
  slot_set_t done;
  slot_set_t drained;
  logic [1:0] queue_rpl_valid;
  logic [1:0] queue_rpl_ready;
  logic [1:0] rpl_offered_r;
  slot_set_t queue_done;
  logic queue_empty;

  // Write-back path
  logic wb_lookup_hit;
  logic wb_wait;
  logic wb_release_valid;
  slot_t wb_release_slot;
  logic wb_evict_ready;
  logic wb_err_valid;
  qpn_t wb_err_qpn;
  logic [1:0] wb_err_resp;
  logic wb_idle;

  // Read address pipeline
  slot_set_t ar_request;
  slot_set_t ar_above;
  slot_set_t ar_first;
  slot_t ar_ptr_r;
  logic pick_valid_r;
  slot_t pick_slot_r;
  logic ar_valid_r;
  slot_t ar_slot_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic ar_advance;
  logic ar_pick;
  slot_t ar_pick_slot;

  // Read data and fills
  logic r_fire;
  slot_t r_slot;
  qpn_t r_qpn;
  logic r_error;
  logic r_keep;
  logic halt;
  fill_t fill_wdata;
  fill_t fill_rdata;
  logic fill_queue_full;
  logic fill_queue_empty;
  slot_t fill_queue_slot;
  logic [$clog2(FILL_DEPTH+1)-1:0] fill_count;
  logic fill_load;
  logic fill_queue_pop;
  logic fill_out_valid_r;
  slot_t fill_out_slot_r;
  logic fill_fire;
  logic fill_held_r;
  logic fill_retry_r;

  // Slot events
  slot_set_t alloc_onehot;
  slot_set_t release_onehot;
  slot_set_t pick_onehot;
  slot_set_t read_onehot;
  slot_set_t fill_onehot;

  // Error capture
  logic captured_r;
  qpn_t captured_qpn_r;
  logic captured_write_r;
  logic [1:0] captured_resp_r;
  logic fatal_r;
  logic [AXI_ADDR_W-1:0] fatal_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) run_r <= 1'b0;
    else run_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    base_high_next_r <= i_cfg.ctx_base[AXI_ADDR_W-1:SLOT_SHIFT+QPN_W] + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_held_r  <= 1'b0;
      fill_retry_r <= 1'b0;
    end else begin
      fill_held_r  <= o_fill_valid && !i_fill_ready && !i_fill_retry;
      fill_retry_r <= i_fill_retry && fill_out_valid_r && !captured_r;
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      active[s] = (state_r[s] != SLOT_FREE);
      idle_slot[s] = (state_r[s] == SLOT_FREE);
      ar_request[s] = (state_r[s] == SLOT_AR);
    end
  end

  // Pending lookups, staged parks included
  always_comb begin
    for (int p = 0; p < CAM_PORTS; p++) begin
      slot_set_t match;
      logic [1:0] staged;
      for (int s = 0; s < SLOTS; s++) match[s] = active[s] && (qpn_r[s] == i_cam_qpn[p]);
      for (int l = 0; l < 2; l++) staged[l] = stage_valid_r[l] && (stage_qpn_r[l] == i_cam_qpn[p]);
      o_cam_hit[p] = (|match) || (|staged);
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

  // Park lookup. QPNs in the table are unique, so the match is one-hot.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      park_match[s] = active[s] && (qpn_r[s] == stage_qpn);
    end
    park_hit  = |park_match;
    park_slot = slot_index(park_match);
  end

  // Free event MSHR, picked a cycle ahead. The candidate of the next cycle skips the one taken now,
  // so both picks start from registers and the park only selects between them.
  always_comb begin
    for (int e = 0; e < EVENT_MSHRS; e++) event_free_onehot[e] = (event_free_r == slot_t'(e));
  end

  assign event_keep = lowest_event(idle_slot[EVENT_MSHRS-1:0]);
  assign event_skip = lowest_event(idle_slot[EVENT_MSHRS-1:0] & ~event_free_onehot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_free_valid_r <= 1'b0;
      event_free_r <= '0;
    end else if (alloc && !stage_sweep) begin
      event_free_valid_r <= |event_skip;
      event_free_r <= slot_index(slot_set_t'(event_skip));
    end else begin
      event_free_valid_r <= |event_keep;
      event_free_r <= slot_index(slot_set_t'(event_keep));
    end
  end

  // Free sweep slot
  always_comb begin
    sweep_idle  = idle_slot[SLOTS-1:EVENT_MSHRS];
    sweep_first = sweep_idle & ~(sweep_idle - 1'b1);
    sweep_free  = slot_t'(EVENT_MSHRS);
    for (int s = 0; s < SWEEP_SLOTS; s++) sweep_free |= sweep_first[s] ? slot_t'(s) : '0;
  end

  assign have_event_slot = event_free_valid_r;
  assign have_sweep_slot = |sweep_idle;

  always_comb begin
    o_sweep_free = '0;
    for (int s = 0; s < SWEEP_SLOTS; s++) o_sweep_free += $bits(o_sweep_free)'(sweep_idle[s]);
  end
  assign new_slot = stage_sweep ? sweep_free : event_free_r;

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
  assign go   = fill_onehot | slot_decode(alloc && stage_resident, new_slot);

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

  // Read address: pick a slot in rotation, then form the address.
  // An error response stops new reads in its own cycle. A read address already presented stays
  // presented, because AXI does not allow ARVALID to fall before ARREADY.
  assign halt = captured_r || r_error || wb_err_valid;
  assign ar_advance = pick_valid_r && (!ar_valid_r || i_axi_arready) && !halt;
  assign ar_pick = (ar_request != '0) && (!pick_valid_r || ar_advance) && !halt;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) ar_above[s] = ar_request[s] && (slot_t'(s) >= ar_ptr_r);
    ar_first = (ar_above != '0) ? lowest_slot(ar_above) : lowest_slot(ar_request);
    ar_pick_slot = slot_index(ar_first);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      ar_valid_r <= 1'b0;
      ar_ptr_r <= '0;
    end else begin
      if (ar_pick) begin
        pick_valid_r <= 1'b1;
        ar_ptr_r <= (ar_pick_slot == slot_t'(SLOTS - 1)) ? '0 : ar_pick_slot + 1'b1;
      end else if (ar_advance) begin
        pick_valid_r <= 1'b0;
      end
      if (ar_advance) ar_valid_r <= 1'b1;
      else if (i_axi_arready) ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_pick) pick_slot_r <= ar_pick_slot;
    if (ar_advance) begin
      ar_slot_r <= pick_slot_r;
      ar_addr_r <= slot_address(
          i_cfg.ctx_base[AXI_ADDR_W-1:SLOT_SHIFT], base_high_next_r, qpn_r[pick_slot_r]
      );
    end
  end

  assign o_axi_arid = AXI_ID_W'(ar_slot_r);
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arlen = 8'd0;
  assign o_axi_arsize = 3'(SLOT_SHIFT);
  assign o_axi_arburst = 2'b01;
  assign o_axi_arlock = 1'b0;
  assign o_axi_arcache = 4'b0011;
  assign o_axi_arprot = 3'b000;
  assign o_axi_arvalid = ar_valid_r;

  // Read data goes to the fill RAM at its slot, and the slot index to the fill queue
  // A fill whose set has every way pinned goes back to the end of the queue, so the fills behind it
  // can install and free the miss slots that the pinning parks wait for. One queue entry is kept
  // for the offered fill, and read data waits in the cycle of the return.
  assign o_axi_rready = run_r && (captured_r || (!fill_retry_r
      && (32'(fill_count) + 32'(fill_out_valid_r) < FILL_DEPTH)));
  assign r_fire = i_axi_rvalid && o_axi_rready;
  assign r_slot = slot_t'(i_axi_rid);
  assign r_qpn = qpn_r[r_slot];
  assign r_error = r_fire && (i_axi_rresp != RESP_OKAY);
  assign r_keep = r_fire && !halt;
  assign fill_wdata.qpn = r_qpn;
  assign fill_wdata.ctx = slot_to_ctx(i_axi_rdata);

  gv_ram_1r1w #(
      .WIDTH($bits(fill_t)),
      .DEPTH(SLOTS)
  ) u_fill_ram (
      .i_clk  (i_clk),
      .i_we   (r_keep),
      .i_waddr(r_slot),
      .i_wdata(fill_wdata),
      .i_re   (fill_load),
      .i_raddr(fill_queue_slot),
      .o_rdata(fill_rdata)
  );

  gv_fifo #(
      .WIDTH(SLOT_W),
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
  assign fill_load = !fill_queue_empty && !captured_r && (!fill_out_valid_r || fill_fire);
  assign fill_queue_pop = fill_load || (captured_r && !fill_queue_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_out_valid_r <= 1'b0;
    end else if (captured_r && !fill_held_r) begin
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

  assign o_fill_valid = run_r && fill_out_valid_r && wb_evict_ready && (!captured_r || fill_held_r);
  assign o_fill_qpn = fill_rdata.qpn;
  assign o_fill_ctx = fill_rdata.ctx;
  assign o_fill_sweep = (int'(fill_out_slot_r) >= EVENT_MSHRS);
  assign fill_fire = o_fill_valid && i_fill_ready;

  gv_ctx_wb #(
      .SLOTS  (SLOTS),
      .ID_BASE(SLOTS)
  ) u_wb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx_base      (i_cfg.ctx_base[AXI_ADDR_W-1:SLOT_SHIFT]),
      .i_base_high_next(base_high_next_r),
      .i_qp_count      (i_cfg.qp_count),
      .i_stop          (captured_r),
      .i_read_error    (r_error),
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

  assign o_axi_awlen = 8'd0;
  assign o_axi_awsize = 3'(SLOT_SHIFT);
  assign o_axi_awburst = 2'b01;
  assign o_axi_awlock = 1'b0;
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot = 3'b000;
  assign o_axi_wstrb = '1;
  assign o_axi_wlast = 1'b1;

  // Slot events as one-hot vectors
  assign alloc_onehot = slot_decode(alloc, new_slot);
  assign release_onehot = slot_decode(wb_release_valid, wb_release_slot);
  assign pick_onehot = ar_pick ? ar_first : '0;
  assign read_onehot = slot_decode(r_fire && !r_error, r_slot);
  assign fill_onehot = slot_decode(fill_fire, fill_out_slot_r);

  // Slot state. Each event applies to one state only, so they never meet on a slot. A drained list
  // is the last select because it arrives late, through the order queue.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      state_nxt[s] = state_r[s];
      if (alloc_onehot[s]) begin
        if (stage_resident) state_nxt[s] = SLOT_LIVE;
        else if (wb_lookup_hit) state_nxt[s] = SLOT_WAIT_WB;
        else state_nxt[s] = SLOT_AR;
      end
      if (release_onehot[s]) state_nxt[s] = SLOT_AR;
      if (pick_onehot[s]) state_nxt[s] = SLOT_READ;
      if (read_onehot[s]) state_nxt[s] = SLOT_FILL;
      if (fill_onehot[s]) state_nxt[s] = SLOT_LIVE;
      if (done[s]) state_nxt[s] = SLOT_FREE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SLOTS; s++) state_r[s] <= SLOT_FREE;
    end else begin
      for (int s = 0; s < SLOTS; s++) state_r[s] <= state_nxt[s];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (alloc_onehot[s]) qpn_r[s] <= stage_qpn;
    end
  end

  // Fatal error capture, first error only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      captured_r <= 1'b0;
      captured_qpn_r <= '0;
      captured_write_r <= 1'b0;
      captured_resp_r <= RESP_OKAY;
      fatal_r <= 1'b0;
      fatal_addr_r <= '0;
    end else begin
      if (!captured_r && r_error) begin
        captured_r <= 1'b1;
        captured_qpn_r <= r_qpn;
        captured_write_r <= 1'b0;
        captured_resp_r <= i_axi_rresp;
      end else if (!captured_r && wb_err_valid) begin
        captured_r <= 1'b1;
        captured_qpn_r <= wb_err_qpn;
        captured_write_r <= 1'b1;
        captured_resp_r <= wb_err_resp;
      end
      if (captured_r && !fatal_r) begin
        fatal_r <= 1'b1;
        fatal_addr_r <= slot_address(
            i_cfg.ctx_base[AXI_ADDR_W-1:SLOT_SHIFT], base_high_next_r, captured_qpn_r
        );
      end
    end
  end

  assign o_fatal = fatal_r;
  assign o_fatal_addr = fatal_addr_r;
  assign o_fatal_qpn = captured_qpn_r;
  assign o_fatal_write = captured_write_r;
  assign o_fatal_resp = captured_resp_r;
  assign o_idle = (idle_slot == '1) && (stage_valid_r == '0) && queue_empty && fill_queue_empty
      && !fill_out_valid_r && !fill_retry_r && wb_idle && !pick_valid_r && !ar_valid_r;

  // Configuration fields this unit does not use
  logic cfg_unused;
  assign cfg_unused = ^i_cfg;

`ifndef SYNTHESIS
  logic [SLOTS-1:0] read_in_flight_q;
  logic duplicate_qpn;
  int fill_slots;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_in_flight_q <= '0;
    end else begin
      if (o_axi_arvalid && i_axi_arready) read_in_flight_q[ar_slot_r] <= 1'b1;
      if (r_fire) read_in_flight_q[r_slot] <= 1'b0;
    end
  end

  always_comb begin
    fill_slots = 0;
    for (int s = 0; s < SLOTS; s++) fill_slots += int'(state_r[s] == SLOT_FILL);
    duplicate_qpn = 1'b0;
    for (int a = 0; a < SLOTS; a++) begin
      for (int b = a + 1; b < SLOTS; b++) begin
        if (active[a] && active[b] && (qpn_r[a] == qpn_r[b])) duplicate_qpn = 1'b1;
      end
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
      o_axi_arvalid && i_axi_arready |-> !read_in_flight_q[ar_slot_r] &&
      (state_r[ar_slot_r] == SLOT_READ));
  a_rid_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_fire |-> (int'(i_axi_rid) < SLOTS) && read_in_flight_q[r_slot] &&
      (state_r[r_slot] == SLOT_READ));
  a_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> i_axi_rlast);

  // Park, fill and victim handshakes
  a_fill_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_valid && !i_fill_ready && !i_fill_retry |=> o_fill_valid && $stable(
      o_fill_qpn
  ) && $stable(
      o_fill_ctx
  ));
  a_evict_with_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evict_valid |-> fill_fire);
  a_fill_slot_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_out_valid_r && !captured_r |-> state_r[fill_out_slot_r] == SLOT_FILL);
  a_event_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_free_valid_r |-> (int'(event_free_r) < EVENT_MSHRS) &&
      (state_r[event_free_r] == SLOT_FREE));

  // Slot table invariants
  a_qpn_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !duplicate_qpn);
  a_release_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_release_valid |-> state_r[wb_release_slot] == SLOT_WAIT_WB);
  // After a fatal error, fills are dropped and their slots stay until reset
  a_fill_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !captured_r |-> 32'(fill_count) + 32'(fill_out_valid_r) + 32'(fill_retry_r) == fill_slots);

  a_fill_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_keep || fill_retry_r |-> !fill_queue_full);

  a_retry_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_retry |-> o_fill_valid && !i_fill_ready);
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    a_events_exclusive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {
          alloc_onehot[s],
          release_onehot[s],
          pick_onehot[s],
          read_onehot[s],
          fill_onehot[s],
          done[s]
        }
    ));
    a_done_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) done[s] |-> state_r[s] == SLOT_LIVE);
    a_replay_after_install :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        go[s] |-> (state_r[s] == SLOT_FILL) || (alloc && (new_slot == slot_t'(s))));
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

  a_fatal_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fatal |=> o_fatal);
  a_fatal_stops_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fatal |-> !o_park_ready);
`endif

endmodule
