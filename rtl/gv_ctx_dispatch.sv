// Dispatch control of the context cache. Every port hands its event to a
// lookup slot in the cycle it accepts it, so this unit only gates the ports
// and keeps their order: it closes every input during reset, the alpha table
// build, a scrub or after a fatal error, steps the acceptance sequence with
// the order hold, admits sweeper visits while a sweep slot is sure to be
// free, steers lane T replays to their slot and runs the scrub drain. The credits of the places behind dispatch
// live in the lanes, next to the queues they count.
module gv_ctx_dispatch
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter  int ENTERS  = 3,
    parameter  int LEAVES  = 4,
    localparam int SWEEP_W = $clog2(SWEEP_SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Port handshakes of this cycle. Visits reach the main slot only with room.
    input  logic i_rx_accept,
    input  logic i_cpl_valid,
    input  logic i_cpl_ready,
    input  logic i_db_valid,
    input  logic i_db_ready,
    input  logic i_cmd_valid,
    input  logic i_cmd_ready,
    input  logic i_sweep_valid,
    output logic o_sweep_ready,
    output logic o_main_sweep_valid,
    input  logic i_main_sweep_ready,

    // Lane T replays go to the slot of their kind
    input  logic i_rpl_valid,
    output logic o_rpl_ready,
    input  tev_kind_e i_rpl_kind,
    output logic o_main_rpl_valid,
    input  logic i_main_rpl_ready,
    output logic o_light_rpl_valid,
    input  logic i_light_rpl_ready,

    // Events entering a lane and leaving their last order check
    input logic [ENTERS-1:0] i_enter_valid,
    input seq_t [ENTERS-1:0] i_enter_seq,
    input logic [LEAVES-1:0] i_leave_valid,
    input seq_t [LEAVES-1:0] i_leave_seq,

    // Sweeper visits: free sweep slots, the main slot's lookup, a visit that parked
    input  logic [SWEEP_W-1:0] i_sweep_free,
    input  logic               i_main_hit,
    input  logic               i_main_valid,
    input  logic [RANK_W-1:0]  i_main_rank,
    input  logic               i_sweep_parked,

    // Gating
    input  logic i_tags_busy,
    input  logic i_tables_busy,
    input  logic i_fatal,
    input  logic i_mem_idle,
    output logic o_block,
    output logic o_init_busy,
    output seq_t o_seq,
    output logic o_order_hold,
    output logic o_empty,

    // Scrub
    input  logic i_scrub_req,
    input  logic i_scrub_done,
    output logic o_tag_clear,
    output logic o_scrub_write,
    output logic o_scrub_closed
);

  logic cpl_take;
  logic db_take;
  logic cmd_take;
  logic sweep_take;
  logic sweep_hit;
  logic accept;

  assign cpl_take = i_cpl_valid && i_cpl_ready;
  assign db_take = i_db_valid && i_db_ready;
  assign cmd_take = i_cmd_valid && i_cmd_ready;
  assign sweep_take = i_sweep_valid && o_sweep_ready;
  assign accept = i_rx_accept || cpl_take || db_take || sweep_take || cmd_take;

  // Replays
  logic replay_is_db;

  assign replay_is_db = (i_rpl_kind == TEV_DB);
  assign o_main_rpl_valid = i_rpl_valid && !replay_is_db;
  assign o_light_rpl_valid = i_rpl_valid && replay_is_db;
  assign o_rpl_ready = replay_is_db ? i_light_rpl_ready : i_main_rpl_ready;

  // Gating
  assign o_init_busy = (i_tags_busy && !o_scrub_closed) || i_tables_busy;
  assign o_block = i_tags_busy || i_tables_busy || o_scrub_closed || i_fatal;

  // Acceptance sequence and the order hold
  gv_ctx_order #(
      .ENTERS(ENTERS),
      .LEAVES(LEAVES)
  ) u_order (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_accept     (accept),
      .i_enter_valid(i_enter_valid),
      .i_enter_seq  (i_enter_seq),
      .i_leave_valid(i_leave_valid),
      .i_leave_seq  (i_leave_seq),
      .i_mem_idle   (i_mem_idle),
      .o_seq        (o_seq),
      .o_hold       (o_order_hold),
      .o_empty      (o_empty)
  );

  // Sweeper visits
  // A visit is taken only while more sweep slots are free than visits taken
  // that may still need one (taken, neither a hit at lookup nor out of the
  // park stage). A parked visit then always finds its slot, and cannot hold
  // the lane T park stage, and with it the park port, for a whole read.
  logic [SWEEP_W-1:0] sweep_flight_r;
  logic sweep_room;

  assign sweep_room = (sweep_flight_r < i_sweep_free);
  assign o_sweep_ready = i_main_sweep_ready && sweep_room;
  assign o_main_sweep_valid = i_sweep_valid && sweep_room;
  assign sweep_hit = i_main_hit && i_main_valid && (i_main_rank == RANK_SWEEP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_flight_r <= '0;
    end else begin
      sweep_flight_r <= sweep_flight_r + SWEEP_W'(sweep_take) - SWEEP_W'(sweep_hit)
          - SWEEP_W'(i_sweep_parked);
    end
  end

  // Scrub sequence
  // Lines are written back on eviction whether they changed or not, so a line left in the cache
  // would later overwrite its zeroed slot. We therefore let every event taken so far issue and the
  // miss unit go idle, with its write-backs answered, then clear the tags with the reset walk, and
  // only then start the zero writes. The lanes stay closed from the walk until the last write.
  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_DRAIN,
    SCRUB_WALK,
    SCRUB_WRITE
  } scrub_state_e;

  scrub_state_e scrub_state_r;
  logic drained;

  assign drained = i_mem_idle && o_empty && !accept;
  assign o_tag_clear = (scrub_state_r == SCRUB_DRAIN) && drained && !i_fatal;
  assign o_scrub_write = (scrub_state_r == SCRUB_WALK) && !i_tags_busy && !i_fatal;
  assign o_scrub_closed = (scrub_state_r == SCRUB_WALK) || (scrub_state_r == SCRUB_WRITE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_state_r <= SCRUB_IDLE;
    end else begin
      case (scrub_state_r)
        SCRUB_IDLE: if (i_scrub_req) scrub_state_r <= SCRUB_DRAIN;
        SCRUB_DRAIN: begin
          if (i_fatal) scrub_state_r <= SCRUB_IDLE;
          else if (o_tag_clear) scrub_state_r <= SCRUB_WALK;
        end
        SCRUB_WALK: if (o_scrub_write) scrub_state_r <= SCRUB_WRITE;
        default: if (i_scrub_done) scrub_state_r <= SCRUB_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Every parked sweeper visit finds a sweep slot
  a_sweep_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_flight_r <= i_sweep_free);

  // Nothing is taken while the inputs are closed, and every event taken
  // enters its lane in the same cycle
  a_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_block || o_order_hold |-> !accept);

  a_taken_enters :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ($countones({cpl_take, db_take, sweep_take, cmd_take}) <= $countones(i_enter_valid)));

  // A scrub starts from idle
  a_scrub_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scrub_req |-> scrub_state_r == SCRUB_IDLE);
`endif

endmodule
