// Context cache internal types: lines, order keys and the views the lanes share
package gv_cache_pkg;
  import gv_pkg::*;

  // Largest set index over both builds; the small build leaves the top bits zero
  localparam int SET_MAX_W = 10;
  localparam int WAY_W = 2;

  typedef struct packed {
    logic [WAY_W-1:0]     way;
    logic [SET_MAX_W-1:0] set;
  } line_t;

  // Same-cycle rank of the ports: receive < completion < doorbell < sweep < command
  localparam int RANK_W = 3;
  localparam logic [RANK_W-1:0] RANK_RX = 3'd0;
  localparam logic [RANK_W-1:0] RANK_CPL = 3'd1;
  localparam logic [RANK_W-1:0] RANK_DB = 3'd2;
  localparam logic [RANK_W-1:0] RANK_SWEEP = 3'd3;
  localparam logic [RANK_W-1:0] RANK_CMD = 3'd4;

  typedef struct packed {
    seq_t              seq;
    logic [RANK_W-1:0] rank;
  } key_t;

  // Acceptance order of two events, modulo the sequence wrap. First is older
  // when second - first lies in the lower half of the wrap. The top bit of
  // that difference comes from a compare tree over the lower bits, because a
  // subtract would become a ripple chain on the paths of the hazard checks.
  localparam int SEQ_LOW_W = SEQ_W - 1;

  function automatic logic key_older(key_t first, key_t second);
    logic [SEQ_LOW_W-1:0] greater;
    logic [SEQ_LOW_W-1:0] equal;
    logic low_at_least;
    logic same_seq;
    greater = second.seq[SEQ_LOW_W-1:0] & ~first.seq[SEQ_LOW_W-1:0];
    equal = ~(second.seq[SEQ_LOW_W-1:0] ^ first.seq[SEQ_LOW_W-1:0]);
    for (int span = 1; span < SEQ_LOW_W; span = span * 2) begin
      for (int low = 0; low + span < SEQ_LOW_W; low = low + 2 * span) begin
        greater[low] = greater[low+span] || (equal[low+span] && greater[low]);
        equal[low] = equal[low+span] && equal[low];
      end
    end
    low_at_least = greater[0] || equal[0];
    same_seq = equal[0] && (second.seq[SEQ_W-1] == first.seq[SEQ_W-1]);
    if (same_seq) return first.rank < second.rank;
    return second.seq[SEQ_W-1] ^ first.seq[SEQ_W-1] ^ low_at_least;
  endfunction

  function automatic key_t fev_key(fev_kind_e kind, seq_t seq);
    key_t key;
    key.seq  = seq;
    key.rank = ((kind == FEV_CE) || (kind == FEV_CNP)) ? RANK_RX : RANK_CMD;
    return key;
  endfunction

  function automatic key_t tev_key(tev_kind_e kind, seq_t seq);
    key_t key;
    key.seq = seq;
    case (kind)
      TEV_CPL: key.rank = RANK_CPL;
      TEV_DB:  key.rank = RANK_DB;
      default: key.rank = RANK_SWEEP;
    endcase
    return key;
  endfunction

  // NP array word: the lane F copy of the QP validity and the generation that
  // tells whether the line's stale request still applies
  typedef struct packed {
    logic     qp_valid;
    logic     gen;
    np_line_t line;
  } np_entry_t;

  // Stale request of a line, written by sweeper visits only
  typedef struct packed {
    logic gen;
    logic stale;
    logic kill;
  } np_request_t;

  localparam int NP_REQUEST_W = $bits(np_request_t);
  localparam int NP_ENTRY_W = $bits(np_entry_t);

  // Parked event record, wide enough for either lane's event
  localparam int PARK_W = ($bits(tev_t) > $bits(fev_t)) ? $bits(tev_t) : $bits(fev_t);

  typedef struct packed {
    logic              lane;
    logic              resident;
    logic              sweep;
    qpn_t              qpn;
    key_t              key;
    logic [PARK_W-1:0] ev;
  } park_t;

  // Event not yet issued, for cross-slot order checks
  typedef struct packed {
    logic valid;
    qpn_t qpn;
    key_t key;
  } order_view_t;

  // Operation past its lookup that still holds its line. A soft RP write
  // leaves every later cut with the same result, so a cut need not wait for it.
  typedef struct packed {
    logic  valid;
    line_t line;
    logic  rp_pending;
    logic  tx_pending;
    logic  rp_soft;
  } line_view_t;

  // Queued cut or command, older than some lane T events and younger than others
  typedef struct packed {
    logic  valid;
    line_t line;
    key_t  key;
  } cut_view_t;

  // NP array write or side entry, as seen by readers that forward
  typedef struct packed {
    logic      valid;
    line_t     line;
    np_entry_t entry;
  } np_write_t;

  // Newest NP word for a line read a cycle ago: a pending fill entry is
  // younger than anything in the array, the write of the read cycle comes next
  function automatic np_entry_t np_forward(np_entry_t raw, line_t line, np_write_t last_write,
                                           np_write_t fill_entry);
    np_entry_t result;
    result = raw;
    if (last_write.valid && (last_write.line == line)) result = last_write.entry;
    if (fill_entry.valid && (fill_entry.line == line)) result = fill_entry.entry;
    return result;
  endfunction

  // The view every reader works with. Its gen no longer matches the request,
  // so writing the view back retires the request.
  function automatic np_entry_t np_apply(np_entry_t word, np_request_t request);
    np_entry_t view;
    logic applies;
    applies = (request.gen == word.gen);
    view = word;
    view.line.np.np_stale = word.line.np.np_stale || (applies && request.stale);
    view.line.hold.cut_live = word.line.hold.cut_live && !(applies && request.kill);
    view.gen = !request.gen;
    return view;
  endfunction

  function automatic np_entry_t np_view(np_entry_t raw, line_t line, np_write_t last_write,
                                        np_write_t fill_entry, np_request_t request);
    return np_apply(np_forward(raw, line, last_write, fill_entry), request);
  endfunction

  // Request of a visit's posted view, whose gen is the inverse of the word's
  function automatic np_request_t np_request_of(np_entry_t posted);
    np_request_t request;
    request.gen   = !posted.gen;
    request.stale = posted.line.np.np_stale;
    request.kill  = !posted.line.hold.cut_live;
    return request;
  endfunction

  // Bank port requests of one issuing slot; writes come a fixed number of
  // cycles after the issue
  localparam int OFFSET_W = 5;

  typedef struct packed {
    logic                valid;
    logic [WAY_W-1:0]    bank;
    logic                rp_read;
    logic                tx_read;
    logic                np2_read;
    logic                rp_write;
    logic [OFFSET_W-1:0] rp_offset;
    logic                tx_write;
    logic [OFFSET_W-1:0] tx_offset;
  } bank_req_t;

  // Write pending on a line; the TX part only counts when the reader needs TX
  function automatic logic pending_on(line_view_t view, line_t line, logic with_tx);
    return view.valid && (view.line == line) && (view.rp_pending || (with_tx && view.tx_pending));
  endfunction

  // Cut (not a command) of the line in a cut path view
  function automatic logic cut_of(line_view_t view, line_t line);
    return view.valid && (view.line == line) && !view.tx_pending;
  endfunction

  function automatic line_view_t line_view(logic valid, line_t line, logic rp_pending,
                                           logic tx_pending, logic rp_soft = 1'b0);
    line_view_t view;
    view.valid = valid;
    view.line = line;
    view.rp_pending = rp_pending;
    view.tx_pending = tx_pending;
    view.rp_soft = rp_soft;
    return view;
  endfunction

endpackage
