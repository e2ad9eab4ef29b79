-- Order keys under slow memory: the acceptance sequence, its quarter counts and the order hold.
-- One QPN, one lookup stage and one issue stage per lane, and a miss list that waits for its
-- fill for as long as the checker likes. The lanes compare keys modulo the wrap exactly where
-- the RTL does: lookups against the other lane's lookup, issues against the other lane's
-- lookup and issue stages. The sequence is three bits wide, so a quarter is two values.

const
  SEQ_MOD : 8;
  QUARTER : 2;
  SLOTS : 3;

  -- Set false to see an event held in the list long enough for a younger key to look older
  HOLD_ENABLED : true;

type
  seq_t : 0..SEQ_MOD - 1;
  quarter_t : 0..SEQ_MOD / QUARTER - 1;
  count_t : 0..SLOTS;
  lane_t : enum { LANE_F, LANE_T };
  loc_t : enum { AT_LOOKUP, AT_ISSUE, IN_LIST };

  event_t : record
    lane : lane_t;
    seq : seq_t;
    loc : loc_t;
    list_pos : 0..SLOTS - 1;
  end;

var
  -- Outstanding events, oldest first (the true acceptance order)
  ev : array [0..SLOTS - 1] of event_t;
  live : count_t;
  list_count : count_t;
  resident : boolean;
  fetching : boolean;

  -- Sequence counter and the registered hold
  seq_now : seq_t;
  hold_r : boolean;
  count_r : array [quarter_t] of count_t;
  port_used : array [lane_t] of boolean;
  own_accept : array [lane_t] of boolean;

-- Helpers

function quarter_of(s : seq_t) : quarter_t;
begin
  return s / QUARTER;
end;

-- Same-cycle rank: lane F (receive) before lane T (completion)
function key_older(a : event_t; b : event_t) : boolean;
var
  distance : seq_t;
begin
  distance := (b.seq + SEQ_MOD - a.seq) % SEQ_MOD;
  if distance = 0 then
    return a.lane = LANE_F & b.lane = LANE_T;
  end;
  return distance < SEQ_MOD / 2;
end;

function other(l : lane_t) : lane_t;
begin
  if l = LANE_F then
    return LANE_T;
  end;
  return LANE_F;
end;

function find(l : lane_t; loc : loc_t) : 0..SLOTS;
begin
  for i : 0..SLOTS - 1 do
    if i < live & ev[i].lane = l & ev[i].loc = loc then
      return i;
    end;
  end;
  return SLOTS;
end;

function count_in(q : quarter_t) : count_t;
var
  n : count_t;
begin
  n := 0;
  for i : 0..SLOTS - 1 do
    if i < live & quarter_of(ev[i].seq) = q then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Some event of the other lane in a stage the RTL compares against is older by key
function older_elsewhere(i : 0..SLOTS - 1; with_issue : boolean) : boolean;
var
  j : 0..SLOTS;
begin
  j := find(other(ev[i].lane), AT_LOOKUP);
  if j < SLOTS & key_older(ev[j], ev[i]) then
    return true;
  end;
  j := find(other(ev[i].lane), AT_ISSUE);
  return with_issue & j < SLOTS & key_older(ev[j], ev[i]);
end;

procedure retire(i : 0..SLOTS - 1);
begin
  for k : 0..SLOTS - 2 do
    if k >= i & k + 1 < live then
      ev[k] := ev[k + 1];
    end;
  end;
  undefine ev[live - 1];
  live := live - 1;
end;

startstate "reset"
begin
  undefine ev;
  live := 0;
  list_count := 0;
  resident := false;
  fetching := false;
  seq_now := 0;
  hold_r := false;
  for q : quarter_t do
    count_r[q] := 0;
  end;
  for l : lane_t do
    port_used[l] := false;
    own_accept[l] := false;
  end;
end;

-- Cycle boundary: the sequence advances after a cycle with an acceptance, and the hold for
-- the next cycle is computed from the counts registered a cycle earlier

rule "clock"
  true
==>
var
  seq_nxt : seq_t;
begin
  seq_nxt := seq_now;
  if port_used[LANE_F] | port_used[LANE_T] then
    seq_nxt := (seq_now + 1) % SEQ_MOD;
  end;
  hold_r := HOLD_ENABLED & seq_nxt % QUARTER = 0
            & count_r[(quarter_of(seq_nxt) + 2) % (SEQ_MOD / QUARTER)] > 0;
  for q : quarter_t do
    count_r[q] := count_in(q);
  end;
  seq_now := seq_nxt;
  for l : lane_t do
    port_used[l] := false;
    own_accept[l] := false;
  end;
end;

ruleset l : lane_t do
  rule "accept"
    !hold_r & !port_used[l] & live < SLOTS & find(l, AT_LOOKUP) = SLOTS
  ==>
  var
    i : 0..SLOTS - 1;
  begin
    -- A receive event ranks before a completion taken in the same cycle
    i := live;
    if l = LANE_F & own_accept[LANE_T] then
      i := live - 1;
      ev[live] := ev[i];
    end;
    ev[i].lane := l;
    ev[i].seq := seq_now;
    ev[i].loc := AT_LOOKUP;
    undefine ev[i].list_pos;
    live := live + 1;
    port_used[l] := true;
    own_accept[l] := true;
  end;
end;

-- Events of other QPNs only advance the sequence. Leaving them out of the counts makes holds
-- rarer, so the order checks below lose nothing by it.

ruleset l : lane_t do
  rule "accept for another QPN"
    !hold_r & !port_used[l]
  ==>
  begin
    port_used[l] := true;
  end;
end;

-- Lookup, a cycle after acceptance: hit into the issue stage, or append to the list (a first
-- miss starts the fetch)

ruleset l : lane_t do
  rule "lookup"
    find(l, AT_LOOKUP) < SLOTS & !own_accept[l] & !older_elsewhere(find(l, AT_LOOKUP), false)
    & (!(resident & list_count = 0) | find(l, AT_ISSUE) = SLOTS)
  ==>
  var
    i : 0..SLOTS - 1;
  begin
    i := find(l, AT_LOOKUP);
    if resident & list_count = 0 then
      ev[i].loc := AT_ISSUE;
    else
      if !resident & list_count = 0 then
        fetching := true;
      end;
      ev[i].loc := IN_LIST;
      ev[i].list_pos := list_count;
      list_count := list_count + 1;
    end;
  end;
end;

-- Memory answers after any number of cycles

rule "fill"
  fetching
==>
begin
  fetching := false;
  resident := true;
end;

rule "replay"
  resident & list_count > 0
  & exists i : 0..SLOTS - 1 do
      i < live & ev[i].loc = IN_LIST & ev[i].list_pos = 0 & find(ev[i].lane, AT_ISSUE) = SLOTS
    endexists
==>
begin
  for i : 0..SLOTS - 1 do
    if i < live & ev[i].loc = IN_LIST then
      if ev[i].list_pos = 0 then
        ev[i].loc := AT_ISSUE;
        undefine ev[i].list_pos;
      else
        ev[i].list_pos := ev[i].list_pos - 1;
      end;
    end;
  end;
  list_count := list_count - 1;
end;

rule "evict"
  resident & live = 0 & !fetching
==>
begin
  resident := false;
end;

-- Issue: the event leaves the compared stages and takes effect

ruleset l : lane_t do
  rule "issue"
    find(l, AT_ISSUE) < SLOTS & !older_elsewhere(find(l, AT_ISSUE), true)
  ==>
  var
    i : 0..SLOTS - 1;
  begin
    i := find(l, AT_ISSUE);
    assert i = 0 "event applied out of acceptance order";
    retire(i);
  end;
end;

invariant "every outstanding pair is ordered correctly by its keys"
  forall i : 0..SLOTS - 1 do
    forall j : 0..SLOTS - 1 do
      (i < j & j < live) -> key_older(ev[i], ev[j])
    endforall
  endforall;

invariant "the registered counts never miss an old event"
  forall q : quarter_t do count_r[q] >= count_in(q) | q = quarter_of(seq_now) endforall;

liveness "an order hold ends"
  !hold_r;

cover "order hold"
  hold_r;

cover "an event waits in the list while the sequence passes half the wrap"
  exists i : 0..SLOTS - 1 do
    i < live & ev[i].loc = IN_LIST & (seq_now + SEQ_MOD - ev[i].seq) % SEQ_MOD >= SEQ_MOD / 2 - 1
  endexists;
