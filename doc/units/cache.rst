Context cache and lanes
=======================

The context cache holds the working copy of every resident QP context and runs the two lanes that
change it. Lane F takes receive events and commands, and lane T takes completions, sweeper visits
and doorbells. Both lanes read and write the same lines, so most of this page is about how they
share the arrays without losing an update or applying two events of one QP out of order. Misses go
to the miss unit (see :doc:`memory`), and the arithmetic lives in the plug-ins ``gv_rp_cut``,
``gv_catchup`` and ``gv_pacer`` (see :doc:`rp` and :doc:`tx`).

.. list-table:: Modules
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Job
   * - ``gv_ctx_cache``
     - Wrapper: tags, arrays, both lanes, the miss unit and the plug-ins
   * - ``gv_cache_pkg``
     - Line index, order key and the views the lanes exchange
   * - ``gv_ctx_tags``
     - Tags, one copy per lookup port, and the clear walk after reset
   * - ``gv_ctx_arrays``
     - NP array (two copies, fill entry, one write register), stale array, RP and TX arrays
   * - ``gv_ctx_ram``
     - RP or TX array: four banks, a write register per requester, read bypass
   * - ``gv_bank_sched``
     - Read and write ports of the RP and TX banks, reserved at issue
   * - ``gv_ctx_hazard``
     - Order and scoreboard checks for every issuing slot, victim checks for fills
   * - ``gv_ctx_dispatch``
     - Port gating, sweep admission and the scrub drain, around ``gv_ctx_order``
   * - ``gv_ctx_order``
     - Sequence counter, outstanding events per quarter of the key space, order hold
   * - ``gv_park_arb``
     - Park queues of the three lookup slots and the single park port
   * - ``gv_lane_f``
     - Lane F input, lookup, NP read, CE and CNP decisions
   * - ``gv_cut_path``
     - Lane F RP path: issue of cuts and commands through ``gv_rp_cut``, chaining, command results
   * - ``gv_cut_queue``
     - Cut queue: issue window of leaders and backlog with follower bits
   * - ``gv_main_slot``
     - Lane T main slot with ``gv_catchup`` and ``gv_pacer``
   * - ``gv_lane_t``
     - Main slot control: completions and sweeper visits, credits, wheel outputs
   * - ``gv_issue_window``
     - Issue window of either lane T slot, with the main slot's alternate pick
   * - ``gv_byte_step``
     - Byte counter step of a completion after its catch-up
   * - ``gv_lane_t_light``
     - Lane T light slot: doorbells, fills and evictions
   * - ``gv_db_stages``
     - Doorbell stages after the issue, insert and return queues

Lines, tags and arrays
----------------------

A QPN maps to a set by folding its upper bits onto its lower bits (``set = qpn[low] ^ qpn[high]``),
so QPs with consecutive numbers land in different sets. A line is addressed by its way and set, and
the way is also the bank of the RP and TX arrays. The tag is the upper part of the QPN, and the QPN
of any tag can be rebuilt from its tag and set, which the victim choice needs.

.. list-table:: Arrays (large build; the small build has a quarter of the sets)
   :header-rows: 1
   :widths: 18 22 20 40

   * - Array
     - Word
     - Organisation
     - Users
   * - Tags
     - 4 ways of {valid, 8-bit tag}
     - 1,024 sets, 3 copies
     - Each lookup slot reads its own copy; only fills write, all copies at once
   * - NP
     - {qp_valid, gen, np_line_t}, 36 bits
     - 4 banks of 1,024, 2 copies
     - Copy 1 read by lane F, copy 2 by sweeps, fills and evictions; one write port per bank
   * - Stale
     - 16 requests {gen, stale, kill}, 48 bits
     - 256 words, 2 copies
     - Read beside the NP copies; only sweeps and fills write, one per cycle
   * - RP
     - ``rp_ctx_t``, 124 bits
     - 4 banks of 1,024
     - Cut path, main slot, doorbells (rc) and fills
   * - TX
     - ``tx_ctx_t``, 38 bits
     - 4 banks of 1,024
     - Commands, main slot, doorbells and fills

The NP word carries a copy of the QP's validity (``qp_valid``) so that lane F can decide a CE or CNP
from the NP array alone. Only commands and fills change it, and it always equals
``state != INVALID`` in the TX array (an assertion in the cut path checks this for every command).

Lane F may write the NP array in every cycle (a CE mark that asks for a CNP writes ``t_last_cnp``,
a handled CNP the hold copy), and each NP bank has one write port. A sweeper visit only ever sets
``np_stale`` and clears ``cut_live``, so we keep it out of the NP array. It leaves its change as a
request in the stale array, which lane F never writes, and every reader applies a pending request
to the NP word it reads.

A request applies while its ``gen`` equals the ``gen`` bit of the line's NP word. The value every
reader works with, the NP view (``gv_cache_pkg::np_view``), is the word with ``np_stale`` set by an
applying ``stale``, ``cut_live`` cleared by an applying ``kill``, and ``gen`` the inverse of the
request's. Lane F and commands write back the view they have changed, so the written word no longer
matches the request. The write folds the request into the word and retires it without touching the
stale array. A handled CNP that writes the hold copy therefore keeps a visit's ``np_stale``, and a
CE mark keeps its ``cut_live``.

A visit ages the view as before. When its QP is valid and the view changes, it writes the request
{``gen`` of the NP word it read, aged ``np_stale``, inverse of aged ``cut_live``}, which applies to
exactly that word and carries every earlier request of the line. A fill clears its line's request.
Both write in the cycle after their NP copy 2 read, in which they also read the stale word, and the
bank scheduler gives that read to one slot per cycle, so the stale array has one writer per cycle.
The writer merges its line into the word it read and writes the whole word to both copies. Reads
forward the stale write register and the word landed in the previous cycle, so a read returns every
request made up to its own cycle (``a_request_seen_lane_f``, ``a_request_seen_sweep``).

For example, line (way 1, set 40) holds ``gen`` 0, ``np_stale`` 0 and ``cut_live`` 1, and its
request has ``gen`` 1, so it does not apply. A visit finds both ages past their limits and writes
{0, 1, 1}. Every reader now sees ``np_stale`` 1 and ``cut_live`` 0. A handled CNP of the QP then
writes ``t_cut = now``, ``cut_live`` 1, ``np_stale`` 1 and ``gen`` 1, which retires the request.

A visit waits for every older lane F event of its QP, CE marks included. A lane F write in the
visit's read cycle is forwarded to the visit, and a lane F read in the cycle the visit makes its
request, or later, gets the request. The one lane F event in between reads in the visit's read
cycle and decides in the cycle the visit makes its request, from the same view and without the
request. That event is younger than the visit, and its decision is the same either way, because
the visit sets ``np_stale`` only for a CNP age of at least ``NP_INTERVAL`` (and below 2^15) and
clears ``cut_live`` only for a cut age of at least ``HOLDOFF``, and the event's ages are a few ticks
larger. Only its written word lacks the visit's change. The stale write register therefore moves
the request onto that word in the next cycle: the request takes the word's ``gen`` and drops the
field lane F replaced, so a CE mark's write ends a stale request and a handled CNP's hold write a
kill request (``i_np_write_mark`` tells the two apart).

A fill writes a whole NP word, which waits in the fill entry for a cycle in which lane F and
commands leave its bank alone. Every NP reader forwards from the entry while it waits and in the
cycle it is written, and any NP write of the line, lane F's or a command's, drops it, because that
write holds a view of the entry's word. An entry that has waited 8 cycles claims a cycle.
``o_np_claim`` keeps lane F from taking a receive event, a command or a replay in the next cycle, so
its decide stage is empty three cycles later and the entry lands there. The claim repeats every
fifth cycle while the entry waits, because a command's NP write can take the free cycle. An entry
thus lands no later than 23 cycles after its fill, which ``a_fill_entry_bound`` checks, and a fill
behind it waits less than the 16 cycles after which a starving fill closes the doorbell, completion
and command readies. A fill follows a miss, so with every
context resident nothing claims a receive cycle (``a_claim_for_fill``).

For example, a fill posts its NP word for (way 1, set 40) in cycle 100 while CE marks of a QP in way
1 are decided in every cycle. The entry is pending from cycle 101 and 8 cycles old in cycle 109,
where it claims. The receive credit is low in cycle 110, lane F's decide stage is empty in cycle 113,
the entry lands there and its word reaches bank 1 in cycle 114.

The stale array costs four 128 x 64 macros in the large build and two 64 x 64 in the small build,
and the NP word's ``gen`` bit fits in the padding of the NP macros (eight 128 x 64 per bank and
copy, 64 in all). The table gives the changed units synthesized alone in the large build
(``make synth SYNTH_TOP=<module>``) before and after the stale array. Lane F alone misses the clock
with the unit synthesis's input and output delays both times, because its decide path runs from
``gv_ctx_arrays`` back into it. Inside ``gv_ctx_cache`` that path, from the NP macros through lane F's
decision to the NP write register, has 271 ps of slack (381 before), and the stale write register
has 179 ps. The stale copy 2 read selects sit on the NP copy 2 read path of lane T's issue, which
is the worst path of the cache before and after.

.. list-table:: Cells without macros, macros and worst slack at the slow corner, 1,667 ps
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Module
     - Cells before
     - Slack before (ps)
     - Cells after
     - Slack after (ps)
   * - ``gv_ctx_arrays``
     - 11,612 (160 macros)
     - 723
     - 12,653 (164 macros)
     - 658
   * - ``gv_lane_f``
     - 2,031
     - -372
     - 1,907
     - -431
   * - ``gv_lane_t``
     - 11,750
     - -414
     - 11,714
     - -344
   * - ``gv_lane_t_light``
     - 10,424
     - 62
     - 10,379
     - 62
   * - ``gv_ctx_hazard``
     - 21,533
     - -76
     - 20,870
     - -67
   * - ``gv_ctx_cache``
     - 171,848 (236 macros)
     - -970
     - 171,192 (240 macros)
     - -898

Every write is registered before it reaches the macros, so their write pins are driven from flops.
The NP array has one write register for lane F and commands, which the lanes also read as
``o_np_last``, and a landed fill entry is written from its own register in the next cycle. The
landing rules leave one writer per bank at most, so each bank picks its write with an AND-OR.
``gv_ctx_ram`` gives each of the three RP and TX requesters its own write register, which reaches
its bank through a one-hot bank select. A word therefore lands a cycle after it is presented. The
scheduler lets one requester read and one write each bank in a cycle, so a read meets at most one
landing word. The lanes decide their reads late in the cycle, after the bank grant, so the read
requests drive only the macro pins and a few registers. Each bank registers its read address and
whether it was read, next to its write address and enable, and compares them in the next cycle. The
compare is shorter than the macro's access time (218 ps), so it adds nothing to the read data path.
When the reader's set matches, the read data of the next cycle comes from the bank's copy of that word
(``landed_r``) instead of the macro. The lanes thus see the timing of an unregistered write, and the
scoreboard and the bank tables need no extra cycle. Read data is valid in the cycle after the read
only, which is when every lane takes it.

For example, the main slot writes line (way 2, set 17) in cycle 10 and the cut path reads it in
cycle 11. In cycle 11 the word sits in the main slot's write register and goes into bank 2, so bank
2 sees a read and a write of set 17. In cycle 12 the cut path gets bank 2's ``landed_r``, while the
macro still returns the old word.

.. list-table:: ``gv_ctx_ram`` registers (one set for RP, one for TX)
   :header-rows: 1
   :widths: 22 22 56

   * - Register
     - One per
     - Holds
   * - ``wbank_r``
     - Requester
     - One-hot bank of the registered write, zero when there is none (reset)
   * - ``wset_r``, ``wdata_r``
     - Requester
     - Set and word of the registered write, loaded in every cycle
   * - ``landed_r``
     - Bank
     - The word written to the bank in the previous cycle, which a matching read returns
   * - ``raddr_r``, ``waddr_r``
     - Bank
     - Read and write set of the previous cycle, loaded in every cycle
   * - ``read_any_r``, ``write_any_r``
     - Bank
     - The bank was read or written in the previous cycle (reset)
   * - ``bank_r``
     - Requester and bank
     - The read of the previous cycle went to that bank (reset)

Read data passes two AND-OR levels. Each bank picks ``landed_r`` or its macro word by the compare
above, and each requester picks the word of its bank by ``bank_r``. Inside ``gv_ram_1r1w`` the row
of a read is registered one-hot as well, so the tiles of a bank are combined by one more AND-OR
level. Every NP bank keeps its ``landed_r`` as well, and the two NP outputs choose between the
banks' ``landed_r`` and macro words in the same way. Lane F's NP copy is read from lane F's own
registers, so its selects are registered in the read cycle. Copy 2 is read by lane T after the
grant, so it registers its read line and makes the compares of the NP word and of the stale word in
the output cycle, as the RP and TX banks do.

The cache's own glue sits in its parts. The arrays pick between the lane F and command NP writes
and between the two lane T readers of copy 2, dispatch steers lane T replays to the slot of their
kind and gates the sweeper port, and the park arbiter forms the fill handshake. Only the take-next
compares of the window lines and ``cut_first_key_r`` remain in ``gv_ctx_cache``.

A tag lookup compares the set word with the tag in the cycle after its read. An install of the
read cycle comes from a register and one of the compare cycle straight from the install port. The
clearing walk is not forwarded in the compare cycle, because no lookup overlaps it, and leaving it
out keeps its select off the path from the install set to ``o_hit``, the latest path of the unit.
A QPN is resident in one way at most (an assertion checks this), so the hit way is an OR of the
matching ways.

The figures below are each module synthesized alone with ``make synth SYNTH_TOP=<module>
SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=200``, before and after these changes. Most of the
saving in ``gv_ctx_arrays`` is the row multiplexers of the RAM wrapper, which every other user of
``gv_ram_1r1w`` over macros gets too.

.. list-table:: Cells without macros and worst slack at the slow corner, 1,667 ps
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Module
     - Cells before
     - Slack before (ps)
     - Cells after
     - Slack after (ps)
   * - ``gv_ctx_arrays``
     - 16,524
     - 681
     - 10,938
     - 717
   * - ``gv_ctx_tags``
     - 3,053
     - 69
     - 2,211
     - 135

Lane F
------

Lane F takes one event per cycle: a receive event first, then a command, then a replay from the
miss unit. Nothing in lane F stalls, and its compare stage is part of the dispatch stage described
below.

.. list-table:: Lane F stages (cycle 0 is the cycle the event is taken)
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 0
     - Acceptance at the port, input choice, tag read of the event's set
   * - 1
     - Compare with the tags (and the installs of cycles 0 and 1), CAM and park-queue check. A hit
       continues, anything else is parked.
   * - 2
     - NP read (copy 1)
   * - 3
     - Decide with forwarding, NP write, CNP request push, cut queue push

The decision uses ``gv_pkg::np_wants_cnp`` for a CE and ``gv_pkg::in_holdoff`` for a CNP. A handled
CNP writes the hold copy ``{t_cut = now, cut_live = 1}`` in cycle 3, so the next CNP of the same QP
already sees the cut in flight. Forwarding closes the one-cycle loop: the value read in cycle 2 is
replaced by the NP write of cycle 2 when it hits the same line, a pending fill entry wins over
both, and the line's stale request is applied last. A QP can take a CE in every cycle.

The receive and command readies are credits (see Dispatch). A replay takes a cycle in which no
port event arrives, and a replay refused for a port event has the next cycle to itself, because
both readies are low for it. Replays need no park room, because a replay always hits (its line is
pinned by the miss unit until the list has drained). While a command runs they wait for its answer,
unless the command itself parked, in which case they are taken so that the command's own list can
drain. An assertion checks both rules.

Cut path
--------

Handled CNPs and commands wait in the cut queue, which has two parts: an issue window of four
entries and a 16-entry backlog. The window holds leaders only, that is entries with no older entry
of their QP anywhere in the queue, so its four entries always belong to four different QPs. Every
other entry waits in the backlog in acceptance order, and each backlog entry carries a follower bit
that says whether an older entry of its QP is still queued. A window entry may issue when every
older lane T event of its QP has issued and no older write to its line is pending (see Chained cuts
for the one exception). The oldest such entry goes first, by acceptance order and not by its place
in the window. Only the window entries have hazard checks, four slots fed from flops. The pick is
one-hot, and the age order of the four entries and the flags the pick uses besides the hazard checks
come from flops, so the late ready bits pass only AND-OR levels on their way to the bank request.
They reach the queue's next state the same way. The queue forms every select of its next state once
for each of the five issue options (no issue, or an issue from one of the four window slots) from
flops and the push, and the pick only chooses one. This includes the one-hot position of the oldest
backlog follower of each window entry's line. Every entry that can land in the window is aged, that
is given its ``since`` and flags of the next cycle, before these selects.

An entry also waits while the main slot operation issued two cycles earlier sits on the entry's bank.
That operation booked its RP write for the cycle in which the cut would write, so the bank scheduler
would refuse the cut anyway, and another window entry can take the cycle instead. For a command the
same holds for the main slot's TX write, nine cycles back. Without this rule the cut path lost 7% of
its issue cycles in ``CacheCnpBehindCompletionEveryQp``, and with it almost none.

.. list-table:: Cut queue registers (``gv_cut_queue``)
   :header-rows: 1
   :widths: 24 76

   * - Register
     - Holds
   * - ``window_r``
     - Up to four leaders in the order they entered the window, each with its command flag, QPN,
       tick, sequence number, line, firing count ``k``, the cycles since its predecessor issued
       (``since``, up to 15), whether that predecessor is a cut, and the chain and take flags for
       this cycle
   * - ``backlog_r``
     - Up to 16 entries in acceptance order, with the same fields and ``follower``
   * - ``window_count_r``, ``backlog_count_r``
     - Number of entries in each part

The queue changes in these steps in every cycle. A window has room when it holds fewer than four
entries or one of them issues in this cycle.

* Issue. The issued entry leaves the window, and the entries behind it close up.
* Release. In the same cycle the oldest backlog follower of the issued line becomes a leader, with
  the issued entry as its predecessor, and moves to the end of the window. It waits in the backlog
  as a leader instead when an older backlog leader is waiting for room, which happens only while
  the window is full, and that leader takes the free entry.
* Move. When the window has room and a backlog leader is waiting, the oldest one moves to the end
  of the window, and the backlog closes the gap.
* Push. Lane F pushes in its decide stage. The new entry is a follower when its line matches a
  backlog entry or a window entry other than the one issuing now (a queued entry pins its line, so
  the line stands for the QP). A leader goes into the window behind the released follower when
  there is room for both and no backlog leader is waiting. Everything else goes to the end of the
  backlog. A leader pushed in the cycle its line's entry issues takes that entry as its
  predecessor, and one whose line is in the cut pipe's stages 1 to 7 takes the youngest such stage.
* Count. Every entry's ``since`` grows by one, up to 15, and its chain and take flags are set for
  the next cycle. A follower released in its predecessor's issue cycle, or a CNP pushed in that
  cycle, therefore sits in the window a cycle later with ``since = 1``.

At most two entries enter the window in a cycle, a released follower and a push behind it. A QP
whose cuts pile up therefore holds one window entry, and up to three other QPs issue beside it. For
example, with eight handled CNPs of QP 10 and then one of QP 9, the first cut of QP 10 and the cut
of QP 9 are both in the window, and the other seven cuts of QP 10 wait in the backlog as followers.
When the first cut of QP 10 issues, the second takes its place at the end of the window, behind the
cut of QP 9. It is older than the cut of QP 9, so it goes first whenever both are ready.

The age order matters most when handled CNPs arrive in every cycle. A follower whose CNP came ``g``
cycles after its predecessor's has at most ``g`` firings between the stamps at ``TIMER`` 1 and
``TB_SHIFT`` 0, and fewer at any other setting, and its chain rules let it issue ``g`` cycles after
its predecessor (see Chained cuts). When the queue issues in acceptance order, one cut per cycle,
the ``g - 1`` cuts accepted between the two fill exactly those cycles, so every cut is ready by its
turn and no issue cycle is lost. A pick in window order would let younger leaders of other QPs pass
a released follower, which then meets its own successor's distance rule late, and at ``TIMER`` 1
the issue cycles lost this way pile up in the queue until the receive credit closes. For example,
CNPs of QP 1, QP 1 and QP 3 are taken in three consecutive cycles while the queue is backed up. The
first cut of QP 1 and the cut of QP 3 lead in the window, and the second cut of QP 1 waits in the
backlog. When the first one issues, the second enters the window behind the cut of QP 3, but it is
older and may chain a cycle later (``k = 1`` at ``TIMER`` 1), so it issues first.

A refused receive cycle leaves a cycle without a CNP, so the stamps of the CNPs on either side lie
one firing further apart than their turns in the queue, and a cut after it may wait a cycle for its
distance. Commands and lane T events of a QP also hold its cuts, so the argument covers streams of
handled CNPs only.

Lane T still waits for every older queued cut of its line. The check covers the window and the
backlog, 20 views in all, and the victim check of a fill covers both as well. A command's arguments
and full stamp wait in ``gv_cut_path`` from its push, since lane F admits one command at a time.

.. list-table:: Cut path stages (issue is cycle 4 at the earliest)
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Work
   * - issue
     - RP read, except for a chained cut or a take (and TX read for a command)
   * - issue + 1
     - ``gv_rp_cut`` takes the line (op CUT, or CATCHUP for a command)
   * - issue + 8
     - Result: RP write for a cut; for a command the whole context is applied, written back and
       answered on ``o_cmd_rsp``
   * - issue + 9
     - The cut's result in ``cut_result_r`` (``o_result``), for a follower or a lane T operation
       issued in the write cycle, whose read misses the word

The result leaves ``gv_rp_cut`` straight from its cut stage, because the write register of the RP
array is the next flop anyway.

A cut may pass one pending write that stops every other reader. When the main slot will write the
RP word of the cut's line in the next cycle, the cut may issue now, and a cycle later it takes the word
from the main slot's write port instead of the array read data, which still holds the old word. A
cut cannot issue in the cycle of that write, because the new word is then neither in the bank nor in
a write register that its read could match, so it issues in the cycle after, like every other
reader. Commands never take this path, since they also wait for the main slot's TX write.

A soft main slot write (``i_main_rp_wsoft``, from a sweeper visit or a completion that applies no
byte firing) leaves a cut's result the same whether the cut reads the word before or after it. A cut
may therefore issue in the cycle of such a write, and one issued in the cycle before takes the old
word from the array instead of the write port. The cut path also shows its own RP writes of the last
eight cycles (``o_written_views``, youngest first, commands marked as TX pending), from which lane T
tells that a completion read a word a cut wrote.

Chained cuts
~~~~~~~~~~~~

A cut that follows a cut of its own QP may issue one to seven cycles behind it, while the older cut's
RP write is still pending, instead of waiting for that write. It reads no RP word and takes
its pre-cut ``rc`` and alpha from a short computation on the older cut's values in ``gv_cut_link``,
the chain link, which replaces the catch-up between the two cuts. This works because a freshly cut
context is simple. The older cut (the predecessor) leaves ``t_stage = b_stage = byte_count = 0``,
``rt = P`` (the ``rc`` it cut from), ``rc = C = max(RMIN, P - drop)``, ``alpha_cut = upd(alpha)``
and ``t_ref`` at the tick of its stamp.

Lane F counts the firings between the two stamps in its decide stage. The hold copy's ``t_cut``
there is the stamp tick of the QP's last handled CNP, so with ``now`` the tick of the CNP's stamp,
``k = floor(((now - t_cut) mod 2^16) / TIMER)``. Lane F compares the age with ``j * TIMER`` for
``j = 1 .. 9``, kept in 20-bit registers, and stores ``k``, saturated at 9, with the entry. A window
entry has its chain flag set, and issues as a chained cut, when all of these hold.

* It is a CNP, and its predecessor (the last entry of its QP that issued) is a cut.
* ``k <= 8``.
* Its predecessor issued ``d`` cycles ago, with ``dmin(k) <= d <= 7`` (table below).
* Every older lane T event of its QP has issued. Such an event between the two cuts could only issue
  after the first cut's write, so any completion, sweeper visit or doorbell of the QP between them
  stops the chain.

.. list-table:: Smallest chain distance
   :header-rows: 1
   :widths: 40 30 30

   * - Firings ``k``
     - ``dmin(k)``
     - Alpha decay steps done
   * - 0, 1
     - 1
     - up to 1
   * - 2
     - 2
     - up to 2
   * - 3, 4
     - 3
     - up to 4
   * - 5, 6
     - 4
     - up to 6
   * - 7, 8
     - 5
     - up to 8

The queue keeps ``d`` in every entry as ``since``. A follower is released in its predecessor's
issue cycle, so its ``since`` is right from then on, in the backlog as well as in the window, and a
CNP pushed in that cycle leads from there. Either one can issue a cycle after its predecessor, at
``d = 1``. A ready older entry of another QP goes first, and a follower that loses its ``d = 1``
cycle chains at a later distance. A leader pushed later finds its predecessor in the cut pipe. The
chain flags for the next cycle are formed from these fields, so the flag that goes into the hazard
check comes from a flop. The last chain cycle (``since = 7``) belongs to one entry at most, because
one entry issued seven cycles ago. It has no priority, since an entry that misses it takes the
predecessor's result a cycle later.

A follower at ``d = 7`` issues in its predecessor's multiply stage, so its ``k`` would reach
``gv_rp_cut`` a cycle too late to mark the predecessor for the link. The queue marks it instead. In
every cycle the window entry in its last chain cycle drives ``o_late_mark`` and its ``k`` on
``o_late_firings`` straight from its flags, and ``gv_rp_cut`` takes them as ``i_late_mark`` and
``i_late_firings`` beside the op in its multiply stage. The mark goes out whether or not the entry
issues, because the pick comes too late for it, and a link formed for a follower that then waits is
simply not loaded. A CNP pushed while its predecessor is in pipe stage 6 is in the window a cycle
later with ``since = 7`` and is marked the same way. An entry that spends that cycle in the backlog
is not marked and can only take the result at ``d = 8``.

For a chained cut ``gv_ctx_hazard`` ignores the pending writes of the cut pipe on its line. Within
seven cycles of a cut of the line they can only be that cut and older links of the same chain,
because a command or a lane T operation of the line waits for a cut write. The main and light slot
checks stay, although they cannot match.

The link works on the nested floors of the catch-up (see :doc:`rp`). Firing ``i`` of the follower
(``i = 1 .. k``) sets ``t_stage = i`` and is fast recovery while ``i <= STAGE_F`` and additive above,
since ``b_stage = 0``, so ``rt_i = min(RMAX, P + RATE_AI * max(0, i - STAGE_F))`` depends on ``P``
alone, and

    ``rc_f = floor((C + S) / 2^k)``, with ``S = sum over i of rt_i * 2^(i-1)``.

The cut itself is one product in the multiply stage. Since ``P - floor(P a / 2048)`` equals
``ceil(P (2048 - a) / 2048)``, the link sums ``Q = 2048 P + 2047 - P a`` and takes ``C' = Q >> 11``.
The cut is clamped when ``Q < 2048 RMIN``, which is the sign of a second add on the same carry-save
words, and the cut stage only selects ``C = max(RMIN, C')``. The rows are the radix-4 Booth digits of
``a`` with their sign turned, so each row is 0, ``P`` or ``2P`` of either sign and no multiple of
alpha needs an add. The top digit of a 10-bit ``a`` is 0 or 1, so it merges with ``2048 P`` into one
row of ``P`` or ``2P``. That leaves six rows and three carry-save levels.

For a follower two or more cycles behind, the link forms ``X = P + S`` beside the predecessor's
multiply, as ``P * 2^k`` plus the rows ``(rt_i - P) * 2^(i-1)``, kept in carry-save form. Each
``rt_i - P`` is ``RMAX - P`` or the static step ``RATE_AI * max(0, i - STAGE_F)``, whichever is
smaller. The steps are kept in 23-bit registers, with a flag for a step that reaches ``RMAX`` and
otherwise ``RMAX`` less the step, so the choice is one compare of ``P``. The cut stage adds
``C - P`` to the two words with one carry-propagate add and shifts the sum by ``k``. ``X`` is below
``2^28`` because ``k <= 8``.

A follower one cycle behind (``d = 1``) multiplies in its predecessor's cut stage, so its operand is
formed in the predecessor's multiply stage from the same rows. For ``k = 0`` it is ``C``. For
``k = 1`` it is ``floor((C + T) / 2)`` with ``T = min(RMAX, P + RATE_AI * max(0, 1 - STAGE_F))``.
The nested floors make this ``floor((Q + 2048 T) / 4096)``, which is one more row and a third add, or
``floor((RMIN + T) / 2)`` when the cut is clamped. ``T`` and ``RMIN + T`` come from adds of ``P`` and
static values beside the rows. A run of such followers, one per cycle, closes a loop in one cycle
through the operand register, the rows, their reduction, the add, the select by ``k`` and the clamp
select. To keep the loop short, the rows are formed twice, once from the catch-up's operands and
once from the operand register, whose alpha is already recoded into Booth digits. The select
between the two comes after the reduction, and every group of consumers of that select has its own
select flop.

The new alpha is ``decay^k(upd(alpha))``. The link forms ``upd(alpha)`` and the first decay step
beside the predecessor's multiply, which is all a ``d = 1`` follower needs, the second step in the
cut stage and two a cycle after that. ``upd`` only saturates at ``J = 0``, so the saturation is a
select by the gain and not by the carry of the add. Six link stages follow the pipe, one per
predecessor, and the follower loads the one that matches its distance into the operand register the
cycle before its multiply stage. The last two only hold the operand for followers six and seven
cycles behind. The operand register has no enable, because an enable would put one more gate into
the loop.

.. list-table:: One chain link, cycles after the predecessor's issue ``I``
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Work
   * - ``I``
     - Predecessor issues
   * - ``I + d``
     - Follower issues, ``1 <= d <= 7``. Its ``k`` and ``d`` reach ``gv_rp_cut`` with its op a
       cycle later, where they mark the predecessor for the link.
   * - ``I + 7``
     - Predecessor's multiply stage. The rows of ``Q`` and ``X``, ``upd(alpha)`` and the first
       decay step, and the operand of a follower with ``d = 1``. A follower with ``d = 7`` is
       still in the window, and the cut path gives its ``k`` with ``i_late_mark``.
   * - ``I + 8``
     - Predecessor's cut stage and RP write. The link's ``rc_f`` and second decay step.
   * - ``I + 9`` to ``I + 11``
     - Two decay steps per cycle
   * - ``I + d + 6``
     - The follower's operand register loads ``rc_f`` and alpha
   * - ``I + d + 8``
     - Follower's cut stage and RP write

For example, take ``STAGE_F = 1``, ``RATE_AI = 100``, ``RMAX = 5000``, ``RMIN = 100``, ``J = 4`` and
a predecessor with ``P = 4000`` and alpha 512. Its drop is 1000, so ``C = 3000`` and
``upd(512) = 544``. A follower three firings later has ``rt_i`` = 4000, 4100 and 4200, so
``S = 4000 + 8200 + 16800 = 29000`` and ``rc_f = (33000 - 1000) >> 3 = 4000``, which is what the
firings give one at a time (3500, 3800, 4000). Its alpha decays 544, 510, 478, 448, and its own cut
gives ``rt = 4000``, ``rc = 3125`` and ``alpha_cut = 484``. With ``RMAX = 4150`` the third target is
capped, ``S = 28800`` and ``rc_f = 3975``. ``k = 3`` needs ``d >= 3``. A follower one cycle later
across one firing uses ``Q = 4000 * 1536 + 2047 = 6,146,047``, so ``C' = 3000``, and with
``T = 4000`` it gets ``rc_f = floor((6,146,047 + 2048 * 4000) / 4096) = 3500`` and alpha 510.

A chained cut neither books nor reads the RP bank, so the bank's read port stays free for lane T.
It still runs through ``gv_catchup``, which only supplies the new ``t_ref`` (a cut restarts it at its
stamp), and ``gv_rp_cut`` ignores the word that the read port returns for it. In
``test_cut_chain_spacing`` a run of 16 cuts reads RP once, for its first cut, at every spacing up to
g = 8, and once per cut beyond.

A CNP whose predecessor is a cut may also issue in that cut's write cycle, eight cycles behind it,
whatever ``k``. A read would miss the word that lands a cycle later, so this take does not read or
book the RP bank either, and ``gv_cut_path`` gives its catch-up the predecessor's result from a
register (``cut_result_r``). The catch-up applies the ``k`` firings in full. This covers a follower
with nine or more firings and one that missed its chain cycles. An entry has this flag (``take``) at
``since = 8``, and the hazard check treats it like a chain flag. Any other cut or command waits for
the write as before, and a command never chains.
A cut behind a completion, sweep or command of its QP still waits for that operation's RP write,
less the one cycle of main slot forwarding.

Each unit synthesized alone with ``make synth SYNTH_TOP=<module>`` at the large build's defaults
gives the figures below, before and after the chain link. The cut path grows by the firing count,
distance and flags of its 20 entries, by ``cut_result_r`` and by the per-option selects of the
queue. Its latest path runs from the busy input of the alpha tables through the pick into the
``since`` of a backlog entry, and the bank request and the read line have at least 279 ps to spare.
With the queue's selects formed after the pick, raising the chain distance to 7 and adding the late
mark left 26 ps. The age order of the pick (see Cut path) adds the pairwise compares of the four
window sequence numbers. With it the cut path has 18,834 cells and 174 ps to spare, against 18,358
cells and 204 ps for the pick in window order in the same flow, and its latest path runs from the
push line through the push match into a window entry. ``gv_rp_cut`` grows by
``gv_cut_link`` (11,458 cells), which holds the two sets of Booth rows and their reduction, the
three 33-bit adds of the multiply stage, the rows and carry-save sum of ``X``, the add of the cut
stage, eight decay steps, six link stages and the static steps. The alpha and digit flops that feed
the rows come in four copies each, because every alpha bit drives about 40 partial product bits
after synthesis. The one-cycle loop into the operand register has 81 ps to spare, and the unit's
latest path is in the catch-up.
Timing in the block depends on more than these units, and the full build was not synthesized for
this change.

.. list-table:: Cells without macros and worst slack at the slow corner, 1,667 ps
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Module
     - Cells before
     - Slack before (ps)
     - Cells after
     - Slack after (ps)
   * - ``gv_cut_path`` with ``gv_cut_queue``
     - 13,106
     - 188
     - 18,322
     - 204
   * - ``gv_rp_cut`` with its catch-up, alpha tables and link
     - 14,346
     - 80
     - 23,921
     - 60

Latency bounds
~~~~~~~~~~~~~~

The requirement allows 20 cycles from the receive handshake to the RP write of the new rate on a
hit. Lane F takes the CNP in the cycle of the handshake, so the intake adds nothing. On a busy line a
completion of the same QP is ahead of the cut in lane T, and the worst case has lane F take the CNP
one cycle after the completion port took the completion. Counting from the cycle lane F takes the
CNP, the completion issues in cycle 1 and the main slot writes its RP word in cycle 11, so the cut
issues in cycle 10 and writes in cycle 18. The sum is an upper bound, because a CNP that reaches lane
F one cycle after a completion was taken at the receive port no later than that completion, and is
therefore the older event, which the cut never waits for.

The bound holds for a completion or doorbell that is still queued behind dispatch as well, because
every event reaches its compare stage in the cycle after its acceptance. ``dv/unit/cache_skid``
queues completions of three other QPs of one bank ahead of the QP's own, or doorbells of other QPs
ahead of its doorbell, and then takes a CNP of the QP one cycle later (see Verification).

.. list-table:: CNP to new rate on a hit, in cycles (``make test``: ``dv/unit/cache`` idle, ``dv/unit/cache_latency`` busy)
   :header-rows: 1
   :widths: 60 20 20

   * - Step
     - Idle line
     - Busy line
   * - Receive intake, handshake to lane F
     - 0
     - 0
   * - Lane F: tag read, compare, NP read, decision and cut queue push
     - 4
     - 4
   * - Wait in the cut queue for the main slot's RP write
     - 0
     - 6
   * - RP read at issue
     - 1
     - 1
   * - Catch-up in ``gv_rp_cut``
     - 6
     - 6
   * - Multiply ``rc * alpha``, then the cut stage drives the RP write
     - 1
     - 1
   * - Total
     - 12
     - 18

Without the forwarded word the cut would wait two more cycles, and a register at the output of
``gv_rp_cut`` would add one to both figures. ``test_cut_beside_completion`` moves the CNP from three
cycles before to 14 cycles after the completion. From lane F it measures 12 cycles up to an offset
of 0, 18 at 1, one less for every further cycle down to 12 at 7, 13 at 8, where the cut meets the
main slot's write cycle and waits for the cycle after, and 12 from 9 on.

Queued cuts of other QPs add to these figures only when they are older and ready in the same
cycles. A ready entry waits one cycle for each older ready entry, so a QP whose cuts wait for their
distance or for lane T never holds up a younger cut of another QP, while a run of older cuts that
become ready together goes first. A new leader finds room in the window while at most three other
QPs have cuts queued, however many cuts each of them has. When four other QPs hold the window, it
waits until one of them issues and every older backlog leader has moved in, released followers
included. When the four wait for completions of their own instead, each issues no later than the
busy line figure allows for its own CNP.

A QP's own cuts chain, so they do not wait for each other's writes. Stamps and cycles are tied by
``tick = c >> TB_SHIFT``, so a follower whose stamp lies ``k >= 1`` firings after its predecessor's
was accepted at least ``(k * TIMER - 1) * 2^TB_SHIFT + 1 >= k`` cycles later, and every follower at
least one cycle later. Since ``dmin(k) <= max(1, k)`` and every distance from ``dmin(k)`` to 7
chains for ``k <= 8``, a follower that issues as soon as its distance allows lands no later after its
own CNP than its predecessor did after its own. The same holds for ``k >= 9``, where the follower was
accepted at least nine cycles after its predecessor and takes its result eight cycles after it.

For example, with one QP's handled CNPs in consecutive cycles and ``k`` of 0 or 1 (``TIMER`` 1 and
``TB_SHIFT`` 0 give ``k = 1``), CNP i is taken in cycle i and pushed in cycle 3 + i, beside its
predecessor's issue. Its cut issues in cycle 4 + i at ``d = 1`` and writes in cycle 12 + i, 12
cycles after its CNP however long the run. With CNPs every second cycle at ``TIMER`` 1 and
``TB_SHIFT`` 0 (``k = 2``), cut i issues in cycle 4 + 2i at ``d = 2`` and writes in cycle 12 + 2i.
With two CNPs seven cycles apart at the same settings (``k = 7``), the first is taken in cycle 0 and
its cut issues in cycle 4. The second is taken in cycle 7 and pushed in cycle 10, while the first cut
is in pipe stage 6. It is in the window in cycle 11 with ``since = 7``, marks the first cut in its
multiply stage, issues in the same cycle and writes in cycle 19, 12 cycles after its CNP. Five or
six firings cannot lie between CNPs seven cycles apart, because seven cycles hold seven ticks at
``TB_SHIFT`` 0 and at most four at any larger shift.

.. list-table:: Lane F to the cut's RP write for one QP's CNPs every g cycles at ``HOLDOFF`` 0 (``dv/unit/cache``)
   :header-rows: 1
   :widths: 34 22 22 22

   * - Test
     - Settings
     - CNPs
     - Cycles, every cut
   * - ``test_cut_chain_spacing``
     - ``TIMER`` 1, ``TB_SHIFT`` 0
     - runs of 1 to 24 at g = 1, runs of 16 at g = 2 to 10
     - 12
   * - ``test_cut_distance_seven_*``
     - ``TIMER`` 1, 2, 3, 4 and 8 at ``TB_SHIFT`` 0, ``TIMER`` 1 at ``TB_SHIFT`` 1
     - eight pairs at g = 7, with ``k`` of 7, 3, 2, 1, 0, and 3 or 4
     - 12
   * - ``test_cut_chain_consecutive``
     - ``TIMER`` 64, ``TB_SHIFT`` 4
     - runs of 1 to 24 at g = 1
     - 12

A receive stream of handled CNPs only needs one cut per cycle, and every cycle in which no window
entry can issue adds an entry to the queue for good. In acceptance order every cut of such a stream
is ready by its turn (see Cut path), so it loses issue cycles only to lane T, when a main slot RP
write is booked on the cuts' bank for their write cycle or a hard main slot write is pending on
their line. Over four QPs that is 1 to 7 of 20,000 cycles at the settings of
``TargetRxShortTimerAllCnps``, which the backlog absorbs.

Two cases still miss the bound or the receive target, and they are listed under Known limitations.
When completions and doorbells of a QP come between its cuts, each of them waits for the write of
the cut before it and the next cut waits for its issue. With receive traffic of mostly handled CNPs
every queued cut can then wait for lane T at once, and those issue cycles are lost for good as well.

A cut of QP q behind a completion of q that itself waits for an older cut of q is the second case.
When the completion applies no byte firing it is soft: it takes the first cut's result in that cut's
write cycle, and the second cut issues in the next cycle and lands 20 cycles after its CNP when the
two CNPs are one cycle apart. When the completion applies a byte firing, the second cut waits for
the completion's RP write and lands 27 or 28 cycles after its CNP, because its catch-up needs the
completion's result.

A command is stamped in the cycle lane F takes it, so it must not share that cycle with a receive
event. ``o_rx_hold`` rises with the command's valid and closes the receive credit a cycle later,
and the command ready rises in that cycle, so the two readies are never high together. The hold
stays high until the answer, which for a command that parked includes its whole context read.
After every answer the hold drops for one cycle, which opens the receive port between back-to-back
commands.

The command reads the NP line in cycle 3, follows any sweep update to that line while it waits, and
applies create, modify, destroy or read at the result stage. A destroy of a busy QP inserts a
tombstone in the same cycle. When the table is full it answers ``CMD_ERR_STATE`` without any change,
and ``gv_cmd`` issues it again after eight cycles, so at the registers the destroy waits until an
entry frees. A modify of a valid QP whose ``SET_RATE`` rate lies outside ``RATE_MIN`` to
``RATE_MAX`` answers ``CMD_ERR_ARG`` and writes nothing. The range check is registered in the cycle
after the command is taken, well before its result stage.

Lane T main slot
----------------

Completions and sweeper visits enter the main slot, completions first, then visits, then replays.
After the lookup an operation waits in a four-entry issue window (``gv_issue_window``). The oldest
entry that passes its checks issues, but never ahead of an older entry of its own QP. When the bank
scheduler refuses it, the oldest ready entry on another bank issues instead, so that a cut on one RP
bank does not cost the slot its cycle. Only entries without an older entry of their QP in the
window may pass, and events of different QPs may take effect in any order. After the issue every
stage is fixed. The bank of the offered entry comes from a select of its own, and the read ports
take the line of the offered entry or the alternate by the main grant alone, while the wide issue
select of the whole entry follows the alternate's grant. Neither the bank request nor the reads
then wait for the fan-out of the wide select, which lies on the cache's worst path. The large build
(``make synth``) has 234,802 cells and a worst slack of -733.1 ps with these selects, against
233,930 cells and -872.9 ps without them. Its worst path now runs from the light window through the
hazard checks, the light window's ready inputs and the bank scheduler into the cut queue.

``o_cpl_ready`` also goes low while six or more operations wait in the window and the insert
queue. The interface makes a completion's node eligible 24 cycles after the acceptance and
wants its grant 16 cycles later when nothing competes, 40 in all. The fixed path from the port to a
grant takes 33 cycles (two to the window, 17 stages, one in the insert queue and 13 in the wheel), so
we keep longer queues outside the port.

A sweeper visit is taken only in a cycle in which no completion is taken. So that a full completion
load cannot starve it, a visit that has waited four cycles closes the completion credit from the
next cycle until it is taken, which is at once unless the window or park room is short. The main slot sees a visit only
while a sweep slot is sure to be free, so a visit that waits for a sweep slot does not count toward
the four cycles.

.. list-table:: Main slot stages (p is cycles after the issue)
   :header-rows: 1
   :widths: 12 88

   * - p
     - Work
   * - 0
     - RP and TX read (and NP copy 2 for a sweep), no RP read for a marked visit or a take
   * - 1
     - Stray check, ``gv_catchup`` starts on the read word or a taken result, the soft test of a
       completion; a sweep ages its NP view and writes its stale request
   * - 2
     - A sweep raises a ``t_next`` older than now - SLACK
   * - 7 to 9
     - Byte step after the catch-up: add, compare and recovery (one add per stage)
   * - 10
     - RP write unless dropped, ``gv_pacer`` starts with the new rc
   * - 17
     - TX write, wheel re-insert (queued) or node free, tombstone clear for a stray

A sweep ignores an NP time that lies after its own stamp. That happens when a younger lane F event
wrote the line first, and without the check the wrapped age would set ``np_stale`` for the older
CE that still has to come. The check takes every age of 2^15 or more for such a time, so a visit
sets ``np_stale`` only for ages from ``NP_INTERVAL`` up to 2^15. This is where the register's limit
comes from, because some visit of every QP must fall in that range. The slot does not subtract the
times it reads. It forms the two ends of the range of times that have aged (now - 2^15 + 1 and now
less the limit) from flops, and each word the forward can pick is compared with both ends, so the
read data pass only compare trees and a select on their way to the NP port.

The slot registers ``i_cfg`` once and gives the copy to lane T, the catch-up and the pacer, so no
path of the unit starts at the configuration port. A write of a dynamic register therefore reaches
the main slot one cycle after it reaches the rest of the block, which the interface allows because
an event uses the value in force somewhere between its acceptance and the end of its processing.

Laid out alone, the slot does not meet timing yet. ``make synth SYNTH_TOP=gv_main_slot`` (flat)
gives 28,333 cells and a worst slack of -339.0 ps with 7 failing endpoints, against -489.9 ps and
188 before these changes. The worst path runs from the NP copy 2 read data (``i_np2_data``) through
the forward select and the age compares to ``o_np_sweep``, an input-to-output path that needs a
register before the port. The allowance's scaled product in the pacer (-55.5 ps) and the catch-up's
``s3_dist_r`` (-6.6 ps) follow.

Soft RP writes
~~~~~~~~~~~~~~

A visit changes the RP word only by a catch-up, and the catch-up of ``k1`` firings followed by one
of ``k2`` equals one of ``k1 + k2``, bit for bit. A completion that applies no byte firing adds a
catch-up and its bytes to ``byte_count``, which the next cut clears. A cut therefore computes the
same result from the word before such a write as from the word after it, and we call the write
soft. Cuts do not wait for soft writes, and they do not wait for the issue of older visits of their
QP either. They still wait for the issue of every older completion and doorbell, and a command
still waits for everything, because it also writes TX.

A visit is always soft. A completion is soft from its issue when its bytes are below
``BYTE_THRESH`` and the word it reads was written by a cut, so ``byte_count`` is 0. That is the case
when it takes a cut's result (see below), or when the cut path wrote the line in one of the eight
cycles before the issue (``o_written_views``), no command of the cut path wrote it in those cycles
and no fill wrote any line in them. No main slot write can fall between that cut's write and the
read. The completion waited for the TX writes of the main slot operations of its line, which come
seven cycles after their RP writes, so those RP writes came at least eight cycles before its issue
and before the cut's write. Otherwise a completion becomes soft in stage 2 when ``byte_count`` of the word it
read plus its bytes stays below ``BYTE_THRESH``. The catch-up leaves ``byte_count`` alone, so the
test needs no catch-up. A completion that applies a byte firing is never soft, and a younger cut
waits for its RP write as before.

The stage of a soft operation in which a younger cut of its line issues decides which write lands
last.

.. list-table:: A younger cut beside a soft main slot operation
   :header-rows: 1
   :widths: 22 78

   * - Cut issues at
     - Result
   * - p = 0 or 1
     - The cut writes at p = 8 or 9, before the operation, so the operation drops its RP write. Its
       pacer and TX write go ahead with the rc it computed. Only a visit can meet a cut at p = 0.
   * - p = 2
     - Both writes are due at p = 10 on one bank, so the bank scheduler refuses the cut, and the
       hazard check holds it for that cycle so that another window entry can issue.
   * - p = 3 to 10
     - The cut reads the word from before the operation's write and writes after it.
   * - p = 11 on
     - The cut reads the operation's word.

A cut that issues while an older visit of its line still waits in the main window marks the visit's
entry (``o_main_mark``, kept in the window). The cut's word carries a ``t_ref`` after the visit's
stamp, which the visit's catch-up would take for a wrap, and it already holds every change the
visit would make. A marked visit therefore neither reads nor books RP and writes no RP word, so it
takes no RP bank cycle from the cut path. Its TX read and write and its NP update go ahead.

An unmarked visit waits for older queued cuts and for cut writes in flight, like any other lane T
operation. We do not let it drop its write in favour of such a cut, because a doorbell reads rc
without a catch-up. Take a visit V of QP 5, then a doorbell D of QP 5, then a cut C, where a timer
firing lies between V and C. If V dropped its write because C was queued, D would read the rc
from before V's catch-up, while the model applies V first. C waits for D's issue and D for V's TX
write, so nothing else would repair the word in time. With the mark, such a doorbell cannot exist,
because C could not have passed V while D waited behind V.

Taking a cut's result
~~~~~~~~~~~~~~~~~~~~~

A main slot or light slot operation whose only remaining hazard is the RP write of a cut of its line
may issue in that write cycle. Its read would miss the word, which lands a cycle later, so in the
next cycle it uses the cut's result from ``o_result`` (``cut_result_r`` in ``gv_cut_path``) instead,
as a chained cut at distance 8 does, and it asks for no RP read at all. A command in the cut path's
write stage is never taken this way, because it writes TX as well.

The write cycle is the only cycle in which the operation can take the result, and a cut of its QP
behind it waits for its issue. So while a window entry can take (``i_first`` of
``gv_issue_window``), the window offers that entry and no other, and no alternate. The flags come
from flops (the cut pipe's write stage against the window lines), so they mask the late ready inputs
without a select after them. Lane T keeps its own copy of the write stage, loaded from the stage
before it because the pipe shifts every cycle, and forms ``o_main_drop`` again from the window's
sweep and mark bits, so neither reaches the take flags across the unit's ports. Assertions check
both copies against the cut path's and the hazard unit's signals. An entry that can take but is
not ready costs the slot that cycle.
Only one line is written per cycle and only the oldest entry of a QP is ready, so at most one entry
can take. The slot also goes ahead of the others at the bank scheduler in that cycle (see Bank
ports). Without this, a main slot that has an older visit of another QP ready in the take
cycle issues the visit first, the completion issues a cycle later and the next cut lands 21 cycles
after its CNP.

For example, take a handled CNP of QP 7 and a completion of QP 7 accepted in cycle c, and a second
CNP in c + 1. Cut 1 issues in c + 4 and writes in c + 12. The completion issues in c + 12, takes
cut 1's result and is soft from its issue. Cut 2 issues in c + 13, writes in c + 21, 20 cycles after
its CNP, and the completion drops its RP write. With the second CNP in c + 2 the figure is 19, and a
doorbell in place of the completion gives the same figures. With a completion that fires a byte
stage, cut 2 issues at the completion's stage 9 and writes 28 cycles after its CNP.

``test_cut_pass`` in ``dv/unit/cache`` runs these cases against the model and measures 20 and 19
cycles with a soft completion, 20 with a doorbell and 28 and 27 with a firing completion. It repeats
the soft completion and the doorbell with CNP 2 one cycle after CNP 1 while work of other QPs
becomes ready in the take cycle: an older visit of a QP on another bank in the main slot
(``test_soft_completion_busy_main_slot``), and an older doorbell of a QP on the same bank with
visits of a third QP on that bank in the main slot (``test_doorbell_busy_light_slot``). Every cut 2
is written 20 cycles after its CNP. On a copy with the window's ``i_first`` tied off, the same
rounds give 21 cycles in 4 of 28 completion rounds and 23 in 4 of 16 doorbell rounds, and with the
scheduler's take inputs tied off, 22 in 4 of 16 doorbell rounds. It also
sets visits beside the cuts of their QP at offsets from -10 to 20 cycles, alone, behind a completion
that holds the visit while cuts pass it, and beside two CNPs one cycle apart, and it runs a random
mix of CNPs, CE marks, doorbells, completions around ``BYTE_THRESH`` and visits over four QPs at
``TIMER`` 8. Each test requires that the passes, drops and takes it is meant to cover happened.

.. list-table:: Main slot and hazard signals for soft writes and takes
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``line_view_t.rp_soft``
     - The operation's RP write is soft. Only the main slot sets it.
   * - ``line_view_t.rp_pending``
     - An RP write is booked. A marked visit books none.
   * - ``o_main_drop``
     - The window entry is a marked visit, which skips RP.
   * - ``o_rp_wsoft``
     - The main slot's RP write of this cycle is soft, so the cut path does not forward it.
   * - ``o_result``, ``o_result_line``, ``o_result_valid``
     - Result of the cut written in the previous cycle.
   * - ``o_written_views``
     - Lines of the cut path's RP writes in the last eight cycles, with commands marked.

Lane T light slot
-----------------

Doorbells enter the light slot, and so do fills, which the miss unit offers on the fill port.
A doorbell goes first, then a replay, then a fill. After the lookup a doorbell waits in a four-entry
issue window, like the main slot's. The oldest entry that passes its checks issues, but never ahead
of an older entry of its own QP. A doorbell whose line still has a write pending, most often the
main slot's TX write 17 cycles after a completion of its QP issued, therefore waits inside the
window while the doorbells of other QPs pass it. Among the entries that pass their checks, those on
a bank other than that of the main slot's oldest window entry go first, because the main slot most
likely reads that bank in the same cycle. The bank scheduler lets a doorbell refused once go ahead
of the main slot, and the completion credit keeps the main window only two or three deep, so such a
clash often leaves the main slot without an alternate on another bank and costs it a completion. A
fill is taken only while the window, the compare stage and the issue register are empty, so it
never waits in the compare stage, and no doorbell issues while a fill holds the issue register. A
fill that cannot get in for 16 cycles closes the doorbell, completion and command readies until it
commits.

The window has a cost when doorbells arrive faster than the slot can issue them. Up to four accepted
doorbells then wait inside the lane, and the node of each is due 8 cycles after its acceptance.
With single-packet messages over 4,096 QPs the grant rate stays at 0.929 per cycle, but the lost
grant slots rose from 149 to 615 in 9,999 cycles when the window was added
(``MeasureSinglePacketMessages``, ``make -C dv/tests measure``).

.. list-table:: Doorbell stages
   :header-rows: 1
   :widths: 12 88

   * - d
     - Work
   * - 0
     - Issue: RP read (for rc) and TX read
   * - 1
     - State decision; for an IDLE QP a node is taken from the wheel; first half of rc x GRANT_BYTES
   * - 2
     - TX write (BUSY or BUSY_DB); a doorbell without a node goes to the return queue
   * - 3
     - Allowance ``max(ALLOW_MIN, rc * GRANT_BYTES >> 20)`` and the first insert

A doorbell uses the stored rc without a catch-up, because the light slot has no catch-up unit. A
doorbell that issues in the write cycle of a cut of its line takes rc from the cut's result (see
Taking a cut's result).

A fill takes a snapshot of its set's tags in its compare stage and picks a victim way: a free way
first, otherwise the next one in rotation. Free ways are searched from the rotation as well, so the
QPs of a lightly used cache spread over the four banks instead of all landing in bank 0, where lane T
and the cut path would share one port. The victim must not be held by any operation past its
lookup, by an event in a compare stage or a park queue, or by a miss slot (the fourth CAM port). A
refused way is marked and the next one is tried. When all four are refused the fill leaves the
slot and goes back to the end of the miss unit's fill queue (``o_fill_retry``), so that the
replays which release pinned lines can pass it and the fills behind it can install.

Once a victim passes, its NP, RP and TX words are read in the same cycle, and one cycle later the
fill commits. The NP and stale words are read for an empty way as well, because the fill rewrites
the stale word. The tag changes, the victim context goes to the miss unit on ``i_evict_*``, the new
RP and TX words are written, the NP word is posted as the fill entry and the line's stale request
is cleared. While a fill holds a
candidate, a compare stage with that QPN refuses the way, and the fill tries the next one. An event
that looked the victim up in the cycle of the fill's grant compares in the commit cycle, where the
tag install already shows, so it misses and parks like any other miss. No compare stage waits for a
fill. Receive events are never stopped for a fill.

Bank ports
----------

Every slot asks the bank scheduler for its ports in its issue cycle. Reads happen at once, and
writes are booked for a fixed number of cycles later in a table per bank and array.

.. list-table:: Write offsets after the issue
   :header-rows: 1
   :widths: 40 30 30

   * - Operation
     - RP write
     - TX write
   * - Cut, command
     - 8
     - 8 (command)
   * - Completion, sweep
     - 10 (none for a marked visit)
     - 17
   * - Doorbell
     -
     - 2
   * - Fill
     - 1
     - 1

Lane F goes first, except that the main slot goes first after it has waited two cycles and the light
slot after one. A lane T slot that has a window entry of the line the cut path writes in the next
cycle goes ahead of lane F and of the other lane T slot in that cycle, because that entry can take
the cut's result only then (see Taking a cut's result). When both slots have one, they hold two
operations of one QP and only the older can issue, and we let the main slot's flag put the light
slot last for that cycle. The light slot is then always first or last, as with the wait limits
alone, which keeps the refusal logic small. The flags are worked out a cycle early from the cut pipe stage before
the write (``i_main_take_next``, ``i_light_take_next``), and together with the wait limits they set
two precedence flops, so the precedence still comes from registers. The light slot has no
alternate request, so every cycle a doorbell waits at issue delays its node and the doorbells
behind it. With single-packet messages over 4,096
QPs the light slot going first after one refusal instead of four raised the grant rate from 0.903 to
0.928 per cycle (``MeasureSinglePacketMessages``, ``make -C dv/tests measure``). Two requests clash when they read
the same bank of one array, both read NP copy 2, or write the same bank of one array at the same
offset. A request is granted when its writes meet no booked write and no earlier request that is
granted clashes with it. The precedence comes from registers and the valids enter last, so a grant
is only a few gates behind its request. The booking means that no two writes ever meet on one bank
port, which an assertion checks for every bank.

The main slot also offers an alternate request, its oldest ready entry on a bank other than that of
the main request. The alternate has the same write offsets, but its RP read and write are its own,
since one of the two may be a marked visit that skips RP. It is granted only in a cycle that
refuses the main request, when its writes meet no booked write and no granted request clashes with
it, so it never takes a port from lane F or the light slot. The main slot's wait count follows the
main request alone, so an oldest entry that is passed by alternates still goes ahead of lane F after
two cycles. A granted alternate takes the main slot's pending register.

A grant's writes reach the tables a cycle late. For one cycle they wait in a pending register per
slot (bank, offsets and the grant itself), so each grant drives a few flops rather than every table
bit. Bit k of a bank's table is a write due in k cycles. A pending register keeps its offsets
decoded one-hot, the same decode that its request was looked up with, so the pending table bits
are two gates behind flops. The tables ORed with the pending bits form one view. A lookup reads that
view with its offset decoded one-hot for every bank, and the same view moves a cycle closer into the
tables. The offsets are fixed for each kind of request, while the bank, the write flags and the
valid arrive late in the cycle from the issue choices, so they select among the looked-up bits
afterwards. A write booked at offset 31 is due in 30 cycles by the time it joins, so a table has 31
bits. ``o_rp_write_due`` and ``o_tx_write_due`` are bit 0 of the view. A granted
alternate books with the main request's offsets, which are its own (an assertion checks this), so
the main slot's pending register only keeps the alternate's bank and RP due bits beside the main
ones. The granted one is picked a cycle later, and the main grant selects nothing on its way to the
port.

Synthesized alone (``make synth SYNTH_TOP=gv_bank_sched``), the scheduler has 2,910 cells and a
worst slack of 7.8 ps (2,873 cells and 31.6 ps before the take precedence). Its worst path there
starts at the light slot's TX offset, which comes from constants in the block, and ends at
``o_alt_grant``, between the default input and output delays of 500 ps each.

Dispatch
--------

Every port hands its event to a lookup slot in the cycle it accepts it. Receive events (through
``gv_rx_intake``) and commands go to lane F, completions and sweeper visits to the main slot and
doorbells to the light slot. The tag read happens in the acceptance cycle and the compare in the
next, in all three slots, so every event reaches its compare stage exactly one cycle after its
acceptance, whatever its port. The three compare stages together are the dispatch stage. Each reads
its own tag copy and sends its event to exactly one place: lane F's NP path (and from there the cut
queue), the main or light issue window, or a park queue and from there its line's list in the
ordering queue. Nothing in front of the compare stages waits, and they never wait either, so events
reach dispatch in acceptance order, and events of one cycle are ordered by port rank.

Ports that share a slot never need it in the same cycle. A sweeper visit is taken only in a cycle
in which no completion is taken, a command only while the receive port is closed for it, and a
replay only in a cycle without a port event. A replay refused for a port event gets the next cycle,
because the slot's readies are low for it.

Every port ready is a credit, formed in the cycle before from the registers of the places behind
dispatch and from what was taken in that cycle, so that every event already accepted has room. The
order hold, the block gating (reset, tag walk, alpha table build, scrub, fatal error) and a fill
that has starved for 16 cycles close the readies as well. They are registers too. The NP fill
entry's claim closes the receive and command credits for one cycle (see Lines, tags and arrays).

.. list-table:: Port credits
   :header-rows: 1
   :widths: 22 78

   * - Ready
     - High in the next cycle when
   * - ``o_rx_ev_ready``
     - Park queue F has room for the events in the compare stage and taken now, and one more. The
       cut backlog has room for every CNP and command in the compare, read and decide stages and
       taken now, and one more. No command holds the port, and the NP fill entry claims no cycle.
   * - ``o_cmd_ev_ready``
     - The same room and no claim, ``o_rx_hold`` is high in this cycle, no command runs and none is
       taken now.
       The hold is a level, which a waiting command's valid keeps high, so a refused command is
       taken once the room comes back.
   * - ``o_cpl_ready``
     - The window holds fewer than four entries counting those in it, the compare stage and taken
       now, less the one issued now. Park queue T has room as for lane F. Fewer than six operations
       wait in the window and the insert queue, and no visit has waited four cycles.
   * - ``o_sweep_ready``
     - The same window and park room, and a sweep slot is sure to be free (``gv_ctx_dispatch``).
       Low in a cycle in which a completion is taken.
   * - ``o_db_ready``
     - Window and park room in the light slot, counted as in the main slot.

The cut queue room is the free count of the backlog. Every push may go to the backlog, so its room
is all the credit may count, and the window adds four entries beyond it for leaders. The receive
ready of the next cycle is set when the backlog room exceeds the number of CNPs and commands in the
compare, read and decide stages plus the event taken in this cycle, which leaves one entry for the
event the ready admits. A receive event counts as a CNP, because its kind is not known when the
ready is formed, so a CE mark can be refused while the backlog is nearly full. With a completion of
QP k mod 64 in every cycle k and a CNP of the same QP a cycle later
(``CacheCnpBehindCompletionEveryQp``), each cut waits about seven cycles for the completion's RP
write, and the receive port stays open.

The grant reaches only the inputs of the ready flops, never a lookup, so the window credit may
count this cycle's issue.

The dispatch stage replaced an entry rule, under which an accepted event waited in front of the
lanes (the intake's two entries, the main slot's completion skid and the light slot's doorbell skid)
until no older event of its QP waited in any of them. A CNP then waited at the receive head behind
a completion or doorbell of its QP held in a skid, and the receive port closed with every context
resident. The intake buffer, both skids, the rule's clear signals to the lanes, the CE-mark
exemption, the cut heads' checks against the skids and the order unit's waiting entries are gone.

Each lane checks its part with assertions. ``a_dispatch_latency`` requires every event a port
handed over to be in its compare stage in the next cycle with its own key, ``a_rx_taken`` that
every receive event finds its credit, ``a_window_credit``, ``a_cut_room`` and ``a_park_room`` that
no credit overruns its queue, and ``a_one_input`` that a slot takes one event per cycle.
``gv_ctx_dispatch`` checks that nothing is taken while the inputs are closed.

Order and the scoreboard
------------------------

Every event carries its acceptance key: the 12-bit sequence number of its acceptance cycle and the
port rank (receive < completion < doorbell < sweep < command). Keys are compared modulo the wrap,
which is correct as long as no two events still being compared are half a wrap apart (see
Ordering under slow memory below). An operation issues only when all of these hold.

* No older event of its QP is still before its issue in another slot. Every older event is in a
  compare stage or past it, so the compare stages, windows and issue registers are all there is to
  check. A cut does not wait for older visits. A command does.
* No older cut or command of its line is still queued (for lane T operations).
* No write to its line is pending in any pipeline. The views of all stages serve as the
  scoreboard, and a stage stays pending until the cycle after its write. There are four
  exceptions. A cut passes a soft main slot RP write, and the main slot's RP write in the cycle
  after its issue, which the cut path forwards. A lane T operation may issue in the write cycle of
  a cut of its line and take the cut's result. A marked visit ignores the RP writes of cuts, since
  it skips RP.
* A sweep also waits for older CEs of its QP, because its NP update must not reach them. It also
  waits while a lane F event of its line is in its NP read, because that event would decide in the
  cycle the sweep posts its NP update, without seeing it, and its NP write would drop the update.

Assertions in the cache and the lanes check these rules where they are used.

.. list-table:: Order and write assertions
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - ``a_no_stale_read``
     - No slot reads a line with another write pending, apart from the four exceptions above.
   * - ``a_no_lost_cut``
     - A main slot RP write never lands after a cut that wrote the line after the operation's read.
   * - ``a_drop_after_cut``, ``a_drop_soft``
     - A write dropped after its issue belongs to a soft operation, and a cut wrote the line after
       the read or is queued or in flight.
   * - ``a_soft_no_firing``
     - A soft completion applies no byte firing: its sum stays below ``BYTE_THRESH``, and the byte
       step adds its bytes to the count it found.
   * - ``a_take_line``, ``a_no_missed_result``
     - An operation that takes a result takes the one of its own line, and an operation that read
       RP in a cut's write cycle of its line takes it.
   * - ``a_drop_visit``
     - Only a visit skips RP at its issue.
   * - ``a_no_read_beside_write`` (``gv_cut_path``)
     - A cut never issues in the cycle of a main slot RP write to its line unless that write is
       soft.

The parks follow the same order. The oldest park queue head goes first, and only after every older
event of its QP in another slot has passed its own lookup. An event whose QP has a parked event
waiting in any queue parks behind it, so the miss unit builds each list in acceptance order. A
parked event remembers whether its line was resident at its lookup, and the park queues set that
flag on every entry of a QPN at the QPN's fill handshake. Otherwise an entry that reaches the miss
unit after the list has drained would start a second read of a resident context.

Ordering under slow memory
--------------------------

Keys are compared in these places, always between events of one QP that have not yet issued.

.. list-table:: Key comparisons
   :header-rows: 1
   :widths: 30 35 35

   * - Where
     - Compared
     - Why
   * - ``gv_ctx_hazard``, cut queue heads
     - Lane T compare stage, issue window and light slot
     - A cut or command waits for older completions, sweeps and doorbells of its QP
   * - ``gv_ctx_hazard``, lane T issue
     - Lane F compare, read and decide stages
     - A lane T operation waits for older receive events and commands
   * - ``gv_ctx_hazard``, lane T issue
     - Queued cuts and commands of its line
     - A lane T operation waits for older cuts
   * - ``gv_ctx_hazard``, sweep issue
     - Lane F CE views
     - A sweep's NP update must not reach an older CE
   * - ``gv_ctx_hazard``, main and light issue
     - The other lane T slot's compare stage and issue window
     - Completions, sweeps and doorbells of a QP keep their order across the two slots
   * - ``gv_park_arb``
     - Park queue heads, the other compare stages
     - Lists in the miss unit are built in acceptance order

Nothing bounds how long an event waits. A miss behind a 4 us AXI read, or a list queued behind many
misses, keeps its events outstanding for thousands of cycles, and a younger event accepted 2,048
cycles later would look older. We therefore keep every outstanding pair within half the wrap by
holding the ports, not by widening the key. A wider key only moves the limit, and the comparators
of ``gv_ctx_hazard`` grow with every bit.

``gv_ctx_order`` owns the sequence counter, and the intake, ``gv_cmd`` and both lane T slots take
their keys from its ``o_seq``. The counter advances after every cycle in which an event was accepted
(a receive event at the intake, a completion, a doorbell, a sweeper visit or a command), so two
accepting cycles never share a value, and idle cycles do not age anything. The key space is split
into four quarters of 1,024 values, and a 10-bit count per quarter holds the number of events with
a key in it that a lane has taken and not yet issued. At most about 300 events can be outstanding
(256 in the ordering queue, 12 in the park queues, 20 in the cut queue and about 20 in the lane
stages), and an assertion checks that no count overflows or underflows.

.. list-table:: Where an event stops counting
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Last compared
   * - CE, ignored CNP, event of an invalid QP
     - Lane F decide stage
   * - Handled CNP, command
     - Cut queue issue
   * - Completion, sweep, including a stray completion and one with a QPN at or above
       ``QP_COUNT``
     - Main slot issue from the window (the drop comes after it)
   * - Doorbell, including one for an invalid or out-of-range QP
     - Light slot issue (the drop comes after it)

Every event that gets a key issues exactly once. A parked event keeps counting through the park
queue, the miss unit and its replay. Receive events the intake drops never get a key, and neither
does a command that ends before lane F takes it. Every accepted event enters its lane in its
acceptance cycle, so no key waits outside the counts. The testbench checks that all counts are zero
once the lanes have drained.

The rule is simple. When the counter is about to enter quarter ``q + 1`` while quarter ``q - 1``
still has outstanding events, it stops on the first value of ``q + 1`` and the order hold is raised.
No event is accepted during the hold, so the counter does not move, and every outstanding key lies
in quarters ``q - 1`` and ``q``, less than half the wrap apart. The hold drops once quarter
``q - 1`` is empty, and the counter then moves on with outstanding keys in ``q`` and ``q + 1``
only. For example, a CE whose context read takes 5,000 cycles parks with a key in quarter
``q - 1``. With other QPs keeping a port busy in every cycle, the counter reaches the end of quarter
``q`` between 1,025 and 2,048 cycles later. It waits there until the CE has been replayed and
decided, about 3,000 to 4,000 cycles, and then runs on.

The hold is a register. It is computed from the counter value of the next cycle and the quarter
counts of the current one. The counts can be a cycle stale, but only in the safe direction, because
the quarter two back gains nothing while the counter is in the quarters after it.

The lanes decide their enters and issues late in the cycle, after the bank grant, so we keep them
off the count adders. Each enter and issue waits a cycle in a register before it changes its
quarter count, and the hold takes these registered events into account. A quarter counts as busy
while an event is entering it or its count exceeds its registered issues, so the hold sees exactly
the counts it would see if the events were applied at once, and none is lost or counted twice. An
event issues no earlier than two cycles after it entered, so a count never falls below its
registered issues.

While the hold is set, ``o_order_hold`` closes the receive port in ``gv_rx_intake``, and
``o_cpl_ready``, ``o_db_ready``, ``o_sweep_ready`` and ``o_cmd_ev_ready`` are low. Nothing waits
in front of the lanes, so the hold stops every new key at once.

A hold ends once its old events have issued, and none of them waits for a new event: fills,
replays and issue need no input from the ports. Two outside conditions are needed for this. The
wheel must take a main slot insert within 256 cycles, since an issue waits for room in the insert
queue (an assertion in ``gv_lane_t`` checks the bound), and the transmit engine must take
handed-back doorbells without waiting for ``o_db_ready``. With the store idle, an assertion
requires the hold to drop within 2,048 cycles. After a fatal AXI error the counts stop draining,
but the inputs are closed anyway.

``dv/model/gv_order.m`` checks the rule with a three-bit sequence (quarters of two values), one QPN,
one lookup and one issue stage per lane and a miss list that waits as long as the checker likes.
Events of other QPNs only advance the counter. It checks that every outstanding pair is ordered
correctly by its keys and that events issue in acceptance order. Its liveness property only says
that from every state a state without the hold can be reached, since a checked "eventually" would
need fairness the model does not have. Without the hold, or with the hold testing the quarter three
back instead of two, a completion stalled at lookup is overtaken by a receive event accepted four
accepting cycles later. The model counts events from acceptance, as the RTL now does, and leaves out
the cache states (covered by ``gv_cache.m``), the data, the park queues and the count widths.
The unit tests ``test_slow_memory_5k`` and ``test_slow_memory_40k`` replay that counterexample in
the RTL with reads of 5,000 and 40,000 cycles.

Progress under slow memory
--------------------------

The cache waits for two reasons. An event waits for order, that is for older events of its QP, and
it waits for room: a credit at its port, a miss slot for its park, a window entry's checks at issue,
and for a fill an empty light slot and an unpinned victim way. Order waits always point to
an older event, so they cannot close a loop by themselves. A deadlock needs a room wait, and the
long ones all lead to memory. A lane takes a new event only with park room, the park queues drain
only into miss slots, and a miss slot frees only once its fill is installed and its list has
replayed.

An event waits at its port only, before its acceptance, and from then on it is in a lane, a park
queue or a list, so nothing in the lanes, the park queues or the miss unit ever waits for an event
that has not reached dispatch. Before the entry rule this was not so, and ``SlowRandomJitter``
(seed 1) hung: a doorbell at issue waited for an older completion still in the main skid, and the
chain through the park port and the sweep slots ended at a full fill queue. With dispatch a lane T
issue waits only for older events in the lanes, the cut queue and the bank ports, so the light slot
frees and every fill reaches its victim choice. A replay needs only a cycle without a port event,
which the readies give it, so every list drains once its fill is in, and its miss slot frees. The
park stages then find slots, the park queues drain and the credits come back. The order hold,
finally, only needs the outstanding events to issue, which the above guarantees once the backing
store answers.

Three waits need a word more. A sweeper visit that misses needs one of the eight sweep slots.
Waiting for one in the lane T park stage, it would hold the park port for every lane for a whole
read, so the cache takes a visit only when a sweep slot is sure to be free for it (see
:doc:`memory`), and the park stages wait for event MSHRs only. A fill that finds all four ways of
its set pinned goes back behind the other fills. The pins are lines with a parked event or a live
list, and a parked event of a resident QP may need a free miss slot, which may in turn wait for a
later fill. Taking the later fills first breaks that loop, as long as the fill queue holds a fill
of another set (see Known limitations). An unparked command holds lane F replays,
but only while it waits in the cut queue for older lane T events of its QP, which are all past
dispatch. ``a_cmd_bounded`` in ``gv_lane_f`` checks that this lasts less than 1,024
cycles.

The Murphi models follow the dispatch stage that replaces the entry rule. In
``dv/model/gv_cache.m`` accepted events reach dispatch in acceptance order and never wait there. A
hit goes to its lane's input queue and a miss to its QP's list, which starts its fetch once a miss
slot is free, and the replays come back through dispatch. A port takes an event only with a credit
in its lane's queue and in the ordering queue. The model checks that no update is lost, that every
QP's events apply in acceptance order and that every state can reach the end of the run. It has no
cycle timing, so the races of a victim with a hit in the same cycle are left to
``RaceMissHitVictim``, and it leaves out the light slot that fills share with doorbells. With
``LIST_HOLDS_REPLAYS`` false, a sweeper visit accepted behind a missing command of its QP reaches
dispatch ahead of the command's replay, hits and applies first.

``dv/model/gv_lanes.m`` runs dispatch and both lanes cycle by cycle, with the write scoreboard, the
forwarding and the key checks at issue. Every input reaches dispatch two cycles after its
acceptance (one in the RTL, which changes no order). A replay takes the dispatch slot of its own
port, whose ready is low in that cycle, which abstracts the RTL's rule that a replay takes a cycle
without a port event and a refused replay gets the next one. Every ready is decided from the state
at the start of the cycle. Besides the versions every write
must see, the model checks that no queue or credit overruns, that no state is stuck, and that with
no list open the receive port closes only for a CNP or command short of cut queue credit. It is
cut to three events over two QPs with one eviction and one main slot stall per run, queues of two
entries that issue in order and commands in the receive slot. Sweeper visits are in the model
without their NP work, and the RP word is split into its rate part and its byte count, so that a
soft completion changes only the second. A cut may chain on the youngest flight of its QP one or
more stages behind it, up to that cut's write stage, when that flight is a cut, and take that cut's
result, which the model allows for every pair of cuts because it has no stamps. Without the
forwarded result a chained cut reads a version that misses the first cut's write. Cuts pass visits
and soft completions, which drop their RP write when a cut writes first, and a lane T operation
may take a cut's result in its write cycle. A visit that a younger cut passed must not touch RP,
or it catches up from a word stamped after it, and a cut presented in a visit's read cycle must
count for the drop, or the visit's write lands over it. A list must stay open until its last
replay has passed dispatch. With ``LIST_HOLDS_REPLAYS`` false, a doorbell that reaches dispatch one
cycle ahead of the replayed completion of its QP hits, and it issues before that completion.

Progress at the ports in the RTL rests on the assertions of the Dispatch section and on the
slow-memory tests ``SlowRandomInOrder``, ``SlowRandomJitter``, ``HoldRandomSlowInOrder`` and
``HoldRandomSlowJitter``.

Reset and scrub
---------------

After reset the tags are cleared by a walk over all sets, one set per cycle. ``o_init_busy`` stays
high during the walk and while ``gv_rp_cut`` builds its alpha tables, and every input ready of the
cache is low meanwhile. After ``o_fatal`` the inputs stay closed as well.

The NP and stale arrays are not cleared. Every line gets its NP word from a fill before any reader
uses it, and the same fill clears the line's request and writes its stale word to both copies. The
two copies of the stale array thus agree on every word a reader can use, although they power up
with different contents, and no request left from before the reset or from an earlier occupant of
the line applies to the new QP.

A scrub must empty the cache too. A line is written back whenever it is evicted, changed or not, so
a line left valid would later overwrite its zeroed slot, and the next create of its QP would toggle
the old incarnation. On ``i_scrub_req`` the cache therefore first waits until every event a lane has
taken has issued and the miss unit is idle with
every write-back answered. The taken events are the quarter counts of ``gv_ctx_order``, which are
all zero with no enter registered (``o_empty``) from the second cycle after the last issue. Since ``CTRL.ENABLE`` is clear, this
takes only as long as the outstanding reads and writes. The cache then runs the same walk as after
reset and passes the request on to the miss unit when the walk ends, so no write-back can land after
a zero write. The lanes stay closed from the start of the walk until ``o_scrub_done``, but
``o_init_busy`` stays low, so a scrub does not set ``STATUS.INIT_BUSY``. That bit reports the
initialisation after reset and the table rebuilds after a write of ``ALPHA_GAIN`` or ``TIMER``. A
fatal error before the walk drops the request, and ``gv_cmd`` ends the scrub with ``FATAL`` on its
own.

Verification
------------

The unit testbench in ``dv/unit/cache`` runs every test on the small build and the miss, command and
thrash tests again on the large build. It plays the intake (an event only under the receive credit),
``gv_cmd``, the wheel and the transmit engine, and keeps the backing store in a cocotbext-axi RAM,
with random stalls in one test. A Python model in ``cache_model.py`` applies the accepted events of
every QP in key order, one timer or byte firing at a time, and predicts the CNP requests, the wheel
inserts, frees and returns, the tombstone traffic, the command answers and the final contexts, which
the tests read back. The pacer's ``t_next`` is compared within the pacer's tolerance (its interval
saturates at half the stamp wrap) and taken over from each insert that shows it. The tests cover
commands on missing QPs, CE and CNP streams, the transmit loop with sweeps, sixteen QPs thrashing
one set over a stalling memory, destroy of a busy QP, a full CNP queue and no free nodes,
back-to-back cuts with HOLDOFF 0, one QP's cuts at CNP spacings of 2 to 10 cycles with ``TIMER`` 1,
pairs of one QP's CNPs seven cycles apart at six timer settings, runs of 1 to 24 CNPs of one QP in
consecutive cycles at ``TIMER`` 1 and at ``TB_SHIFT`` 4 with ``TIMER`` 64, commands that issue past
an older cut still waiting for a completion of its QP, a handled CNP in every cycle over four QPs of
one way while visits of a fifth keep the cut path off the bank now and then, sweeper visits offered
while the main window is full, a CE flood on one QP's NP bank while other QPs thrash three sets, and
the throughput figures below. In the flood (``test_np_bank_flood``, 3,000 cycles) the fill entry
claims 15 receive cycles, each after 7 NP writes of its bank in the 8 cycles that end five cycles
before it, and the doorbell port never closes. In the CNP stream (``test_cut_stream_oldest_first``,
3,000 cycles at ``TIMER`` 1 and ``TB_SHIFT`` 0) the cuts must issue in acceptance order, the twelve
visits may cost two issue cycles each at most (they cost one each), and the receive credit must
never be low.

Three tests cover the stale array. In ``test_np_way_flood_visits`` 64 QPs are resident, a CE mark
that asks for a CNP arrives in every cycle for the QPs of way 0, and visits age every QP, one every
12 cycles. Lane F writes bank 0 in 3,997 of the 4,000 flood cycles, and the receive credit must never
be low.
``test_visit_beside_receive_event`` accepts a visit and a CE mark or handled CNP of the same QP at
every offset from -6 to 6 cycles, and again behind an older event (a CE mark, a handled CNP or a
CNP in its hold-off), so that lane F writes the line in the visit's read cycle, in the cycle the
visit makes its request and later. A READ after each round shows ``np_stale``, and a second CNP
four cycles after a handled one must fall in its hold-off.
``test_pending_request_commands`` reads, evicts, destroys and creates QPs whose visits left pending
requests. All three are checked against the model like the other tests.

The results do not show which slot got a bank port first, so ``dv/unit/bank_sched`` runs
``gv_bank_sched`` alone against a cycle model of the precedence, clash and booking rules above. It
checks every grant and every write-due bit, with requests shaped like the three slots' and with any
bank and offset, with takes flagged in one or both slots, and with all three slots asking for one
bank in the first cycle after a reset.

.. list-table:: Measured in ``test_resident_throughput`` (64 resident QPs, 2,000 cycles, the share set by ``CACHE_CNP_SHARE``)
   :header-rows: 1
   :widths: 30 35 35

   * - CNPs among receive events
     - Completions taken
     - Cycles with a receive event refused
   * - 0 %
     - 1,990
     - 0
   * - 2 %
     - 1,982
     - 0
   * - 5 %
     - 1,978
     - 0
   * - 20 %
     - 1,945
     - 0

Known limitations
-----------------

* A receive event counts as a CNP for the cut queue credit, so a CE mark is refused while the cut
  backlog is nearly full.
* A cut behind a completion that fires a byte stage and itself waits for a cut of the QP lands
  about 28 cycles after its CNP (27 with the CNPs two cycles apart). A cut behind a soft completion
  or a doorbell lands one cycle later for every cycle the main or light slot issues that operation
  after the earlier cut's write cycle, and two more once the completion issues more than eight
  cycles after that write, since it is then soft only from stage 2.
* Going first does not help a take against a write that is already booked. A doorbell that would
  take in a cycle whose TX write (d = 2) meets a main slot TX write booked on its bank (p = 17)
  misses its take cycle, and a main slot operation of another QP on the cut's bank that issued in
  the cycle before the take books its RP write (p = 10) for the cycle in which the next cut would
  write. With CNP 2 one cycle after CNP 1 the next cut then lands 21 or 22 cycles after its CNP
  (``test_completion_meets_booked_write`` and ``test_doorbell_meets_booked_write``, both failing).
* A completion that arrives within 17 cycles after a sweeper visit of its QP issued waits in the
  main window for the visit's TX write (p = 17), like any operation behind a write of its line, so
  its node reaches the wheel up to 17 cycles later than usual. Under the CNP flood of
  ``PerfGrantRate`` at seed 1 the completion of QP 79 waits 14 cycles this way, and the grant port
  idles in 3 cycles while its node has been eligible for 18 to 25 cycles. Whether a seed hits this
  depends on where the completions of the visited QPs fall against the sweeper's visits, and seed
  2 passes.
* The cut path issues one cut per cycle, and a cut waits for the issue of every older completion
  and doorbell of its QP, which waits for the write of the QP's cut before it. Receive traffic of
  half handled CNPs among completions and doorbells of the same four QPs can therefore fill the
  backlog and close the receive credit. In ``TargetRxShortTimerMixed`` ``o_rx_ready`` is low in 38,
  1 and 1 of 20,000 cycles at (``TB_SHIFT``, ``TIMER``) (0, 1), (2, 1) and (0, 4), and in none at
  its other four settings. In the 40 cycles before each refused cycle at (0, 1), 125 of the 127 issue cycles
  lost had every queued cut waiting, some of them for lane T. A stream of handled CNPs only is
  never refused (``TargetRxShortTimerAllCnps``, ``RxAllCnpsFourQps``, ``SweepUnderCnpFlood``), and
  neither are half CNPs without lane T traffic (``TargetRxShortTimer``).
* A visit waits for the older cuts of its line, queued or in flight, and only a visit that a
  younger cut passed skips RP. A visit behind an older cut therefore still reads and writes RP on
  the cut's bank, and a marked visit still takes its TX port and NP copy 2.
* For eight cycles after any fill write, a completion is not soft from its issue through a recent
  cut write of its line (a taken result still counts), because the check compares no fill lines.
  It becomes soft in stage 2 then, which costs a cut behind it two cycles.
* The soft test of a completion uses ``BYTE_THRESH`` of its issue cycle or of stage 1, and the byte
  step the value of stage 8. A ``BYTE_THRESH`` written while completions are in flight can
  therefore let a completion that a cut passed fire a byte stage, which ``a_soft_no_firing``
  reports in simulation. Nothing holds the write back.
* The completion credit keeps about three events of room in front of the four-entry main window,
  where the completion skid gave seven. Under the CNP flood of ``PerfGrantRateFourQps`` the grant
  port idles in 39 of 3,000 cycles with a node eligible for 16 cycles or more (7 with the skid), and
  in 2 without the flood (none with the skid). A larger window is the likely cure, at the cost of
  its hazard checks.
* Every victim is written back; there is no dirty bit.
* A command closes the receive port from the cycle after its valid until its answer, with one open
  cycle between back-to-back commands. That is about 20 cycles on a hit, but a command on a QP that
  is not resident keeps the port closed for its whole context read.
* A flood of CE marks that ask for CNPs, all on QPs of one way, keeps that NP bank busy. A fill
  into that bank then claims a receive cycle after 8 cycles.
* A fill refused by all four ways goes back behind the other fills, which does not help when every
  fill in the full fill queue belongs to the pinned set. If the pins are parked events of resident
  QPs waiting for an event MSHR, and every MSHR waits for a read that ``RREADY`` holds back, the
  cache hangs. Nothing reserves an MSHR or fill queue room against this.
