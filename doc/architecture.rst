Gavotte-CC microarchitecture
============================

Gavotte-CC keeps one 159-bit context per QP in a backing store behind AXI and works on it in a 4-way
set-associative cache. Two pipelines, which we call lanes, share that cache so that one feedback event
and one transmit event can be applied in every cycle. Lane F takes receive events (CE marks and CNPs)
and commands. Lane T takes completions, doorbells and sweeper visits. A two-level timing wheel holds
one scheduler node per busy QP, and an arbiter turns eligible nodes and queued CNP requests into
transfers to the transmit engine. The behaviour at the ports is defined in :doc:`interface`. This page
explains how the block is built, and the unit pages below go into each part.

.. code-block:: text

    rx events --> gv_rx_intake --+                         +--> gv_np (CNP queue) ---+
                                 |   lane F                |                         |
    APB --> gv_regs --> gv_cmd --+--> NP path ------------+                         v
                                 |   cut queue --> gv_rp_cut --> RP banks      gv_tc_arb --> o_cnp_*
                                 |                                               ^    |
    completions -----------------+   lane T main: gv_catchup, byte step,         |    +---> o_gnt_*
    doorbells -------------------+   gv_pacer --> RP, TX banks --> gv_wheel -----+
    gv_sweeper ------------------+   lane T light: doorbells, fills, evictions     ^
                                                                                  i_xoff
                  gv_ctx_tags   gv_ctx_arrays   gv_ctx_miss (MSHRs, write-back, AXI)
                                                gv_order_queue (per-QP miss lists)

Storage
-------

The context is split by the lane that needs each part.

.. list-table::
   :header-rows: 1

   * - Array
     - Contents
     - Width per line
     - Readers and writers
   * - NP line
     - ``t_last_cnp``, ``np_stale``, a hold-off copy (``t_cut``, ``cut_live``) and a generation bit
     - 35 bits
     - Lane F reads and writes it every cycle. A second copy serves the sweeper and evictions.
   * - Stale request
     - A pending ``np_stale`` set and ``cut_live`` clear from a sweeper visit, and its generation
     - 3 bits
     - Written by visits and fills only, read beside the NP line by every NP reader, two copies.
   * - RP
     - ``rc``, ``rt``, ``alpha_cut``, ``t_stage``, ``b_stage``, ``byte_count``, ``t_ref``
     - 104 bits
     - Four banks, one per way. Cuts from lane F and the lane T main slot.
   * - TX
     - ``state``, ``incarnation``, ``tc``, ``t_next``
     - 38 bits
     - Four banks, one per way. Lane T main and light slots.

A visit never writes the NP line, because lane F may write its bank in every cycle. It leaves a
request that every reader applies while its generation matches the line's, and the next write of the
line by lane F or a command folds it in. The generation bit and the requests stay on chip.

The hold-off copy lets lane F decide whether a CNP is ignored without touching the RP banks. It is
derived from ``t_ref`` and ``t_stage`` when a line is filled and is never written back, so it costs
nothing in the per-QP budget. The copy is exact because ``HOLDOFF <= TIMER``: once a timer firing
has happened after a cut, the age of the cut is at least ``TIMER`` and the hold-off test fails anyway.
The sweeper clears ``cut_live`` for old cuts so the 16-bit age never wraps back into the window.

Lanes
-----

Lane F handles one event per cycle and never waits for lane T. A CE mark reads the NP line, decides,
and writes it back in a loop of one cycle, with forwarding so that the same QP can take a mark every
cycle. A CNP makes its hold-off decision on the same loop. A handled CNP writes the hold-off copy at
once, so the next CNP of that QP already sees the cut, and then joins the cut queue. The queue's issue
window holds the oldest queued entry of up to four QPs, and later entries of a QP wait behind it in a
backlog, so cuts of one QP never hold those of another. The oldest ready window entry issues into the
cut unit once every older lane T event of its QP has issued and no older write to the line is
pending. A CNP at most eight timer firings after its QP's previous cut chains on that cut up to seven
cycles behind it, and one cycle behind it for at most one firing. It multiplies the rate and alpha
that a short link derives from that cut's values instead of waiting for its write. A cut need not
wait for the RP write of an older sweeper visit, nor for that of an older completion that applies no
byte firing (a soft completion), because a cut restarts the byte count and a catch-up split in two
gives the same word. Such a write is dropped when the cut writes first. Only handled CNPs and
commands touch the RP banks, so a flood of ignored CNPs cannot starve lane T.

Lane T has a main slot for completions and sweeper visits and a light slot for doorbells, fills and
evictions. The main slot catches the RP fields up, applies the byte step, writes the RP bank early and
the TX bank after the pacer. A lane T operation whose line has an older write pending stalls at issue.
The stall is bounded by the length of the cut path. An operation waiting for a cut may issue in that
cut's write cycle and take its result from the cut path's register, and it then goes first in its
slot and at the bank scheduler. Meanwhile a younger operation of another QP may issue, and it also
issues when a cut holds the older one's bank. The light slot keeps up to four
doorbells in an issue window for the same reason, so a doorbell that waits for its line does not
hold the doorbells behind it.

Ordering
--------

Every event carries a 12-bit sequence number from the cycle of its acceptance and the port it came
through. Per QP, the lanes issue in sequence order, comparing numbers modulo the wrap. Because a miss
can keep an event waiting for any time, the sequence advances only in cycles that accept an event,
and an order hold closes the inputs before it would carry a new key half a wrap past the oldest
event still waiting. Outstanding events are counted per quarter of the sequence space for this. Misses send the event to the ordering queue, where each
missing QPN has a list in arrival order. While the list is not empty, later events of that QPN append
to it, so a replay is never overtaken. The queue holds only events that wait for a fill. There are no
lists for busy lines or for scheduler nodes, so a paused class or a long computation can never fill it.

Every port hands its event to a lookup slot in the cycle it accepts it, and every event reaches its
compare stage one cycle later, so events reach this dispatch stage in acceptance order and nothing
waits in front of it. The port readies are registered credits of the places behind dispatch (park
queues, cut queue, issue windows), so nothing inside the cache ever waits for an event that has not
entered, and the credits come back as the fills and replays inside drain. This is what keeps the
cache moving behind slow memory, and :doc:`units/cache` gives the whole argument.

Scheduling
----------

A QP holds one scheduler node from the doorbell that makes it busy until the completion that makes it
idle. The grant carries the node's tag and the completion echoes it, so a completion always finds its
node and never waits for a free one. A doorbell that finds no node for its class is handed back to the
transmit engine, which retries it. This keeps a paused class from holding any QP but its own.

Top level
---------

``gv_top`` instantiates the units and connects them by name and holds no logic of its own, so
that every cell of the block sits in a unit that is laid out. The glue that belongs to no single
unit sits in four small modules. The port conditions of the completion and doorbell ports and the
block ready of the receive port are in ``gv_rx_intake``, the gate of the handshakes at the ports
is in ``gv_reset_tree``, and ``gv_cmd`` gives the scrub start pulse beside its held request.

.. list-table:: Glue modules of ``gv_top``
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``gv_reset_tree``
     - The reset distribution. ``i_rst_n`` is registered once, and that flop drives one kept
       registered copy per unit, so every unit leaves reset at the same edge, two edges after the
       pin. A gate flop closes every handshake and the interrupt at the ports from the edge that
       samples ``i_rst_n`` low until the units show their own reset values.
   * - ``gv_cfg_apply``
     - The configuration that every unit runs on. It is the register file's configuration with
       ``TIMER`` and ``timer_recip`` replaced by the last pair that ``gv_timer_recip`` finished, so
       a written ``TIMER`` reaches the lanes in the cycle its reciprocal is ready. It also raises
       ``init_busy`` while the cache initialises or the reciprocal is being computed.
   * - ``gv_scheduler``
     - ``gv_wheel`` and ``gv_tc_arb`` with the ready heads, pops and completion corrections between
       them. The QPNs of grants and CNP requests leave it cut to the build's width.
   * - ``gv_cnt_sources``
     - One counter strobe vector per source for the register file: the intake with the dropped
       completions and doorbells, lane F, the main and light slots of lane T, and the arbiter.

A completion or doorbell for a QPN at or above ``QP_COUNT`` is taken with its port's own ready and
dropped in the intake, so it never reaches the cache or the backing store. It is counted as taken and
as stray (``COMPLETIONS`` and ``CPL_STRAY``, or ``DOORBELLS`` and ``DB_INVALID``).

Protocol models
---------------

Two Murphi models were checked before the cache RTL was written, and a third checks the order hold.
``make model`` builds and runs them (rumur, then the C compiler at ``-O2 -mcx16``), each under a
five-minute limit, outside CI.

.. list-table::
   :header-rows: 1

   * - Model
     - Size checked
     - States
   * - ``dv/model/gv_cache.m``: misses, fills, evictions, write-back with the BRESP wait, the ordering
       queue and its replays, create and destroy
     - 3 QPNs in one set of one way, 2 MSHRs and a sweep slot, a write-back buffer of one, a
       dispatch input of 2, lane queues of 1, an ordering queue of 3, 4 events
     - 324,094
   * - ``dv/model/gv_lanes.m``: dispatch with its credits, then lane F and lane T cycle by cycle, with
       the write scoreboard, forwarding, the cut queue, bank booking, chained cuts, sweeper visits,
       soft completions, dropped writes and takes of a cut's result
     - 2 QPNs in one bank, queues of 2, an ordering queue of 4, one eviction, one main slot stall,
       write distances shortened to 2, 4, 5 and 1 cycles, 3 events
     - 1,699,507
   * - ``dv/model/gv_order.m``: keys compared modulo the wrap, quarter counts and the order hold
     - 1 QPN, a 3-bit sequence, 3 outstanding events, a miss list of any latency
     - 17,580

The first two check ownership (one current copy of a context), data (a version count per QPN that
no copy may lose), per-QP order and deadlock. They order events by unbounded counts, so the wrap of
the sequence number is left to the third, which checks key order and issue order. Its liveness
property is reachability only (from every state a state without the hold can be reached), so the
bound on a hold rests on an RTL assertion instead. Each rule below was confirmed by switching it off in a version of the models and
getting a counterexample, and the RTL keeps every one of them.

* Dispatch takes events in acceptance order, and a port takes an event only with a credit for every
  place it can go. Leaving a replay's slot open to a port event loses that event.
* A list stays open until its last replay has passed dispatch. Otherwise a doorbell that reaches
  dispatch a cycle ahead of the replayed completion of its QP hits and issues before it.
* A lane T operation waits for older cuts and commands of its QP from the moment they are accepted,
  not only while they sit in the cut queue. The cut queue's wait for lane T events is per QP; a wait
  for older lane T events of any QP deadlocks against replays in the main queue.
* The NP loop forwards the write of the previous cycle. Without it, the second of two back-to-back
  CE marks reads a stale ``t_last_cnp``.
* A cut may issue a cycle before the main slot's RP write of its QPN because it takes that word from
  the main slot's write port. If it read the array instead, it would miss the completion's write.
* Lane F takes a CE whatever the cut-queue credits, so queued cuts never hold CE marks.
* A visit that a younger cut passed while it waited must not touch RP. Otherwise it catches up from a
  word stamped after it and writes it back behind the cut.
* A visit or soft completion drops its RP write when a cut of its line writes between its read and
  its write, including a cut presented in the cycle of its read. Otherwise the cut is lost.
* Writes of different distances to one bank are booked at issue. Otherwise a completion and a
  doorbell three cycles apart write the same TX bank in one cycle.
* A read waits for the BRESP of its QPN, a victim has no operation in a lane, no MSHR and no queued
  replays, and a dirty victim is written back. Removing any of these loses data or deadlocks.
* The sequence stops at the start of a quarter while the quarter two back still has outstanding
  events. Without the hold, or with a hold on the quarter three back, a completion stalled at lookup
  is overtaken by a receive event accepted four accepting cycles later.

The models leave out values (they track versions, with the RP word split into its rate part and its
byte count), the hold-off path, the sweeper's NP writes, misses in the lanes model, stamps (so the
lanes model lets every pair of cuts chain one stage apart), and any bound on waiting. Starvation freedom is therefore checked only by the
RTL assertions and the tests.

Unit pages
----------

.. toctree::
   :maxdepth: 1

   units/front
   units/rp
   units/cache
   units/memory
   units/tx
   synthesis
