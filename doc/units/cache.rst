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
   * - ``gv_ctx_order``
     - Sequence counter, outstanding events per quarter of the key space, order hold
   * - ``gv_park_arb``
     - Park queues of the three lookup slots and the single park port
   * - ``gv_lane_f``
     - Lane F input, lookup, NP read, CE and CNP decisions
   * - ``gv_cut_path``
     - Lane F RP path: cut queue, cuts and commands through ``gv_rp_cut``
   * - ``gv_main_slot``
     - Lane T main slot with ``gv_catchup`` and ``gv_pacer``
   * - ``gv_lane_t``
     - Main slot control: completions and sweeper visits, issue window, wheel outputs
   * - ``gv_byte_step``
     - Byte counter step of a completion after its catch-up
   * - ``gv_lane_t_light``
     - Lane T light slot: doorbells, fills and evictions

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
     - 4,096 lines, 2 copies
     - Copy 1 read by lane F, copy 2 by sweeps and evictions; one write port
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

The NP array has a single write port and lane F may use it in every cycle. Fills and sweeps
therefore post their NP updates into two side entries, which land in a cycle without a lane F
write. Every NP reader forwards from them, so a posted update is visible at once. A lane F write to
the line drops a pending entry, because lane F wrote a value that already included it.

Every write is registered before it reaches the macros, so their write pins are driven from flops.
The NP array has one write register for both copies, which the lanes also read as ``o_np_last``.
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
The two NP outputs choose between the NP ``landed_r`` and their macro word in the same way.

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

Lane F takes one event per cycle: a replay from the miss unit first, then a command, then a receive
event. Past its compare stage nothing in lane F stalls.

.. list-table:: Lane F stages (cycle 0 is the cycle the event is taken)
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 0
     - Input choice, tag read of the event's set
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

Lane F waits in its compare stage in one case only: while a fill is about to evict the event's
line. It refuses a new CNP when fewer cut queue entries are free than CNPs and commands are ahead of
cycle 3 (a CE never needs one), and it refuses every new event while a command runs, while its park
queue has fewer than two free entries, during an order hold, and during reset and the alpha table
build. Replays are exempt from the park-space refusal, because a replay always hits (its line is
pinned by the miss unit until the list has drained). While a command runs they wait for its answer,
unless the command itself parked, in which case they are taken so that the command's own list can
drain. An assertion checks both rules.

Cut path
--------

Handled CNPs and commands wait in an 8-entry cut queue. Each of the first four entries may issue
when every older lane T event of its QP has issued, no older write to its line is pending, and no
older queue entry belongs to the same QP. The oldest such entry goes first.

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

The requirement allows 20 cycles from the receive handshake to the RP write of the new rate on a
hit. The intake adds one or two cycles in front of lane F, and we count two. On a busy line a
completion of the same QP is ahead of the cut in lane T, and the worst case has lane F take the CNP
one cycle after the completion port took the completion. Counting from the cycle lane F takes the
CNP, the completion issues in cycle 1 and the main slot writes its RP word in cycle 11, so the cut
issues in cycle 10 and writes in cycle 18. The sum is an upper bound, because a CNP that reaches lane
F one cycle after a completion was taken at the receive port no later than that completion, and is
therefore the older event, which the cut never waits for.

The bound holds only while the older completion enters lane T as soon as it is taken. An older
doorbell or completion of the QP can instead wait in its lane T skid, for example behind doorbells
that wait for the main slot's TX write to their line. The CNP then waits at the receive head until
that event has entered its lane, and in the cut queue until it has issued. ``dv/unit/cache_skid``
measures 37 cycles from the handshake to the new rate behind a held doorbell and 38 behind a held
completion, against the target of 20, and the test is listed in ``dv/known_issues.txt``.

.. list-table:: CNP to new rate on a hit, in cycles (``make test``: ``dv/unit/cache`` idle, ``dv/unit/cache_latency`` busy)
   :header-rows: 1
   :widths: 60 20 20

   * - Step
     - Idle line
     - Busy line
   * - Receive intake, handshake to lane F
     - 2
     - 2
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
     - 14
     - 20

Without the forwarded word the cut would wait two more cycles, and a register at the output of
``gv_rp_cut`` would add one to both figures. ``test_cut_beside_completion`` moves the CNP from three
cycles before to 14 cycles after the completion. From lane F it measures 12 cycles up to an offset
of 0, 18 at 1, one less for every further cycle down to 12 at 7, 13 at 8, where the cut meets the
main slot's write cycle and waits for the cycle after, and 12 from 9 on.

A command is stamped in the cycle lane F takes it, so it is taken only once the intake has handed
over every receive event it holds (they are older), and ``o_rx_hold`` keeps the intake from taking
new ones until the answer. Lane F also waits for a cycle after raising ``o_rx_hold``, because the
receive port's ready may be a register that still takes an event in the cycle of the raise, and
that event would carry the command's own key with the lower rank. The command reads the NP line in cycle 3, follows any sweep update to
that line while it waits, and applies create, modify, destroy or read at the result stage. A
destroy of a busy QP inserts a tombstone in the same cycle, and answers ``CMD_ERR_STATE`` without
any change when the table is full. A modify of a valid QP whose ``SET_RATE`` rate lies outside
``RATE_MIN`` to ``RATE_MAX`` answers ``CMD_ERR_ARG`` and writes nothing. The range check is
registered in the cycle after the command is taken, well before its result stage.

Lane T main slot
----------------

Completions and sweeper visits enter the main slot, replays first. A completion taken at the port in
a cycle the slot cannot use waits in a two-entry skid, so ``o_cpl_ready`` comes from a register
(doorbells have the same skid in the light slot). A skid entry is an accepted event, so it is never
held for a starving fill, and the order checks see it like the intake's entries. After the lookup an
operation waits in a four-entry issue window. The oldest entry that passes its checks issues, but
never ahead of an older entry of its own QP. When the bank scheduler refuses it, the oldest ready
entry on another bank issues instead, so that a cut on one RP bank does not cost the slot its cycle.
Only entries without an older entry of their QP in the window may pass, and events of different QPs
may take effect in any order. After the issue every stage is fixed.

``o_cpl_ready`` also goes low while six or more operations wait in the skid, the window and the
insert queue. The interface makes a completion's node eligible 24 cycles after the acceptance and
wants its grant 16 cycles later when nothing competes, 40 in all. The fixed path from the port to a
grant takes 33 cycles (two to the window, 17 stages, one in the insert queue and 13 in the wheel), so
we keep longer queues outside the port.

A sweeper visit enters only in a cycle without a completion to take. So that a full completion load
cannot starve it, a visit that has waited four cycles holds ``o_cpl_ready`` low until it is taken.
It enters once the skid has drained, because a completion in the skid may be an older event of its
QP.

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
CE that still has to come.

Lane T light slot
-----------------

Doorbells enter the light slot, and so do fills, which the miss unit offers on the fill port.
After the lookup a doorbell waits in a four-entry issue window, like the main slot's. The oldest
entry that passes its checks issues, but never ahead of an older entry of its own QP. A doorbell
whose line still has a write pending, most often the main slot's TX write 17 cycles after a
completion of its QP issued, therefore waits inside the window while the doorbells of other QPs
pass it, and the doorbell skid keeps draining. Without the window such a doorbell held the skid,
and the entry rule then held a CNP of its QP at the receive head. The compare stage hands a
doorbell to the window only if an entry was free at the start of the cycle, so the bank grant does
not reach the lookup, the skid or the doorbell port. A fill takes the slot's issue register only
once the window is empty, and no doorbell issues while a fill holds it.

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
candidate, every compare stage with that QPN waits, so no new operation can start on the line. A
fill that has waited 16 cycles stops new lane T events and commands until it commits. Receive
events are never stopped for a fill.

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

Entry to the lanes
------------------

Accepted events wait in front of the lanes in three places: the intake's two entries, the main
slot's completion skid and the light slot's doorbell skid. Sweeper visits and commands have no skid
and enter their lane straight from the port. An event may leave for its lane only when no older
event of its QP waits in any of these places and none is being accepted at another port in the same
cycle (events of one cycle are ordered by port rank). A doorbell of QP 114, for example, stays in
the light skid while a completion of QP 114 accepted two cycles earlier is still in the main skid,
even when the light slot is idle. CE marks are the exception. A CE mark changes only the NP word,
which completions and doorbells never touch, so either may pass the other. The receive head does
not wait for the skids when it is a CE mark, a completion or doorbell does not wait for a CE mark in
the intake or one accepted in the same cycle (``i_rx_accept_ce``), and a parked CE mark and a parked
completion or doorbell of one QP may reach the QP's list in either order.

Sweeper visits still wait for every older receive event, CE marks included. A sweep sets
``np_stale`` when the CNP age at its own stamp has reached ``NP_INTERVAL``, and a CE mark that is
older than the sweep but handled after the sweep's update has landed would then request a CNP that
its own stamp does not justify. The sweep leaves the NP fields alone only when lane F writes the
line between its read and its write, which does not cover this case.

Without the exception a completion taken in the same cycle as a CE mark of its QP would wait a cycle
in the main skid. A CNP of that QP accepted in the next cycle would then wait at the receive head
for the completion, and a third event would fill the intake's second entry and close the receive
port for a cycle.

A command is stamped when lane F takes it, so every event at the inputs is older than it. It waits
for each of them, except for a completion that the main slot takes straight from the port in the
same cycle, because both then enter their lanes together.

For the same reason a doorbell that leaves the light skid for its slot in a cycle counts as entered
for the receive head in that cycle. The main slot decides on its skid head only after the bank
grant, so a completion that leaves the main skid still holds the receive head for that cycle, which
keeps the grant out of lane F's ready and tag read.

``gv_ctx_cache`` evaluates the rule for the next candidate of every lane and passes the result to
lane F as ``i_rx_clear`` (receive head) and ``i_cmd_clear``, and to the light slot as
``i_db_clear``. The main slot takes new events on park room alone, so the wrapper shows it at most
one free park queue entry while its candidate has to wait, which stops new completions and sweeps
but leaves replays and an event already in compare alone. ``a_entry_in_order`` checks that no lane
stage, window entry or issue register holds an event with an older event of its QP at the inputs.
An order check of a lane T operation against the intake or a skid could therefore never fail, so
``gv_ctx_hazard`` has none, and ``gv_park_arb`` has none either. Only the cut queue heads are still
compared with the lane T skids.

Order and the scoreboard
------------------------

Every event carries its acceptance key: the 12-bit sequence number of its acceptance cycle and the
port rank (receive < completion < doorbell < sweep < command). Keys are compared modulo the wrap,
which is correct as long as no two events still being compared are half a wrap apart (see
Ordering under slow memory below). An operation issues only when all of these hold.

* No older event of its QP is still before its issue in another slot. For a lane T operation the
  intake and the lane T skids need no check, because the entry rule keeps it behind them. A cut or
  command is checked against the skids as well.
* No older cut or command of its line is still queued (for lane T operations).
* No write to its line is pending in any pipeline. The views of all stages serve as the
  scoreboard, and a stage stays pending until the cycle after its write. The one exception is the
  main slot's RP write in the cycle after a cut's issue, which the cut path forwards.
* A sweep also waits for older CEs of its QP, because its NP update must not reach them.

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
     - Lane T compare stage, issue window, light slot and skids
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
     - The other lane T slot's compare and issue stages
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
accepting cycles never share a value. Lane T decides on a sweeper visit only after the bank grant,
so the counter also advances after a cycle in which a visit was offered outside a hold and not
taken. Such a step only ages the keys a little sooner, and other idle cycles do not age anything.
The key space is split
into four quarters of 1,024 values, and a 10-bit count per quarter holds the number of events with
a key in it that a lane has taken and not yet issued. At most about 300 events can be outstanding
(256 in the ordering queue, 12 in the park queues, 8 in the cut queue and about 20 in the lane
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
does a command that ends before lane F takes it. The accepted events in front of the lanes, the
intake's two entries and the two entries of each lane T skid, are not counted. Their keys are
checked directly, in every cycle in which they are present, including the cycle in which a lane
takes one, so an event is always seen either there or in the counts. The testbench checks that all
counts are zero once the lanes have drained.

The rule is simple. When the counter is about to enter quarter ``q + 1`` while quarter ``q - 1``
still has outstanding events, it stops on the first value of ``q + 1`` and the order hold is raised.
No event is accepted during the hold, so the counter does not move, and every outstanding key lies
in quarters ``q - 1`` and ``q``, less than half the wrap apart. The hold drops once quarter
``q - 1`` is empty, and the counter then moves on with outstanding keys in ``q`` and ``q + 1``
only. For example, a CE whose context read takes 5,000 cycles parks with a key in quarter
``q - 1``. With other QPs keeping a port busy in every cycle, the counter reaches the end of quarter
``q`` between 1,025 and 2,048 cycles later. It waits there until the CE has been replayed and
decided, about 3,000 to 4,000 cycles, and then runs on.

The hold is a register. It is computed from the counter value of the next cycle, the quarter counts
of the current one and the entries in front of the lanes in the current cycle. The counts can be a
cycle stale, but only in the safe direction: taken together with the waiting entries, the quarter
two back gains nothing while the counter is in the quarters after it.

The lanes decide their enters and issues late in the cycle, after the bank grant, so we keep them
off the count adders. Each enter and issue waits a cycle in a register before it changes its
quarter count, and the hold takes these registered events into account. A quarter counts as busy
while an event is entering it or its count exceeds its registered issues, so the hold sees exactly
the counts it would see if the events were applied at once, and none is lost or counted twice. An
event issues no earlier than two cycles after it entered, so a count never falls below its
registered issues.

While the hold is set, ``o_order_hold`` closes the receive port in ``gv_rx_intake``, and
``o_cpl_ready``, ``o_db_ready``, ``o_sweep_ready`` and ``o_cmd_ev_ready`` are low. Lane F still takes
the intake's entries and lane T still drains its skids, because those events already carry their
keys.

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
accepting cycles later. The model counts events from acceptance and leaves out the intake and the
skids, the cache states (covered by ``gv_cache.m``), the data, the park queues and the count widths.
The unit tests ``test_slow_memory_5k`` and ``test_slow_memory_40k`` replay that counterexample in
the RTL with reads of 5,000 and 40,000 cycles.

Progress under slow memory
--------------------------

The cache waits for two reasons. An event waits for order, that is for older events of its QP, and
it waits for room: a compare stage, two free park queue entries before it enters a lane, a miss slot
for its park, a free light slot and an unpinned victim way for a fill. Order waits always point to
an older event, so they cannot close a loop by themselves. A deadlock needs a room wait, and the
long ones all lead to memory. A lane takes a new event only with park room, the park queues drain
only into miss slots, and a miss slot frees only once its fill is installed and its list has
replayed.

Without the entry rule, a lane T event can enter its slot while an older event of its QP still waits
at another input, and then hold the light slot or a window entry until that event moves.
``SlowRandomJitter`` (seed 1) hung like this before the rule was added. The fill of QP 526 waited in
front of the light slot, whose compare stage held a doorbell of QP 195 behind a doorbell of QP 114
at issue. That doorbell waited for an older completion of QP 114 in the main skid, which needed two
free main park queue entries. The main park queue waited for the park port, which held a lane F head
for a park stage. That stage waited behind a sweeper visit of QP 181 in the other park stage, and
the visit needed a sweep slot. All eight sweep slots waited for fills, and the fill queue was full
behind QP 526, so RREADY stayed low.

With the rule, nothing in the lanes, the park queues or the miss unit ever waits for an event that
is still at the inputs, and every wait there ends without new input. A lane T issue waits only for
older events in the lanes, the cut queue and the bank ports, so the light slot frees and every fill
reaches its victim choice. A replay needs only a compare stage that is not held, so every list
drains once its fill is in, and its miss slot frees. The park stages then find slots, the park
queues drain and the lanes regain park room. At the inputs an event waits only for older events of
its QP and for room in its own lane, so the oldest one enters as soon as its lane has room, and the
next one after it. The order hold, finally, only needs the outstanding events to issue, which the
above guarantees once the backing store answers.

Three waits need a word more. A sweeper visit that misses needs one of the eight sweep slots.
Waiting for one in the lane T park stage, it would hold the park port for every lane for a whole
read, so the cache takes a visit only when a sweep slot is sure to be free for it (see
:doc:`memory`), and the park stages wait for event MSHRs only. A fill that finds all four ways of
its set pinned goes back behind the other fills. The pins are lines with a parked event or a live
list, and a parked event of a resident QP may need a free miss slot, which may in turn wait for a
later fill. Taking the later fills first breaks that loop. An unparked command holds lane F replays,
but only while it waits in the cut queue for older lane T events of its QP, which the entry rule
keeps inside the lanes. ``a_cmd_bounded`` in ``gv_lane_f`` checks that this lasts less than 1,024
cycles.

``dv/model/gv_cache.m`` does not model the inputs, the park queue room or the light slot that fills
share with doorbells, so it does not cover the entry rule. The rule rests on ``a_entry_in_order``
and on the slow-memory tests ``SlowRandomInOrder``, ``SlowRandomJitter``, ``HoldRandomSlowInOrder``
and ``HoldRandomSlowJitter``.

Reset and scrub
---------------

After reset the tags are cleared by a walk over all sets, one set per cycle. ``o_init_busy`` stays
high during the walk and while ``gv_rp_cut`` builds its alpha tables, and every input ready of the
cache is low meanwhile. After ``o_fatal`` the inputs stay closed as well.

A scrub must empty the cache too. A line is written back whenever it is evicted, changed or not, so
a line left valid would later overwrite its zeroed slot, and the next create of its QP would toggle
the old incarnation. On ``i_scrub_req`` the cache therefore first waits until every event a lane has
taken has issued, nothing waits at the intake or in a lane T skid, and the miss unit is idle with
every write-back answered. The taken events are the quarter counts of ``gv_ctx_order``, which are
all zero with no enter registered (``o_empty``) from the second cycle after the last issue. Since ``CTRL.ENABLE`` is clear, this
takes only as long as the outstanding reads and writes. The cache then runs the same walk as after
reset and passes the request on to the miss unit when the walk ends, so no write-back can land after
a zero write. The lanes stay closed from the start of the walk until ``o_scrub_done``, but
``o_init_busy`` stays low, so ``STATUS.INIT_BUSY`` reports only the initialisation after reset. A
fatal error before the walk drops the request, and ``gv_cmd`` ends the scrub with ``FATAL`` on its
own.

Verification
------------

The unit testbench in ``dv/unit/cache`` runs every test on the small build and the miss, command and
thrash tests again on the large build. It plays the intake
(with its skid entry), ``gv_cmd``, the wheel and the transmit engine, and keeps the backing store in
a cocotbext-axi RAM, with random stalls in one test. A Python model in ``cache_model.py`` applies the
accepted events of every QP in key order, one timer or byte firing at a time, and predicts the CNP
requests, the wheel inserts, frees and returns, the tombstone traffic, the command answers and the
final contexts, which the tests read back. The pacer's ``t_next`` is compared within the pacer's
tolerance (its interval saturates at half the stamp wrap) and taken over from each insert that
shows it. The tests cover commands on missing QPs, CE and CNP streams, the transmit loop with
sweeps, sixteen QPs thrashing one set over a stalling memory, destroy of a busy QP, a full CNP
queue and no free nodes, back-to-back cuts with HOLDOFF 0, commands that issue past an older cut
still waiting for a completion of its QP, and the throughput figures below.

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
* A CNP whose QP has an older doorbell or completion held in a lane T skid misses the 20-cycle
  target for its new rate (37 and 38 cycles in ``dv/unit/cache_skid``), and it holds the receive
  port's intake head meanwhile, so the port closes even with every context resident.
* Every victim is written back; there is no dirty bit.
* A command drains lane F for about 20 cycles, and receive events are refused meanwhile.
* Lane F waits for a fill only when the fill has chosen the event's own line as victim.
* A completion that waits in the main skid for an older receive event of its QP holds up the
  completions behind it, because the skid is in order. Under the CNP flood of ``PerfGrantRate``
  (``make -C dv/tests large SUITE_LARGE=test_perf``) the grant rate is 0.936 per cycle with 180
  completion stalls, against 0.953 and 151 in a run of the RTL before the entry rule.
