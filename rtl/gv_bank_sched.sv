// Bank port scheduler for the RP and TX arrays. Each issuing slot asks for
// its reads in the issue cycle and for writes a fixed number of cycles later,
// and a table per bank and array remembers the writes already promised.
// Lane F's cut path goes first unless the main slot has waited two cycles;
// the light slot goes last until it has been refused once. A lane T slot that
// may hold an operation in a cut's write cycle, its only take cycle, goes
// ahead of the others in that cycle. The main slot may also offer an
// alternate on another bank, which is granted only in a cycle that refuses
// the main request, after every other grant.
module gv_bank_sched
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    localparam int REQUESTERS = 3,
    localparam int HORIZON = 1 << OFFSET_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input  bank_req_t [REQUESTERS-1:0] i_req,
    output logic      [REQUESTERS-1:0] o_grant,
    input  bank_req_t                  i_alt_req,
    output logic                       o_alt_grant,

    // Lane T slots that may issue a take in the next cycle
    input logic i_main_take_next,
    input logic i_light_take_next,

    // Writes due this cycle, for the write-side assertions
    output logic [WAYS-1:0] o_rp_write_due,
    output logic [WAYS-1:0] o_tx_write_due
);

  localparam int REQ_F = 0;
  localparam int REQ_MAIN = 1;
  localparam int REQ_LIGHT = 2;
  localparam int AGE_W = 3;
  localparam int MAIN_AGE_LIMIT = 2;
  // The light slot has a single issue entry and no alternate, so every cycle a
  // doorbell waits delays its node and the doorbells behind it
  localparam int LIGHT_AGE_LIMIT = 1;

  // Table bit k of a bank is a write due in k cycles. A write is booked at
  // most HORIZON - 1 cycles ahead, and a cycle passes before it joins.
  localparam int SLOTS = HORIZON - 1;

  logic [WAYS-1:0][SLOTS-1:0] rp_table_r;
  logic [WAYS-1:0][SLOTS-1:0] rp_table_nxt;
  logic [WAYS-1:0][SLOTS-1:0] tx_table_r;
  logic [WAYS-1:0][SLOTS-1:0] tx_table_nxt;
  logic [AGE_W-1:0] main_wait_r;
  logic [AGE_W-1:0] light_wait_r;
  logic main_aged;
  logic light_aged;
  logic main_aged_nxt;
  logic light_aged_nxt;
  logic main_first_r;
  logic light_first_r;

  assign main_aged  = (main_wait_r >= AGE_W'(MAIN_AGE_LIMIT));
  assign light_aged = (light_wait_r >= AGE_W'(LIGHT_AGE_LIMIT));

  // The wait counts saturate at their limits, so a slot is aged in the next
  // cycle when it is refused now at one below the limit or more. The light
  // slot's limit is one, so any refusal ages it.
  assign main_aged_nxt = i_req[REQ_MAIN].valid && !o_grant[REQ_MAIN]
      && (main_wait_r >= AGE_W'(MAIN_AGE_LIMIT - 1));
  assign light_aged_nxt = i_req[REQ_LIGHT].valid && !o_grant[REQ_LIGHT];

  if (LIGHT_AGE_LIMIT != 1) begin : g_light_limit
    $error("gv_bank_sched: light_aged_nxt assumes LIGHT_AGE_LIMIT 1");
  end

  // Takes in both slots are two operations of one QP, and only the older one
  // can issue. A main slot take then puts the light slot last for the cycle,
  // so the light slot is always either first or last, which keeps the
  // refusal logic as small as with the wait limits alone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_first_r  <= 1'b0;
      light_first_r <= 1'b0;
    end else begin
      main_first_r  <= main_aged_nxt || i_main_take_next;
      light_first_r <= (light_aged_nxt || i_light_take_next) && !i_main_take_next;
    end
  end

  // Precedence, from registers only: ahead[first][second] is set when
  // first goes ahead of second
  logic [REQUESTERS-1:0][REQUESTERS-1:0] ahead;

  always_comb begin
    ahead = '0;
    ahead[REQ_F][REQ_MAIN] = !main_first_r;
    ahead[REQ_MAIN][REQ_F] = main_first_r;
    ahead[REQ_LIGHT][REQ_F] = light_first_r;
    ahead[REQ_LIGHT][REQ_MAIN] = light_first_r;
    ahead[REQ_F][REQ_LIGHT] = !light_first_r;
    ahead[REQ_MAIN][REQ_LIGHT] = !light_first_r;
  end

  // Pair clashes, leaving out the valids, which come last. A clash is
  // symmetric, so each pair is worked out once.
  logic [REQUESTERS-1:0][REQUESTERS-1:0] clash;

  always_comb begin
    clash = '0;
    for (int first = 0; first < REQUESTERS; first++) begin
      for (int second = first + 1; second < REQUESTERS; second++) begin
        logic same_bank;
        same_bank = (i_req[first].bank == i_req[second].bank);
        clash[first][second] = (same_bank && i_req[first].rp_read && i_req[second].rp_read)
            || (same_bank && i_req[first].tx_read && i_req[second].tx_read)
            || (i_req[first].np2_read && i_req[second].np2_read)
            || (same_bank && i_req[first].rp_write && i_req[second].rp_write
                && (i_req[first].rp_offset == i_req[second].rp_offset))
            || (same_bank && i_req[first].tx_write && i_req[second].tx_write
                && (i_req[first].tx_offset == i_req[second].tx_offset));
        clash[second][first] = clash[first][second];
      end
    end
  end

  // Clashes of the alternate, which never goes with the main request
  logic [REQUESTERS-1:0] alt_clash;

  always_comb begin
    for (int other = 0; other < REQUESTERS; other++) begin
      logic same_bank;
      same_bank = (i_alt_req.bank == i_req[other].bank);
      alt_clash[other] = (other == REQ_MAIN)
          || (same_bank && i_alt_req.rp_read && i_req[other].rp_read)
          || (same_bank && i_alt_req.tx_read && i_req[other].tx_read)
          || (i_alt_req.np2_read && i_req[other].np2_read)
          || (same_bank && i_alt_req.rp_write && i_req[other].rp_write
              && (i_alt_req.rp_offset == i_req[other].rp_offset))
          || (same_bank && i_alt_req.tx_write && i_req[other].tx_write
              && (i_alt_req.tx_offset == i_req[other].tx_offset));
    end
  end

  // Write offsets of the requests, one-hot. A lookup reads bits 0 to
  // SLOTS - 1, a booking bits 1 and up.
  logic [REQUESTERS-1:0][HORIZON-1:0] rp_at;
  logic [REQUESTERS-1:0][HORIZON-1:0] tx_at;

  always_comb begin
    for (int req = 0; req < REQUESTERS; req++) begin
      rp_at[req] = HORIZON'(1) << i_req[req].rp_offset;
      tx_at[req] = HORIZON'(1) << i_req[req].tx_offset;
    end
  end

  // Grants of the last cycle. Their writes join the tables a cycle late, so
  // that a grant drives a few flops instead of every table bit. The offsets
  // are kept decoded, so that the pending table bits are two gates behind
  // flops. The alternate books with the main request's offsets, which are
  // its own (a_alt_writes), so only its bank and its RP due bits are kept
  // beside the main ones. Its RP write may differ from the main request's,
  // because a visit that drops its RP write books none.
  logic [REQUESTERS-1:0] pending_r;
  logic [REQUESTERS-1:0][WAYS-1:0] pending_bank_r;
  logic [REQUESTERS-1:0][SLOTS-1:0] pending_rp_due_r;
  logic [REQUESTERS-1:0][SLOTS-1:0] pending_tx_due_r;
  logic [WAYS-1:0] alt_bank_r;
  logic [SLOTS-1:0] alt_rp_due_r;
  logic alt_booked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      alt_booked_r <= 1'b0;
    end else begin
      pending_r <= o_grant;
      if (o_alt_grant) pending_r[REQ_MAIN] <= 1'b1;
      alt_booked_r <= o_alt_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int req = 0; req < REQUESTERS; req++) begin
      for (int bank = 0; bank < WAYS; bank++) begin
        pending_bank_r[req][bank] <= (i_req[req].bank == WAY_W'(bank));
      end
      pending_rp_due_r[req] <= i_req[req].rp_write ? rp_at[req][HORIZON-1:1] : '0;
      pending_tx_due_r[req] <= i_req[req].tx_write ? tx_at[req][HORIZON-1:1] : '0;
    end
    for (int bank = 0; bank < WAYS; bank++) begin
      alt_bank_r[bank] <= (i_alt_req.bank == WAY_W'(bank));
    end
    alt_rp_due_r <= i_alt_req.rp_write ? rp_at[REQ_MAIN][HORIZON-1:1] : '0;
  end

  // Table bits of the pending writes, as the tables would hold them now: a
  // write booked at offset k a cycle ago is due in k - 1 cycles
  logic [REQUESTERS-1:0][WAYS-1:0] pending_bank;
  logic [REQUESTERS-1:0][SLOTS-1:0] pending_rp_due;
  logic [WAYS-1:0][SLOTS-1:0] rp_pending;
  logic [WAYS-1:0][SLOTS-1:0] tx_pending;

  always_comb begin
    pending_bank = pending_bank_r;
    pending_rp_due = pending_rp_due_r;
    if (alt_booked_r) begin
      pending_bank[REQ_MAIN] = alt_bank_r;
      pending_rp_due[REQ_MAIN] = alt_rp_due_r;
    end
    rp_pending = '0;
    tx_pending = '0;
    for (int req = 0; req < REQUESTERS; req++) begin
      for (int bank = 0; bank < WAYS; bank++) begin
        if (pending_r[req] && pending_bank[req][bank]) begin
          rp_pending[bank] |= pending_rp_due[req];
          tx_pending[bank] |= pending_tx_due_r[req];
        end
      end
    end
  end

  // Promised writes, tables and pending writes together, looked up by offset
  // for every bank and then by bank. The bank, the write flags and the valid
  // of a request arrive late, so they enter after the offset lookup.
  logic [WAYS-1:0][SLOTS-1:0] rp_booked;
  logic [WAYS-1:0][SLOTS-1:0] tx_booked;
  logic [REQUESTERS-1:0][WAYS-1:0] rp_busy;
  logic [REQUESTERS-1:0][WAYS-1:0] tx_busy;
  logic [REQUESTERS-1:0][WAYS-1:0] bank_onehot;
  logic [REQUESTERS-1:0] booked;
  logic [REQUESTERS-1:0] able;

  assign rp_booked = rp_table_r | rp_pending;
  assign tx_booked = tx_table_r | tx_pending;

  always_comb begin
    for (int req = 0; req < REQUESTERS; req++) begin
      booked[req] = 1'b0;
      for (int bank = 0; bank < WAYS; bank++) begin
        rp_busy[req][bank] = |(rp_booked[bank] & rp_at[req][SLOTS-1:0]);
        tx_busy[req][bank] = |(tx_booked[bank] & tx_at[req][SLOTS-1:0]);
        bank_onehot[req][bank] = (i_req[req].bank == WAY_W'(bank));
        booked[req] |= bank_onehot[req][bank]
            && ((i_req[req].rp_write && rp_busy[req][bank])
                || (i_req[req].tx_write && tx_busy[req][bank]));
      end
      able[req] = i_req[req].valid && !booked[req];
    end
  end

  // A requester is refused by an earlier one that is granted and clashes.
  // The earlier one is granted unless the third requester goes ahead of it
  // and refuses it, so two levels cover three requesters.
  always_comb begin
    for (int req = 0; req < REQUESTERS; req++) begin
      logic refused;
      refused = 1'b0;
      for (int earlier = 0; earlier < REQUESTERS; earlier++) begin
        logic earlier_refused;
        earlier_refused = 1'b0;
        for (int first = 0; first < REQUESTERS; first++) begin
          if ((first != req) && (first != earlier)) begin
            earlier_refused |= ahead[first][earlier] && clash[earlier][first] && able[first];
          end
        end
        if (ahead[earlier][req] && clash[req][earlier] && able[earlier] && !earlier_refused) begin
          refused = 1'b1;
        end
      end
      o_grant[req] = able[req] && !refused;
    end
  end

  // Alternate, looked up in the main slot's booking row
  logic alt_booked;

  always_comb begin
    alt_booked = 1'b0;
    for (int bank = 0; bank < WAYS; bank++) begin
      alt_booked |= (i_alt_req.bank == WAY_W'(bank))
          && ((i_alt_req.rp_write && rp_busy[REQ_MAIN][bank])
              || (i_alt_req.tx_write && tx_busy[REQ_MAIN][bank]));
    end
  end

  assign o_alt_grant = i_alt_req.valid && !alt_booked && !(|(o_grant & alt_clash));

  // Booked writes move a cycle closer
  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      rp_table_nxt[bank] = rp_booked[bank] >> 1;
      tx_table_nxt[bank] = tx_booked[bank] >> 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rp_table_r   <= '0;
      tx_table_r   <= '0;
      main_wait_r  <= '0;
      light_wait_r <= '0;
    end else begin
      rp_table_r <= rp_table_nxt;
      tx_table_r <= tx_table_nxt;
      if (o_grant[REQ_MAIN] || !i_req[REQ_MAIN].valid) begin
        main_wait_r <= '0;
      end else if (!main_aged) begin
        main_wait_r <= main_wait_r + 1'b1;
      end
      if (o_grant[REQ_LIGHT] || !i_req[REQ_LIGHT].valid) begin
        light_wait_r <= '0;
      end else if (!light_aged) begin
        light_wait_r <= light_wait_r + 1'b1;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < WAYS; bank++) begin
      o_rp_write_due[bank] = rp_booked[bank][0];
      o_tx_write_due[bank] = tx_booked[bank][0];
    end
  end

`ifndef SYNTHESIS
  // Writes are never booked for the issue cycle itself
  for (genvar req = 0; req < REQUESTERS; req++) begin : g_check
    a_rp_offset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[req].valid && i_req[req].rp_write |-> i_req[req].rp_offset != '0);
    a_tx_offset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[req].valid && i_req[req].tx_write |-> i_req[req].tx_offset != '0);
    a_grant_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant[req] |-> i_req[req].valid);

    // Grants never clash, and a refusal comes from an earlier grant
    logic [REQUESTERS-1:0] granted_clash;
    logic [REQUESTERS-1:0] earlier_clash;

    for (genvar other = 0; other < REQUESTERS; other++) begin : g_other
      assign granted_clash[other] = o_grant[other] && clash[req][other];
      assign earlier_clash[other] = granted_clash[other] && ahead[other][req];
    end

    a_grants_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant[req] |-> !(|granted_clash));

    a_refused_by_earlier :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        able[req] && !o_grant[req] |-> |earlier_clash);
  end

  // The alternate's RP write may differ from the main request's, its offsets
  // and TX write may not
  // The precedence flops agree with the wait counts they stand in for
  a_precedence_flops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> (main_first_r == (main_aged || $past(i_main_take_next)))
      && (light_first_r == ((light_aged || $past(i_light_take_next))
                            && !$past(i_main_take_next))));

  a_alt_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alt_req.valid |-> i_req[REQ_MAIN].valid
      && (i_alt_req.rp_offset == i_req[REQ_MAIN].rp_offset)
      && (i_alt_req.tx_write == i_req[REQ_MAIN].tx_write)
      && (i_alt_req.tx_offset == i_req[REQ_MAIN].tx_offset));

  a_alt_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alt_grant |-> !o_grant[REQ_MAIN] && !(|(o_grant & alt_clash)));
`endif

endmodule
