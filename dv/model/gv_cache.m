-- Context cache messages: dispatch, misses, fills, write-back and replay of parked events.
-- Every QPN maps to one set of one way, so each fill evicts another QPN. Accepted events reach
-- dispatch in acceptance order and never wait there. Dispatch sends a hit to its lane's input
-- queue and a miss to its QPN's list, and the list replays through dispatch after the fill. The
-- context is a version counter per QPN, one step per applied event. The run has four events
-- over three QPNs and no cycle timing, so same-cycle races of a victim with a hit are left out.

const
  QP_COUNT : 3;
  EVENT_LIMIT : 4;
  MSHR_COUNT : 2;
  ORDER_DEPTH : 3;
  DISPATCH_DEPTH : 2;

  -- Set false to see a younger event overtake the last replay of its QPN on its way to dispatch
  LIST_HOLDS_REPLAYS : true;

  SWEEP_SLOT : MSHR_COUNT;

type
  qp_t : scalarset(QP_COUNT);
  ver_t : 0..EVENT_LIMIT;
  idx_t : 0..EVENT_LIMIT - 1;
  slot_t : 0..MSHR_COUNT;
  lane_t : enum { LANE_F, LANE_T };
  kind_t : enum { EV_RX, EV_CMD, EV_CPL, EV_SWEEP };

  event_t : record
    kind : kind_t;
    idx : idx_t;
  end;

  carried_t : record
    qp : qp_t;
    ev : event_t;
    replay : boolean;
  end;

  stage_t : record
    valid : boolean;
    qp : qp_t;
    ev : event_t;
  end;

  lane_state_t : record
    queue : stage_t;
    execute : stage_t;
  end;

  line_t : record
    valid : boolean;
    qp : qp_t;
    ver : ver_t;
    dirty : boolean;
  end;

  mshr_state_t : enum { M_FREE, M_WAIT, M_READ, M_FILL };

  mshr_t : record
    state : mshr_state_t;
    qp : qp_t;
    ver : ver_t;
  end;

  wb_state_t : enum { WB_FREE, WB_HELD, WB_SENT };

  wb_t : record
    state : wb_state_t;
    qp : qp_t;
    ver : ver_t;
  end;

  list_t : record
    count : 0..ORDER_DEPTH;
    entry : array [0..ORDER_DEPTH - 1] of event_t;
  end;

  dispatch_t : record
    count : 0..DISPATCH_DEPTH;
    entry : array [0..DISPATCH_DEPTH - 1] of carried_t;
  end;

  ar_msg_t : record
    valid : boolean;
    qp : qp_t;
  end;

  r_msg_t : record
    valid : boolean;
    ver : ver_t;
  end;

  w_msg_t : record
    valid : boolean;
    qp : qp_t;
    ver : ver_t;
  end;

var
  inbox : dispatch_t;
  lane : array [lane_t] of lane_state_t;
  line : line_t;
  mshr : array [slot_t] of mshr_t;
  wb : wb_t;
  order_list : array [qp_t] of list_t;
  store : array [qp_t] of ver_t;

  -- AXI channels, one message place per ID (unordered across IDs)
  ar_chan : array [slot_t] of ar_msg_t;
  r_chan : array [slot_t] of r_msg_t;
  w_chan : w_msg_t;
  b_chan : boolean;

  -- Reference counts
  accepted : array [qp_t] of ver_t;
  applied : array [qp_t] of ver_t;
  accepted_total : 0..EVENT_LIMIT;

-- Helpers

function lane_of(kind : kind_t) : lane_t;
begin
  if kind = EV_RX | kind = EV_CMD then
    return LANE_F;
  end;
  return LANE_T;
end;

function other(l : lane_t) : lane_t;
begin
  if l = LANE_F then
    return LANE_T;
  end;
  return LANE_F;
end;

function resident(q : qp_t) : boolean;
begin
  return line.valid & line.qp = q;
end;

function fetch_active(q : qp_t) : boolean;
begin
  return exists s : slot_t do mshr[s].state != M_FREE & mshr[s].qp = q endexists;
end;

function in_wb(q : qp_t) : boolean;
begin
  return wb.state != WB_FREE & wb.qp = q;
end;

function executing(l : lane_t; q : qp_t) : boolean;
begin
  return lane[l].execute.valid & lane[l].execute.qp = q;
end;

function cmd_executing(q : qp_t) : boolean;
begin
  return executing(LANE_F, q) & lane[LANE_F].execute.ev.kind = EV_CMD;
end;

-- A stage may take an op for q unless exclusivity of commands forbids it
function may_execute(l : lane_t; q : qp_t; ev : event_t) : boolean;
begin
  if lane[l].execute.valid then
    return false;
  end;
  if l = LANE_T then
    return !cmd_executing(q);
  end;
  if ev.kind = EV_CMD then
    return !executing(LANE_T, q);
  end;
  return true;
end;

function free_mshr_exists() : boolean;
begin
  return exists s : 0..MSHR_COUNT - 1 do mshr[s].state = M_FREE endexists;
end;

function replay_on_the_way(q : qp_t) : boolean;
begin
  return exists i : 0..DISPATCH_DEPTH - 1 do
           i < inbox.count & inbox.entry[i].replay & inbox.entry[i].qp = q
         endexists;
end;

-- Dispatch routes every event of the QPN to its list
function list_open(q : qp_t) : boolean;
begin
  return !resident(q) | fetch_active(q) | order_list[q].count > 0
       | (LIST_HOLDS_REPLAYS & replay_on_the_way(q));
end;

function listed_total() : 0..ORDER_DEPTH;
var
  n : 0..ORDER_DEPTH;
begin
  n := 0;
  for q : qp_t do
    n := n + order_list[q].count;
  end;
  return n;
end;

-- Credits: a lane's input queue holds its entry and every event on its way there, and the
-- ordering queue every new event on its way to dispatch, since any of them may miss
function lane_used(l : lane_t) : 0..DISPATCH_DEPTH + 1;
var
  n : 0..DISPATCH_DEPTH + 1;
begin
  n := lane[l].queue.valid ? 1 : 0;
  for i : 0..DISPATCH_DEPTH - 1 do
    if i < inbox.count & lane_of(inbox.entry[i].ev.kind) = l then
      n := n + 1;
    end;
  end;
  return n;
end;

function order_used() : 0..ORDER_DEPTH + DISPATCH_DEPTH;
var
  n : 0..ORDER_DEPTH + DISPATCH_DEPTH;
begin
  n := listed_total();
  for i : 0..DISPATCH_DEPTH - 1 do
    if i < inbox.count & !inbox.entry[i].replay then
      n := n + 1;
    end;
  end;
  return n;
end;

-- An op issues from its lane's queue only after every older event of its QPN in the other
-- lane's queue
function older_queued(l : lane_t) : boolean;
begin
  return lane[other(l)].queue.valid
       & lane[other(l)].queue.qp = lane[l].queue.qp
       & lane[other(l)].queue.ev.idx < lane[l].queue.ev.idx;
end;

procedure allocate_fetch(q : qp_t; kind : kind_t);
var
  done : boolean;
begin
  if kind = EV_SWEEP then
    assert mshr[SWEEP_SLOT].state = M_FREE "sweep slot taken";
    mshr[SWEEP_SLOT].state := M_WAIT;
    mshr[SWEEP_SLOT].qp := q;
  else
    done := false;
    for s : 0..MSHR_COUNT - 1 do
      if !done & mshr[s].state = M_FREE then
        mshr[s].state := M_WAIT;
        mshr[s].qp := q;
        done := true;
      end;
    end;
    assert done "no free MSHR";
  end;
end;

procedure park(q : qp_t; ev : event_t);
var
  n : 0..ORDER_DEPTH;
begin
  assert listed_total() < ORDER_DEPTH "ordering queue overflow";
  n := order_list[q].count;
  order_list[q].entry[n] := ev;
  order_list[q].count := n + 1;
end;

procedure enqueue(l : lane_t; q : qp_t; ev : event_t);
begin
  assert !lane[l].queue.valid "lane queue overflow";
  lane[l].queue.valid := true;
  lane[l].queue.qp := q;
  lane[l].queue.ev := ev;
end;

procedure push_inbox(q : qp_t; ev : event_t; replay : boolean);
begin
  assert inbox.count < DISPATCH_DEPTH "dispatch input overflow";
  inbox.entry[inbox.count].qp := q;
  inbox.entry[inbox.count].ev := ev;
  inbox.entry[inbox.count].replay := replay;
  inbox.count := inbox.count + 1;
end;

procedure clear_stage(var st : stage_t);
begin
  st.valid := false;
  undefine st.qp;
  undefine st.ev;
end;

function quiescent() : boolean;
begin
  return accepted_total = EVENT_LIMIT
       & inbox.count = 0
       & (forall l : lane_t do !lane[l].queue.valid & !lane[l].execute.valid endforall)
       & (forall q : qp_t do order_list[q].count = 0 endforall)
       & (forall s : slot_t do mshr[s].state = M_FREE & !ar_chan[s].valid & !r_chan[s].valid endforall)
       & wb.state = WB_FREE & !w_chan.valid & !b_chan;
end;

-- Version held by the current copy of q
function current_ver(q : qp_t) : ver_t;
begin
  if resident(q) then
    return line.ver;
  end;
  if in_wb(q) then
    return wb.ver;
  end;
  for s : slot_t do
    if mshr[s].state = M_FILL & mshr[s].qp = q then
      return mshr[s].ver;
    end;
    if mshr[s].state = M_READ & mshr[s].qp = q & r_chan[s].valid then
      return r_chan[s].ver;
    end;
  end;
  return store[q];
end;

-- Reset

startstate "reset"
begin
  inbox.count := 0;
  undefine inbox.entry;
  for l : lane_t do
    clear_stage(lane[l].queue);
    clear_stage(lane[l].execute);
  end;
  line.valid := false;
  undefine line.qp;
  undefine line.ver;
  undefine line.dirty;
  for s : slot_t do
    mshr[s].state := M_FREE;
    undefine mshr[s].qp;
    undefine mshr[s].ver;
    ar_chan[s].valid := false;
    undefine ar_chan[s].qp;
    r_chan[s].valid := false;
    undefine r_chan[s].ver;
  end;
  wb.state := WB_FREE;
  undefine wb.qp;
  undefine wb.ver;
  w_chan.valid := false;
  undefine w_chan.qp;
  undefine w_chan.ver;
  b_chan := false;
  for q : qp_t do
    order_list[q].count := 0;
    undefine order_list[q].entry;
    store[q] := 0;
    accepted[q] := 0;
    applied[q] := 0;
  end;
  accepted_total := 0;
end;

-- Port acceptance, with a credit for each place the event can go

ruleset q : qp_t; k : kind_t do
  rule "accept"
    accepted_total < EVENT_LIMIT & inbox.count < DISPATCH_DEPTH
    & lane_used(lane_of(k)) < 1 & order_used() < ORDER_DEPTH
  ==>
  var
    ev : event_t;
  begin
    ev.kind := k;
    ev.idx := accepted[q];
    push_inbox(q, ev, false);
    accepted[q] := accepted[q] + 1;
    accepted_total := accepted_total + 1;
  end;
end;

-- Dispatch: a hit goes to its lane's queue, anything else to its QPN's list

rule "dispatch"
  inbox.count > 0
==>
var
  c : carried_t;
begin
  c := inbox.entry[0];
  for i : 0..DISPATCH_DEPTH - 2 do
    if i + 1 < inbox.count then
      inbox.entry[i] := inbox.entry[i + 1];
    end;
  end;
  undefine inbox.entry[inbox.count - 1];
  inbox.count := inbox.count - 1;
  if c.replay then
    assert resident(c.qp) & !fetch_active(c.qp) "replay without its line";
    enqueue(lane_of(c.ev.kind), c.qp, c.ev);
  elsif list_open(c.qp) then
    park(c.qp, c.ev);
  else
    enqueue(lane_of(c.ev.kind), c.qp, c.ev);
  end;
end;

-- A list whose line is missing starts its fetch once a miss slot is free; a list led by a
-- sweep takes the sweep slot

ruleset q : qp_t do
  rule "start fetch"
    order_list[q].count > 0 & !resident(q) & !fetch_active(q)
    & (order_list[q].entry[0].kind = EV_SWEEP
       ? mshr[SWEEP_SLOT].state = M_FREE
       : free_mshr_exists())
  ==>
  begin
    allocate_fetch(q, order_list[q].entry[0].kind);
  end;
end;

-- Issue from a lane's queue

ruleset l : lane_t do
  rule "issue"
    lane[l].queue.valid & !older_queued(l)
    & may_execute(l, lane[l].queue.qp, lane[l].queue.ev)
  ==>
  begin
    assert resident(lane[l].queue.qp) "queued op lost its line";
    lane[l].execute := lane[l].queue;
    clear_stage(lane[l].queue);
  end;
end;

-- Execute: one read-modify-write of the line

ruleset l : lane_t do
  rule "execute"
    lane[l].execute.valid
    & !(lane[other(l)].execute.valid
        & lane[other(l)].execute.qp = lane[l].execute.qp
        & lane[other(l)].execute.ev.idx < lane[l].execute.ev.idx)
  ==>
  var
    q : qp_t;
  begin
    q := lane[l].execute.qp;
    assert resident(q) "op executes on a line that does not hold its QPN";
    assert line.ver = applied[q] "lost update: line is not the latest copy";
    assert lane[l].execute.ev.idx = applied[q] "event applied out of acceptance order";
    line.ver := line.ver + 1;
    line.dirty := true;
    applied[q] := applied[q] + 1;
    clear_stage(lane[l].execute);
  end;
end;

-- Replay the list head through dispatch, with a credit for its lane's queue

ruleset q : qp_t do
  rule "replay"
    order_list[q].count > 0 & resident(q) & inbox.count < DISPATCH_DEPTH
    & lane_used(lane_of(order_list[q].entry[0].kind)) < 1
  ==>
  var
    n : 0..ORDER_DEPTH;
  begin
    assert !fetch_active(q) "replay with a fetch still active";
    push_inbox(q, order_list[q].entry[0], true);
    n := order_list[q].count;
    for i : 0..ORDER_DEPTH - 2 do
      if i + 1 < n then
        order_list[q].entry[i] := order_list[q].entry[i + 1];
      end;
    end;
    undefine order_list[q].entry[n - 1];
    order_list[q].count := n - 1;
  end;
end;

-- Fetch: AR waits until the QPN has left the write-back buffer

ruleset s : slot_t do
  rule "issue AR"
    mshr[s].state = M_WAIT & !in_wb(mshr[s].qp)
  ==>
  begin
    assert !ar_chan[s].valid & !r_chan[s].valid "AR with its ID in use";
    ar_chan[s].valid := true;
    ar_chan[s].qp := mshr[s].qp;
    mshr[s].state := M_READ;
  end;

  rule "memory serves AR"
    ar_chan[s].valid
  ==>
  begin
    r_chan[s].valid := true;
    r_chan[s].ver := store[ar_chan[s].qp];
    ar_chan[s].valid := false;
    undefine ar_chan[s].qp;
  end;

  rule "RDATA arrives"
    r_chan[s].valid
  ==>
  begin
    if mshr[s].state != M_READ then
      error "RDATA for an MSHR that is not reading";
    end;
    mshr[s].state := M_FILL;
    mshr[s].ver := r_chan[s].ver;
    r_chan[s].valid := false;
    undefine r_chan[s].ver;
  end;

  -- Install: the victim has no op in a lane, no fetch and no list or replay
  rule "install"
    mshr[s].state = M_FILL
    & (line.valid ->
         (!executing(LANE_F, line.qp) & !executing(LANE_T, line.qp)
          & !(exists l : lane_t do lane[l].queue.valid & lane[l].queue.qp = line.qp endexists)
          & !fetch_active(line.qp) & order_list[line.qp].count = 0
          & !replay_on_the_way(line.qp)
          & (line.dirty -> wb.state = WB_FREE)))
  ==>
  var
    q : qp_t;
  begin
    q := mshr[s].qp;
    assert mshr[s].ver = applied[q] "fill returned a stale context";
    if line.valid & line.dirty then
      wb.state := WB_HELD;
      wb.qp := line.qp;
      wb.ver := line.ver;
    end;
    line.valid := true;
    line.qp := q;
    line.ver := mshr[s].ver;
    line.dirty := false;
    mshr[s].state := M_FREE;
    undefine mshr[s].qp;
    undefine mshr[s].ver;
  end;
end;

-- Write-back

rule "issue AW and W"
  wb.state = WB_HELD
==>
begin
  assert !w_chan.valid & !b_chan "write with its ID in use";
  w_chan.valid := true;
  w_chan.qp := wb.qp;
  w_chan.ver := wb.ver;
  wb.state := WB_SENT;
end;

rule "memory takes W"
  w_chan.valid
==>
begin
  assert w_chan.ver >= store[w_chan.qp] "write-back overwrites a newer stored context";
  store[w_chan.qp] := w_chan.ver;
  w_chan.valid := false;
  undefine w_chan.qp;
  undefine w_chan.ver;
  b_chan := true;
end;

rule "BRESP arrives"
  b_chan
==>
begin
  if wb.state != WB_SENT then
    error "BRESP with no write outstanding";
  end;
  b_chan := false;
  wb.state := WB_FREE;
  undefine wb.qp;
  undefine wb.ver;
end;

-- End of run

rule "quiescent"
  quiescent()
==>
begin
  for q : qp_t do
    assert applied[q] = accepted[q] "event never applied";
    assert current_ver(q) = accepted[q] "stored version misses an increment";
  end;
end;

-- Properties

invariant "one current copy per QPN"
  forall q : qp_t do
    (resident(q) ? 1 : 0)
    + (in_wb(q) ? 1 : 0)
    + (exists s : slot_t do
         (mshr[s].state = M_READ | mshr[s].state = M_FILL) & mshr[s].qp = q
       endexists ? 1 : 0) <= 1
  endforall;

invariant "current copy holds every applied event"
  forall q : qp_t do current_ver(q) = applied[q] endforall;

invariant "one fetch per QPN"
  forall q : qp_t do
    forall s : slot_t do
      forall t : slot_t do
        (s != t & mshr[s].state != M_FREE & mshr[t].state != M_FREE)
          -> mshr[s].qp != mshr[t].qp
      endforall
    endforall
  endforall;

invariant "credits cover every event on its way"
  lane_used(LANE_F) <= 1 & lane_used(LANE_T) <= 1 & order_used() <= ORDER_DEPTH;

invariant "lists in acceptance order"
  forall q : qp_t do
    forall i : 0..ORDER_DEPTH - 2 do
      i + 1 < order_list[q].count -> order_list[q].entry[i].idx < order_list[q].entry[i + 1].idx
    endforall
  endforall;

liveness "every accepted event is eventually applied"
  quiescent();

-- Collisions the run must reach

cover "miss waits for BRESP"
  exists s : slot_t do mshr[s].state = M_WAIT & in_wb(mshr[s].qp) endexists;

cover "install waits for the write-back buffer"
  exists s : slot_t do
    mshr[s].state = M_FILL & line.valid & line.dirty & wb.state != WB_FREE
    & !executing(LANE_F, line.qp) & !executing(LANE_T, line.qp)
    & order_list[line.qp].count = 0
  endexists;

cover "install waits for an op on the victim"
  exists s : slot_t do
    mshr[s].state = M_FILL & line.valid
    & (executing(LANE_F, line.qp) | executing(LANE_T, line.qp))
  endexists;

cover "list waits for a miss slot"
  exists q : qp_t do
    order_list[q].count > 0 & !resident(q) & !fetch_active(q) & !free_mshr_exists()
  endexists;

cover "event joins a list behind a replay on its way"
  exists q : qp_t do
    order_list[q].count > 0 & resident(q) & replay_on_the_way(q)
  endexists;

cover "ordering queue credits close the ports"
  order_used() = ORDER_DEPTH;

cover "two RDATA beats outstanding"
  exists s : slot_t do
    exists t : slot_t do s != t & r_chan[s].valid & r_chan[t].valid endexists
  endexists;

cover "one list holds events of both lanes"
  exists q : qp_t do
    exists i : 0..ORDER_DEPTH - 1 do
      exists j : 0..ORDER_DEPTH - 1 do
        i < order_list[q].count & j < order_list[q].count
        & lane_of(order_list[q].entry[i].kind) = LANE_F
        & lane_of(order_list[q].entry[j].kind) = LANE_T
      endexists
    endexists
  endexists;

cover "command holds back lane T"
  lane[LANE_T].queue.valid & cmd_executing(lane[LANE_T].queue.qp);
