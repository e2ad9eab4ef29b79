Miss handling, write-back and the ordering queue
================================================

Every context that is not in the cache is fetched by ``gv_ctx_miss``, and every event that has to
wait for one is kept in order by ``gv_order_queue``. The lanes see one unit: ``gv_ctx_cache``
instantiates ``gv_ctx_miss``, which contains the ordering queue and the write-back path
(``gv_ctx_wb``). The unit owns the whole AXI4 master port to the backing store.

.. list-table:: Modules of the miss unit
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``gv_ctx_miss``
     - Park stages, error capture, and the instances below
   * - ``gv_miss_table``
     - Slot states, the QPN CAM, free slot picks
   * - ``gv_miss_read``
     - Read address pipeline, read data, fill RAM, fill queue and fill offer
   * - ``gv_ctx_wb``
     - Write slots, write queue, AW, W and B channels, scrub
   * - ``gv_order_queue``
     - Lists of parked events and their replay

We keep 72 miss slots. Slots 0 to 63 are the event MSHRs and slots 64 to 71 are the sweeper fetch
slots. Both builds have the same 72 slots, because the miss rate they are sized for (one miss every
10 cycles over 1 us of memory latency) does not depend on the number of QPs. A slot holds a QPN, a
state and one list in the ordering queue. Only the QPNs and states are flops, because they are
compared in parallel: the QPNs of all active slots form a CAM, and that CAM is what the lanes query
on every lookup. Nothing else reads the QPN flops. The read side keeps two RAM copies of the slot
QPNs, written at every allocation, one for the read address and one for the fill. The fetched
context of a slot waits in a RAM until it is installed.

Normal operation
----------------

A lane looks up the tags and the CAM in the same cycle. An event whose line is resident and whose
QPN is not in the CAM goes ahead in the lane. Every other event is parked: the lane presents it on
the park port, and the unit takes it into the park stage of its lane. From the next cycle the
staged QPN counts as a CAM hit for every lookup port, and the unit looks it up and does one of three
things.

.. list-table:: What a park does
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Action
   * - QPN in the CAM
     - The event is appended to that slot's list.
   * - Not in the CAM, line not resident
     - A free slot is taken (a sweep slot for a sweeper visit, an event MSHR otherwise), the event
       starts its list and the context is read from ``CTX_BASE + QPN*32``.
   * - Not in the CAM, line resident
     - A free slot is taken and its list replays at once, without AXI. This covers an event that
       waited between its lookup and its park while the QPN's list drained.

The cache takes a sweeper visit only while more sweep slots are free (``o_sweep_free``) than
visits it has taken that may still need one. A visit stops counting when it hits at its lookup or
leaves its park stage (``o_sweep_parked``). A staged visit therefore always finds a sweep slot, and
the lane T park stage, which completions and doorbells share, never waits for one. Visits wait at
the sweeper instead.

There are two park stages, one per lane, and one of them is looked up per cycle. The older goes
first. The younger may pass it only when the older one's lane has no ordering-queue share left and
the two QPNs differ, so events of one QPN always reach the lists in the order they were parked. The
choice is made a cycle ahead from that cycle's share flags and registered, and the lookup checks
the share again before it appends. A stage with a free slot of its kind and share in the queue
always leaves in the cycle it is looked up, so the park port can take a new event of that lane in
the same cycle. Without a free slot the stage leaves only if its QPN hits, and the port of that
lane waits. A fill handshake for a staged QPN marks the stage resident, as the park queues do,
because the list can drain before a blocked stage is looked up.

The read is one 256-bit beat with ARID equal to the slot index. When it returns, the context is
written to the fill RAM (a ``gv_ram_1r1w`` of 72 words, addressed by the slot) and the slot index
goes into a four-entry fill queue. The head of the queue is read from the fill RAM and from the fill
copy of the QPNs into the fill output one cycle later and offered to the lanes on the fill port, so
a fill is offered two cycles after its beat at the earliest. A slot keeps its QPN from its
allocation until it is free again, so the copy gives the QPN the context was fetched for. The RAM
output holds the fill until it is taken, or until the light slot gives it back with ``i_fill_retry``
because every way of its set is pinned. A fill given back is withdrawn and its slot index is pushed
to the end of the fill queue in the next cycle, so the fills behind it are offered first. RREADY is
high while the queue and the fill output together hold fewer than four fills, which keeps one queue
entry for a fill given back, and it is low in the cycle of the push. The lanes install it and, in
the same cycle, may hand over the context they replaced. From the next cycle on the list replays. A
list hands out only its head, one event at a time, on the replay stream of the lane the event came
from (lane F events on stream 0, lane T events on stream 1). A list never has events outstanding on
both streams: it moves to the other stream only after the lane has taken everything it was given.

The slot and its CAM entry stay active until the list is empty and every replayed event has been
taken. Until then new events for that QPN keep parking behind the list, so none can overtake a
replay. The lanes must not evict a line whose QPN hits the CAM. The sweeper slots work the same way,
with the sweeper visit as the first event of their list.

Here is an example with two events for QPN 7, which is not resident. A CNP (lane F) parks at cycle
100 and takes slot 3 in cycle 101, which then issues its AR. A completion (lane T) for QPN 7 looks
up at cycle 104, finds QPN 7 in the CAM and parks behind the CNP. The beat returns, the lanes
install it at cycle 700, the CNP leaves on stream 0 at cycle 701 or later, and the completion
leaves on stream 1 once lane F has taken the CNP. Slot 3 frees after lane T takes the completion.

Write-back
----------

The lanes hand every valid victim to the unit (we keep no dirty bit). A victim takes one of 56 write
slots, is queued for the AW and W channels as one beat with AWID = 72 + write slot, and holds its
slot until its BRESP. The context goes to a ``gv_ram_1r1w`` of 56 words at its write slot, and only
the write slot and the QPN wait in the four-deep write queue. When the queue head is loaded into
the AW and W beat, its address is formed from the QPN and the RAM is read, and the RAM output is
the W data until both handshakes are done. The fill port is only offered while a write slot and
queue space are free, so a victim can always be taken.

A QPN that was just evicted may miss again before its write has completed. When a new miss slot is
taken, its QPN is compared with the write slots. On a match the miss slot waits, registered as that
write's waiter, and its AR is issued only after the BRESP. So a read never returns data older than
the last write-back of that QPN. The write slots are not part of the lanes' CAM, because a QPN in the
write-back buffer is never resident, so its lookups miss and park anyway.

The 56 write slots match the 64 MSHRs in steady state (each fill evicts one line, and writes see the
same latency as reads). BREADY is always high after reset.

Timing structure
----------------

Every path of the unit is kept within one 600 MHz cycle at the slow corner by a few rules.

* Picks over many slots use a log-depth prefix OR and an OR-tree encoder, never a chain. The CAM
  matches are one-hot because a QPN is in at most one slot, so they are encoded without priority.
* Parks are staged, so the CAM lookup, the allocation and the append to the ordering queue start
  from registers. The park port's ready depends only on registers and the lane of the request.
* The free event MSHR is picked one cycle ahead into a register, as the lowest free slot other
  than the one an allocation takes in the current cycle. The park only reads the register.
* The read address pipeline has a pick stage and an address stage. The pick is round-robin from a
  pointer over the slots waiting for their AR. The pick reads the address copy of the QPNs, whose
  output holds the QPN until the address stage takes it.
* A free miss slot or write slot loads the QPN on offer in every cycle, so the write enable of its
  QPN flops is its own state and not the decoded allocation. The value of a free slot is never
  compared. A write slot without a waiter loads the wait slot on offer in the same way.
* The BID is decoded to one-hot once, and the waiter and QPN of the responding write slot are
  AND-OR selects over the decoded slots. The outputs that follow the BID in the same cycle
  (``o_release_slot``, ``o_err_qpn``) then need no long buffer chains.
* A slot address is ``CTX_BASE + QPN*32``. The adder is as wide as the QPN, and the bits above it
  select between the base and a registered base + 1 by the carry.
* Slot events (allocation, release, pick, read data, fill, drained list) are one-hot vectors and
  never meet on one slot, so each slot's next state is a short select. The drained flags come from
  the ordering queue's registers, and the append of the current cycle is masked out with the CAM
  match of the staged park, so the queue's own list compare is not on the path.

The ordering queue
------------------

The queue keeps every parked event in one of 72 lists, one per miss slot. Events sit in a payload
RAM of 256 entries, and a link RAM of the same depth holds, for every entry, the next entry of its
list and the lane of that next entry. The free entries form one more list in the link RAM, used as
a stack. After reset the entries are handed out from a counter, so nothing has to be cleared. Every
RAM is a ``gv_ram_1r1w`` with one read and one write port. Only what the pick compares for all
lists at once is kept in flops. The RAMs indexed by list cover the whole 7-bit list index, because
before the first reset a stage register may hold any index, and the RAM wrapper checks every
address it is given.

The queue is split into five modules.

.. list-table:: Modules
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``gv_order_queue``
     - The RAMs, the append and replay pipelines, the replay credit and the checks that span the
       whole queue
   * - ``gv_order_alloc``
     - Entry allocation (released entry, spare, fresh counter, free stack) and the lane shares
   * - ``gv_order_lists``
     - The flags of every list, ``o_done`` and ``o_drained``
   * - ``gv_order_pick``
     - Eligibility and the two-level round robin
   * - ``gv_order_stream``
     - One replay stream, instantiated once per lane

.. list-table:: Storage (large build)
   :header-rows: 1
   :widths: 16 26 29 29

   * - Array
     - Organisation
     - Written by
     - Read by
   * - Payload
     - 256 x ``PARK_W``, RAM
     - Append
     - Replay stage 1
   * - Link
     - 256 x {lane, next entry}, RAM
     - Append stage 1, free push
     - Replay stage 1, free pop
   * - Ends, append copy
     - 128 x {first head, tail}, RAM
     - Append stage 1
     - Append
   * - Ends, pick copy
     - 128 x {first head, tail}, RAM
     - Append stage 1
     - Pick
   * - Head A
     - 128 x 8, RAM
     - Replay stage 2
     - Pick
   * - List flags
     - 72 x {started, has a head, head in the ends, head lane, stream, busy}, flops
     - Append stage 1, pick, replay stage 2, stream pops
     - Pick, ``o_done``
   * - Streams
     - 2 x 4 x {list, ``PARK_W``}, flops
     - Replay stage 2
     - Lanes

An append takes two cycles. In the cycle of the append the payload is written to a newly allocated
entry and the ends of the list are read from the append copy. In the next cycle (append stage 1)
the entry is linked behind the tail, or, when the list has no head, it becomes the first head. Both
copies of the ends are written with the new tail, and their head field only changes for a list
that had no head, so the two copies always hold the same words. Replays write the heads they
advance to head RAM A, so each head RAM has one writer, and a flag per list says whether the
current head is the first head in the ends or the one in head RAM A. The flags for the head's RAM
and lane and for the stream are set together with the head and busy flags and are only looked at
while those are set, so only the started, head and busy flags are reset.

Replay is a three-cycle pipeline.

.. list-table:: Replay stages
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - Pick
     - Eligibility of every list, two-level round robin, read of head RAM A and the pick copy of the
       ends
   * - 1
     - Head entry known. Its payload and link are read, and the entry is released. It was the last
       unpicked entry of its list when it equals the list's tail.
   * - 2
     - Head advances to the link (head RAM A), the payload goes into the four-deep stream of its
       lane

A list is eligible when it has been started, has a head, is in neither stage 1 nor stage 2, has
nothing outstanding on the other stream, and its head's stream has room for one more event after
those already in the pipeline. The pick is round robin among the eight lists of each group and
round robin over the nine groups, with a pointer to the last grant per group and one for the
groups. A list that stays eligible is therefore picked at least once in every 72 picks. A list can
be picked again three cycles after its last pick, and the queue as a whole replays one event per
cycle. A list started by ``i_go`` in cycle t shows its first replay on its stream in cycle t + 4. An
event appended to a started list that has no head can be picked two cycles after the append.

A stream holds its events in slots whose head is always slot 0. A pop moves every slot down by one
and a push lands in the first free slot, so the replay output comes straight from flops without a
read multiplexer. The occupied slots are a run of ones from slot 0, so the credit of a lane is read
from one of them without a count. A list is busy from its pick until its stream takes the last of
its events. A pop takes the last one when no event behind the head in that stream and nothing in
stage 1 or 2 belongs to the same list. A pick in the same cycle keeps the list busy.

Entries are recycled without a search. The entry released in stage 1 goes straight to an append in
the same cycle, if there is one. Otherwise it waits for one cycle as the spare, and the next append
takes it or it is pushed onto the free stack. An append takes, in this order, the released entry,
the spare, the next fresh entry after reset, and the top of the stack. A push writes the link of
the spare and a pop reads the link of the top, and neither meets another user of its port: a push
follows a cycle without an append, so append stage 1 has no link to write, and a pop happens only in
a cycle without a replay read. After a pop, the new top is taken straight from the link RAM output in
the next cycle.

Three hazards are covered by forwarding. An append can link behind the last unpicked entry of a
list in the very cycle in which that entry is in stage 1. The link read does not see the new link,
so stage 1 passes the new entry to stage 2 as the next head, and the list keeps its head. An append
to the list that append stage 1 is working on reads ends that are not yet written, so they are
forwarded from stage 1. And the tail that append stage 1 writes in the cycle of a pick is not in
the pick's read of the ends, so that write is kept for one cycle and stage 1 compares with it
instead.

We size the store for the 64 MSHRs with about four events each. Each lane has 64 entries of its own
and the two lanes share the other 128. A lane whose own entries and the shared part are used up is
back-pressured on the park port (the port's ready is low for that lane only). So one lane's misses
can never take the last entries from the other lane. The entries in use per lane and in the shared
part are counted, and the two share flags behind ``o_share_ok`` are registered. An entry counts as
in use from its append until its replay stage 1.

``o_done`` rises for a started list in the cycle after its lane takes the last replay. It stays low
in the cycle of an append to the list and in the cycle after it. ``o_drained`` is the same flag
without the append of the current cycle, taken from registers only, for a user that combines it
with its own view of the append.

The queue was reworked to save cells with its ports and their timing unchanged. The tail flag of
every entry (256 flops) gave way to the compare with the tail in the pick copy of the ends, which
shares its RAM with the first heads. The outstanding count of every list became a busy flag, the
two streams replaced ``gv_fifo`` with ``gv_order_stream``, the round-robin masks became pointers
and the counters were cut to their range. The figures below are from ``make synth
SYNTH_TOP=gv_order_queue SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=200`` (large-build
parameters, slow corner after synthesis, standard cells without the macros). Both runs place the
same nine ``fakeregfile_128x64`` macros.

.. list-table:: Synthesis of the queue alone
   :header-rows: 1
   :widths: 36 16 16 16 16

   * - Part
     - Cells before
     - Slack before (ps)
     - Cells after
     - Slack after (ps)
   * - ``gv_order_queue`` (own logic)
     - 8,563
     - 338.1
     - 708
     - 372.1
   * - ``gv_order_lists``
     - in the top
     -
     - 2,761
     - 532.0
   * - ``gv_order_pick``
     - in the top
     -
     - 1,539
     - 591.7
   * - ``gv_order_alloc``
     - in the top
     -
     - 391
     - 763.6
   * - Streams, each (``gv_fifo`` before, ``gv_order_stream`` after)
     - 2,374
     - 907.8 and 961.2
     - 1,596
     - 782.0 and 791.3
   * - Whole queue
     - 13,320 (1,932 flops)
     - 338.1
     - 8,600 (1,499 flops)
     - 372.1

In both runs the worst path goes from ``i_append_list`` to ``o_done``, between the input and output
delays of the ports. Inside the queue the tightest paths now start at the pick and end at the read
addresses of head RAM A and the pick copy of the ends (493.1 ps and 524.2 ps).

The ``sva`` variant of ``dv/unit/order_queue`` runs the proof harness of ``dv/formal/order_queue``
in Verilator with random legal stimulus at 2, 4 and 72 lists, so every property of the proof is
also a concurrent assertion in simulation. The harness checks that the driver keeps to the
environment rules that the proof assumes.

Errors, scrub and reset
-----------------------

Any RRESP or BRESP other than OKAY is fatal. The first one is latched with its QPN, whether it was a
write, and the response code, and one cycle later ``o_fatal`` rises with the slot address. All five
fatal outputs are valid from that cycle and stay until reset. The QPN of a read error is read from
the address copy of the QPNs in the error cycle. That port is free then, because the error stops the
read address pipeline in the same cycle, and nothing reads it again before reset. The QPN of a write
error comes from its write slot and is kept in a register. The AXI rules that follow are given in
the interface specification (Errors). Inside the unit they come down to a halt signal, which is the
latched error or an error response in the current cycle. Halt stops the read address pipeline from
loading a new address and the write queue from presenting a new beat, so only an address or beat
already presented can still complete. Misses waiting for their AR keep their slots until reset.

After the error the park port stays low, so no new miss is accepted, and the staged parks stay
where they are. A fill that is already offered stays offered until the lanes take it, because lane
T may have it in its install pipe. Its victim is taken and dropped, and so is every later victim.
Fills not yet offered are dropped and later read data is discarded, so every outstanding response
is still taken. No new replay is offered either. A replay already offered stays offered, because
the lanes require a replay to be held until it is taken, so at most one event per stream is
applied after the error. The top level closes the block's ports.

A scrub request writes zero beats to slots 0 to ``QP_COUNT - 1`` through the write slots, so up to 56
writes are in flight. ``o_scrub_done`` pulses once every write has its BRESP. If a fatal error occurs
during a scrub, the scrub stops and ``o_scrub_done`` pulses with ``o_scrub_err``.

During reset every ready and valid of the unit is low, and all slots, lists and write slots are free
after it. The first park can be accepted in the second cycle after reset ends. AXI responses to
requests issued before a reset must not reach the unit, which is why the interconnect is reset with
the block.

Ports
-----

Only the ports between the unit and the lanes are listed. The AXI ports are those of ``gv_top``.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Meaning
   * - ``i_cam_qpn[CAM_PORTS]``, ``o_cam_hit``
     - in, out
     - A slot is active for the QPN or a park of it is staged (combinational from registered state)
   * - ``i_park_valid``, ``o_park_ready``
     - in, out
     - Park request, taken when both are high. The request is decided again every cycle from that
       cycle's lookups and may change or be withdrawn before it is taken. Ready does not depend on
       the request's QPN.
   * - ``i_park_lane``
     - in
     - 0 for lane F, 1 for lane T
   * - ``i_park_resident``
     - in
     - The line is in the tags in this cycle
   * - ``i_park_sweep``
     - in
     - A sweeper visit, which takes a sweep slot when it starts a list
   * - ``i_park_qpn``, ``i_park_ev[PARK_W]``
     - in
     - QPN and the event, returned unchanged on replay
   * - ``o_sweep_free``
     - out
     - Number of free sweep slots
   * - ``o_sweep_parked``
     - out
     - A sweeper visit leaves its park stage (appended or with a new slot)
   * - ``o_fill_valid``, ``i_fill_ready``
     - out, in
     - Fill offer and install
   * - ``i_fill_retry``
     - in
     - The offered fill is given back and goes to the end of the fill queue
   * - ``o_fill_qpn``, ``o_fill_ctx``, ``o_fill_sweep``
     - out
     - The fetched context, and whether a sweep slot fetched it
   * - ``i_evict_valid``, ``i_evict_qpn``, ``i_evict_ctx``
     - in
     - Victim of the install. Only in the cycle of the fill handshake.
   * - ``o_rpl_valid[2]``, ``i_rpl_ready[2]``, ``o_rpl_ev[2]``
     - out, in, out
     - Replay streams, index = lane
   * - ``i_scrub_req``, ``o_scrub_done``, ``o_scrub_err``
     - in, out, out
     - Scrub start pulse, end pulse, and error with the end
   * - ``o_fatal``, ``o_fatal_addr``, ``o_fatal_qpn``, ``o_fatal_write``, ``o_fatal_resp``
     - out
     - Sticky fatal error and its capture
   * - ``o_idle``
     - out
     - No staged park, slot, write, fill or read address in flight

The lanes must keep taking replays while their park is refused. The store only frees entries
through replays, so a lane that stops its replay stream while it waits on the park port can
deadlock.

Cells and timing
----------------

The figures below come from ``make synth SYNTH_TOP=gv_ctx_miss SYNTH_HIERARCHICAL=1
SYNTH_MINIMUM_KEEP_SIZE=200`` and the same run with ``SYNTH_TOP=gv_ctx_wb``, with the large-build
parameters and the default three lookup ports, at the slow corner after synthesis. The cells are
standard cells, counted before buffering, and the RAMs are macros. "Before" is the unit as it was
when the QPN flops were read by the AR address, the fill and the error capture, and the QPN of
every fill was kept in the fill RAM.

.. list-table:: Standard cells and worst slack
   :header-rows: 1
   :widths: 34 22 22 22

   * - Module
     - Before
     - After
     - Slack after
   * - Miss unit without write-back and ordering queue
     - 23,326, 83.8 ps
     - 18,693
     - 72.8 ps
   * - of which ``gv_ctx_miss`` itself
     - 23,326
     - 2,474
     - 72.8 ps
   * - of which ``gv_miss_table``
     - (in ``gv_ctx_miss``)
     - 14,590
     - 197.8 ps
   * - of which ``gv_miss_read``
     - (in ``gv_ctx_miss``)
     - 1,629
     - 362.4 ps
   * - ``gv_ctx_wb`` in ``gv_ctx_miss``
     - 13,364, 315.9 ps
     - 9,826
     - 303.0 ps
   * - ``gv_ctx_wb`` alone
     - 13,075, -38.4 ps
     - 9,793
     - 91.2 ps
   * - ``gv_order_queue`` (not changed)
     - 13,179
     - 13,016
     - 238.2 ps

Before the split ``gv_ctx_wb`` alone missed the clock by 38.4 ps, with 8 violating endpoints, on
the paths from the BID to ``o_release_slot`` and ``o_err_qpn``.

The CAM is most of what is left. Every slot compares 18 bits for each of the three lookup ports and
for the staged park, which is about 5,200 XNOR gates with their AND trees in ``gv_miss_table``, and
the lookup ports must answer in the cycle of the lookup. Inside ``gv_ctx_cache`` the unit has four
lookup ports, so there the table is about a quarter larger.

Verification
------------

The unit testbench of the ordering queue (``dv/unit/order_queue``) checks the queue against a model
of the list rules at full size and at 4 lists and 16 entries. The model checks on every cycle that
replays leave each list in append order on the right stream, that a list drains exactly when the
model says it has nothing left (``o_done`` and ``o_drained``), and that a lane below its reserve is
never refused. The tests cover random traffic, one lane flooding the store, a list appended to on
every cycle while it replays, a reset in mid-traffic with an append in the first cycle after, and
the replay rate. Four more exercise the free list and the pick: the whole store in one list, filled
and drained four times so that the free stack is popped and pushed for every entry; an append on
every cycle while both streams replay; a second event appended at every offset around the pick of
a list's only event, which must hit the forwarding of stage 1; and a reset with the store full,
after which the store must take every entry again. Each of these tests also requires that the
recycling path it is about was used (stack pops, spare pushes, direct reuse or forwarding).

The miss unit testbench (``dv/unit/ctx_miss``) puts a lane stand-in with a small cache and an AXI
store with random latency, out-of-order responses and error injection around ``gv_ctx_miss``. Every
event changes its context, so a fill that returned stale data, an event that ran out of order or a
lost write-back shows up as a wrong context. The store also flags a read that overtakes a write to
the same slot and any reuse of an ID in flight. While the stand-in's victim is pinned it gives the
offered fill back at random, and ``test_random_small_cache`` requires that this happened, so fills
also leave the queue out of order. From the first error response on, a monitor allows
only the AR, AW and W transfers that were presented in that cycle, and checks that RREADY and BREADY
are high from the next cycle on. Two tests hold ARREADY or AWREADY low with misses and write-backs
queued while an error arrives, then open every channel. They also check that ``o_fatal`` rises two
cycles after the error and that at most one replay per stream is taken after it.

``dv/formal/order_queue`` runs SymbiYosys on the queue with 2 lists, 4 entries, a reserve of 1 and
one-deep output FIFOs. Events are numbered per list, and the harness asserts that replays come out
in that order on their own stream, that a list drains only after every event was replayed, and that
a lane below its reserve is never refused. It also checks that ``o_drained`` differs from
``o_done`` only by the append of the same cycle. The proof is bounded. The same properties are
concurrent assertions in the RTL and run in every simulation, together with the structural ones of
the free list: no entry both free and linked, the stack pops only free entries, the link RAM never
sees two reads or two writes in one cycle, and the counts of used, spare, stacked and fresh entries
add up to the store.

.. list-table:: Results
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``dv/unit/order_queue`` (both sizes)
     - 11 tests pass in each. At full size 0.98 replays per cycle over a burst, and an append on
       every cycle for 3,000 cycles with no refusal while both streams replay
   * - ``dv/unit/ctx_miss``
     - 11 tests pass, 64 reads in flight at 1 us latency, scrub of 300 slots with 25 writes in flight
   * - ``make synth SYNTH_TOP=gv_ctx_miss`` and ``SYNTH_TOP=gv_ctx_wb``
     - Cells and slack per module are in the table under Cells and timing. No violating endpoint
       in either unit.
   * - ``dv/formal/order_queue`` bmc
     - No failure up to depth 14
   * - ``dv/formal/order_queue`` cover
     - Every cover reached by step 12
