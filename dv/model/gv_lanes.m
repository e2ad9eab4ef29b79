-- Lane F and lane T pipelines of the context cache, one rule firing per clock cycle.
-- Lane F runs CE and CNP decisions through a one-cycle NP loop and sends accepted cuts and
-- commands through a cut queue to a multi-cycle RP read-modify-write. Lane T reads RP and TX
-- at issue and writes RP early and TX late (main slot) or TX only (light slot), stalling at
-- issue while its line has a write pending. Array contents are version counters per QPN.

const
  QP_COUNT : 2;
  EVENT_LIMIT : 4;
  STALL_LIMIT : 2;

  CUT_QUEUE_DEPTH : 2;
  MAIN_QUEUE_DEPTH : 2;
  LIGHT_QUEUE_DEPTH : 2;

  -- Write distances in cycles after issue
  CUT_DIST : 3;
  RP_DIST : 2;
  TX_DIST : 4;
  DB_DIST : 1;

  BANK_WAIT_LIMIT : 2;

  -- Lane F takes a CE whatever room the cut queue has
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

type
  qp_t : 0..QP_COUNT - 1;
  seq_t : 0..EVENT_LIMIT - 1;
  ver_t : 0..EVENT_LIMIT;
  array_t : enum { NP, RP, TX };
  kind_t : enum { K_CE, K_CUT, K_CMD, K_CPL, K_SWEEP, K_DB };
  f_in_t : enum { F_NONE, F_CE, F_CNP_CUT, F_CMD };
  m_in_t : enum { M_NONE, M_CPL, M_SWEEP };
  l_in_t : enum { L_NONE, L_DB };

  op_t : record
    valid : boolean;
    q : qp_t;
    kind : kind_t;
    seq : seq_t;
    expect : array [array_t] of ver_t;
  end;

  -- Read-modify-write in flight; read holds the version seen at issue
  flight_t : record
    valid : boolean;
    q : qp_t;
    kind : kind_t;
    read : array [array_t] of ver_t;
  end;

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

var
  ctx : array [array_t] of array [qp_t] of ver_t;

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

function writes(kind : kind_t; a : array_t) : boolean;
begin
  switch a
  case NP:
    return kind = K_CE | kind = K_CUT | kind = K_CMD;
  case RP:
    return kind = K_CUT | kind = K_CMD | kind = K_CPL | kind = K_SWEEP;
  case TX:
    return kind = K_CMD | kind = K_CPL | kind = K_SWEEP | kind = K_DB;
  end;
  return false;
end;

function reads(kind : kind_t; a : array_t) : boolean;
begin
  return writes(kind, a);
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
  if a = RP then
    return RP_DIST;
  end;
  return TX_DIST;
end;

-- Scoreboard

-- Main slot write that a reader of this kind takes from the write port instead of the array
function forwarded(reader : kind_t; a : array_t; i : 1..TX_DIST) : boolean;
begin
  return FORWARD_RP & reader = K_CUT & a = RP & i = RP_DIST - 1;
end;

function pending(reader : kind_t; a : array_t; q : qp_t) : boolean;
begin
  return (exists i : 1..CUT_DIST do
            cut_pipe[i].valid & cut_pipe[i].q = q & writes(cut_pipe[i].kind, a)
          endexists)
       | (exists i : 1..TX_DIST do
            main_pipe[i].valid & main_pipe[i].q = q & writes(main_pipe[i].kind, a)
            & i <= distance(main_pipe[i].kind, a) & !forwarded(reader, a, i)
          endexists)
       | (exists i : 1..DB_DIST do
            light_pipe[i].valid & light_pipe[i].q = q & writes(light_pipe[i].kind, a)
          endexists);
end;

function line_pending(kind : kind_t; q : qp_t) : boolean;
begin
  return exists a : array_t do a != NP & reads(kind, a) & pending(kind, a, q) endexists;
end;

-- Write reservation: a new op writing array a in d cycles must not meet a write in flight
function write_slot_taken(a : array_t; d : 0..TX_DIST) : boolean;
begin
  return (exists i : 1..CUT_DIST do
            cut_pipe[i].valid & writes(cut_pipe[i].kind, a) & CUT_DIST - i = d
          endexists)
       | (exists i : 1..TX_DIST do
            main_pipe[i].valid & writes(main_pipe[i].kind, a)
            & i <= distance(main_pipe[i].kind, a)
            & distance(main_pipe[i].kind, a) - i = d
          endexists)
       | (exists i : 1..DB_DIST do
            light_pipe[i].valid & writes(light_pipe[i].kind, a) & DB_DIST - i = d
          endexists);
end;

function writes_free(kind : kind_t) : boolean;
begin
  if !RESERVE_WRITES then
    return true;
  end;
  return forall a : array_t do
           (a != NP & writes(kind, a)) -> !write_slot_taken(a, distance(kind, a))
         endforall;
end;

-- Ordering between lanes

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
  return (np_read.valid & np_read.q = op.q & np_read.seq < op.seq
          & (np_read.kind = K_CMD
             | (np_read.kind = K_CUT & op.kind != K_DB)))
       | (np_write.valid & np_write.q = op.q & np_write.seq < op.seq
          & (np_write.kind = K_CMD | (np_write.kind = K_CUT & op.kind != K_DB)));
end;

function older_lane_t(seq : seq_t) : boolean;
begin
  return (exists i : 0..MAIN_QUEUE_DEPTH - 1 do
            i < main_queue.count & main_queue.entry[i].seq < seq
          endexists)
       | (exists i : 0..LIGHT_QUEUE_DEPTH - 1 do
            i < light_queue.count & light_queue.entry[i].seq < seq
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
  return !older_lane_t(cut_queue.entry[0].seq)
       & !line_pending(cut_queue.entry[0].kind, cut_queue.entry[0].q)
       & writes_free(cut_queue.entry[0].kind);
end;

function main_wants(stall : boolean) : boolean;
begin
  if main_queue.count = 0 | stall then
    return false;
  end;
  return !line_pending(main_queue.entry[0].kind, main_queue.entry[0].q)
       & !older_in_light(main_queue.entry[0])
       & !older_lane_f(main_queue.entry[0])
       & writes_free(main_queue.entry[0].kind);
end;

function light_wants() : boolean;
begin
  if light_queue.count = 0 then
    return false;
  end;
  return !line_pending(K_DB, light_queue.entry[0].q)
       & !older_in_main(light_queue.entry[0])
       & !older_lane_f(light_queue.entry[0])
       & writes_free(K_DB);
end;

-- Lane F input credits: every cut-capable event in flight holds a cut queue entry
function cut_credits_used() : 0..CUT_QUEUE_DEPTH + 2;
var
  n : 0..CUT_QUEUE_DEPTH + 2;
begin
  n := cut_queue.count;
  if np_read.valid & np_read.kind != K_CE then
    n := n + 1;
  end;
  if np_write.valid & uses_cut_queue(np_write.kind) then
    n := n + 1;
  end;
  return n;
end;

function f_ready(f_in : f_in_t) : boolean;
begin
  if READY_BY_KIND & f_in = F_CE then
    return true;
  end;
  return cut_credits_used() < CUT_QUEUE_DEPTH;
end;

function quiescent() : boolean;
begin
  return next_seq = EVENT_LIMIT & !np_read.valid & !np_write.valid
       & cut_queue.count = 0 & main_queue.count = 0 & light_queue.count = 0
       & (forall i : 1..CUT_DIST do !cut_pipe[i].valid endforall)
       & (forall i : 1..TX_DIST do !main_pipe[i].valid endforall)
       & (forall i : 1..DB_DIST do !light_pipe[i].valid endforall);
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
  undefine f.read;
end;

procedure stamp(var op : op_t; q : qp_t; kind : kind_t);
begin
  op.valid := true;
  op.q := q;
  op.kind := kind;
  op.seq := next_seq;
  next_seq := next_seq + 1;
  for a : array_t do
    if reads(kind, a) then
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

-- Read at issue; the version seen must hold every older write
procedure issue(var f : flight_t; op : op_t);
begin
  f.valid := true;
  f.q := op.q;
  f.kind := op.kind;
  for a : array_t do
    if a != NP & reads(op.kind, a) then
      f.read[a] := ctx[a][op.q];
      if forwarded(op.kind, a, RP_DIST - 1) & main_pipe[RP_DIST - 1].valid
         & main_pipe[RP_DIST - 1].q = op.q & writes(main_pipe[RP_DIST - 1].kind, a) then
        f.read[a] := main_pipe[RP_DIST - 1].read[a] + 1;
      end;
      assert f.read[a] = op.expect[a] "issue read misses an older write";
    else
      undefine f.read[a];
    end;
  end;
end;

procedure land(a : array_t; q : qp_t; read : ver_t);
begin
  assert ctx[a][q] = read "write lands over a write its read did not see";
  ctx[a][q] := read + 1;
end;

procedure shift_cut(f : flight_t);
begin
  for i := CUT_DIST to 2 by -1 do
    cut_pipe[i] := cut_pipe[i - 1];
  end;
  cut_pipe[1] := f;
end;

procedure shift_main(f : flight_t);
begin
  for i := TX_DIST to 2 by -1 do
    main_pipe[i] := main_pipe[i - 1];
  end;
  main_pipe[1] := f;
end;

-- Written for DB_DIST = 1, because rumur rejects a loop that counts down from 1 to 2
procedure shift_light(f : flight_t);
begin
  light_pipe[DB_DIST] := f;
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
end;

startstate "reset"
begin
  reset_all();
end;

-- One clock cycle; the ruleset picks the inputs

ruleset f_in : f_in_t; f_qp : qp_t; m_in : m_in_t; m_qp : qp_t; l_in : l_in_t;
        l_qp : qp_t; stall : boolean do
  rule "cycle"
    (f_in = F_NONE -> f_qp = 0) & (m_in = M_NONE -> m_qp = 0) & (l_in = L_NONE -> l_qp = 0)
    & (stall -> (stalls_left > 0 & main_wants(false)))
    & next_seq + (f_in != F_NONE ? 1 : 0) + (m_in != M_NONE ? 1 : 0)
        + (l_in != L_NONE ? 1 : 0) <= EVENT_LIMIT
  ==>
  var
    cut_go : boolean;
    main_go : boolean;
    light_go : boolean;
    f_take : boolean;
    np_seen : ver_t;
    cut_in : op_t;
    main_in : op_t;
    light_in : op_t;
    f_op : op_t;
    m_op : op_t;
    l_op : op_t;
    new_cut : flight_t;
    new_main : flight_t;
    new_light : flight_t;
    writes_rp : 0..3;
    writes_tx : 0..3;
  begin
    -- Lane F input
    f_take := f_in != F_NONE & f_ready(f_in);
    if f_in = F_CE then
      assert f_take "lane F refused a CE";
    end;

    -- Bank arbitration: the cut wins the RP bank unless the main slot has waited enough
    cut_go := cut_wants();
    main_go := main_wants(stall);
    if cut_go & main_go then
      if main_wait = BANK_WAIT_LIMIT then
        cut_go := false;
      else
        main_go := false;
        main_wait := main_wait + 1;
      end;
    end;
    if main_go then
      main_wait := 0;
    end;

    -- Light slot takes the TX bank only when nobody else reads it this cycle
    light_go := light_wants()
                & !main_go
                & !(cut_go & writes(cut_queue.entry[0].kind, TX));

    -- Issue and read
    clear_flight(new_cut);
    clear_flight(new_main);
    clear_flight(new_light);
    clear_op(cut_in);
    if cut_go then
      issue(new_cut, cut_queue.entry[0]);
      for i : 0..CUT_QUEUE_DEPTH - 2 do
        cut_queue.entry[i] := cut_queue.entry[i + 1];
      end;
      undefine cut_queue.entry[CUT_QUEUE_DEPTH - 1];
      cut_queue.count := cut_queue.count - 1;
    end;
    if main_go then
      issue(new_main, main_queue.entry[0]);
      for i : 0..MAIN_QUEUE_DEPTH - 2 do
        main_queue.entry[i] := main_queue.entry[i + 1];
      end;
      undefine main_queue.entry[MAIN_QUEUE_DEPTH - 1];
      main_queue.count := main_queue.count - 1;
    end;
    if light_go then
      issue(new_light, light_queue.entry[0]);
      for i : 0..LIGHT_QUEUE_DEPTH - 2 do
        light_queue.entry[i] := light_queue.entry[i + 1];
      end;
      undefine light_queue.entry[LIGHT_QUEUE_DEPTH - 1];
      light_queue.count := light_queue.count - 1;
    end;

    -- Writes landing at the end of this cycle, at most one per bank
    writes_rp := 0;
    writes_tx := 0;
    if cut_pipe[CUT_DIST].valid then
      land(RP, cut_pipe[CUT_DIST].q, cut_pipe[CUT_DIST].read[RP]);
      writes_rp := writes_rp + 1;
      if writes(cut_pipe[CUT_DIST].kind, TX) then
        land(TX, cut_pipe[CUT_DIST].q, cut_pipe[CUT_DIST].read[TX]);
        writes_tx := writes_tx + 1;
      end;
    end;
    if main_pipe[RP_DIST].valid then
      land(RP, main_pipe[RP_DIST].q, main_pipe[RP_DIST].read[RP]);
      writes_rp := writes_rp + 1;
    end;
    if main_pipe[TX_DIST].valid then
      land(TX, main_pipe[TX_DIST].q, main_pipe[TX_DIST].read[TX]);
      writes_tx := writes_tx + 1;
    end;
    if light_pipe[DB_DIST].valid then
      land(TX, light_pipe[DB_DIST].q, light_pipe[DB_DIST].read[TX]);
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
        land(NP, np_write.q, np_write_ver - 1);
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

    -- Accept this cycle's events in port order: receive, completion, doorbell, sweep, command
    clear_op(f_op);
    clear_op(m_op);
    clear_op(l_op);
    if f_take & f_in != F_CMD then
      stamp(f_op, f_qp, f_in = F_CE ? K_CE : K_CUT);
    end;
    if m_in = M_CPL & main_queue.count < MAIN_QUEUE_DEPTH then
      stamp(m_op, m_qp, K_CPL);
    end;
    if l_in = L_DB & light_queue.count < LIGHT_QUEUE_DEPTH then
      stamp(l_op, l_qp, K_DB);
    end;
    if m_in = M_SWEEP & main_queue.count < MAIN_QUEUE_DEPTH then
      stamp(m_op, m_qp, K_SWEEP);
    end;
    if f_take & f_in = F_CMD then
      stamp(f_op, f_qp, K_CMD);
    end;
    np_read := f_op;
    if m_op.valid then
      main_queue.entry[main_queue.count] := m_op;
      main_queue.count := main_queue.count + 1;
    end;
    if l_op.valid then
      light_queue.entry[light_queue.count] := l_op;
      light_queue.count := light_queue.count + 1;
    end;

    if stall then
      stalls_left := stalls_left - 1;
    end;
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

invariant "cut queue entries in acceptance order"
  forall i : 0..CUT_QUEUE_DEPTH - 2 do
    i + 1 < cut_queue.count -> cut_queue.entry[i].seq < cut_queue.entry[i + 1].seq
  endforall;

invariant "cut credits cover every cut in flight"
  cut_credits_used() <= CUT_QUEUE_DEPTH;

-- Collisions the run must reach

cover "NP decision takes a forwarded value"
  np_read.valid & np_write.valid & np_read.q = np_write.q & writes(np_write.kind, NP);

cover "main slot stalls on a pending write"
  main_queue.count > 0 & line_pending(main_queue.entry[0].kind, main_queue.entry[0].q);

cover "light slot stalls on a pending write"
  light_queue.count > 0 & line_pending(K_DB, light_queue.entry[0].q);

cover "cut waits for an older lane T event"
  cut_queue.count > 0 & older_lane_t(cut_queue.entry[0].seq);

cover "cut takes the main slot's RP word from its write port"
  cut_wants() & main_pipe[RP_DIST - 1].valid & main_pipe[RP_DIST - 1].q = cut_queue.entry[0].q
  & writes(main_pipe[RP_DIST - 1].kind, RP) & cut_queue.entry[0].kind = K_CUT;

cover "cut waits for a pending write"
  cut_queue.count > 0 & line_pending(cut_queue.entry[0].kind, cut_queue.entry[0].q);

cover "lane T waits for an older cut"
  (main_queue.count > 0 & older_lane_f(main_queue.entry[0]))
  | (light_queue.count > 0 & older_lane_f(light_queue.entry[0]));

cover "main slot waits the bank limit"
  main_wait = BANK_WAIT_LIMIT;

cover "write reservation holds an issue back"
  (cut_queue.count > 0 & !writes_free(cut_queue.entry[0].kind))
  | (main_queue.count > 0 & !writes_free(main_queue.entry[0].kind))
  | (light_queue.count > 0 & !writes_free(K_DB));

cover "cut queue full"
  cut_queue.count = CUT_QUEUE_DEPTH;
