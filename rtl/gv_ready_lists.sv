// Per-class ready lists. Released nodes are appended to their class's linked list, and a refill
// port moves list heads, one per cycle, into a small circular head buffer of flops per class that
// holds the arbiter payload. A buffered node is marked dead when it matches a tombstone, checked as it
// enters the buffer and against every tombstone inserted while it waits there. The arbiter sees
// the buffer heads and can pop a grant and a discard from different classes in the same cycle.
// While a class is paused, a walker looks for dead nodes behind its head, first in the buffer and
// then along the list in cycles without a refill, and presents each one in place of the head so
// that the arbiter discards it. The live nodes keep their order.
module gv_ready_lists
  import gv_pkg::*;
#(
    parameter  int NODES      = 4096,
    parameter  int HEAD_DEPTH = 3,
    localparam int NODE_BITS  = $clog2(NODES)
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [TC_COUNT-1:0] i_paused,

    // Release from the wheel, held while ready is low
    input  logic                 i_push_valid,
    input  tc_t                  i_push_tc,
    input  logic [NODE_BITS-1:0] i_push_node,
    output logic                 o_push_ready,

    // Arbiter payload, written at insertion
    input logic                   i_payload_write,
    input logic   [NODE_BITS-1:0] i_payload_node,
    input qpn_t                   i_payload_qpn,
    input logic                   i_payload_incarnation,
    input allow_t                 i_payload_allowance,

    // Tombstones: inserts, and the check of a node entering a head buffer
    input  logic i_tomb_valid,
    input  qpn_t i_tomb_qpn,
    input  logic i_tomb_incarnation,
    output qpn_t o_check_qpn,
    output logic o_check_incarnation,
    input  logic i_check_hit,

    // Heads
    output logic   [TC_COUNT-1:0]                o_head_valid,
    output qpn_t   [TC_COUNT-1:0]                o_head_qpn,
    output logic   [TC_COUNT-1:0]                o_head_incarnation,
    output allow_t [TC_COUNT-1:0]                o_head_allowance,
    output logic   [TC_COUNT-1:0][NODE_BITS-1:0] o_head_tag,
    output logic   [TC_COUNT-1:0]                o_head_dead,
    output logic   [TC_COUNT-1:0]                o_backlog,

    // Pops
    input logic i_grant_pop,
    input tc_t  i_grant_tc,
    input logic i_discard_pop,
    input tc_t  i_discard_tc
);

  localparam int COUNT_W = NODE_BITS + 1;
  localparam int DEPTH_W = $clog2(HEAD_DEPTH + 1);
  localparam int SLOT_W = $clog2(HEAD_DEPTH);
  localparam int WALK_WAIT = 30;
  localparam int WAIT_W = $clog2(WALK_WAIT + 1);


  typedef logic [NODE_BITS-1:0] tag_t;

  // Buffer slots wrap at HEAD_DEPTH, which need not be a power of two
  function automatic logic [SLOT_W-1:0] slot_after(logic [SLOT_W-1:0] slot,
                                                   logic [DEPTH_W-1:0] steps);
    logic [SLOT_W:0] sum;
    sum = (SLOT_W + 1)'(slot) + (SLOT_W + 1)'(steps);
    if (sum >= (SLOT_W + 1)'(HEAD_DEPTH)) begin
      sum = sum - (SLOT_W + 1)'(HEAD_DEPTH);
    end
    return SLOT_W'(sum);
  endfunction

  typedef struct packed {
    qpn_t   qpn;
    logic   incarnation;
    allow_t allowance;
  } payload_t;

  typedef struct packed {
    logic     dead;
    tag_t     tag;
    payload_t payload;
  } head_entry_t;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_BUFFER,
    WALK_READ,
    WALK_CHECK,
    WALK_PRESENT,
    WALK_UNLINK
  } walk_state_e;

  localparam int PAYLOAD_W = $bits(payload_t);

  // List state
  tag_t [TC_COUNT-1:0] list_head_r;
  tag_t [TC_COUNT-1:0] list_tail_r;
  logic [TC_COUNT-1:0][COUNT_W-1:0] list_count_r;

  // Head buffers
  head_entry_t [TC_COUNT-1:0][HEAD_DEPTH-1:0] buffer_r;
  logic [TC_COUNT-1:0][DEPTH_W-1:0] buffer_count_r;
  logic [TC_COUNT-1:0][SLOT_W-1:0] read_slot_r;

  // Refill in flight
  logic refill_valid_r;
  tc_t refill_tc_r;
  tag_t refill_node_r;
  logic refill_chase_r;

  tag_t link_next;
  payload_t payload_rdata;

  // Walker
  walk_state_e walk_state_r;
  tc_t walk_tc_r;
  logic [TC_COUNT-1:0] paused_r;
  logic [TC_COUNT-1:0] unclean_r;
  tag_t walk_node_r;
  tag_t walk_prev_r;
  logic walk_has_prev_r;
  tag_t walk_next_r;
  logic walk_has_next_r;
  logic walk_next_pushed_r;
  logic victim_in_buffer_r;
  logic [SLOT_W-1:0] victim_slot_r;
  qpn_t victim_qpn_r;
  logic victim_incarnation_r;

  logic [TC_COUNT-1:0] present_r;
  logic walk_in_list;
  logic steal_allowed_r;
  logic [WAIT_W-1:0] walk_denied_r;
  logic walk_read;
  logic walk_discard;
  logic walk_remove;
  logic push_after_walk;
  tag_t walk_next;
  logic walk_has_next;

  // Refill choice: a class whose buffer is at most half full first, then any class with room.
  // The class the walker is on is not refilled. The walker takes the read port ahead of a refill
  // when every class that wants one has all but one entry buffered or on the way, or after it was
  // refused WALK_WAIT cycles in a row while a tombstone waits.
  logic [TC_COUNT-1:0] needy;
  logic [TC_COUNT-1:0] urgent;
  logic [TC_COUNT-1:0] tight;
  logic [TC_COUNT-1:0] candidates;
  tc_t rotate_r;
  logic refill_wanted;
  logic refill_valid;
  tc_t refill_tc;
  tag_t refill_node;
  logic walk_take;

  always_comb begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      logic [DEPTH_W:0] filled;
      filled = (DEPTH_W + 1)'(buffer_count_r[tc]) +
          (DEPTH_W + 1)'(refill_valid_r && (refill_tc_r == tc_t'(tc)));
      needy[tc] = (list_count_r[tc] != '0) && (filled < (DEPTH_W + 1)'(HEAD_DEPTH)) &&
          !((walk_state_r != WALK_IDLE) && (walk_tc_r == tc_t'(tc)));
      urgent[tc] = needy[tc] && (filled < (DEPTH_W + 1)'((HEAD_DEPTH + 1) / 2));
      tight[tc] = needy[tc] && (filled < (DEPTH_W + 1)'(HEAD_DEPTH - 1));
    end
  end

  assign candidates = (urgent != '0) ? urgent : needy;

  always_comb begin
    refill_wanted = 1'b0;
    refill_tc = '0;
    for (int step = TC_COUNT - 1; step >= 0; step--) begin
      tc_t tc;
      tc = rotate_r + tc_t'(step);
      if (candidates[tc]) begin
        refill_wanted = 1'b1;
        refill_tc = tc;
      end
    end
  end

  assign refill_valid = refill_wanted && !walk_take;

  // The list head of the class refilled last cycle is still on its way from the link RAM
  assign refill_node = (refill_chase_r && (refill_tc_r == refill_tc)) ? link_next
                                                                       : list_head_r[refill_tc];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotate_r <= '0;
    end else if (refill_valid) begin
      rotate_r <= refill_tc + 1'b1;
    end
  end

  // Link and payload arrays. The walker reads them in cycles without a refill, and its unlink
  // write takes a cycle in which pushes are held.
  logic unlink_write;
  logic link_write;
  tag_t link_waddr;
  tag_t link_wdata;
  logic ram_read;
  tag_t ram_raddr;

  assign unlink_write = (walk_state_r == WALK_UNLINK);
  assign o_push_ready = !unlink_write;
  assign link_write = unlink_write || (i_push_valid && (list_count_r[i_push_tc] != '0));
  assign link_waddr = unlink_write ? walk_prev_r : list_tail_r[i_push_tc];
  assign link_wdata = unlink_write ? walk_node_r : i_push_node;
  assign ram_read = refill_valid || walk_read;
  assign ram_raddr = refill_valid ? refill_node : walk_node_r;

  gv_ram_1r1w #(
      .WIDTH(NODE_BITS),
      .DEPTH(NODES)
  ) u_link (
      .i_clk  (i_clk),
      .i_we   (link_write),
      .i_waddr(link_waddr),
      .i_wdata(link_wdata),
      .i_re   (ram_read),
      .i_raddr(ram_raddr),
      .o_rdata(link_next)
  );

  gv_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(NODES)
  ) u_payload (
      .i_clk  (i_clk),
      .i_we   (i_payload_write),
      .i_waddr(i_payload_node),
      .i_wdata({i_payload_qpn, i_payload_incarnation, i_payload_allowance}),
      .i_re   (ram_read),
      .i_raddr(ram_raddr),
      .o_rdata(payload_rdata)
  );

  // List update
  tag_t [TC_COUNT-1:0] list_head_nxt;
  tag_t [TC_COUNT-1:0] list_tail_nxt;
  logic [TC_COUNT-1:0][COUNT_W-1:0] list_count_nxt;
  logic refill_chase_nxt;

  always_comb begin
    list_head_nxt = list_head_r;
    list_tail_nxt = list_tail_r;
    list_count_nxt = list_count_r;
    refill_chase_nxt = 1'b0;

    // Head advanced by last cycle's refill
    if (refill_chase_r && !(refill_valid && (refill_tc == refill_tc_r))) begin
      list_head_nxt[refill_tc_r] = link_next;
    end

    for (int tc = 0; tc < TC_COUNT; tc++) begin
      logic push;
      logic take;
      logic remove;
      push = i_push_valid && (i_push_tc == tc_t'(tc));
      take = refill_valid && (refill_tc == tc_t'(tc));
      remove = walk_remove && (walk_tc_r == tc_t'(tc));
      list_count_nxt[tc] = list_count_r[tc] + COUNT_W'(push) - COUNT_W'(take) - COUNT_W'(remove);
      if (push) begin
        list_tail_nxt[tc] = i_push_node;
      end
      if (push && (list_count_r[tc] == '0 || (take && list_count_r[tc] == COUNT_W'(1)))) begin
        // New first node: the link read of a single-node list returns nothing useful
        list_head_nxt[tc] = i_push_node;
      end else if (take && (list_count_r[tc] != COUNT_W'(1))) begin
        refill_chase_nxt = 1'b1;
      end

      // A dead node taken out by the walker: the list head moves on, or the tail moves back
      if (remove && !walk_has_prev_r) begin
        list_head_nxt[tc] = walk_next;
      end
      if (remove && !walk_has_next) begin
        list_tail_nxt[tc] = walk_prev_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_count_r   <= '0;
      refill_valid_r <= 1'b0;
      refill_chase_r <= 1'b0;
    end else begin
      list_count_r   <= list_count_nxt;
      refill_valid_r <= refill_valid;
      refill_chase_r <= refill_chase_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    list_head_r <= list_head_nxt;
    list_tail_r <= list_tail_nxt;
    if (refill_valid) begin
      refill_tc_r   <= refill_tc;
      refill_node_r <= refill_node;
    end
  end

  // Head buffers: circular, so a pop only moves the read pointer. A dead entry behind the head
  // that the arbiter discarded stays in its slot as spent, because moving the entries in front of
  // it would put a second input on every buffer flop. A spent head is popped here and is not
  // shown to the arbiter. The discard of a node from the list leaves the buffer alone.
  logic [TC_COUNT-1:0] pop;
  logic [TC_COUNT-1:0] spent_head;
  logic [TC_COUNT-1:0][HEAD_DEPTH-1:0] spent_r;

  always_comb begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      spent_head[tc] = (buffer_count_r[tc] != '0) && spent_r[tc][read_slot_r[tc]];
      pop[tc] = (i_grant_pop && (i_grant_tc == tc_t'(tc))) ||
          (i_discard_pop && (i_discard_tc == tc_t'(tc)) && !present_r[tc]) || spent_head[tc];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_count_r <= '0;
      read_slot_r <= '0;
      spent_r <= '0;
    end else begin
      for (int tc = 0; tc < TC_COUNT; tc++) begin
        logic fill;
        logic [SLOT_W-1:0] write_slot;
        fill = refill_valid_r && (refill_tc_r == tc_t'(tc));
        write_slot = slot_after(read_slot_r[tc], buffer_count_r[tc]);
        buffer_count_r[tc] <= buffer_count_r[tc] + DEPTH_W'(fill) - DEPTH_W'(pop[tc]);
        read_slot_r[tc] <= slot_after(read_slot_r[tc], DEPTH_W'(pop[tc]));
        if (fill) begin
          spent_r[tc][write_slot] <= 1'b0;
        end
        if (walk_discard && victim_in_buffer_r && (walk_tc_r == tc_t'(tc))) begin
          spent_r[tc][victim_slot_r] <= 1'b1;
        end
      end
    end
  end

  // A tombstone inserted in the cycle of the check is compared here, the table has it later
  function automatic logic tomb_match(qpn_t qpn, logic incarnation);
    return i_tomb_valid && (qpn == i_tomb_qpn) && (incarnation == i_tomb_incarnation);
  endfunction

  assign o_check_qpn = payload_rdata.qpn;
  assign o_check_incarnation = payload_rdata.incarnation;

  logic read_dead;

  assign read_dead = i_check_hit || tomb_match(payload_rdata.qpn, payload_rdata.incarnation);

  always_ff @(posedge i_clk) begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      logic fill;
      logic [SLOT_W-1:0] write_slot;
      fill = refill_valid_r && (refill_tc_r == tc_t'(tc));
      write_slot = slot_after(read_slot_r[tc], buffer_count_r[tc]);
      for (int entry = 0; entry < HEAD_DEPTH; entry++) begin
        if (fill && (write_slot == SLOT_W'(entry))) begin
          buffer_r[tc][entry].dead <= read_dead;
          buffer_r[tc][entry].tag <= refill_node_r;
          buffer_r[tc][entry].payload <= payload_rdata;
        end else if (tomb_match(
                buffer_r[tc][entry].payload.qpn, buffer_r[tc][entry].payload.incarnation
            )) begin
          buffer_r[tc][entry].dead <= 1'b1;
        end
      end
    end
  end

  // Walker. A tombstone insert makes every class unclean, and a push makes its own class
  // unclean unless the walker is on that list and will reach the node. A paused unclean class is
  // walked in a lap: the dead entries behind the buffer head, then, once no refill of the class is
  // in flight, the list from its head to its tail. We keep the last live
  // node as the previous node, so a dead one is unlinked by one link write. A resume ends the lap
  // at the next node, and the class stays unclean.
  logic [TC_COUNT-1:0] walk_wanted;
  logic walk_start;
  tc_t walk_pick;
  logic [HEAD_DEPTH-1:0] behind_dead;
  logic buffer_victim;
  logic [SLOT_W-1:0] buffer_victim_slot;
  logic walk_abort;
  tag_t walk_class_head;
  tag_t walk_class_tail;
  logic [COUNT_W-1:0] walk_class_count;
  logic [DEPTH_W-1:0] walk_buffer_count;
  logic [SLOT_W-1:0] walk_read_slot;

  assign walk_wanted = paused_r & unclean_r;
  assign walk_start  = (walk_state_r == WALK_IDLE) && (walk_wanted != '0);

  always_comb begin
    walk_pick = '0;
    for (int step = TC_COUNT - 1; step >= 0; step--) begin
      tc_t tc;
      tc = walk_tc_r + 1'b1 + tc_t'(step);
      if (walk_wanted[tc]) walk_pick = tc;
    end
  end

  assign walk_class_head = list_head_r[walk_tc_r];
  assign walk_class_tail = list_tail_r[walk_tc_r];
  assign walk_class_count = list_count_r[walk_tc_r];
  assign walk_buffer_count = buffer_count_r[walk_tc_r];
  assign walk_read_slot = read_slot_r[walk_tc_r];

  // First dead entry behind the head of the walked class
  always_comb begin
    buffer_victim = 1'b0;
    buffer_victim_slot = '0;
    for (int position = HEAD_DEPTH - 1; position >= 1; position--) begin
      logic [SLOT_W-1:0] slot;
      slot = slot_after(walk_read_slot, DEPTH_W'(position));
      behind_dead[position] = (DEPTH_W'(position) < walk_buffer_count) &&
          buffer_r[walk_tc_r][slot].dead && !spent_r[walk_tc_r][slot];
      if (behind_dead[position]) begin
        buffer_victim = 1'b1;
        buffer_victim_slot = slot;
      end
    end
    behind_dead[0] = 1'b0;
  end

  assign walk_in_list = (walk_state_r == WALK_READ) || (walk_state_r == WALK_CHECK) ||
      (walk_state_r == WALK_UNLINK) || ((walk_state_r == WALK_PRESENT) && !victim_in_buffer_r);
  assign walk_abort = !paused_r[walk_tc_r];
  assign walk_take = (walk_state_r == WALK_READ) && !walk_abort &&
      ((tight == '0) || (steal_allowed_r && (walk_denied_r == WAIT_W'(WALK_WAIT))));
  assign walk_read = (walk_state_r == WALK_READ) && !walk_abort && !refill_valid;
  assign walk_discard = (walk_state_r == WALK_PRESENT) && i_discard_pop &&
      (i_discard_tc == walk_tc_r);
  assign walk_remove = walk_discard && !victim_in_buffer_r;

  // Successor of the walked node. A push onto it after its link was read is followed here.
  assign push_after_walk = walk_in_list && i_push_valid && (i_push_tc == walk_tc_r) &&
      (walk_class_count != '0) && (walk_class_tail == walk_node_r);

  always_comb begin
    if (push_after_walk) begin
      walk_next = i_push_node;
      walk_has_next = 1'b1;
    end else if ((walk_state_r == WALK_CHECK) && !walk_next_pushed_r) begin
      walk_next = link_next;
      walk_has_next = (walk_class_tail != walk_node_r);
    end else begin
      walk_next = walk_next_r;
      walk_has_next = walk_has_next_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paused_r <= '0;
      unclean_r <= '0;
      walk_state_r <= WALK_IDLE;
      walk_tc_r <= '0;
      steal_allowed_r <= 1'b0;
      walk_denied_r <= '0;
    end else begin
      paused_r <= i_paused;

      // Refused reads in a row, and whether a tombstone waits for the walks
      if ((walk_state_r != WALK_READ) || walk_read) begin
        walk_denied_r <= '0;
      end else if (walk_denied_r != WAIT_W'(WALK_WAIT)) begin
        walk_denied_r <= walk_denied_r + 1'b1;
      end
      if (i_tomb_valid) begin
        steal_allowed_r <= 1'b1;
      end else if ((walk_state_r == WALK_IDLE) && (walk_wanted == '0)) begin
        steal_allowed_r <= 1'b0;
      end

      for (int tc = 0; tc < TC_COUNT; tc++) begin
        logic on_class;
        on_class = (walk_state_r != WALK_IDLE) && (walk_tc_r == tc_t'(tc));
        if (walk_start && (walk_pick == tc_t'(tc))) begin
          unclean_r[tc] <= 1'b0;
        end
        if (i_push_valid && (i_push_tc == tc_t'(tc)) && !(walk_in_list && on_class)) begin
          unclean_r[tc] <= 1'b1;
        end
        if (on_class && walk_abort && (walk_state_r != WALK_PRESENT)) begin
          unclean_r[tc] <= 1'b1;
        end
      end
      if (i_tomb_valid) begin
        unclean_r <= '1;
      end

      case (walk_state_r)
        WALK_IDLE: begin
          if (walk_start) begin
            walk_state_r <= WALK_BUFFER;
            walk_tc_r <= walk_pick;
          end
        end
        WALK_BUFFER: begin
          if (walk_abort) begin
            walk_state_r <= WALK_IDLE;
          end else if (buffer_victim) begin
            walk_state_r <= WALK_PRESENT;
          end else if (walk_class_count == '0) begin
            walk_state_r <= WALK_IDLE;
          end else if (!(refill_valid_r && (refill_tc_r == walk_tc_r))) begin
            walk_state_r <= WALK_READ;
          end
        end
        WALK_READ: begin
          if (walk_abort) begin
            walk_state_r <= WALK_IDLE;
          end else if (walk_read) begin
            walk_state_r <= WALK_CHECK;
          end
        end
        WALK_CHECK: begin
          if (read_dead) begin
            walk_state_r <= WALK_PRESENT;
          end else if (!walk_has_next) begin
            walk_state_r <= WALK_IDLE;
          end else begin
            walk_state_r <= WALK_READ;
          end
        end
        WALK_PRESENT: begin
          if (walk_discard) begin
            if (victim_in_buffer_r) begin
              walk_state_r <= WALK_BUFFER;
            end else if (walk_has_next && walk_has_prev_r) begin
              walk_state_r <= WALK_UNLINK;
            end else if (walk_has_next) begin
              walk_state_r <= WALK_READ;
            end else begin
              walk_state_r <= WALK_IDLE;
            end
          end
        end
        default: begin
          walk_state_r <= WALK_READ;
        end
      endcase
    end
  end

  // Class whose victim is presented, one-hot. The head flags and the pops read this copy of the
  // walker state, which keeps the fanout of walk_tc_r off the loop through the arbiter.
  logic to_present;

  assign to_present = ((walk_state_r == WALK_BUFFER) && !walk_abort && buffer_victim) ||
      ((walk_state_r == WALK_CHECK) && read_dead) ||
      ((walk_state_r == WALK_PRESENT) && !walk_discard);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r <= '0;
    end else begin
      for (int tc = 0; tc < TC_COUNT; tc++) begin
        present_r[tc] <= to_present && (walk_tc_r == tc_t'(tc));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // Buffer victim
    if ((walk_state_r == WALK_BUFFER) && buffer_victim) begin
      victim_in_buffer_r <= 1'b1;
      victim_slot_r <= buffer_victim_slot;
    end

    // First node of the list
    if ((walk_state_r == WALK_BUFFER) && !buffer_victim) begin
      walk_node_r <= walk_class_head;
      walk_has_prev_r <= 1'b0;
      walk_next_pushed_r <= 1'b0;
      walk_has_next_r <= 1'b0;
    end

    // Successor followed while the node is in hand
    if (push_after_walk) begin
      walk_next_pushed_r <= 1'b1;
    end
    if (walk_in_list) begin
      walk_next_r <= walk_next;
      walk_has_next_r <= walk_has_next;
    end

    // A live node becomes the previous node, a dead one the victim
    if (walk_state_r == WALK_CHECK) begin
      if (read_dead) begin
        victim_in_buffer_r <= 1'b0;
        victim_qpn_r <= payload_rdata.qpn;
        victim_incarnation_r <= payload_rdata.incarnation;
      end else begin
        walk_prev_r <= walk_node_r;
        walk_has_prev_r <= 1'b1;
        walk_node_r <= walk_next;
        walk_next_pushed_r <= 1'b0;
        walk_has_next_r <= 1'b0;
      end
    end

    // After an unlink the walker stands on the successor, the previous node stays. The unlink
    // write of the next cycle links the previous node to it.
    if (walk_remove) begin
      walk_node_r <= walk_next;
      walk_next_pushed_r <= 1'b0;
      walk_has_next_r <= 1'b0;
    end
  end

  // Outputs. A victim is presented in place of its class's head. The valid, the dead mark and
  // the allowance, which feed the arbiter's decision and sums, keep the plain head select and
  // only take an early OR from the walker state.
  always_comb begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      logic present;
      logic [SLOT_W-1:0] slot;
      present = present_r[tc];
      slot = (present && victim_in_buffer_r) ? victim_slot_r : read_slot_r[tc];
      o_head_valid[tc] = ((buffer_count_r[tc] != '0) && !spent_r[tc][read_slot_r[tc]]) || present;
      // The buffer's dead bit is data, so it only counts behind a valid entry
      o_head_dead[tc] = ((buffer_count_r[tc] != '0) && buffer_r[tc][read_slot_r[tc]].dead)
          || present;
      o_head_allowance[tc] = buffer_r[tc][read_slot_r[tc]].payload.allowance;
      o_head_qpn[tc] = buffer_r[tc][slot].payload.qpn;
      o_head_incarnation[tc] = buffer_r[tc][slot].payload.incarnation;
      o_head_tag[tc] = buffer_r[tc][slot].tag;
      if (present && !victim_in_buffer_r) begin
        o_head_qpn[tc] = victim_qpn_r;
        o_head_incarnation[tc] = victim_incarnation_r;
        o_head_tag[tc] = walk_node_r;
      end
      o_backlog[tc] = (buffer_count_r[tc] != '0) || (list_count_r[tc] != '0) ||
          (refill_valid_r && (refill_tc_r == tc_t'(tc)));
    end
  end

`ifndef SYNTHESIS
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_grant_pop |-> o_head_valid[i_grant_tc]) and (i_discard_pop |-> o_head_valid[i_discard_tc]));

  a_pops_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_pop && i_discard_pop |-> i_grant_tc != i_discard_tc);

  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_push_valid, i_grant_pop, i_discard_pop, i_payload_write, i_paused}
  ));

  a_push_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_push_ready |-> !i_push_valid);

  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refill_valid_r |-> 32'(buffer_count_r[refill_tc_r]) < HEAD_DEPTH);

  // A presented victim is dead, so it is never granted
  a_victim_not_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (walk_state_r == WALK_PRESENT) |-> o_head_dead[walk_tc_r] &&
      !(i_grant_pop && (i_grant_tc == walk_tc_r)));

  // The walked list is not refilled, so its head stays put
  a_present_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      present_r == ((walk_state_r == WALK_PRESENT) ? (TC_COUNT'(1) << walk_tc_r) : '0));

  a_walk_no_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_in_list |-> !(refill_valid && (refill_tc == walk_tc_r)) &&
      !(refill_valid_r && (refill_tc_r == walk_tc_r)));

  a_walk_node_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_in_list && (walk_state_r != WALK_UNLINK) |-> walk_class_count != '0);

  for (genvar tc = 0; tc < TC_COUNT; tc++) begin : g_check
    a_buffer_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(buffer_count_r[tc]) <= HEAD_DEPTH);

    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(list_count_r[tc]) <= NODES);
  end
`endif

endmodule
