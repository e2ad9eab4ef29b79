// Replay pick of the ordering queue. A list is eligible when it is started, holds a head, is not
// in the replay pipeline, has nothing outstanding on the other stream and its head's stream has
// credit. We pick round robin among the eight lists of each group and round robin over the
// groups, with a pointer per group and one for the groups.
module gv_order_pick #(
    parameter  int LISTS  = 72,
    localparam int LIST_W = $clog2(LISTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [LISTS-1:0] i_go,
    input logic [LISTS-1:0] i_has,
    input logic [LISTS-1:0] i_in_flight,
    input logic [LISTS-1:0] i_out_idle,
    input logic [LISTS-1:0] i_out_lane,
    input logic [LISTS-1:0] i_head_lane,
    input logic [LISTS-1:0] i_sel,
    input logic [      1:0] i_credit,

    output logic [ LISTS-1:0] o_grant,
    output logic              o_valid,
    output logic [LIST_W-1:0] o_list,
    output logic              o_lane,
    output logic              o_sel
);

  localparam int GROUP = 8;
  localparam int GROUPS = (LISTS + GROUP - 1) / GROUP;
  localparam int PADDED = GROUPS * GROUP;
  localparam int MEMBER_W = $clog2(GROUP);
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  typedef logic [MEMBER_W-1:0] member_t;
  typedef logic [GROUP_W-1:0] group_t;

  // Last grant in each group and over the groups. Reset puts them on the last position, which
  // leaves nothing above them, so the first pick starts from the lowest request.
  member_t member_ptr_r[GROUPS];
  group_t group_ptr_r;

  logic [PADDED-1:0] eligible;
  logic [GROUPS-1:0] group_request;
  logic [GROUPS-1:0] group_grant;
  logic [GROUPS-1:0][GROUP-1:0] member_grant;
  member_t member_index[GROUPS];
  group_t group_index;
  logic [PADDED-1:0] grant;

  // Lowest set bit, one-hot, with a reduction per bit so the depth grows with log2 of the width
  function automatic logic [GROUP-1:0] lowest_member(logic [GROUP-1:0] request);
    logic [GROUP-1:0] below;
    for (int i = 0; i < GROUP; i++) below[i] = |(request & ((GROUP'(1) << i) - GROUP'(1)));
    return request & ~below;
  endfunction

  function automatic logic [GROUPS-1:0] lowest_group(logic [GROUPS-1:0] request);
    logic [GROUPS-1:0] below;
    for (int i = 0; i < GROUPS; i++) below[i] = |(request & ((GROUPS'(1) << i) - GROUPS'(1)));
    return request & ~below;
  endfunction

  // Positions strictly above a pointer
  function automatic logic [GROUP-1:0] above_member(member_t pointer);
    logic [GROUP-1:0] above;
    for (int i = 0; i < GROUP; i++) above[i] = (member_t'(i) > pointer);
    return above;
  endfunction

  function automatic logic [GROUPS-1:0] above_group(group_t pointer);
    logic [GROUPS-1:0] above;
    for (int i = 0; i < GROUPS; i++) above[i] = (group_t'(i) > pointer);
    return above;
  endfunction

  // Eligible lists
  always_comb begin
    eligible = '0;
    for (int s = 0; s < LISTS; s++) begin
      eligible[s] = i_go[s] && i_has[s] && !i_in_flight[s] &&
          (i_out_idle[s] || (i_out_lane[s] == i_head_lane[s])) && i_credit[i_head_lane[s]];
    end
  end

  // Masked request first, the whole request when nothing is left above the last grant
  always_comb begin
    logic [ GROUP-1:0] masked;
    logic [GROUPS-1:0] group_masked;
    for (int g = 0; g < GROUPS; g++) begin
      group_request[g] = |eligible[g*GROUP+:GROUP];
      masked = eligible[g*GROUP+:GROUP] & above_member(member_ptr_r[g]);
      member_grant[g] = lowest_member((masked != '0) ? masked : eligible[g*GROUP+:GROUP]);
    end
    group_masked = group_request & above_group(group_ptr_r);
    group_grant  = lowest_group((group_masked != '0) ? group_masked : group_request);
    for (int g = 0; g < GROUPS; g++) begin
      grant[g*GROUP+:GROUP] = member_grant[g] & {GROUP{group_grant[g]}};
    end
  end

  // One-hot to index, OR trees without priority
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      member_index[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        if (member_grant[g][i]) member_index[g] |= member_t'(i);
      end
    end
    group_index = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_grant[g]) group_index |= group_t'(g);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int g = 0; g < GROUPS; g++) member_ptr_r[g] <= member_t'(GROUP - 1);
      group_ptr_r <= group_t'(GROUPS - 1);
    end else if (o_valid) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (group_grant[g]) member_ptr_r[g] <= member_index[g];
      end
      group_ptr_r <= group_index;
    end
  end

  assign o_grant = grant[LISTS-1:0];
  assign o_valid = |group_request;
  assign o_lane  = |(o_grant & i_head_lane);
  assign o_sel   = |(o_grant & i_sel);

  // The list index is the winning group's index above its member index
  always_comb begin
    member_t member;
    member = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_grant[g]) member |= member_index[g];
    end
    o_list = LIST_W'((int'(group_index) << MEMBER_W) | int'(member));
  end

`ifndef SYNTHESIS
  a_grant_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~eligible[LISTS-1:0]) == '0);
  a_grant_when_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (eligible != '0));
  a_list_of_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_grant[o_list]);
`endif

endmodule
