// One replay stream of the ordering queue: a first-word-fall-through FIFO of events with their
// list index, whose head is always slot 0. A pop shifts every slot down by one and a push lands in
// the first free slot, so the output needs no read multiplexer. The stream also tells whether any
// event behind the head belongs to the head's list.
module gv_order_stream #(
    parameter int PARK_W = 105,
    parameter int LIST_W = 7,
    parameter int DEPTH  = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_push,
    input logic [LIST_W-1:0] i_push_list,
    input logic [PARK_W-1:0] i_push_ev,
    input logic              i_pop,

    output logic              o_valid,
    output logic [ DEPTH-1:0] o_fill,
    output logic [LIST_W-1:0] o_list,
    output logic [PARK_W-1:0] o_ev,
    output logic              o_list_behind
);

  typedef struct packed {
    logic [LIST_W-1:0] list;
    logic [PARK_W-1:0] ev;
  } slot_t;

  // Occupied slots, always a run from slot 0
  logic [DEPTH-1:0] valid_r;
  slot_t slot_r[DEPTH];

  logic push;
  logic pop;
  logic [DEPTH-1:0] valid_nxt;
  logic [DEPTH-1:0] load;
  logic [DEPTH-1:0] shift;
  logic [DEPTH-1:0] hold;

  assign push = i_push && !valid_r[DEPTH-1];
  assign pop  = i_pop && o_valid;

  // Slot i takes the pushed event when it is the first free slot after this cycle's pop
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if (pop) load[i] = push && valid_r[i] && ((i == DEPTH - 1) || !valid_r[(i+1)%DEPTH]);
      else load[i] = push && !valid_r[i] && ((i == 0) || valid_r[(i+DEPTH-1)%DEPTH]);
      shift[i] = pop && (i < DEPTH - 1) && !load[i];
      hold[i]  = !load[i] && !shift[i];
    end
    valid_nxt = pop ? (valid_r >> 1) : valid_r;
    if (push) valid_nxt = (valid_nxt << 1) | DEPTH'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= valid_nxt;
  end

  // Slot moves as AND-OR terms of one-hot selects, which map to one complex gate a bit
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      slot_r[i] <= ({$bits(slot_t) {load[i]}} & {i_push_list, i_push_ev}) |
          ({$bits(slot_t) {shift[i]}} & slot_r[(i+1)%DEPTH]) |
          ({$bits(slot_t) {hold[i]}} & slot_r[i]);
    end
  end

  always_comb begin
    o_list_behind = 1'b0;
    for (int i = 1; i < DEPTH; i++) begin
      o_list_behind |= valid_r[i] && (slot_r[i].list == slot_r[0].list);
    end
  end

  assign o_valid = valid_r[0];
  assign o_fill  = valid_r;
  assign o_list  = slot_r[0].list;
  assign o_ev    = slot_r[0].ev;

`ifndef SYNTHESIS
  a_valid_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r & (valid_r + 1'b1)) == '0);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !valid_r[DEPTH-1]);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_push, i_pop}));
`endif

endmodule
