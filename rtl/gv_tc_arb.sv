// Traffic-class arbiter. One output register holds either a CNP request or a data grant until it
// is taken, so at most one transfer leaves per cycle. CNP requests go first unless their class is
// paused. Data grants share by deficit round robin with byte quanta: a grant charges its
// allowance, the completion returns allowance - bytes, and when no eligible class has credit left,
// every eligible class earns its quantum. Every possible next deficit is added up beside the
// decision, which only selects one at the end. Tombstoned heads are discarded in any class. After
// a fatal error nothing new is loaded, and a transfer already presented waits to be taken.
module gv_tc_arb
  import gv_pkg::*;
#(
    parameter int NODE_BITS = 12
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input cfg_t                i_cfg,
    input logic [TC_COUNT-1:0] i_xoff,
    input logic                i_fatal,

    // CNP request queue head
    input  logic i_cnp_req_valid,
    input  qpn_t i_cnp_req_qpn,
    output logic o_cnp_req_ready,

    // Ready heads
    input  logic   [TC_COUNT-1:0]                i_head_valid,
    input  qpn_t   [TC_COUNT-1:0]                i_head_qpn,
    input  logic   [TC_COUNT-1:0]                i_head_incarnation,
    input  allow_t [TC_COUNT-1:0]                i_head_allowance,
    input  logic   [TC_COUNT-1:0][NODE_BITS-1:0] i_head_tag,
    input  logic   [TC_COUNT-1:0]                i_class_backlog,
    input  logic   [TC_COUNT-1:0]                i_head_dead,
    output logic                                 o_grant_pop,
    output tc_t                                  o_grant_tc,
    output logic                                 o_discard_pop,
    output tc_t                                  o_discard_tc,
    input  logic                                 i_discard_ready,

    // Tombstone clear on discard
    output logic o_tomb_clr_valid,
    output qpn_t o_tomb_clr_qpn,
    output logic o_tomb_clr_incarnation,

    // Completion correction
    input logic                    i_corr_valid,
    input tc_t                     i_corr_tc,
    input logic signed [BYTES_W:0] i_corr_delta,

    // Data grants
    output logic                   o_gnt_valid,
    input  logic                   i_gnt_ready,
    output qpn_t                   o_gnt_qpn,
    output logic   [NODE_BITS-1:0] o_gnt_tag,
    output logic                   o_gnt_incarnation,
    output tc_t                    o_gnt_tc,
    output allow_t                 o_gnt_allowance,

    // CNP requests
    output logic o_cnp_valid,
    input  logic i_cnp_ready,
    output qpn_t o_cnp_qpn,

    // Counter strobes
    output logic o_cnt_grant,
    output logic o_cnt_cnp_sent
);

  // We keep the debt, the negated deficit, so that "deficit positive" is its sign bit
  localparam int DEBT_W = 26;
  localparam int SUM_W = DEBT_W + 2;
  localparam int HIGH_W = SUM_W - ALLOW_W;
  localparam int BLOCK_W = 14;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [HIGH_W-1:0] high_t;

  localparam logic [DEBT_W-1:0] DEBT_MAX = {1'b0, {(DEBT_W - 1) {1'b1}}};
  localparam logic [DEBT_W-1:0] DEBT_MIN = {1'b1, {(DEBT_W - 1) {1'b0}}};

  // First set bit at or after a start position, rotating
  function automatic logic [TC_W:0] first_from(logic [TC_COUNT-1:0] bits, tc_t start);
    logic [TC_W:0] found;
    found = '0;
    for (int step = TC_COUNT - 1; step >= 0; step--) begin
      tc_t tc;
      tc = start + tc_t'(step);
      if (bits[tc]) found = {1'b1, tc};
    end
    return found;
  endfunction

  function automatic logic [DEBT_W-1:0] saturate(sum_t value);
    if (!value[SUM_W-1] && (value[SUM_W-2:DEBT_W-1] != '0)) return DEBT_MAX;
    if (value[SUM_W-1] && (value[SUM_W-2:DEBT_W-1] != '1)) return DEBT_MIN;
    return value[DEBT_W-1:0];
  endfunction

  function automatic sum_t widen(logic [DEBT_W-1:0] debt);
    return {{(SUM_W - DEBT_W) {debt[DEBT_W-1]}}, debt};
  endfunction

  // Carry-select add in blocks of BLOCK_W bits, so a late operand sees one block of ripple
  function automatic sum_t add_fast(sum_t left, sum_t right, logic carry_in);
    sum_t result;
    logic carry;
    carry = carry_in;
    for (int base = 0; base < SUM_W; base += BLOCK_W) begin
      logic [  BLOCK_W:0] with_carry;
      logic [  BLOCK_W:0] without_carry;
      logic [BLOCK_W-1:0] left_block;
      logic [BLOCK_W-1:0] right_block;
      left_block  = '0;
      right_block = '0;
      for (int bit_index = 0; bit_index < BLOCK_W; bit_index++) begin
        if (base + bit_index < SUM_W) begin
          left_block[bit_index]  = left[base+bit_index];
          right_block[bit_index] = right[base+bit_index];
        end
      end
      without_carry = {1'b0, left_block} + {1'b0, right_block};
      with_carry = {1'b0, left_block} + {1'b0, right_block} + 1'b1;
      for (int bit_index = 0; bit_index < BLOCK_W; bit_index++) begin
        if (base + bit_index < SUM_W) begin
          result[base+bit_index] = carry ? with_carry[bit_index] : without_carry[bit_index];
        end
      end
      carry = carry ? with_carry[BLOCK_W] : without_carry[BLOCK_W];
    end
    return result;
  endfunction

  // Carry-save step: the carry word's free bit 0 takes a +1
  function automatic sum_t [1:0] compress(sum_t first, sum_t second, sum_t third, logic plus_one);
    sum_t [1:0] words;
    words[0] = first ^ second ^ third;
    words[1] = {
      (first[SUM_W-2:0] & second[SUM_W-2:0]) | (first[SUM_W-2:0] & third[SUM_W-2:0]) |
                (second[SUM_W-2:0] & third[SUM_W-2:0]),
      plus_one
    };
    return words;
  endfunction

  // Output register
  logic out_valid_r;
  logic out_cnp_r;
  qpn_t out_qpn_r;
  logic [NODE_BITS-1:0] out_tag_r;
  logic out_incarnation_r;
  tc_t out_tc_r;
  allow_t out_allowance_r;
  logic taken;
  logic load_free;

  // Nothing is loaded or popped in reset or in the cycle it ends
  logic ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // Quanta and the CNP class are static, so we take them from registers to keep the register
  // file out of the decision and the sums
  logic [TC_COUNT-1:0][ALLOW_W-1:0] quantum_r;
  logic [TC_COUNT-1:0] cnp_class_r;

  always_ff @(posedge i_clk) begin
    quantum_r   <= i_cfg.quantum;
    cnp_class_r <= TC_COUNT'(1) << i_cfg.cnp_tc;
  end

  assign taken = out_valid_r && (out_cnp_r ? i_cnp_ready : i_gnt_ready);
  assign load_free = ready_r && !i_fatal && (!out_valid_r || taken);

  // Debts with the flags for this cycle's decision
  logic [TC_COUNT-1:0][DEBT_W-1:0] debt_r;
  logic [TC_COUNT-1:0] positive_r;
  logic [TC_COUNT-1:0] positive_after_round_r;
  tc_t turn_r;

  // Eligible classes and the decision
  logic [TC_COUNT-1:0] eligible;
  logic [TC_COUNT-1:0] dead;
  logic [TC_W:0] dead_pick;
  logic [TC_W:0] credit_pick;
  logic [TC_W:0] round_pick;
  logic send_cnp;
  logic round;
  logic grant;
  tc_t grant_tc;

  assign eligible = i_head_valid & ~i_xoff & ~i_head_dead;
  assign dead = i_head_valid & i_head_dead;
  assign dead_pick = first_from(dead, '0);
  assign credit_pick = first_from(eligible & positive_r, turn_r);
  assign round_pick = first_from(eligible & positive_after_round_r, turn_r);

  assign send_cnp = load_free && i_cnp_req_valid && ((i_xoff & cnp_class_r) == '0);
  assign round = load_free && !send_cnp && (eligible != '0) && !credit_pick[TC_W];
  assign grant = load_free && !send_cnp && (credit_pick[TC_W] || round_pick[TC_W]);
  assign grant_tc = credit_pick[TC_W] ? credit_pick[TC_W-1:0] : round_pick[TC_W-1:0];

  assign o_cnp_req_ready = send_cnp;
  assign o_grant_pop = grant;
  assign o_grant_tc = grant_tc;

  // Discard: any class, paused or not
  assign o_discard_pop = ready_r && dead_pick[TC_W] && i_discard_ready;
  assign o_discard_tc = dead_pick[TC_W-1:0];
  assign o_tomb_clr_valid = o_discard_pop;
  assign o_tomb_clr_qpn = i_head_qpn[o_discard_tc];
  assign o_tomb_clr_incarnation = i_head_incarnation[o_discard_tc];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_cnp_r <= 1'b0;
      turn_r <= '0;
    end else begin
      if (send_cnp || grant) begin
        out_valid_r <= 1'b1;
        out_cnp_r   <= send_cnp;
      end else if (taken) begin
        out_valid_r <= 1'b0;
      end
      if (grant) begin
        turn_r <= grant_tc;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_cnp) begin
      out_qpn_r <= i_cnp_req_qpn;
    end else if (grant) begin
      out_qpn_r <= i_head_qpn[grant_tc];
      out_tag_r <= i_head_tag[grant_tc];
      out_incarnation_r <= i_head_incarnation[grant_tc];
      out_tc_r <= grant_tc;
      out_allowance_r <= i_head_allowance[grant_tc];
    end
  end

  // Completion corrections wait one cycle in a register, as if the completion came a cycle later
  logic corr_valid_r;
  tc_t corr_tc_r;
  logic signed [BYTES_W:0] corr_delta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_valid_r <= 1'b0;
    end else begin
      corr_valid_r <= i_corr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    corr_tc_r <= i_corr_tc;
    corr_delta_r <= i_corr_delta;
  end

  // Own sums of each class: earn (-quantum), charge (+allowance) and both. The terms are 16 bits,
  // so only the low bits ripple and the high part picks the debt's high bits minus one, as is
  // or plus one.
  sum_t [TC_COUNT-1:0] earn_sum;
  sum_t [TC_COUNT-1:0] charge_sum;
  sum_t [TC_COUNT-1:0] both_sum;

  always_comb begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      high_t high;
      logic [ALLOW_W-1:0] low;
      logic [ALLOW_W+1:0] earn_low;
      logic [ALLOW_W+1:0] charge_low;
      logic [ALLOW_W+1:0] both_low;
      {high, low} = widen(debt_r[tc]);
      earn_low = {2'b0, low} - {2'b0, quantum_r[tc]};
      charge_low = {2'b0, low} + {2'b0, i_head_allowance[tc]};
      // The allowance comes late, so it is added last, to the sum already earned
      both_low = earn_low + {2'b0, i_head_allowance[tc]};
      earn_sum[tc] = {earn_low[ALLOW_W] ? high - 1'b1 : high, earn_low[ALLOW_W-1:0]};
      charge_sum[tc] = {charge_low[ALLOW_W] ? high + 1'b1 : high, charge_low[ALLOW_W-1:0]};
      case (both_low[ALLOW_W+1:ALLOW_W])
        2'b01:   both_sum[tc] = {high + 1'b1, both_low[ALLOW_W-1:0]};
        2'b11:   both_sum[tc] = {high - 1'b1, both_low[ALLOW_W-1:0]};
        default: both_sum[tc] = {high, both_low[ALLOW_W-1:0]};
      endcase
    end
  end

  // Sums of the corrected class, which is known from a register at the start of the cycle
  sum_t fix_debt;
  sum_t fix_delta;
  sum_t fix_quantum;
  sum_t fix_allowance;
  sum_t fix_sum;
  sum_t fix_earn_sum;
  sum_t fix_charge_sum;
  sum_t fix_both_sum;

  always_comb begin
    sum_t [1:0] earn_words;
    sum_t [1:0] charge_words;
    sum_t [1:0] both_words;
    fix_debt = widen(debt_r[corr_tc_r]);
    fix_delta = ~sum_t'(corr_delta_r);
    fix_quantum = ~sum_t'(quantum_r[corr_tc_r]);
    fix_allowance = sum_t'(i_head_allowance[corr_tc_r]);
    fix_sum = add_fast(fix_debt, fix_delta, 1'b1);
    earn_words = compress(fix_debt, fix_delta, fix_quantum, 1'b1);
    fix_earn_sum = add_fast(earn_words[0], earn_words[1], 1'b1);
    charge_words = compress(fix_debt, fix_delta, fix_allowance, 1'b1);
    fix_charge_sum = add_fast(charge_words[0], charge_words[1], 1'b0);
    both_words = compress(earn_words[0], earn_words[1], fix_allowance, 1'b1);
    fix_both_sum = add_fast(both_words[0], both_words[1], 1'b0);
  end

  // The decision selects among the sums. After a round the flag for a second round is taken as
  // the deficit's own sign, which can only delay a grant of a class whose debt exceeds its
  // quantum.
  logic [TC_COUNT-1:0] earned;
  logic [TC_COUNT-1:0] charged;
  logic fix_earned;
  logic fix_charged;
  sum_t fix_next;
  logic fix_next_round;

  always_comb begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      earned[tc]  = round && eligible[tc];
      charged[tc] = grant && (grant_tc == tc_t'(tc));
    end
    fix_earned  = earned[corr_tc_r];
    fix_charged = charged[corr_tc_r];
    case ({
      fix_earned, fix_charged
    })
      2'b00: begin
        fix_next = fix_sum;
        fix_next_round = fix_earn_sum[SUM_W-1];
      end
      2'b01: begin
        fix_next = fix_charge_sum;
        fix_next_round = fix_both_sum[SUM_W-1];
      end
      2'b10: begin
        fix_next = fix_earn_sum;
        fix_next_round = fix_earn_sum[SUM_W-1];
      end
      default: begin
        fix_next = fix_both_sum;
        fix_next_round = fix_both_sum[SUM_W-1];
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      debt_r <= '0;
      positive_r <= '0;
      positive_after_round_r <= '1;
    end else begin
      for (int tc = 0; tc < TC_COUNT; tc++) begin
        sum_t next;
        logic next_round;
        if (corr_valid_r && (corr_tc_r == tc_t'(tc))) begin
          next = fix_next;
          next_round = fix_next_round;
        end else begin
          case ({
            earned[tc], charged[tc]
          })
            2'b00: begin
              next = widen(debt_r[tc]);
              next_round = earn_sum[tc][SUM_W-1];
            end
            2'b01: begin
              next = charge_sum[tc];
              next_round = both_sum[tc][SUM_W-1];
            end
            2'b10: begin
              next = earn_sum[tc];
              next_round = earn_sum[tc][SUM_W-1];
            end
            default: begin
              next = both_sum[tc];
              next_round = both_sum[tc][SUM_W-1];
            end
          endcase
        end
        if (!i_class_backlog[tc]) begin
          // An empty class holds no credit
          debt_r[tc] <= '0;
          positive_r[tc] <= 1'b0;
          positive_after_round_r[tc] <= (quantum_r[tc] != '0);
        end else begin
          debt_r[tc] <= saturate(next);
          positive_r[tc] <= next[SUM_W-1];
          positive_after_round_r[tc] <= next_round;
        end
      end
    end
  end

  // Ports
  assign o_gnt_valid = out_valid_r && !out_cnp_r;
  assign o_gnt_qpn = out_qpn_r;
  assign o_gnt_tag = out_tag_r;
  assign o_gnt_incarnation = out_incarnation_r;
  assign o_gnt_tc = out_tc_r;
  assign o_gnt_allowance = out_allowance_r;
  assign o_cnp_valid = out_valid_r && out_cnp_r;
  assign o_cnp_qpn = out_qpn_r;
  assign o_cnt_grant = o_gnt_valid && i_gnt_ready;
  assign o_cnt_cnp_sent = o_cnp_valid && i_cnp_ready;

  logic unused;
  assign unused = ^i_cfg;

`ifndef SYNTHESIS
  // Valid and payload hold until taken
  a_gnt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gnt_valid && !i_gnt_ready |=> o_gnt_valid && $stable(
      {o_gnt_qpn, o_gnt_tag, o_gnt_incarnation, o_gnt_tc, o_gnt_allowance}
  ));

  a_cnp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cnp_valid && !i_cnp_ready |=> o_cnp_valid && $stable(
      o_cnp_qpn
  ));

  a_one_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_gnt_valid && o_cnp_valid));

  a_no_load_after_fatal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fatal |-> !o_grant_pop && !o_cnp_req_ready);

  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_pop |-> i_head_valid[o_grant_tc] && !i_xoff[o_grant_tc] && !i_head_dead[o_grant_tc]);

  // The flags agree with the debts they were computed with
  for (genvar tc = 0; tc < TC_COUNT; tc++) begin : g_flags
    a_positive_sign :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) positive_r[tc] == debt_r[tc][DEBT_W-1]);

    a_empty_no_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n && !i_class_backlog[tc]
    ) |-> (debt_r[tc] == '0) && !positive_r[tc]);
  end

  a_round_only_without_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round |-> !(|(eligible & positive_r)));

  a_grant_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant |-> (positive_r[grant_tc] || (round && positive_after_round_r[grant_tc])));

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_gnt_ready, i_cnp_ready, i_cnp_req_valid, i_head_valid, i_corr_valid, i_fatal}
  ));
`endif

endmodule
