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
     - NP array (two copies, two side entries, one write register), RP and TX arrays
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
     - {qp_valid, np_line_t}, 35 bits
     - 4 banks of 1,024, 2 copies
     - Copy 1 read by lane F, copy 2 by sweeps and evictions; one write port per bank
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
a handled CNP the hold copy), so fills and sweeps post their NP updates into two side entries
instead. The NP array is banked by way like the RP and TX arrays, and both copies of a bank share
its write port. An entry lands in the first cycle in which lane F does not write its bank, and when
both entries wait for one bank the older goes first. That order matters only for one line, where a
sweep posted behind a fill has forwarded the fill's word. Every NP reader forwards from a side entry
while it waits and in the cycle it is written, so a posted update is visible at once. A lane F write
to the line drops a pending entry, because lane F wrote a value that already included it.

Under an incast over many QPs lane F writes a given bank in about one cycle in four, so an entry
seldom waits more than a cycle or two. A flood of CE marks on QPs of one way can keep a bank busy
for as long as it lasts, though, and a fill behind its entry would then close the doorbell,
completion and command readies after 16 cycles. An entry that has waited 32 cycles therefore claims
a cycle. ``o_np_claim`` keeps lane F from taking a receive event, a command or a replay in the next
cycle, so its decide stage is empty three cycles later and the entry lands there. The claim
repeats every fifth cycle while an entry is 32 cycles old or more, because the free cycle can go to
the older entry or to a command's NP write. An entry thus lands no later than 47 cycles after it was posted,
which ``a_fill_entry_bound`` and ``a_sweep_entry_bound`` check.

For example, a fill posts its NP word for (way 1, set 40) in cycle 100 while CE marks of a QP in way
1 are decided in every cycle. The entry is pending from cycle 101 and 32 cycles old in cycle 133,
where it claims. The receive credit is low in cycle 134, lane F's decide stage is empty in cycle 137,
the entry lands there and its word reaches bank 1 in cycle 138. A claim needs lane F writes to one
bank in at least 31 of 32 cycles. Receive traffic over QPs spread across the four ways writes a bank
in about a quarter of the cycles at most, but a few hot QPs that share a way can reach it.

The banks cost no macro, because each NP copy was already tiled from 128-row macros. Synthesized
alone (``make synth SYNTH_TOP=gv_ctx_arrays``), ``gv_ctx_arrays`` grew from 10,883 to 11,612 cells
(the bank write selects, four landed words and the entry ages), and its worst slack went from 717
to 723 ps.

Every write is registered before it reaches the macros, so their write pins are driven from flops.
The NP array has one write register for lane F and commands, which the lanes also read as
``o_np_last``, and a landed side entry is written from its own register in the next cycle. The
landing rules leave one writer per bank at most, so each bank picks its write with an AND-OR.
``gv_ctx_ram`` gives each of the three RP and TX requesters its own write register, which reaches
its bank through a one-hot bank select. A word therefore lands a cycle after it is presented. The
scheduler lets one requester read and one write each bank in a cycle, so every bank compares its
read address with the set of its landing word once. When they match, the read data of the next
cycle comes from the bank's copy of that word (``landed_r``) instead of the macro. The lanes thus
see the timing of an unregistered write, and the scoreboard and the bank tables need no extra
cycle. Read data is valid in the cycle after the read only, which is when every lane takes it.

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
   * - ``fresh_r``, ``stale_r``
     - Bank
     - The bank's read of the previous cycle met its landing word, or did not (reset)
   * - ``bank_r``
     - Requester and bank
     - The read of the previous cycle went to that bank (reset)

Read data passes two AND-OR levels under these registered selects. Each bank picks ``landed_r`` or
its macro word, and each requester picks the word of its bank. Inside ``gv_ram_1r1w`` the row of a
read is registered one-hot as well, so the tiles of a bank are combined by one more AND-OR level.
Every NP bank keeps its ``landed_r`` as well, and the two NP outputs choose between the banks'
``landed_r`` and macro words in the same way.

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
replaced by the NP write of cycle 2 when it hits the same line, and pending side entries win over
both. A QP can take a CE in every cycle.

The receive and command readies are credits (see Dispatch). A replay takes a cycle in which no
port event arrives, and a replay refused for a port event has the next cycle to itself, because
both readies are low for it. Replays need no park room, because a replay always hits (its line is
pinned by the miss unit until the list has drained). While a command runs they wait for its answer,
unless the command itself parked, in which case they are taken so that the command's own list can
drain. An assertion checks both rules.

Cut path
--------

Handled CNPs and commands wait in the cut queue, which has two parts: an issue window of four
entries and a 16-entry backlog. The window holds leaders only, that is entries with no older entry of
their QP anywhere in the queue, so its four entries always belong to four different QPs. Every
other entry waits in the backlog in acceptance order, and each backlog entry carries a follower bit
that says whether an older entry of its QP is still queued. A window entry may issue when every
older lane T event of its QP has issued and no older write to its line is pending (see Chained cuts
for the one exception). The first such entry in window order goes first, except that an entry that
can chain in this cycle goes ahead of all others. Only the window entries have hazard checks, four
slots fed from flops.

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
       tick, sequence number, line and ``near_cut`` bit
   * - ``backlog_r``
     - Up to 16 entries in acceptance order, with the same fields and ``follower``
   * - ``issued_valid_r``, ``issued_line_r``
     - Valid and line of the entry issued in the previous cycle, for the follower release

The queue changes in these steps in every cycle. A window has room when it holds fewer than four
entries or one of them issues in this cycle.

* Release. In the cycle after a window entry issues, the oldest backlog follower with the issued
  line becomes a leader. Its bit is cleared even if it cannot move yet.
* Move. When the window has room, the oldest backlog leader moves to the end of the window, and the
  backlog closes the gap. The follower released in this cycle counts as a leader.
* Push. Lane F pushes in its decide stage. The new entry is a follower when its line matches a
  window or backlog entry (a queued entry pins its line, so the line stands for the QP). A leader
  goes straight into the window when the window has room and no backlog leader is waiting, again
  counting the one released in this cycle. Everything else goes to the end of the backlog. At most
  one entry therefore enters the window in a cycle.
* Issue. The issued entry leaves the window, and the entries behind it close up.

A QP whose cuts pile up therefore holds one window entry, and up to three other QPs issue beside
it. For example, with eight handled CNPs of QP 10 and then one of QP 9, the first cut of QP 10 and
the cut of QP 9 are both in the window, and the other seven cuts of QP 10 wait in the backlog as
followers. A released follower is a leader like any other and moves in acceptance order, so a new
leader waits behind the released followers that are older than it.

Lane T still waits for every older queued cut of its line. The check covers the window and the
backlog, 20 views in all, and the victim check of a fill covers both as well. A command's arguments
and full stamp wait in ``gv_cut_path`` from its push, since lane F admits one command at a time.

.. list-table:: Cut path stages (issue is cycle 4 at the earliest)
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Work
   * - issue
     - RP read (and TX read for a command)
   * - issue + 1
     - ``gv_rp_cut`` takes the line (op CUT, or CATCHUP for a command)
   * - issue + 8
     - Result: RP write for a cut; for a command the whole context is applied, written back and
       answered on ``o_cmd_rsp``

The result leaves ``gv_rp_cut`` straight from its cut stage, because the write register of the RP
array is the next flop anyway.

A cut may pass one pending write that stops every other reader. When the main slot will write the
RP word of the cut's line in the next cycle, the cut may issue now, and a cycle later it takes the word
from the main slot's write port instead of the array read data, which still holds the old word. A
cut cannot issue in the cycle of that write, because the new word is then neither in the bank nor in
a write register that its read could match, so it issues in the cycle after, like every other
reader. Commands never take this path, since they also wait for the main slot's TX write.

Chained cuts
~~~~~~~~~~~~

A cut that follows a cut of its own QP may issue two cycles behind it, while the older cut's RP
write is still pending, instead of waiting for that write. This works because a freshly cut context
has ``t_stage = b_stage = byte_count = 0`` and ``t_ref`` equal to the tick of the cut's stamp. When
the second stamp is less than ``TIMER`` ticks later, its catch-up applies no firing, the decayed
alpha is ``alpha_cut`` itself, and the second cut only needs the multiply and cut stages run on the
first cut's result.

Lane F marks such a CNP in its decide stage. The hold copy's ``t_cut`` there is the tick of the
QP's last handled CNP, so ``near = (now - t_cut) mod 2^16 < TIMER``, with ``now`` the tick of the
CNP's stamp, is computed beside the hold-off test and stored with the entry. A window entry issues as a chained cut when all of these hold.

* It is a CNP with ``near`` set.
* The cut path issued a cut (not a command) of the same line exactly two cycles earlier. That cut is
  the entry's predecessor, because every older entry of the QP has already issued and the one issued
  a cycle earlier cannot be of the same line.
* Every older lane T event of its QP has issued. Such an event between the two cuts could only issue
  after the first cut's write, so any completion, sweeper visit or doorbell of the QP between them
  stops the chain.

For a chained cut ``gv_ctx_hazard`` ignores the pending writes of the cut pipe on its line. They can
only be the first cut and, in a longer chain, older links of the same chain. The main and light
slot checks stay, although they cannot match, because no lane T operation of the line can issue
while a cut write of the line is pending.

The chained cut still reads the RP bank and runs through ``gv_catchup``, which only supplies the new
``t_ref`` (a cut restarts it at its stamp). ``gv_rp_cut`` keeps the last result of its cut stage in
three registers: ``rc``, the new ``alpha_cut`` and three times that alpha for the radix-4 rows. The
first cut's cut stage is at issue + 8, and the chained cut's multiply stage at its own issue + 7,
which is one cycle later, so the multiply takes ``rc``, alpha and the triple from these registers
instead of the catch-up output and the alpha tables. The only addition to the multiply path is a
2-to-1 select in front of the rows, and the triple is added in the cut stage from a flop. The chain
flag rides with the tag through the catch-up.

Any other cut or command waits for the write as before, and a command never chains. A cut behind a
completion, sweep or command of its QP still waits for that operation's RP write, less the one cycle
of main slot forwarding, and a cut whose stamp lies ``TIMER`` or more ticks after its predecessor's
issues in the cycle after the predecessor's write, nine cycles behind it.

Each unit synthesized alone with ``make synth SYNTH_TOP=<module>``, ``gv_cut_path`` with
``CUT_DEPTH`` 16 and ``gv_ctx_hazard`` with the cache's parameters, gives the figures below before and
after the leader window and chaining. Most of the growth of the cut path is the four window entries
beside the 16 backlog entries, which now keep only the fields that issue and the order checks need.
The hazard checks grow by the four extra cut views that every lane T slot compares, and their worst
path, from the light slot's views to ``o_light_ok``, is 18 ps longer.

.. list-table:: Cells without macros and worst slack at the slow corner, 1,667 ps
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Module
     - Cells before
     - Slack before (ps)
     - Cells after
     - Slack after (ps)
   * - ``gv_cut_path`` with ``gv_cut_queue``
     - 10,207
     - 209
     - 13,106
     - 188
   * - ``gv_ctx_hazard``
     - 30,697
     - -88
     - 32,523
     - -106
   * - ``gv_rp_cut`` with its catch-up and alpha tables
     - 13,435
     - 33
     - 14,346
     - 80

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

Queued cuts of other QPs add nothing to these figures while the window has room, which it always
has while at most three other QPs have cuts queued, however many cuts each of them has. When four
other QPs hold the window, a new leader waits until one of them issues and every older backlog
leader has moved in, released followers included. Four QPs with chains of near CNPs issue one cut per
cycle between them, so a leader behind n older backlog leaders enters the window about n cycles
late. When the four wait for completions of their own instead, each issues no later than the busy
line figure allows for its own CNP.

A QP's own cuts chain two cycles apart. With near CNPs of one QP accepted in every cycle from cycle 0,
cut i issues in cycle 4 + 2i and writes in cycle 12 + 2i, which is 12 + i cycles after its CNP, so the
first nine cuts of such a burst meet the bound and later ones do not. A follower that chains lands
two cycles after its predecessor, so its bound is its predecessor's latency plus two, less the
cycles between the two CNPs. Any design in which one cut must see the previous cut's result falls
behind a flood of one QP's handled CNPs that arrive faster than its cut recurrence. We therefore
miss the bound for one QP's handled CNPs arriving faster than one every two cycles, and for CNPs of
one QP whose stamps lie ``TIMER`` or more ticks apart, which chain nowhere and follow each other every
nine cycles. ``HOLDOFF`` spaces one QP's handled CNPs by at least its own length only within one tick,
so a small ``HOLDOFF`` does not prevent either case.

A cut of QP q behind a completion of q that itself waits for an older cut of q is the third case that
misses. The completion issues after the first cut's write and the second cut after the completion's
RP write, so the second cut lands about 28 cycles after its CNP. The completion's catch-up needs the
first cut's result and the second cut needs the completion's, and the specification's own example
of a completion right behind a cut finishing 44 cycles after the CNP shows the same serialisation.
The measured figures are listed under Known limitations.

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
stage is fixed.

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
     - RP and TX read (and NP copy 2 for a sweep)
   * - 1
     - Stray check, ``gv_catchup`` starts; a sweep ages its NP line and posts the side entry
   * - 2
     - A sweep raises a ``t_next`` older than now - SLACK
   * - 7 to 9
     - Byte step after the catch-up: add, compare and recovery (one add per stage)
   * - 10
     - RP write, ``gv_pacer`` starts with the new rc
   * - 17
     - TX write, wheel re-insert (queued) or node free, tombstone clear for a stray

A sweep ignores an NP time that lies after its own stamp. That happens when a younger lane F event
wrote the line first, and without the check the wrapped age would set ``np_stale`` for the older
CE that still has to come. The check takes every age of 2^15 or more for such a time, so a visit
sets ``np_stale`` only for ages from ``NP_INTERVAL`` up to 2^15. This is where the register's limit
comes from, because some visit of every QP must fall in that range.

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

A doorbell uses the stored rc without a catch-up, because the light slot has no catch-up unit.

A fill takes a snapshot of its set's tags in its compare stage and picks a victim way: a free way
first, otherwise the next one in rotation. Free ways are searched from the rotation as well, so the
QPs of a lightly used cache spread over the four banks instead of all landing in bank 0, where lane T
and the cut path would share one port. The victim must not be held by any operation past its
lookup, by an event in a compare stage or a park queue, or by a miss slot (the fourth CAM port). A
refused way is marked and the next one is tried. When all four are refused the fill leaves the
slot and goes back to the end of the miss unit's fill queue (``o_fill_retry``), so that the
replays which release pinned lines can pass it and the fills behind it can install.

Once a victim passes, its NP, RP and TX words are read in the same cycle, and one cycle later the
fill commits. The tag changes, the victim context goes to the miss unit on ``i_evict_*``, the new
RP and TX words are written and the NP word is posted as a side entry. While a fill holds a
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
     - 10
     - 17
   * - Doorbell
     -
     - 2
   * - Fill
     - 1
     - 1

Lane F goes first, except that the main slot goes first after it has waited two cycles and the light
slot after one. The light slot has no alternate request, so every cycle a doorbell waits at issue
delays its node and the doorbells behind it. With single-packet messages over 4,096
QPs the light slot going first after one refusal instead of four raised the grant rate from 0.903 to
0.928 per cycle (``MeasureSinglePacketMessages``, ``make -C dv/tests measure``). Two requests clash when they read
the same bank of one array, both read NP copy 2, or write the same bank of one array at the same
offset. A request is granted when its writes meet no booked write and no earlier request that is
granted clashes with it. The precedence comes from registers and the valids enter last, so a grant
is only a few gates behind its request. The booking means that no two writes ever meet on one bank
port, which an assertion checks for every bank.

The main slot also offers an alternate request, its oldest ready entry on a bank other than that of
the main request. The alternate has the same write offsets. It is granted only in a cycle that
refuses the main request, when its writes meet no booked write and no granted request clashes with
it, so it never takes a port from lane F or the light slot. The main slot's wait count follows the
main request alone, so an oldest entry that is passed by alternates still goes ahead of lane F after
two cycles. A granted alternate takes the main slot's pending register.

A grant's writes reach the tables a cycle late. For one cycle they wait in a pending register per
slot (bank, offsets and the grant itself), so each grant drives a few flops rather than every table
bit. Bit k of a bank's table is a write due in k cycles. A pending register keeps its offsets
decoded one-hot, the same decode that its request was looked up with, so the pending table bits
are two gates behind flops. The tables ORed with the pending bits form one view. A lookup reads that
view with its offset decoded one-hot, for every bank and then by bank, and the same view moves a
cycle closer into the tables. A write booked at offset 31 is due in 30 cycles by the time it joins,
so a table has 31 bits. ``o_rp_write_due`` and ``o_tx_write_due`` are bit 0 of the view. A granted
alternate books with the main request's offsets, which are its own (an assertion checks this), so
the main slot's pending register only keeps the alternate's bank beside the main one. The granted
one is picked a cycle later, and the main grant selects nothing on its way to the port.

Synthesized alone (``make synth SYNTH_TOP=gv_bank_sched``), the scheduler had 3,497 cells and a
worst slack of 14 ps before these changes, and has 2,523 cells and a worst slack of -10 ps now, with
one violating endpoint. The worst path runs from lane F's RP offset through its lookup and the
light slot's refusal to ``o_grant[2]``, between the default input and output delays of 500 ps
each, so the scheduler alone misses 600 MHz by 10 ps.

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
that has starved for 16 cycles close the readies as well. They are registers too. An NP side entry's
claim closes the receive and command credits for one cycle (see Lines, tags and arrays).

.. list-table:: Port credits
   :header-rows: 1
   :widths: 22 78

   * - Ready
     - High in the next cycle when
   * - ``o_rx_ev_ready``
     - Park queue F has room for the events in the compare stage and taken now, and one more. The
       cut backlog has room for every CNP and command in the compare, read and decide stages and
       taken now, and one more. No command holds the port, and no NP side entry claims a cycle.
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
  check.
* No older cut or command of its line is still queued (for lane T operations).
* No write to its line is pending in any pipeline. The views of all stages serve as the
  scoreboard, and a stage stays pending until the cycle after its write. The one exception is the
  main slot's RP write in the cycle after a cut's issue, which the cut path forwards.
* A sweep also waits for older CEs of its QP, because its NP update must not reach them. It also
  waits while a lane F event of its line is in its NP read, because that event would decide in the
  cycle the sweep posts its NP update, without seeing it, and its NP write would drop the update.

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
cut to three events over two QPs with one eviction per run, queues of two entries that issue in
order, commands in the receive slot and no sweeper visits. A cut may chain two cycles behind a cut
of its QP and take that cut's result, which the model allows for every pair of cuts because it has
no stamps. Without the forwarded result a chained cut reads a version that misses the first cut's
write. A list must stay open until its last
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
thrash tests again on the large build. It plays the intake
(an event only under the receive credit), ``gv_cmd``, the wheel and the transmit engine, and keeps the backing store in
a cocotbext-axi RAM, with random stalls in one test. A Python model in ``cache_model.py`` applies the
accepted events of every QP in key order, one timer or byte firing at a time, and predicts the CNP
requests, the wheel inserts, frees and returns, the tombstone traffic, the command answers and the
final contexts, which the tests read back. The pacer's ``t_next`` is compared within the pacer's
tolerance (its interval saturates at half the stamp wrap) and taken over from each insert that
shows it. The tests cover commands on missing QPs, CE and CNP streams, the transmit loop with
sweeps, sixteen QPs thrashing one set over a stalling memory, destroy of a busy QP, a full CNP
queue and no free nodes, back-to-back cuts with HOLDOFF 0, commands that issue past an older cut
still waiting for a completion of its QP, sweeper visits offered while the main window is full, a
CE flood on one QP's NP bank while other QPs thrash three sets, and the throughput figures below.
In the flood (``test_np_bank_flood``, 3,000 cycles) side entries claim 17 receive cycles, each after
the NP writes that allow it, and the doorbell port closes for 21 cycles in a row at most.

The results do not show which slot got a bank port first, so ``dv/unit/bank_sched`` runs
``gv_bank_sched`` alone against a cycle model of the precedence, clash and booking rules above. It
checks every grant and every write-due bit, with requests shaped like the three slots' and with any
bank and offset, and with all three slots asking for one bank in the first cycle after a reset.

.. list-table:: Measured in ``test_resident_throughput`` (64 resident QPs, 2,000 cycles)
   :header-rows: 1
   :widths: 30 35 35

   * - CNPs among receive events
     - Completions taken
     - Cycles with a receive event refused
   * - 0 %
     - 1,872
     - 0
   * - 2 %
     - 1,836
     - 0
   * - 5 %
     - 1,773
     - 0
   * - 20 %
     - 1,427
     - 66

Known limitations
-----------------

* Under a CNP storm (a fifth of receive events handled as cuts) receive events are refused for a
  few percent of cycles, and the main slot loses about a quarter of its rate, because every cut
  holds its line for eight cycles against that QP's completions.
* A receive event counts as a CNP for the cut queue credit, so a CE mark is refused while the cut
  backlog is nearly full.
* Cuts of one QP chain two cycles apart only when their stamps lie less than ``TIMER`` ticks apart
  and no lane T event of the QP lies between them. Otherwise each waits for the write of the one
  before, nine cycles behind it, and behind a completion that itself waits for a cut of the QP the
  new rate lands about 28 cycles after the CNP. A flood of one QP's handled CNPs faster than one
  every two cycles also misses the 20-cycle bound, from the tenth cut of a burst in every cycle on.
  After 16 such CNPs, a doorbell of the QP is granted one cycle past the bound of the specification
  (``CutBehindOtherQpCuts``).
* The completion credit keeps about three events of room in front of the four-entry main window,
  where the completion skid gave seven. Under the CNP flood of ``PerfGrantRateFourQps`` the grant
  port idles in 39 of 3,000 cycles with a node eligible for 16 cycles or more (7 with the skid), and
  in 2 without the flood (none with the skid). A larger window is the likely cure, at the cost of
  its hazard checks.
* Every victim is written back; there is no dirty bit.
* A command closes the receive port from the cycle after its valid until its answer, with one open
  cycle between back-to-back commands. That is about 20 cycles on a hit, but a command on a QP that
  is not resident keeps the port closed for its whole context read.
* A flood of CE marks that ask for CNPs, all on QPs of one way, keeps that NP bank busy. A side
  entry for the bank then claims a receive cycle after 32 cycles, and a fill waiting behind it
  closes the doorbell, completion and command readies for up to about 30 cycles.
* A fill refused by all four ways goes back behind the other fills, which does not help when every
  fill in the full fill queue belongs to the pinned set. If the pins are parked events of resident
  QPs waiting for an event MSHR, and every MSHR waits for a read that ``RREADY`` holds back, the
  cache hangs. Nothing reserves an MSHR or fill queue room against this.
