-- Dispatch stage, lane F and lane T of the context cache, one rule firing per clock cycle.
-- Every input reaches dispatch DISPATCH_DELAY cycles after its acceptance and never waits
-- there. Dispatch sends a hit to lane F's NP path or a lane T input queue and a miss to its
-- QPN's list in the ordering queue, whose replays come back through dispatch in the slot of
-- their own port. Array contents are version counters per QPN, and the RP word is split into
-- its rate part (RPR) and its byte count (RPB), because a soft completion changes only the
-- second. The run is cut to three events over two QPNs, one eviction and one main slot stall.
-- Commands share the receive slot, the issue windows and the cut queue issue in order, both
-- QPNs share one RP bank, and misses only route events, because fills, victims and the data
-- they move are in gv_cache.m. A sweeper visit changes no value, so it only writes back what it
-- read, and its NP work is left out.

const
  QP_COUNT : 2;
  EVENT_LIMIT : 3;
  STALL_LIMIT : 1;
  MISS_LIMIT : 1;

  DISPATCH_DELAY : 2;
  CUT_QUEUE_DEPTH : 2;
  MAIN_QUEUE_DEPTH : 2;
  LIGHT_QUEUE_DEPTH : 2;
  ORDER_DEPTH : 4;

  -- Write distances in cycles after issue. As in the RTL (8 against 10), a cut issued one
  -- cycle after a main slot operation writes RP before it, and one issued two cycles after
  -- meets its write.
  CUT_DIST : 2;
  RP_DIST : 4;
  TX_DIST : 5;
  DB_DIST : 1;

  BANK_WAIT_LIMIT : 2;

  -- The receive port takes a CE whatever room the cut queue has
  READY_BY_KIND : true;

  -- Lane T waits for older lane F ops of its QPN on a shared array: 0 never,
  -- 1 while they sit in the cut queue, 2 also while they are in the NP stages
  T_WAITS_FOR_F : 2;

  -- Issue checks the write cycle of every array against writes already in flight
  RESERVE_WRITES : true;

  -- The NP stage forwards the write in flight in the next stage
  FORWARD_NP : true;

  -- A cut may issue a cycle before a main slot RP write to its QPN and takes that word
  FORWARD_RP : true;

  -- A cut may issue behind a cut of its QPN while that cut's write is pending and take its
  -- result, in that cut's write stage or, with CHAIN_NEAR, one stage behind it. The RTL allows
  -- the second only for one firing or less between their stamps, and the model, which has no
  -- stamps, allows it for every pair.
  CHAIN_CUTS : true;
  CHAIN_NEAR : true;

  -- A lane T operation other than a command may issue in the write stage of a cut of its
  -- line and take that cut's result
  TAKE_CUT_RESULT : true;

  -- Cuts pass sweeper visits and soft completions of their QPN, and the passed operation drops
  -- its RP write when the cut writes first
  PASS_VISITS : true;
  PASS_SOFT : true;

  -- A visit drops its RP write for a cut in its write stage as well. Set false to see the
  -- visit write over that cut.
  VISIT_SEES_WRITE_STAGE : true;

  -- A visit leaves the RP word alone when that word is stamped after the visit, which a
  -- younger cut that passed it has written. Set false to see the visit catch up from a word
  -- stamped after it, an age that wraps.
  VISIT_SKIPS_NEWER : true;

  -- A visit may issue while an older lane F event of its QPN is in the decide stage, whose
  -- NP write is forwarded to it. A cut pushed in that cycle is then neither queued nor in the
  -- cut pipe at the visit's issue, but three events cannot hold it back long enough to read
  -- the visit's word, so the run passes either way.
  VISIT_BESIDE_DECIDE : false;

  -- A list stays open while a replay of its QPN is still on the way to dispatch. Set false
  -- to see a younger event hit and overtake that replay.
  LIST_HOLDS_REPLAYS : true;

type
  qp_t : 0..QP_COUNT - 1;
  seq_t : 0..EVENT_LIMIT - 1;
  ver_t : 0..EVENT_LIMIT;
  -- Stamp a word is caught up to: 0 from reset, else the writer's sequence number plus one
  ref_t : 0..EVENT_LIMIT;
  array_t : enum { NP, RPR, RPB, TX };
  -- K_CPL applies no byte firing (soft), K_CPF applies one
  kind_t : enum { K_CE, K_CUT, K_CMD, K_CPL, K_CPF, K_DB, K_VIS };
  f_in_t : enum { F_NONE, F_CE, F_CNP_CUT, F_CMD };
  m_in_t : enum { M_NONE, M_CPL, M_CPF, M_VIS };

  -- Dispatch slots: receive and commands, completions and visits, doorbells
  slot_t : enum { S_F, S_M, S_L };
  place_t : enum { P_CUT, P_MAIN, P_LIGHT, P_ORDER };

  op_t : record
    valid : boolean;
    q : qp_t;
    kind : kind_t;
    seq : seq_t;
    expect : array [array_t] of ver_t;
  end;

  -- Operation in flight. read holds the versions seen at issue (for a cut's RPB, the version
  -- its reset must land on), zero whether that word's byte count was zero, soft whether a
  -- completion was known soft at issue, and drop whether its RP write is dropped.
  flight_t : record
    valid : boolean;
    q : qp_t;
    kind : kind_t;
    seq : seq_t;
    read : array [array_t] of ver_t;
    zero : boolean;
    soft : boolean;
    drop : boolean;
  end;

  carried_t : record
    op : op_t;
    replay : boolean;
  end;

  stage_t : array [slot_t] of carried_t;

  cut_queue_t : record
    count : 0..CUT_QUEUE_DEPTH;
    entry : array [0..CUT_QUEUE_DEPTH - 1] of op_t;
  end;

  main_queue_t : record
    count : 0..MAIN_QUEUE_DEPTH;
    entry : array [0..MAIN_QUEUE_DEPTH - 1] of op_t;
  end;

  light_queue_t : record
    count : 0..LIGHT_QUEUE_DEPTH;
    entry : array [0..LIGHT_QUEUE_DEPTH - 1] of op_t;
  end;

  list_t : record
    count : 0..ORDER_DEPTH;
    entry : array [0..ORDER_DEPTH - 1] of op_t;
  end;

var
  ctx : array [array_t] of array [qp_t] of ver_t;
  zero_word : array [qp_t] of boolean;
  ref_word : array [qp_t] of ref_t;

  -- Dropped writes waiting for the cut that covers them: byte count writes of soft completions
  -- (with the youngest one's sequence number) and visits
  absorbed : array [qp_t] of 0..EVENT_LIMIT;
  absorbed_seq : array [qp_t] of seq_t;
  visit_dropped : array [qp_t] of boolean;

  -- Inputs to dispatch and the credits of their places
  dispatch_pipe : array [1..DISPATCH_DELAY] of stage_t;
  used : array [place_t] of 0..EVENT_LIMIT;
  main_may_stall : boolean;

  -- Lines and the ordering queue
  resident : array [qp_t] of boolean;
  fetching : array [qp_t] of boolean;
  order_list : array [qp_t] of list_t;
  misses_left : 0..MISS_LIMIT;

  -- Lane F
  np_read : op_t;
  np_write : op_t;
  np_write_ver : ver_t;
  cut_queue : cut_queue_t;
  cut_pipe : array [1..CUT_DIST] of flight_t;

  -- Lane T
  main_queue : main_queue_t;
  light_queue : light_queue_t;
  main_pipe : array [1..TX_DIST] of flight_t;
  light_pipe : array [1..DB_DIST] of flight_t;
  main_wait : 0..BANK_WAIT_LIMIT;
  stalls_left : 0..STALL_LIMIT;

  -- Reference counts: writes per array and QPN by accepted events
  write_count : array [array_t] of array [qp_t] of ver_t;
  next_seq : 0..EVENT_LIMIT;

-- Event shapes

-- Arrays whose value an event changes
function writes(kind : kind_t; a : array_t) : boolean;
begin
  switch a
  case NP:
    return kind = K_CE | kind = K_CUT | kind = K_CMD;
  case RPR:
    return kind = K_CUT | kind = K_CMD | kind = K_CPF;
  case RPB:
    return kind = K_CUT | kind = K_CMD | kind = K_CPL | kind = K_CPF;
  case TX:
    return kind = K_CMD | kind = K_CPL | kind = K_CPF | kind = K_DB;
  end;
  return false;
end;

-- Arrays whose every older write an event must see. A cut's result does not depend on the
-- byte count, and a visit sees whatever it reads.
function reads(kind : kind_t; a : array_t) : boolean;
begin
  switch a
  case NP:
    return kind = K_CE | kind = K_CUT | kind = K_CMD;
  case RPR:
    return kind = K_CUT | kind = K_CMD | kind = K_CPL | kind = K_CPF | kind = K_DB;
  case RPB:
    return kind = K_CMD | kind = K_CPL | kind = K_CPF;
  case TX:
    return kind = K_CMD | kind = K_CPL | kind = K_CPF | kind = K_DB;
  end;
  return false;
end;

-- Banks an operation writes in the lanes (RPR and RPB are one RP word)
function bank_writes(kind : kind_t; a : array_t) : boolean;
begin
  switch a
  case NP:
    return false;
  case RPR, RPB:
    return kind = K_CUT | kind = K_CMD | kind = K_CPL | kind = K_CPF | kind = K_VIS;
  case TX:
    return kind = K_CMD | kind = K_CPL | kind = K_CPF | kind = K_DB | kind = K_VIS;
  end;
  return false;
end;

function bank_reads(kind : kind_t; a : array_t) : boolean;
begin
  switch a
  case NP:
    return false;
  case RPR:
    return kind = K_CUT | kind = K_CMD | kind = K_CPL | kind = K_CPF | kind = K_DB
         | kind = K_VIS;
  case RPB:
    return kind = K_CMD | kind = K_CPL | kind = K_CPF | kind = K_VIS;
  case TX:
    return kind = K_CMD | kind = K_CPL | kind = K_CPF | kind = K_DB | kind = K_VIS;
  end;
  return false;
end;

function is_rp(a : array_t) : boolean;
begin
  return a = RPR | a = RPB;
end;

function uses_cut_queue(kind : kind_t) : boolean;
begin
  return kind = K_CUT | kind = K_CMD;
end;

function distance(kind : kind_t; a : array_t) : 0..TX_DIST;
begin
  if uses_cut_queue(kind) then
    return CUT_DIST;
  end;
  if kind = K_DB then
    return DB_DIST;
  end;
  if is_rp(a) then
    return RP_DIST;
  end;
  return TX_DIST;
end;

-- Lane T operations that take a cut's result in its write stage
function takes(kind : kind_t) : boolean;
begin
  return TAKE_CUT_RESULT & (kind = K_CPL | kind = K_CPF | kind = K_DB);
end;

-- Scoreboard

-- Main slot RP write at stage i that a cut reads under: a visit's, or a soft completion's
-- once the cut can know it is soft
function passes_under(f : flight_t; i : 1..TX_DIST) : boolean;
begin
  return (PASS_VISITS & f.kind = K_VIS)
       | (PASS_SOFT & f.kind = K_CPL & (i >= 2 | f.soft));
end;

-- Main slot RP write at stage i that a cut takes from the write port instead of the array
function forwards_to_cut(f : flight_t; i : 1..TX_DIST) : boolean;
begin
  return FORWARD_RP & i = RP_DIST - 1 & !f.drop & !passes_under(f, i);
end;

function cut_pipe_pending(reader : kind_t; a : array_t; q : qp_t) : boolean;
begin
  return exists i : 1..CUT_DIST do
           cut_pipe[i].valid & cut_pipe[i].q = q & bank_writes(cut_pipe[i].kind, a)
           & !(PASS_VISITS & reader = K_VIS & cut_pipe[i].kind = K_CUT)
           & !(takes(reader) & i = CUT_DIST & cut_pipe[i].kind = K_CUT)
         endexists;
end;

function main_pipe_pending(reader : kind_t; a : array_t; q : qp_t) : boolean;
begin
  return exists i : 1..TX_DIST do
           main_pipe[i].valid & main_pipe[i].q = q & bank_writes(main_pipe[i].kind, a)
           & i <= distance(main_pipe[i].kind, a)
           & !(is_rp(a) & main_pipe[i].drop)
           & !(reader = K_CUT & is_rp(a)
               & (passes_under(main_pipe[i], i) | forwards_to_cut(main_pipe[i], i)))
         endexists;
end;

function light_pipe_pending(a : array_t; q : qp_t) : boolean;
begin
  return exists i : 1..DB_DIST do
           light_pipe[i].valid & light_pipe[i].q = q & bank_writes(light_pipe[i].kind, a)
         endexists;
end;

-- A visit that drops its RP write at issue reads only TX
function line_pending(kind : kind_t; q : qp_t; with_rp : boolean) : boolean;
begin
  return exists a : array_t do
           a != NP & bank_reads(kind, a) & (with_rp | a = TX)
           & (cut_pipe_pending(kind, a, q) | main_pipe_pending(kind, a, q)
              | light_pipe_pending(a, q))
         endexists;
end;

-- The writes a chained cut still waits for: those of lane T
function lane_t_pending(kind : kind_t; q : qp_t) : boolean;
begin
  return exists a : array_t do
           a != NP & bank_reads(kind, a)
           & (main_pipe_pending(kind, a, q) | light_pipe_pending(a, q))
         endexists;
end;

-- The stage of the cut that a cut chains on, 0 if none: the youngest flight of its QPN in the
-- cut pipe, when that is a cut in its write stage or one stage ahead
function chain_stage(op : op_t) : 0..CUT_DIST;
var found : 0..CUT_DIST;
begin
  found := 0;
  if CHAIN_CUTS & op.kind = K_CUT then
    for i := CUT_DIST to 1 by -1 do
      if cut_pipe[i].valid & cut_pipe[i].q = op.q then
        if cut_pipe[i].kind = K_CUT & (i = CUT_DIST | CHAIN_NEAR) then
          found := i;
        else
          found := 0;
        end;
      end;
    end;
  end;
  return found;
end;

function chained(op : op_t) : boolean;
begin
  return chain_stage(op) != 0;
end;

-- Write reservation: a new op writing bank a in d cycles must not meet a booked write. A
-- dropped write stays booked, except a visit's dropped at issue, which never booked it.
function write_slot_taken(a : array_t; d : 0..TX_DIST) : boolean;
begin
  return (exists i : 1..CUT_DIST do
            cut_pipe[i].valid & bank_writes(cut_pipe[i].kind, a) & CUT_DIST - i = d
          endexists)
       | (exists i : 1..TX_DIST do
            main_pipe[i].valid & bank_writes(main_pipe[i].kind, a)
            & i <= distance(main_pipe[i].kind, a)
            & !(is_rp(a) & isundefined(main_pipe[i].read[RPR]))
            & distance(main_pipe[i].kind, a) - i = d
          endexists)
       | (exists i : 1..DB_DIST do
            light_pipe[i].valid & bank_writes(light_pipe[i].kind, a) & DB_DIST - i = d
          endexists);
end;

function writes_free(kind : kind_t; with_rp : boolean) : boolean;
begin
  if !RESERVE_WRITES then
    return true;
  end;
  return forall a : array_t do
           (a != NP & a != RPB & bank_writes(kind, a) & (with_rp | a = TX))
           -> !write_slot_taken(a, distance(kind, a))
         endforall;
end;

-- Ordering between lanes

function np_stage_blocks(n : op_t; op : op_t) : boolean;
begin
  return n.valid & n.q = op.q & n.seq < op.seq
       & (n.kind = K_CMD
          | exists a : array_t do a != NP & writes(n.kind, a) & reads(op.kind, a) endexists);
end;

function older_lane_f(op : op_t) : boolean;
begin
  if T_WAITS_FOR_F = 0 then
    return false;
  end;
  if exists i : 0..CUT_QUEUE_DEPTH - 1 do
       i < cut_queue.count & cut_queue.entry[i].q = op.q
       & cut_queue.entry[i].seq < op.seq
       & (exists a : array_t do
            a != NP & writes(cut_queue.entry[i].kind, a) & reads(op.kind, a)
          endexists)
     endexists then
    return true;
  end;
  if T_WAITS_FOR_F = 1 then
    return false;
  end;
  return np_stage_blocks(np_read, op) | np_stage_blocks(np_write, op);
end;

-- A visit that passes cuts still waits for older commands, and for older lane F events of
-- its QPN in the NP stages
function older_for_visit(op : op_t) : boolean;
begin
  if !PASS_VISITS then
    return (exists i : 0..CUT_QUEUE_DEPTH - 1 do
              i < cut_queue.count & cut_queue.entry[i].q = op.q
              & cut_queue.entry[i].seq < op.seq
            endexists)
         | (np_read.valid & np_read.q = op.q & np_read.seq < op.seq)
         | (np_write.valid & np_write.q = op.q & np_write.seq < op.seq);
  end;
  return (exists i : 0..CUT_QUEUE_DEPTH - 1 do
            i < cut_queue.count & cut_queue.entry[i].q = op.q
            & cut_queue.entry[i].seq < op.seq & cut_queue.entry[i].kind = K_CMD
          endexists)
       | (np_read.valid & np_read.q = op.q & np_read.seq < op.seq)
       | (np_write.valid & np_write.q = op.q & np_write.seq < op.seq
          & (!VISIT_BESIDE_DECIDE | np_write.kind = K_CMD));
end;

-- A visit drops its RP write at issue while a cut of its line is queued or in the cut pipe
function visit_drops(q : qp_t) : boolean;
begin
  return PASS_VISITS
       & ((exists i : 0..CUT_QUEUE_DEPTH - 1 do
             i < cut_queue.count & cut_queue.entry[i].q = q & cut_queue.entry[i].kind = K_CUT
           endexists)
          | (exists i : 1..CUT_DIST do
               cut_pipe[i].valid & cut_pipe[i].q = q & cut_pipe[i].kind = K_CUT
               & (VISIT_SEES_WRITE_STAGE | i < CUT_DIST)
             endexists));
end;

-- Replays enter the lane T queues behind younger events of other QPNs, so a cut waits for
-- older lane T events of its own QPN only. Cuts do not wait for visits.
function older_lane_t(op : op_t) : boolean;
begin
  return (exists i : 0..MAIN_QUEUE_DEPTH - 1 do
            i < main_queue.count & main_queue.entry[i].q = op.q
            & main_queue.entry[i].seq < op.seq
            & !(PASS_VISITS & op.kind = K_CUT & main_queue.entry[i].kind = K_VIS)
          endexists)
       | (exists i : 0..LIGHT_QUEUE_DEPTH - 1 do
            i < light_queue.count & light_queue.entry[i].q = op.q
            & light_queue.entry[i].seq < op.seq
          endexists);
end;

function older_in_light(op : op_t) : boolean;
begin
  return exists i : 0..LIGHT_QUEUE_DEPTH - 1 do
           i < light_queue.count & light_queue.entry[i].q = op.q
           & light_queue.entry[i].seq < op.seq
         endexists;
end;

function older_in_main(op : op_t) : boolean;
begin
  return exists i : 0..MAIN_QUEUE_DEPTH - 1 do
           i < main_queue.count & main_queue.entry[i].q = op.q
           & main_queue.entry[i].seq < op.seq
         endexists;
end;

-- Issue requests before bank arbitration

function cut_wants() : boolean;
begin
  if cut_queue.count = 0 then
    return false;
  end;
  return !older_lane_t(cut_queue.entry[0])
       & (chained(cut_queue.entry[0])
          -> !lane_t_pending(cut_queue.entry[0].kind, cut_queue.entry[0].q))
       & (!chained(cut_queue.entry[0])
          -> !line_pending(cut_queue.entry[0].kind, cut_queue.entry[0].q, true))
       & writes_free(cut_queue.entry[0].kind, true);
end;

function main_reads_rp() : boolean;
begin
  return main_queue.entry[0].kind != K_VIS | !visit_drops(main_queue.entry[0].q);
end;

function main_wants(stall : boolean) : boolean;
var
  with_rp : boolean;
begin
  if main_queue.count = 0 | stall then
    return false;
  end;
  with_rp := main_reads_rp();
  if main_queue.entry[0].kind = K_VIS then
    return !line_pending(K_VIS, main_queue.entry[0].q, with_rp)
         & !older_in_light(main_queue.entry[0])
         & !older_for_visit(main_queue.entry[0])
         & writes_free(K_VIS, with_rp);
  end;
  return !line_pending(main_queue.entry[0].kind, main_queue.entry[0].q, true)
       & !older_in_light(main_queue.entry[0])
       & !older_lane_f(main_queue.entry[0])
       & writes_free(main_queue.entry[0].kind, true);
end;

function light_wants() : boolean;
begin
  if light_queue.count = 0 then
    return false;
  end;
  return !line_pending(K_DB, light_queue.entry[0].q, true)
       & !older_in_main(light_queue.entry[0])
       & !older_lane_f(light_queue.entry[0])
       & writes_free(K_DB, true);
end;

-- Dispatch places and credits

function slot_of(kind : kind_t) : slot_t;
begin
  if kind = K_CPL | kind = K_CPF | kind = K_VIS then
    return S_M;
  end;
  if kind = K_DB then
    return S_L;
  end;
  return S_F;
end;

-- Cut queue entries held by cuts and commands between acceptance and the queue
function cut_used() : 0..EVENT_LIMIT;
var
  n : 0..EVENT_LIMIT;
begin
  n := cut_queue.count;
  if np_read.valid & uses_cut_queue(np_read.kind) then
    n := n + 1;
  end;
  if np_write.valid & uses_cut_queue(np_write.kind) then
    n := n + 1;
  end;
  for i : 1..DISPATCH_DELAY do
    if dispatch_pipe[i][S_F].op.valid & uses_cut_queue(dispatch_pipe[i][S_F].op.kind) then
      n := n + 1;
    end;
  end;
  return n;
end;

function main_used() : 0..EVENT_LIMIT;
var
  n : 0..EVENT_LIMIT;
begin
  n := main_queue.count;
  for i : 1..DISPATCH_DELAY do
    if dispatch_pipe[i][S_M].op.valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function light_used() : 0..EVENT_LIMIT;
var
  n : 0..EVENT_LIMIT;
begin
  n := light_queue.count;
  for i : 1..DISPATCH_DELAY do
    if dispatch_pipe[i][S_L].op.valid then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Every new event on its way to dispatch may miss, so it holds an ordering queue entry
function order_used() : 0..EVENT_LIMIT;
var
  n : 0..EVENT_LIMIT;
begin
  n := 0;
  for q : qp_t do
    n := n + order_list[q].count;
  end;
  for i : 1..DISPATCH_DELAY do
    for s : slot_t do
      if dispatch_pipe[i][s].op.valid & !dispatch_pipe[i][s].replay then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function replay_on_the_way(q : qp_t) : boolean;
begin
  return exists i : 1..DISPATCH_DELAY do
           exists s : slot_t do
             dispatch_pipe[i][s].op.valid & dispatch_pipe[i][s].replay
             & dispatch_pipe[i][s].op.q = q
           endexists
         endexists;
end;

-- Dispatch routes every event of the QPN to its list
function list_open(q : qp_t) : boolean;
begin
  return !resident[q] | fetching[q] | order_list[q].count > 0
       | (LIST_HOLDS_REPLAYS & replay_on_the_way(q));
end;

-- The credit counters, registered at the end of every cycle
procedure count_credits();
begin
  used[P_CUT] := cut_used();
  used[P_MAIN] := main_used();
  used[P_LIGHT] := light_used();
  used[P_ORDER] := order_used();
  main_may_stall := main_wants(false);
end;

function room_for(kind : kind_t) : boolean;
begin
  switch slot_of(kind)
  case S_F:
    return !uses_cut_queue(kind) | used[P_CUT] < CUT_QUEUE_DEPTH;
  case S_M:
    return used[P_MAIN] < MAIN_QUEUE_DEPTH;
  case S_L:
    return used[P_LIGHT] < LIGHT_QUEUE_DEPTH;
  end;
  return false;
end;

function replay_ready(q : qp_t) : boolean;
begin
  return order_list[q].count > 0 & resident[q] & !fetching[q]
       & room_for(order_list[q].entry[0].kind);
end;

-- Port readies, all from the state at the start of the cycle. A replay closes the port of
-- its own slot, and the ordering queue's credits go to the ports in rank order, each one
-- counting an event from every open port ranked above it.
function f_open(closed : boolean) : boolean;
begin
  return !closed & used[P_ORDER] < ORDER_DEPTH;
end;

function f_ready(f_in : f_in_t; closed : boolean) : boolean;
begin
  if !f_open(closed) then
    return false;
  end;
  if READY_BY_KIND & f_in = F_CE then
    return true;
  end;
  return used[P_CUT] < CUT_QUEUE_DEPTH;
end;

function m_ready(closed : boolean; f_closed : boolean) : boolean;
begin
  return !closed & used[P_MAIN] < MAIN_QUEUE_DEPTH
       & used[P_ORDER] + (f_open(f_closed) ? 1 : 0) < ORDER_DEPTH;
end;

function l_ready(closed : boolean; m_closed : boolean; f_closed : boolean) : boolean;
begin
  return !closed & used[P_LIGHT] < LIGHT_QUEUE_DEPTH
       & used[P_ORDER] + (f_open(f_closed) ? 1 : 0)
         + (m_ready(m_closed, f_closed) ? 1 : 0) < ORDER_DEPTH;
end;

function no_miss_open() : boolean;
begin
  return forall q : qp_t do !list_open(q) endforall;
end;

function lanes_hold(q : qp_t) : boolean;
begin
  return (np_read.valid & np_read.q = q) | (np_write.valid & np_write.q = q)
       | (exists i : 0..CUT_QUEUE_DEPTH - 1 do
            i < cut_queue.count & cut_queue.entry[i].q = q
          endexists)
       | (exists i : 0..MAIN_QUEUE_DEPTH - 1 do
            i < main_queue.count & main_queue.entry[i].q = q
          endexists)
       | (exists i : 0..LIGHT_QUEUE_DEPTH - 1 do
            i < light_queue.count & light_queue.entry[i].q = q
          endexists)
       | (exists i : 1..CUT_DIST do cut_pipe[i].valid & cut_pipe[i].q = q endexists)
       | (exists i : 1..TX_DIST do main_pipe[i].valid & main_pipe[i].q = q endexists)
       | (exists i : 1..DB_DIST do light_pipe[i].valid & light_pipe[i].q = q endexists);
end;

function quiescent() : boolean;
begin
  return next_seq = EVENT_LIMIT & !np_read.valid & !np_write.valid
       & cut_queue.count = 0 & main_queue.count = 0 & light_queue.count = 0
       & (forall i : 1..CUT_DIST do !cut_pipe[i].valid endforall)
       & (forall i : 1..TX_DIST do !main_pipe[i].valid endforall)
       & (forall i : 1..DB_DIST do !light_pipe[i].valid endforall)
       & (forall i : 1..DISPATCH_DELAY do
            forall s : slot_t do !dispatch_pipe[i][s].op.valid endforall
          endforall)
       & (forall q : qp_t do order_list[q].count = 0 & !fetching[q] endforall);
end;

-- A cut of the QPN that has yet to write, younger than seq when young is set
function cut_to_land(q : qp_t; young : boolean; seq : seq_t) : boolean;
begin
  return (exists i : 0..CUT_QUEUE_DEPTH - 1 do
            i < cut_queue.count & cut_queue.entry[i].q = q & cut_queue.entry[i].kind = K_CUT
            & (young -> cut_queue.entry[i].seq > seq)
          endexists)
       | (exists i : 1..CUT_DIST do
            cut_pipe[i].valid & cut_pipe[i].q = q & cut_pipe[i].kind = K_CUT
            & (young -> cut_pipe[i].seq > seq)
          endexists);
end;

-- Helpers

procedure clear_op(var op : op_t);
begin
  op.valid := false;
  undefine op.q;
  undefine op.kind;
  undefine op.seq;
  undefine op.expect;
end;

procedure clear_flight(var f : flight_t);
begin
  f.valid := false;
  undefine f.q;
  undefine f.kind;
  undefine f.seq;
  undefine f.read;
  undefine f.zero;
  undefine f.soft;
  undefine f.drop;
end;

procedure clear_stage(var st : stage_t);
begin
  for s : slot_t do
    clear_op(st[s].op);
    st[s].replay := false;
  end;
end;

procedure stamp(var op : op_t; q : qp_t; kind : kind_t);
begin
  op.valid := true;
  op.q := q;
  op.kind := kind;
  op.seq := next_seq;
  next_seq := next_seq + 1;
  for a : array_t do
    if reads(kind, a) | writes(kind, a) then
      op.expect[a] := write_count[a][q];
    else
      undefine op.expect[a];
    end;
  end;
  for a : array_t do
    if writes(kind, a) then
      write_count[a][q] := write_count[a][q] + 1;
    end;
  end;
end;

-- Read at issue; the version seen must hold every older write, and the word must not be
-- caught up past the reader's own stamp
procedure issue(var f : flight_t; op : op_t; with_rp : boolean);
var
  q : qp_t;
  ref : ref_t;
  zero : boolean;
  s : 0..CUT_DIST;
begin
  q := op.q;
  f.valid := true;
  f.q := q;
  f.kind := op.kind;
  f.seq := op.seq;
  undefine f.soft;
  f.drop := bank_writes(op.kind, RPR) & !with_rp;
  for a : array_t do
    if a != NP & bank_reads(op.kind, a) & (with_rp | a = TX) then
      f.read[a] := ctx[a][q];
    else
      undefine f.read[a];
    end;
  end;
  ref := ref_word[q];
  zero := zero_word[q];

  -- Result of a cut in its write stage
  if takes(op.kind) & cut_pipe[CUT_DIST].valid & cut_pipe[CUT_DIST].q = q
     & cut_pipe[CUT_DIST].kind = K_CUT then
    f.read[RPR] := cut_pipe[CUT_DIST].read[RPR] + 1;
    if bank_reads(op.kind, RPB) then
      f.read[RPB] := cut_pipe[CUT_DIST].read[RPB] + 1;
    end;
    ref := cut_pipe[CUT_DIST].seq + 1;
    zero := true;
  end;

  -- Main slot word from its write port
  if op.kind = K_CUT & main_pipe[RP_DIST - 1].valid & main_pipe[RP_DIST - 1].q = q
     & bank_writes(main_pipe[RP_DIST - 1].kind, RPR)
     & forwards_to_cut(main_pipe[RP_DIST - 1], RP_DIST - 1) then
    f.read[RPR] := main_pipe[RP_DIST - 1].read[RPR]
                   + (writes(main_pipe[RP_DIST - 1].kind, RPR) ? 1 : 0);
    ref := main_pipe[RP_DIST - 1].seq + 1;
  end;

  -- Chain link
  if chained(op) then
    s := chain_stage(op);
    f.read[RPR] := cut_pipe[s].read[RPR] + 1;
    ref := cut_pipe[s].seq + 1;
  end;

  for a : array_t do
    if a != NP & reads(op.kind, a) then
      assert f.read[a] = op.expect[a] "issue read misses an older write";
    end;
  end;
  if VISIT_SKIPS_NEWER & op.kind = K_VIS & with_rp & ref > op.seq + 1 then
    f.drop := true;
  elsif with_rp & op.kind != K_DB then
    assert ref <= op.seq + 1 "catch-up from a word stamped after the reader";
  end;

  if op.kind = K_CUT then
    f.read[RPB] := op.expect[RPB];
  end;
  if op.kind = K_VIS & with_rp then
    f.zero := zero;
  else
    undefine f.zero;
  end;
  if op.kind = K_CPL then
    f.soft := PASS_SOFT & zero;
  end;
end;

procedure land(a : array_t; q : qp_t; read : ver_t; change : boolean);
begin
  assert ctx[a][q] = read "write lands over a write its read did not see";
  if change then
    ctx[a][q] := read + 1;
  end;
end;

-- RP word write: the rate part and the byte count
procedure land_rp(f : flight_t);
var
  q : qp_t;
begin
  q := f.q;
  land(RPR, q, f.read[RPR], writes(f.kind, RPR));
  if f.kind = K_CUT then
    assert ctx[RPB][q] + absorbed[q] = f.read[RPB] "byte count reset lands out of order";
    if absorbed[q] > 0 then
      assert absorbed_seq[q] < f.seq "dropped write covered by an older cut";
    end;
    ctx[RPB][q] := f.read[RPB] + 1;
    absorbed[q] := 0;
    undefine absorbed_seq[q];
    visit_dropped[q] := false;
    zero_word[q] := true;
  else
    land(RPB, q, f.read[RPB], writes(f.kind, RPB));
    if f.kind = K_VIS then
      zero_word[q] := f.zero;
    else
      zero_word[q] := false;
    end;
  end;
  ref_word[q] := f.seq + 1;
end;

procedure shift_cut(f : flight_t);
begin
  for i := CUT_DIST to 2 by -1 do
    cut_pipe[i] := cut_pipe[i - 1];
  end;
  cut_pipe[1] := f;
end;

-- Past its RP write a main slot flight keeps only what its TX write needs
procedure shift_main(f : flight_t);
begin
  for i := TX_DIST to 2 by -1 do
    main_pipe[i] := main_pipe[i - 1];
  end;
  main_pipe[1] := f;
  for i := RP_DIST + 1 to TX_DIST do
    if main_pipe[i].valid then
      undefine main_pipe[i].seq;
      undefine main_pipe[i].read[RPR];
      undefine main_pipe[i].read[RPB];
      undefine main_pipe[i].zero;
      undefine main_pipe[i].soft;
      undefine main_pipe[i].drop;
    end;
  end;
end;

-- Written for DB_DIST = 1, because rumur rejects a loop that counts down from 1 to 2
procedure shift_light(f : flight_t);
begin
  light_pipe[DB_DIST] := f;
end;

procedure shift_dispatch(st : stage_t);
var
  i : 0..DISPATCH_DELAY;
begin
  i := DISPATCH_DELAY;
  while i > 1 do
    dispatch_pipe[i] := dispatch_pipe[i - 1];
    i := i - 1;
  end;
  dispatch_pipe[1] := st;
end;

-- Hand a hit to its place in the lanes
procedure place(op : op_t);
begin
  switch slot_of(op.kind)
  case S_F:
    assert !np_read.valid "two events for the NP path in one cycle";
    np_read := op;
  case S_M:
    assert main_queue.count < MAIN_QUEUE_DEPTH "main queue overflow";
    main_queue.entry[main_queue.count] := op;
    main_queue.count := main_queue.count + 1;
  case S_L:
    assert light_queue.count < LIGHT_QUEUE_DEPTH "light queue overflow";
    light_queue.entry[light_queue.count] := op;
    light_queue.count := light_queue.count + 1;
  end;
end;

-- Dispatch reads the line state of the start of the cycle, so an event that meets the last
-- replay of its QPN still goes to the list
procedure route(c : carried_t);
var
  q : qp_t;
  n : 0..ORDER_DEPTH;
  total : 0..EVENT_LIMIT;
begin
  q := c.op.q;
  if c.replay then
    assert resident[q] & !fetching[q] "replay without its line";
    place(c.op);
  elsif list_open(q) then
    total := 0;
    for p : qp_t do
      total := total + order_list[p].count;
    end;
    assert total < ORDER_DEPTH "ordering queue overflow";
    n := order_list[q].count;
    order_list[q].entry[n] := c.op;
    order_list[q].count := n + 1;
    if !resident[q] & !fetching[q] then
      fetching[q] := true;
    end;
  else
    place(c.op);
  end;
end;

procedure pop_list(q : qp_t; var op : op_t);
var
  n : 0..ORDER_DEPTH;
begin
  n := order_list[q].count;
  op := order_list[q].entry[0];
  for i : 0..ORDER_DEPTH - 2 do
    if i + 1 < n then
      order_list[q].entry[i] := order_list[q].entry[i + 1];
    end;
  end;
  clear_op(order_list[q].entry[n - 1]);
  order_list[q].count := n - 1;
end;

-- Reset

procedure reset_all();
begin
  for a : array_t do
    for q : qp_t do
      ctx[a][q] := 0;
      write_count[a][q] := 0;
    end;
  end;
  for q : qp_t do
    zero_word[q] := true;
    ref_word[q] := 0;
    absorbed[q] := 0;
    undefine absorbed_seq[q];
    visit_dropped[q] := false;
  end;
  for i : 1..DISPATCH_DELAY do
    clear_stage(dispatch_pipe[i]);
  end;
  for q : qp_t do
    resident[q] := true;
    fetching[q] := false;
    order_list[q].count := 0;
    for i : 0..ORDER_DEPTH - 1 do
      clear_op(order_list[q].entry[i]);
    end;
  end;
  misses_left := MISS_LIMIT;
  clear_op(np_read);
  clear_op(np_write);
  undefine np_write_ver;
  cut_queue.count := 0;
  undefine cut_queue.entry;
  main_queue.count := 0;
  undefine main_queue.entry;
  light_queue.count := 0;
  undefine light_queue.entry;
  for i : 1..CUT_DIST do
    clear_flight(cut_pipe[i]);
  end;
  for i : 1..TX_DIST do
    clear_flight(main_pipe[i]);
  end;
  for i : 1..DB_DIST do
    clear_flight(light_pipe[i]);
  end;
  main_wait := 0;
  stalls_left := STALL_LIMIT;
  next_seq := 0;
  count_credits();
end;

startstate "reset"
begin
  reset_all();
end;

-- Inputs of a cycle: the receive slot picks a kind and a QPN (0 for none), the main slot a
-- kind and a QPN (0 for none), the doorbell slot a QPN plus one (0 for none), and replay_q the
-- list to replay (QP_COUNT for none)

function f_in_of(sel : 0..3 * QP_COUNT) : f_in_t;
begin
  if sel = 0 then
    return F_NONE;
  end;
  switch (sel - 1) / QP_COUNT
  case 0:
    return F_CE;
  case 1:
    return F_CNP_CUT;
  end;
  return F_CMD;
end;

function m_in_of(sel : 0..3 * QP_COUNT) : m_in_t;
begin
  if sel = 0 then
    return M_NONE;
  end;
  switch (sel - 1) / QP_COUNT
  case 0:
    return M_CPL;
  case 1:
    return M_CPF;
  end;
  return M_VIS;
end;

function qp_of(sel : 0..3 * QP_COUNT) : qp_t;
begin
  if sel = 0 then
    return 0;
  end;
  return (sel - 1) % QP_COUNT;
end;

function replays_into(replay_q : 0..QP_COUNT; s : slot_t) : boolean;
begin
  return replay_q < QP_COUNT & slot_of(order_list[replay_q].entry[0].kind) = s;
end;

-- One clock cycle. An input is offered only when its port is ready, since a refused offer
-- changes nothing.

ruleset f_sel : 0..3 * QP_COUNT; m_sel : 0..3 * QP_COUNT; l_sel : 0..QP_COUNT;
        stall : boolean; replay_q : 0..QP_COUNT do
  rule "cycle"
    (stall -> (stalls_left > 0 & main_may_stall))
    & next_seq + (f_sel != 0 ? 1 : 0) + (m_sel != 0 ? 1 : 0) + (l_sel != 0 ? 1 : 0)
      <= EVENT_LIMIT
    & (replay_q < QP_COUNT -> replay_ready(replay_q))
    & (f_sel != 0 -> f_ready(f_in_of(f_sel), replays_into(replay_q, S_F)))
    & (m_sel != 0 -> m_ready(replays_into(replay_q, S_M), replays_into(replay_q, S_F)))
    & (l_sel != 0
       -> l_ready(replays_into(replay_q, S_L), replays_into(replay_q, S_M),
                  replays_into(replay_q, S_F)))
  ==>
  var
    cut_go : boolean;
    main_go : boolean;
    main_rp : boolean;
    light_go : boolean;
    np_seen : ver_t;
    new_cut : flight_t;
    new_main : flight_t;
    new_light : flight_t;
    writes_rp : 0..3;
    writes_tx : 0..3;
    arriving : stage_t;
    replayed : op_t;
    routed : array [slot_t] of boolean;
    f_in : f_in_t;
    m_in : m_in_t;
    f_qp : qp_t;
    m_qp : qp_t;
    q : qp_t;
  begin
    f_in := f_in_of(f_sel);
    f_qp := qp_of(f_sel);
    m_in := m_in_of(m_sel);
    m_qp := qp_of(m_sel);

    -- Bank arbitration: the cut wins the RP bank unless the main slot has waited enough. A
    -- visit that drops its RP write at issue leaves the bank alone.
    cut_go := cut_wants();
    main_go := main_wants(stall);
    main_rp := main_go & main_reads_rp();
    if cut_go & main_rp then
      if main_wait = BANK_WAIT_LIMIT then
        cut_go := false;
      else
        main_go := false;
        main_rp := false;
        main_wait := main_wait + 1;
      end;
    end;
    if main_go then
      main_wait := 0;
    end;

    -- Light slot reads RP and TX only when nobody else reads them this cycle
    light_go := light_wants() & !main_go & !cut_go;

    -- Issue and read
    clear_flight(new_cut);
    clear_flight(new_main);
    clear_flight(new_light);
    if cut_go then
      issue(new_cut, cut_queue.entry[0], true);
      for i : 0..CUT_QUEUE_DEPTH - 2 do
        cut_queue.entry[i] := cut_queue.entry[i + 1];
      end;
      undefine cut_queue.entry[CUT_QUEUE_DEPTH - 1];
      cut_queue.count := cut_queue.count - 1;
    end;
    if main_go then
      if main_queue.entry[0].kind = K_VIS & !main_rp then
        visit_dropped[main_queue.entry[0].q] := true;
      end;
      issue(new_main, main_queue.entry[0], main_rp);
      for i : 0..MAIN_QUEUE_DEPTH - 2 do
        main_queue.entry[i] := main_queue.entry[i + 1];
      end;
      undefine main_queue.entry[MAIN_QUEUE_DEPTH - 1];
      main_queue.count := main_queue.count - 1;
    end;
    if light_go then
      issue(new_light, light_queue.entry[0], true);
      for i : 0..LIGHT_QUEUE_DEPTH - 2 do
        light_queue.entry[i] := light_queue.entry[i + 1];
      end;
      undefine light_queue.entry[LIGHT_QUEUE_DEPTH - 1];
      light_queue.count := light_queue.count - 1;
    end;

    -- A cut issued one cycle after a visit or soft completion of its QPN writes first, so that
    -- operation drops its RP write
    if cut_go & new_cut.kind = K_CUT & main_pipe[1].valid & main_pipe[1].q = new_cut.q
       & !main_pipe[1].drop & passes_under(main_pipe[1], 1) then
      q := new_cut.q;
      main_pipe[1].drop := true;
      if main_pipe[1].kind = K_VIS then
        visit_dropped[q] := true;
      else
        assert main_pipe[1].seq < new_cut.seq "cut passes a younger completion";
        absorbed[q] := absorbed[q] + 1;
        absorbed_seq[q] := main_pipe[1].seq;
      end;
    end;

    -- Writes landing at the end of this cycle, at most one per bank
    writes_rp := 0;
    writes_tx := 0;
    if cut_pipe[CUT_DIST].valid then
      land_rp(cut_pipe[CUT_DIST]);
      writes_rp := writes_rp + 1;
      if bank_writes(cut_pipe[CUT_DIST].kind, TX) then
        land(TX, cut_pipe[CUT_DIST].q, cut_pipe[CUT_DIST].read[TX], true);
        writes_tx := writes_tx + 1;
      end;
    end;
    if main_pipe[RP_DIST].valid & !main_pipe[RP_DIST].drop then
      land_rp(main_pipe[RP_DIST]);
      writes_rp := writes_rp + 1;
    end;
    if main_pipe[TX_DIST].valid then
      land(TX, main_pipe[TX_DIST].q, main_pipe[TX_DIST].read[TX],
           writes(main_pipe[TX_DIST].kind, TX));
      writes_tx := writes_tx + 1;
    end;
    if light_pipe[DB_DIST].valid then
      land(TX, light_pipe[DB_DIST].q, light_pipe[DB_DIST].read[TX], true);
      writes_tx := writes_tx + 1;
    end;
    assert writes_rp <= 1 & writes_tx <= 1 "two writes to one bank in a cycle";

    -- Advance the write pipes
    shift_cut(new_cut);
    shift_main(new_main);
    shift_light(new_light);

    -- NP loop: the decide stage reads, forwarding the write of the stage after it
    np_seen := 0;
    if np_read.valid then
      if FORWARD_NP & np_write.valid & np_write.q = np_read.q & writes(np_write.kind, NP) then
        np_seen := np_write_ver;
      else
        np_seen := ctx[NP][np_read.q];
      end;
      assert np_seen = np_read.expect[NP] "NP decision misses an older write";
    end;
    if np_write.valid then
      if writes(np_write.kind, NP) then
        land(NP, np_write.q, np_write_ver - 1, true);
      end;
      if uses_cut_queue(np_write.kind) then
        assert cut_queue.count < CUT_QUEUE_DEPTH "cut queue overflow";
        cut_queue.entry[cut_queue.count] := np_write;
        cut_queue.count := cut_queue.count + 1;
      end;
    end;
    np_write := np_read;
    if np_read.valid & writes(np_read.kind, NP) then
      np_write_ver := np_seen + 1;
    else
      undefine np_write_ver;
    end;
    clear_op(np_read);

    -- Dispatch, oldest first: a replay is older than every new event, and the new events of
    -- one cycle go in acceptance order (a command in the receive slot ranks last)
    for s : slot_t do
      if dispatch_pipe[DISPATCH_DELAY][s].op.valid & dispatch_pipe[DISPATCH_DELAY][s].replay then
        route(dispatch_pipe[DISPATCH_DELAY][s]);
      end;
    end;
    for s : slot_t do
      routed[s] := !dispatch_pipe[DISPATCH_DELAY][s].op.valid
                   | dispatch_pipe[DISPATCH_DELAY][s].replay;
    end;
    while exists s : slot_t do !routed[s] endexists do
      for s : slot_t do
        if !routed[s]
           & (forall t : slot_t do
                routed[t] | dispatch_pipe[DISPATCH_DELAY][s].op.seq
                            <= dispatch_pipe[DISPATCH_DELAY][t].op.seq
              endforall) then
          route(dispatch_pipe[DISPATCH_DELAY][s]);
          routed[s] := true;
        end;
      end;
    end;

    -- Accept in port order: receive, completion, doorbell, sweep, command. The replay leaves
    -- its list here and takes the slot of its port.
    clear_stage(arriving);
    if replay_q < QP_COUNT then
      pop_list(replay_q, replayed);
      arriving[slot_of(replayed.kind)].op := replayed;
      arriving[slot_of(replayed.kind)].replay := true;
    end;
    if f_in = F_CE | f_in = F_CNP_CUT then
      stamp(arriving[S_F].op, f_qp, f_in = F_CE ? K_CE : K_CUT);
    end;
    if m_in = M_CPL | m_in = M_CPF then
      stamp(arriving[S_M].op, m_qp, m_in = M_CPL ? K_CPL : K_CPF);
    end;
    if l_sel != 0 then
      stamp(arriving[S_L].op, l_sel - 1, K_DB);
    end;
    if m_in = M_VIS then
      stamp(arriving[S_M].op, m_qp, K_VIS);
    end;
    if f_in = F_CMD then
      stamp(arriving[S_F].op, f_qp, K_CMD);
    end;
    shift_dispatch(arriving);

    if stall then
      stalls_left := stalls_left - 1;
    end;
    count_credits();
  end;
end;

-- Miss unit: a fill lands after any delay, and an idle line may be evicted

ruleset q : qp_t do
  rule "fill"
    fetching[q]
  ==>
  begin
    fetching[q] := false;
    resident[q] := true;
  end;

  rule "evict"
    resident[q] & misses_left > 0 & !list_open(q) & !lanes_hold(q)
  ==>
  begin
    resident[q] := false;
    misses_left := misses_left - 1;
  end;
end;

-- End of run: check the arrays, then start over. Going back to reset keeps the end state
-- from looking like a deadlock, so stuttering detection finds every real one.

rule "quiescent"
  quiescent()
==>
begin
  for a : array_t do
    for q : qp_t do
      assert ctx[a][q] = write_count[a][q] "a write never landed";
    end;
  end;
  reset_all();
end;

-- Properties

invariant "cut queue entries of a QPN in acceptance order"
  forall i : 0..CUT_QUEUE_DEPTH - 2 do
    i + 1 < cut_queue.count & cut_queue.entry[i].q = cut_queue.entry[i + 1].q
    -> cut_queue.entry[i].seq < cut_queue.entry[i + 1].seq
  endforall;

invariant "lists in acceptance order"
  forall q : qp_t do
    forall i : 0..ORDER_DEPTH - 2 do
      i + 1 < order_list[q].count -> order_list[q].entry[i].seq < order_list[q].entry[i + 1].seq
    endforall
  endforall;

invariant "credit counters follow the state"
  used[P_CUT] = cut_used() & used[P_MAIN] = main_used() & used[P_LIGHT] = light_used()
  & used[P_ORDER] = order_used() & main_may_stall = main_wants(false);

invariant "credits cover every event on its way"
  cut_used() <= CUT_QUEUE_DEPTH & main_used() <= MAIN_QUEUE_DEPTH
  & light_used() <= LIGHT_QUEUE_DEPTH & order_used() <= ORDER_DEPTH;

invariant "with no miss open only a short cut queue closes the receive port"
  no_miss_open()
  -> (f_ready(F_CE, false) & (cut_used() < CUT_QUEUE_DEPTH -> f_ready(F_CNP_CUT, false)));

invariant "a dropped write is always covered by a younger cut's write"
  forall q : qp_t do
    (visit_dropped[q] -> cut_to_land(q, false, 0))
    & (absorbed[q] > 0 -> cut_to_land(q, true, absorbed_seq[q]))
  endforall;

-- Collisions the run must reach

cover "NP decision takes a forwarded value"
  np_read.valid & np_write.valid & np_read.q = np_write.q & writes(np_write.kind, NP);

cover "main slot stalls on a pending write"
  main_queue.count > 0 & line_pending(main_queue.entry[0].kind, main_queue.entry[0].q, true);

cover "light slot stalls on a pending write"
  light_queue.count > 0 & line_pending(K_DB, light_queue.entry[0].q, true);

cover "cut waits for an older lane T event"
  cut_queue.count > 0 & older_lane_t(cut_queue.entry[0]);

cover "cut chains on the cut of its QPN in its write stage"
  cut_wants() & chain_stage(cut_queue.entry[0]) = CUT_DIST;

cover "cut chains one stage behind the cut of its QPN"
  cut_wants() & chain_stage(cut_queue.entry[0]) = 1;

cover "cut takes the main slot's RP word from its write port"
  cut_wants() & cut_queue.entry[0].kind = K_CUT & !chained(cut_queue.entry[0])
  & main_pipe[RP_DIST - 1].valid & main_pipe[RP_DIST - 1].q = cut_queue.entry[0].q
  & bank_writes(main_pipe[RP_DIST - 1].kind, RPR)
  & forwards_to_cut(main_pipe[RP_DIST - 1], RP_DIST - 1);

cover "cut reads under a pending visit or soft completion write"
  cut_wants() & cut_queue.entry[0].kind = K_CUT
  & exists i : 2..RP_DIST do
      main_pipe[i].valid & main_pipe[i].q = cut_queue.entry[0].q & !main_pipe[i].drop
      & passes_under(main_pipe[i], i)
    endexists;

cover "soft completion drops its RP write behind a cut"
  exists q : qp_t do absorbed[q] > 0 endexists;

cover "visit drops its RP write for a cut issued after it"
  exists i : 2..RP_DIST do
    main_pipe[i].valid & main_pipe[i].kind = K_VIS & main_pipe[i].drop
    & !isundefined(main_pipe[i].read[RPR])
  endexists;

cover "visit drops its RP write at issue"
  exists i : 1..RP_DIST do
    main_pipe[i].valid & main_pipe[i].kind = K_VIS & isundefined(main_pipe[i].read[RPR])
  endexists;

cover "lane T takes a cut's result in its write stage"
  cut_pipe[CUT_DIST].valid & cut_pipe[CUT_DIST].kind = K_CUT
  & ((main_queue.count > 0 & takes(main_queue.entry[0].kind)
      & main_queue.entry[0].q = cut_pipe[CUT_DIST].q & main_wants(false))
     | (light_queue.count > 0 & light_queue.entry[0].q = cut_pipe[CUT_DIST].q
        & light_wants()));

cover "cut waits for a pending write"
  cut_queue.count > 0 & line_pending(cut_queue.entry[0].kind, cut_queue.entry[0].q, true);

cover "lane T waits for an older cut"
  (main_queue.count > 0 & older_lane_f(main_queue.entry[0]))
  | (light_queue.count > 0 & older_lane_f(light_queue.entry[0]));

cover "main slot waits the bank limit"
  main_wait = BANK_WAIT_LIMIT;

cover "write reservation holds an issue back"
  (cut_queue.count > 0 & !writes_free(cut_queue.entry[0].kind, true))
  | (main_queue.count > 0 & !writes_free(main_queue.entry[0].kind, true))
  | (light_queue.count > 0 & !writes_free(K_DB, true));

cover "cut queue full"
  cut_queue.count = CUT_QUEUE_DEPTH;

cover "a lane T queue full"
  main_queue.count = MAIN_QUEUE_DEPTH | light_queue.count = LIGHT_QUEUE_DEPTH;

cover "a list holds two events after its fill"
  exists q : qp_t do order_list[q].count >= 2 & !fetching[q] & resident[q] endexists;

cover "a new event meets a replay of its QPN at dispatch"
  exists s : slot_t do
    exists t : slot_t do
      s != t & dispatch_pipe[DISPATCH_DELAY][s].op.valid & dispatch_pipe[DISPATCH_DELAY][s].replay
      & dispatch_pipe[DISPATCH_DELAY][t].op.valid & !dispatch_pipe[DISPATCH_DELAY][t].replay
      & dispatch_pipe[DISPATCH_DELAY][s].op.q = dispatch_pipe[DISPATCH_DELAY][t].op.q
    endexists
  endexists;

cover "ordering queue credits close the doorbell port"
  order_used() > 0 & !l_ready(false, false, false) & light_used() < LIGHT_QUEUE_DEPTH;
