// Traffic-class arbiter. One output register holds either a CNP request or a data grant until it
// is taken. CNP requests go first unless their class is paused, and the classes share data grants
// by deficit round robin with byte quanta, deciding on two flags per class from flops. A grant's
// allowance is added to its class's debt in the next cycle, where carry trees give that class's
// flags in time for the decision, so each class only subtracts its own quantum.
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

  // We keep the debt, the negated deficit, so that "deficit positive" is its sign bit. Deficits
  // saturate at eight of the largest quanta either way.
  localparam int DEBT_W = ALLOW_W + 4;
  localparam int SUM_W = DEBT_W + 2;
  localparam int HIGH_W = SUM_W - ALLOW_W;

  typedef logic [DEBT_W-1:0] debt_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [HIGH_W-1:0] high_t;
  typedef logic [ALLOW_W+1:0] low_t;

  localparam debt_t DEBT_MAX = {1'b0, {(DEBT_W - 1) {1'b1}}};
  localparam debt_t DEBT_MIN = {1'b1, {(DEBT_W - 1) {1'b0}}};

  function automatic logic [TC_COUNT-1:0] lowest(logic [TC_COUNT-1:0] bits);
    logic [TC_COUNT-1:0] below;
    below = '0;
    for (int tc = 1; tc < TC_COUNT; tc++) below[tc] = below[tc-1] | bits[tc-1];
    return bits & ~below;
  endfunction

  function automatic tc_t encode(logic [TC_COUNT-1:0] one_hot);
    tc_t index;
    index = '0;
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      if (one_hot[tc]) index = index | tc_t'(tc);
    end
    return index;
  endfunction

  // The picked class and every class above it
  function automatic logic [TC_COUNT-1:0] up_from(logic [TC_COUNT-1:0] one_hot);
    logic [TC_COUNT-1:0] mask;
    mask[0] = one_hot[0];
    for (int tc = 1; tc < TC_COUNT; tc++) mask[tc] = mask[tc-1] | one_hot[tc];
    return mask;
  endfunction

  if (TC_COUNT != 8) begin : g_class_count
    $error("the index trees are written for eight classes");
  end

  // Index of the lowest set bit as a tree of halves, for the class outputs
  function automatic tc_t lowest_index(logic [TC_COUNT-1:0] bits);
    logic [3:0] half;
    logic low_half;
    logic low_pair;
    logic low_bit;
    low_half = |bits[3:0];
    half = low_half ? bits[3:0] : bits[7:4];
    low_pair = |half[1:0];
    low_bit = low_pair ? half[0] : (half[2] || !half[3]);
    return {!low_half, !low_pair, !low_bit};
  endfunction

  // First set bit at or after the turn, else the first at all, one-hot. Two plain picks side by
  // side keep the rotation off a chain of eight steps.
  function automatic logic [TC_COUNT-1:0] first_from(logic [TC_COUNT-1:0] bits,
                                                     logic [TC_COUNT-1:0] from_turn);
    if ((bits & from_turn) != '0) return lowest(bits & from_turn);
    return lowest(bits);
  endfunction

  function automatic debt_t saturate(sum_t value);
    if (!value[SUM_W-1] && (value[SUM_W-2:DEBT_W-1] != '0)) return DEBT_MAX;
    if (value[SUM_W-1] && (value[SUM_W-2:DEBT_W-1] != '1)) return DEBT_MIN;
    return value[DEBT_W-1:0];
  endfunction

  function automatic sum_t widen(debt_t debt);
    return {{(SUM_W - DEBT_W) {debt[DEBT_W-1]}}, debt};
  endfunction

  // High bits after a low part that carried -1, 0 or +1 (its two bits above the low bits)
  function automatic high_t step_high(high_t high, logic [1:0] carry);
    case (carry)
      2'b01:   return high + 1'b1;
      2'b11:   return high - 1'b1;
      default: return high;
    endcase
  endfunction

  // Carry out of a low-part add, as a tree
  function automatic logic carry_out(allow_t left, allow_t right);
    allow_t generate_bits;
    allow_t propagate_bits;
    generate_bits  = left & right;
    propagate_bits = left | right;
    for (int span = 1; span < ALLOW_W; span *= 2) begin
      for (int index = 0; index + span < ALLOW_W; index += 2 * span) begin
        generate_bits[index] = generate_bits[index+span] |
            (propagate_bits[index+span] & generate_bits[index]);
        propagate_bits[index] = propagate_bits[index+span] & propagate_bits[index];
      end
    end
    return generate_bits[0];
  endfunction

  // Parallel-prefix add (Sklansky), so that a correction takes a few gate levels before the sums
  function automatic sum_t add_prefix(sum_t left, sum_t right, logic carry_in);
    sum_t generate_bits;
    sum_t propagate_bits;
    sum_t group_generate;
    sum_t group_propagate;
    generate_bits   = left & right;
    propagate_bits  = left ^ right;
    group_generate  = {generate_bits[SUM_W-1:1], generate_bits[0] | (propagate_bits[0] & carry_in)};
    group_propagate = propagate_bits;
    for (int level = 0; (1 << level) < SUM_W; level++) begin
      for (int index = SUM_W - 1; index >= 0; index--) begin
        if (((index >> level) & 1) == 1) begin
          group_generate[index] = group_generate[index] |
              (group_propagate[index] & group_generate[((index>>level)<<level)-1]);
          group_propagate[index] = group_propagate[index] &
              group_propagate[((index>>level)<<level)-1];
        end
      end
    end
    return propagate_bits ^ {group_generate[SUM_W-2:0], carry_in};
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
  qpn_t grant_qpn;
  logic [NODE_BITS-1:0] grant_tag;
  logic grant_incarnation;
  allow_t grant_allowance;

  // Nothing is loaded or popped in reset or in the cycle it ends
  logic ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // Quanta and the CNP class pass through registers, which keeps the register file out of the
  // decision and the sums. A quantum written under traffic therefore takes effect a cycle late,
  // and the class charged in the cycle after that uses the quantum captured with its grant.
  allow_t [TC_COUNT-1:0] quantum_r;
  logic   [TC_COUNT-1:0] cnp_class_r;

  always_ff @(posedge i_clk) begin
    quantum_r   <= i_cfg.quantum;
    cnp_class_r <= TC_COUNT'(1) << i_cfg.cnp_tc;
  end

  assign taken = out_valid_r && (out_cnp_r ? i_cnp_ready : i_gnt_ready);
  assign load_free = ready_r && !i_fatal && (!out_valid_r || taken);

  // Flags of this cycle, and the classes from the turn on
  logic [TC_COUNT-1:0] positive;
  logic [TC_COUNT-1:0] positive_after_round;
  logic [TC_COUNT-1:0] from_turn_r;

  // Backlogged classes, registered to keep the ready lists' counts off the decision. A class
  // counts from the cycle after it gains a node until the cycle after it empties, so a class whose
  // last node was granted can hold off a round for that one cycle.
  logic [TC_COUNT-1:0] backlog_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
    end else begin
      backlog_r <= i_class_backlog;
    end
  end

  // Eligible and waiting classes, and the decision. A backlogged class whose head is not shown
  // (refilling, say) earns in a round and holds back a round while it has credit. The port does
  // not idle meanwhile: an eligible class that would have credit after a round is granted, and
  // the grant counts against its next quantum.
  logic [TC_COUNT-1:0] eligible;
  logic [TC_COUNT-1:0] waiting;
  logic [TC_COUNT-1:0] earning;
  logic [TC_COUNT-1:0] dead;
  logic [TC_COUNT-1:0] credit_pick;
  logic [TC_COUNT-1:0] round_pick;
  logic [TC_COUNT-1:0] grant_pick;
  logic send_cnp;
  logic credit_any;
  logic round_any;
  logic waiting_credit;
  logic round;
  logic data_free;
  logic grant;
  tc_t grant_tc;

  assign eligible = i_head_valid & ~i_xoff & ~i_head_dead;
  assign waiting = backlog_r & ~i_xoff;
  assign earning = eligible | waiting;
  assign dead = i_head_valid & i_head_dead;

  assign credit_any = (eligible & positive) != '0;
  assign round_any = (eligible & positive_after_round) != '0;
  assign waiting_credit = (waiting & positive) != '0;
  assign credit_pick = first_from(eligible & positive, from_turn_r);
  assign round_pick = first_from(eligible & positive_after_round, from_turn_r);

  assign send_cnp = load_free && i_cnp_req_valid && ((i_xoff & cnp_class_r) == '0);
  assign data_free = load_free && !send_cnp;
  assign round = data_free && (eligible != '0) && !credit_any && !waiting_credit;
  assign grant_pick = (credit_pick != '0) ? credit_pick : round_pick;
  assign grant = data_free && ((eligible & (positive | positive_after_round)) != '0);

  // The port's class comes from index trees beside the one-hot picks. They have their own copy
  // of the eligible classes, kept apart from the decision's, and masks from flops, so that the
  // fanout of the decision into the debts and the payload stays off the output path.
  (* keep *)logic [TC_COUNT-1:0] eligible_out;
  logic [TC_COUNT-1:0] credit_turn;
  logic [TC_COUNT-1:0] round_turn;

  assign eligible_out = i_head_valid & ~(i_xoff | i_head_dead);
  assign credit_turn  = positive & from_turn_r;
  assign round_turn   = positive_after_round & from_turn_r;

  always_comb begin
    if ((eligible_out & credit_turn) != '0) begin
      grant_tc = lowest_index(eligible_out & credit_turn);
    end else if ((eligible_out & positive) != '0) begin
      grant_tc = lowest_index(eligible_out & positive);
    end else if ((eligible_out & round_turn) != '0) begin
      grant_tc = lowest_index(eligible_out & round_turn);
    end else begin
      grant_tc = lowest_index(eligible_out & positive_after_round);
    end
  end

  assign o_cnp_req_ready = send_cnp;
  assign o_grant_pop = grant;
  assign o_grant_tc = grant_tc;

  // Discard: any class, paused or not, the lowest first
  assign o_discard_pop = ready_r && (dead != '0) && i_discard_ready;
  assign o_discard_tc = lowest_index(dead);
  assign o_tomb_clr_valid = o_discard_pop;
  assign o_tomb_clr_qpn = i_head_qpn[o_discard_tc];
  assign o_tomb_clr_incarnation = i_head_incarnation[o_discard_tc];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_cnp_r   <= 1'b0;
      from_turn_r <= '1;
    end else begin
      if (send_cnp || grant) begin
        out_valid_r <= 1'b1;
        out_cnp_r   <= send_cnp;
      end else if (taken) begin
        out_valid_r <= 1'b0;
      end
      if (grant) begin
        from_turn_r <= up_from(grant_pick);
      end
    end
  end

  // Payload by the one-hot pick, so that the port's class number drives nothing else. The payload
  // and the charge capture load whenever the register is free for a grant, which keeps the grant
  // itself off their enables.
  always_comb begin
    grant_qpn = '0;
    grant_tag = '0;
    grant_incarnation = 1'b0;
    grant_allowance = '0;
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      grant_qpn = grant_qpn | (i_head_qpn[tc] & {QPN_W{grant_pick[tc]}});
      grant_tag = grant_tag | (i_head_tag[tc] & {NODE_BITS{grant_pick[tc]}});
      grant_incarnation = grant_incarnation | (i_head_incarnation[tc] & grant_pick[tc]);
      grant_allowance = grant_allowance | (i_head_allowance[tc] & {ALLOW_W{grant_pick[tc]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_cnp) begin
      out_qpn_r <= i_cnp_req_qpn;
    end else if (data_free) begin
      out_qpn_r <= grant_qpn;
      out_tag_r <= grant_tag;
      out_incarnation_r <= grant_incarnation;
      out_tc_r <= grant_tc;
      out_allowance_r <= grant_allowance;
    end
  end

  // A grant's allowance reaches its class's debt one cycle late, read back from the output
  // register, which holds the grant in that cycle
  logic [TC_COUNT-1:0] charged_r;
  logic charge_earned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charged_r <= '0;
      charge_earned_r <= 1'b0;
    end else begin
      charged_r <= data_free ? grant_pick : '0;
      charge_earned_r <= round;
    end
  end

  // Completion corrections wait one cycle in a register, as if the completion came a cycle later.
  // Past 2^20 + 2^17 a correction saturates the debt whatever the debt and the other terms, so it
  // is clamped there to fit the sums.
  localparam logic signed [BYTES_W:0] CORR_LIMIT =
      (BYTES_W + 1)'((1 << DEBT_W) + (1 << (ALLOW_W + 1)));

  logic corr_valid_r;
  tc_t  corr_tc_r;
  sum_t corr_delta_r;
  sum_t corr_delta;

  always_comb begin
    if (i_corr_delta > CORR_LIMIT) begin
      corr_delta = sum_t'(CORR_LIMIT);
    end else if (i_corr_delta < -CORR_LIMIT) begin
      corr_delta = -sum_t'(CORR_LIMIT);
    end else begin
      corr_delta = sum_t'(i_corr_delta);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_valid_r <= 1'b0;
    end else begin
      corr_valid_r <= i_corr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    corr_tc_r <= i_corr_tc;
    corr_delta_r <= corr_delta;
  end

  debt_t [TC_COUNT-1:0] debt_r;
  logic  [TC_COUNT-1:0] positive_r;
  logic  [TC_COUNT-1:0] positive_after_round_r;

  // Own value less a quantum, for an earn and for the flag of a round
  sum_t  [TC_COUNT-1:0] own_less;

  always_comb begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      high_t high;
      allow_t low;
      logic [ALLOW_W:0] less_low;
      {high, low} = widen(debt_r[tc]);
      less_low = {1'b0, low} - {1'b0, quantum_r[tc]};
      own_less[tc] = {less_low[ALLOW_W] ? high - 1'b1 : high, less_low[ALLOW_W-1:0]};
    end
  end

  // Charged class: its value with the allowance and the same less a quantum. Its two flags come
  // from carry trees, because the decision needs them by the time the inputs arrive. A correction
  // in the last cycle can have left its debt near the top, so the sum saturates.
  allow_t charge_quantum;
  sum_t charge_sum;
  sum_t charge_less;
  logic charge_positive;
  logic charge_round;

  // The charged class's debt and quantum are captured with the grant, so the carry trees start
  // from flops rather than from a select of eight debts
  debt_t charge_debt_r;
  allow_t charge_quantum_r;
  debt_t [TC_COUNT-1:0] stored;

  debt_t grant_debt;
  allow_t grant_quantum;

  always_comb begin
    grant_debt = '0;
    grant_quantum = '0;
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      grant_debt = grant_debt | (stored[tc] & {DEBT_W{grant_pick[tc]}});
      grant_quantum = grant_quantum | (quantum_r[tc] & {ALLOW_W{grant_pick[tc]}});
    end
  end

  always_ff @(posedge i_clk) begin
    charge_debt_r <= grant_debt;
    charge_quantum_r <= grant_quantum;
  end

  assign charge_quantum = charge_quantum_r;

  always_comb begin
    high_t high;
    allow_t low;
    low_t plus_low;
    low_t less_low;
    allow_t spread;
    logic [ALLOW_W:0] carries;
    logic [1:0] top;
    {high, low} = widen(charge_debt_r);

    plus_low = {2'b0, low} + {2'b0, out_allowance_r};
    less_low = {2'b0, low} + {2'b0, out_allowance_r} - {2'b0, charge_quantum};
    charge_sum = {step_high(high, {1'b0, plus_low[ALLOW_W]}), plus_low[ALLOW_W-1:0]};
    charge_less = {step_high(high, less_low[ALLOW_W+1:ALLOW_W]), less_low[ALLOW_W-1:0]};

    // Sign with the allowance: the high bits plus the low carry
    charge_positive = high[HIGH_W-1] && !(carry_out(low, out_allowance_r) && (high == '1));

    // Sign less a quantum: low + allowance + ~quantum + 1 is 1 to 3 times 2^16, so its top two
    // bits less one are the carry into the high bits
    spread = low ^ out_allowance_r ^ ~charge_quantum;
    carries = {
      (low & out_allowance_r) | (low & ~charge_quantum) | (out_allowance_r & ~charge_quantum), 1'b1
    };
    top = 2'(carries[ALLOW_W]) + 2'(carry_out(spread, carries[ALLOW_W-1:0]));
    case (top)
      2'd2:    charge_round = high[HIGH_W-1] && (high != '1);
      2'd1:    charge_round = high[HIGH_W-1];
      default: charge_round = high[HIGH_W-1] || (high == '0);
    endcase
  end

  // Corrected class: less the correction, plus the allowance if it is also the charged class
  logic fix_charged;
  sum_t fix_sum;
  sum_t fix_less;

  assign fix_charged = charged_r[corr_tc_r];

  always_comb begin
    sum_t [1:0] words;
    high_t high;
    allow_t low;
    logic [ALLOW_W:0] less_low;
    // The two's complement's +1 of the correction sits in the carry word
    words = compress(widen(debt_r[corr_tc_r]), ~corr_delta_r,
                     fix_charged ? sum_t'(out_allowance_r) : '0, 1'b1);
    fix_sum = add_prefix(words[0], words[1], 1'b0);
    {high, low} = fix_sum;
    less_low = {1'b0, low} - {1'b0, quantum_r[corr_tc_r]};
    fix_less = {less_low[ALLOW_W] ? high - 1'b1 : high, less_low[ALLOW_W-1:0]};
  end

  // Flags of the decision: from flops, and for the class charged in the last cycle from the carry
  // trees. After a round the flag for a second round is the deficit's own sign, which can only
  // delay a grant of a class whose debt exceeds its quantum.
  always_comb begin
    positive = positive_r;
    positive_after_round = positive_after_round_r;
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      if (charged_r[tc]) begin
        positive[tc] = charge_positive;
        positive_after_round[tc] = charge_earned_r ? charge_positive : charge_round;
      end
    end
  end

  // Next values: the class's value as it stands or less a quantum, picked by the decision. The
  // charged and the corrected class pick theirs once, before the class select.
  logic [TC_COUNT-1:0] earned;
  debt_t charge_next;
  debt_t fix_next;
  debt_t [TC_COUNT-1:0] next;
  logic [TC_COUNT-1:0] less_negative;

  assign charge_next = saturate(((earned & charged_r) != '0) ? charge_less : charge_sum);
  assign fix_next = saturate(earned[corr_tc_r] ? fix_less : fix_sum);

  always_comb begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      earned[tc] = round && earning[tc];
      if (corr_valid_r && (corr_tc_r == tc_t'(tc))) begin
        next[tc] = fix_next;
        less_negative[tc] = fix_less[SUM_W-1];
      end else if (charged_r[tc]) begin
        next[tc] = charge_next;
        less_negative[tc] = charge_less[SUM_W-1];
      end else begin
        next[tc] = earned[tc] ? debt_t'(own_less[tc]) : debt_r[tc];
        less_negative[tc] = own_less[tc][SUM_W-1];
      end
    end
  end

  // An empty class holds no credit
  always_comb begin
    for (int tc = 0; tc < TC_COUNT; tc++) begin
      stored[tc] = i_class_backlog[tc] ? next[tc] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      debt_r <= '0;
      positive_r <= '0;
      positive_after_round_r <= '1;
    end else begin
      debt_r <= stored;
      for (int tc = 0; tc < TC_COUNT; tc++) begin
        if (!i_class_backlog[tc]) begin
          positive_r[tc] <= 1'b0;
          positive_after_round_r[tc] <= (quantum_r[tc] != '0);
        end else begin
          positive_r[tc] <= next[tc][DEBT_W-1];
          positive_after_round_r[tc] <= earned[tc] ? next[tc][DEBT_W-1] : less_negative[tc];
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

  // The flags agree with the debts and an empty class has none
  for (genvar tc = 0; tc < TC_COUNT; tc++) begin : g_flags
    a_positive_sign :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !charged_r[tc] |-> positive[tc] == debt_r[tc][DEBT_W-1]);

    a_empty_no_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n && !i_class_backlog[tc]
    ) |-> (debt_r[tc] == '0) && !positive_r[tc]);

    // A class earns only without credit, so its own sum needs no saturation
    a_earn_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) earned[tc] |-> saturate(
        own_less[tc]
    ) == debt_t'(own_less[tc]));
  end

  // The charged class's flags agree with its value
  a_charge_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (charged_r != '0) |-> charge_positive == charge_sum[SUM_W-1]);

  a_charge_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (charged_r != '0) |-> charge_round == charge_less[SUM_W-1]);

  // The quantum is captured in the grant cycle, so it is the one of the cycle before
  allow_t [TC_COUNT-1:0] quantum_before_r;

  always_ff @(posedge i_clk) begin
    quantum_before_r <= quantum_r;
  end

  a_charge_captured :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (charged_r != '0) |-> (charge_debt_r == debt_r[encode(
      charged_r
  )]) && (charge_quantum_r == quantum_before_r[encode(
      charged_r
  )]));

  a_charge_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(charged_r));

  a_round_only_without_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round |-> !(|(earning & positive)));

  a_earn_unpaused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (earned & i_xoff) == '0);

  // A shown head belongs to a backlogged class
  a_head_backlogged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_head_valid & ~i_class_backlog) == '0);

  a_grant_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant == (data_free && (credit_any || round_any)));

  // A charge goes only to a class that was granted
  a_charge_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (charged_r != '0) |-> $past(grant));

  a_grant_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant |-> (positive[grant_tc] || positive_after_round[grant_tc]));

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_gnt_ready, i_cnp_ready, i_cnp_req_valid, i_head_valid, i_corr_valid, i_fatal}
  ));
`endif

endmodule
