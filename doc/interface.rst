Gavotte-CC interface specification
==================================

Gavotte-CC is the congestion-control and pacing block of a RoCEv2 RDMA NIC. On the receive side it is
the notification point: it sees packets marked Congestion Experienced and asks the transmit engine to
send rate-limited CNPs. On the transmit side it is the reaction point: it takes received CNPs, runs the
DCQCN cut and recovery per queue pair (QP), and paces every QP onto the wire under per-priority PFC
pause. Packet parsing and building, the MAC and the transmit engine are outside the block.

This document defines everything that can be seen at the ports and registers. A testbench built from
it, with a transaction-level model, must be able to predict every register value, every CNP request
and every context field, and to bound every grant time. Where two requests can meet on one address or
resource, the outcome is given, or the order is stated to be free.

The DCQCN state and its update rules follow the reference documents *RoCEv2 congestion control: ECN
marking, CNP feedback, DCQCN and PFC* (sections 2 and 3) and *Rate-Limiter Context* (Deep
walkthrough). Every interval, gain, threshold and step is a run-time register here.

Builds
------

Both builds are one RTL with the parameter ``BUILD`` of ``gv_top``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large (``BUILD_LARGE``)
     - Small (``BUILD_SMALL``)
   * - Queue pairs (QPN width)
     - 262,144 (18)
     - 16,384 (14)
   * - Line rate
     - 400 Gb/s
     - 100 Gb/s
   * - Cache lines
     - 4,096
     - 1,024
   * - Scheduler nodes (tag width)
     - 4,096 (12)
     - 1,024 (10)
   * - Clock
     - 600 MHz
     - 600 MHz

In the tables below, ``Q`` is the QPN width and ``N`` the tag width of the build.

Clock and reset
---------------

The block has one clock, ``i_clk``, and one synchronous active-low reset, ``i_rst_n``. All inputs are
sampled and all outputs change on the rising edge of ``i_clk``. Reset clears all control state of the
block, the register file included, and the counters. It does not clear the context backing store
behind the AXI port, which must be reset together with the block's AXI interconnect. A reset may be
as short as one cycle, at power-up too.

The block registers ``i_rst_n`` once and hands each unit its own registered copy, so every unit sees
the pin two edges late, and all of them at the same edge. We call the first rising edge at which
``i_rst_n`` is sampled high edge 0. The units still load their reset values at edges 0 and 1, and
edge 2 is the first at which they run. The block leaves reset at edge 2, and the cycle count (see
Time and event order) is zero there, so edge ``k`` has count ``k - 2``. In the same way, a reset reaches the units at the second edge
after the one that samples ``i_rst_n`` low.

The ports do not lag like this. From the edge that samples ``i_rst_n`` low until the units show their
own reset values, a gate flop holds ``o_pready``, ``o_irq``, the input readies ``o_rx_ready``,
``o_cpl_ready`` and ``o_db_ready``, the output valids ``o_gnt_valid``, ``o_cnp_valid`` and
``o_dbr_valid``, and the AXI ``AWVALID``, ``WVALID``, ``ARVALID``, ``BREADY`` and ``RREADY`` low. Each
of these outputs passes one AND gate with the gate flop. No transfer happens at any port from the
edge after the one that samples ``i_rst_n`` low through edge 2, and the edge that samples it low
still sees the outputs from before the reset.

After reset the block clears its cache tags and builds its alpha tables. This takes at most 8,192
cycles from edge 2, and ``STATUS.INIT_BUSY`` is set meanwhile. Until it clears, ``o_rx_ready``,
``o_db_ready`` and ``o_cpl_ready`` stay low, and no output stream presents a transfer. An accepted
write of ``ALPHA_GAIN`` or ``TIMER`` sets ``INIT_BUSY`` again while the block rebuilds its tables,
for at most 8,192 cycles, with the input readies low as after reset. CNP requests and hand-backs
queued before the write can still be presented meanwhile. A command written while ``INIT_BUSY``
is set starts when it clears.

The register file takes its first access at edge 2, and ``o_pready`` is low before edge 3. An access
whose setup phase is sampled at edge 0 therefore takes two wait states instead of one. The first
access after reset, in whichever of these cycles it starts, completes without PSLVERR and sees the
registers' reset values, so ``STATUS`` reads 0x1 (``INIT_BUSY``). A write is stored at the end of its
PREADY cycle as usual.

.. list-table:: APB access just after reset
   :header-rows: 1
   :widths: 30 30 20

   * - Setup phase sampled at edge
     - ``o_pready`` high at edge
     - Wait states
   * - 0
     - 3
     - 2
   * - 1
     - 3
     - 1
   * - ``n``, 2 or later
     - ``n + 2``
     - 1

Ports
-----

Streams use valid/ready handshakes. A transfer happens on a rising edge at which both valid and ready
are high. Once the block raises an output valid, it holds valid and the payload stable until the
transfer, and a source driving an input stream must do the same. The block never waits for an input
valid before raising an input ready, and an input ready may be high while valid is low.

``o_rx_ready`` is driven from a flop through the reset gate (see Clock and reset). When the block
stops taking receive events (``CTRL.ENABLE`` cleared, a fatal error, a command entering the
pipeline, a full ordering-queue share, a nearly full queue behind the context lookup, or the NP
update of a fetched context that receive events have kept waiting, see Notification point), it
falls one cycle after the cause, and an event accepted in that cycle is handled like any other.
For a command it stays low until the command is done, which for a QP whose context is not resident
includes the context read. The order hold
(see Time and event order) is the exception: ``o_rx_ready`` is low in every cycle of the hold,
including its first.

.. list-table:: Ports of ``gv_top``
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous active-low reset
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address (bits 1:0 are ignored)
   * - ``i_pwdata``, ``o_prdata``
     - in, out
     - 32
     - APB4 data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes (byte lanes not strobed keep their value)
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection (ignored)
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1
     - APB4 response
   * - ``i_rx_valid``, ``o_rx_ready``
     - in, out
     - 1
     - Receive event handshake
   * - ``i_rx_qpn``
     - in
     - Q
     - Local QP the packet belongs to
   * - ``i_rx_ecn``
     - in
     - 2
     - ECN field of the packet (``11`` is CE)
   * - ``i_rx_cnp``
     - in
     - 1
     - The packet is a CNP for the local QP
   * - ``i_rx_tc``
     - in
     - 3
     - Traffic class of the packet (informational)
   * - ``i_rx_len``
     - in
     - 16
     - Packet length in bytes (informational)
   * - ``i_db_valid``, ``o_db_ready``
     - in, out
     - 1
     - Doorbell handshake
   * - ``i_db_qpn``
     - in
     - Q
     - QP that has new work
   * - ``o_dbr_valid``, ``i_dbr_ready``
     - out, in
     - 1
     - Doorbell handed back for a later retry
   * - ``o_dbr_qpn``
     - out
     - Q
     - QP of the handed-back doorbell
   * - ``i_cpl_valid``, ``o_cpl_ready``
     - in, out
     - 1
     - Completion handshake
   * - ``i_cpl_qpn``, ``i_cpl_tag``
     - in
     - Q, N
     - QP and node tag, echoed from the grant
   * - ``i_cpl_incarnation``, ``i_cpl_tc``
     - in
     - 1, 3
     - Echoed from the grant
   * - ``i_cpl_bytes``
     - in
     - 24
     - Bytes sent under the grant (zero is legal)
   * - ``i_cpl_more``
     - in
     - 1
     - The QP still has work after these bytes
   * - ``o_gnt_valid``, ``i_gnt_ready``
     - out, in
     - 1
     - Data grant handshake
   * - ``o_gnt_qpn``, ``o_gnt_tag``
     - out
     - Q, N
     - QP and node tag
   * - ``o_gnt_incarnation``, ``o_gnt_tc``
     - out
     - 1, 3
     - Incarnation and traffic class of the QP
   * - ``o_gnt_allowance``
     - out
     - 16
     - Byte allowance of the grant
   * - ``o_cnp_valid``, ``i_cnp_ready``
     - out, in
     - 1
     - CNP request handshake
   * - ``o_cnp_qpn``
     - out
     - Q
     - QP whose peer gets a CNP
   * - ``i_xoff``
     - in
     - 8
     - Per-priority pause from the MAC, bit = traffic class
   * - ``o_axi_*``, ``i_axi_*``
     - 
     - 
     - AXI4 master, 256-bit data, 40-bit address, 7-bit ID (all five channels, with AxLEN, AxSIZE,
       AxBURST, AxLOCK, AxCACHE, AxPROT, WSTRB, WLAST, RLAST)
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

Time and event order
--------------------

A free-running cycle count is zero at the edge at which the block leaves reset, the second rising
edge after the first one that samples ``i_rst_n`` high (see Clock and reset), and increases by one at
every later edge. An event accepted at an edge where the count is ``c`` gets
the stamp

* ``tick = (c >> TB_SHIFT) mod 2^16`` and
* ``frac = (c mod 2^TB_SHIFT) << (16 - TB_SHIFT)``.

Every interval register (suppression interval, timer, hold-off, slack) is counted in ticks. Ticks are
compared modulo 2^16: the age of a stored tick ``t`` at stamp ``now`` is ``(now - t) mod 2^16``. The
32-bit value ``{tick, frac}`` is compared modulo 2^32 where a full time is needed (``t_next``): ``a`` is
before ``b`` if ``(b - a) mod 2^32`` is nonzero and below 2^31.

Every event is computed with its own stamp, never with the time at which the block gets to it. An event
delayed behind a cache miss therefore has exactly the effect it would have had on arrival.

Events of one QP take effect in the order in which they were accepted at the ports. Events accepted at
the same edge take effect in the order receive event, completion, doorbell, sweeper visit. Commands
are placed in this order as described under Commands. Events of different QPs are independent, and the
order between them is free.

This order holds for any AXI latency. To keep it, the block may raise an order hold while an event
waits for a long time behind a miss. During an order hold ``o_rx_ready``, ``o_cpl_ready`` and
``o_db_ready`` are low, no sweeper visit is taken and no command starts (a command written meanwhile
stays busy). The rules a testbench can check are these.

* A hold starts only in a cycle in which some event accepted at least 1,024 cycles earlier has not
  yet taken effect, or took effect no more than two cycles before. With every context resident no
  hold occurs.
* A hold ends without any new event at the ports, once the AXI reads that the waiting events depend
  on have returned and ``i_dbr_ready`` has taken every doorbell handed back. ``i_dbr_ready`` must
  therefore not wait for ``o_db_ready``, because a doorbell that cannot be handed back stays
  outstanding.
* Per-QP order, the counter identities and the rate bounds hold whatever the memory latency.

The block counts only cycles in which it accepts an event, so under light traffic a hold needs a much
longer wait than 1,024 cycles.

Context
-------

Every QP has a context of 159 bits. It lives in a backing store behind the AXI port, one 32-byte slot
per QP at ``CTX_BASE + QPN * 32``, and the block works on it in an on-chip cache. The context sits in
bits 158:0 of the slot (little-endian, slot byte 0 holds bits 7:0). The other 97 bits are written as
zero and ignored on read. An all-zero slot is a QP that was never created.

.. list-table:: Context fields, from the most significant bit down
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``t_last_cnp``
     - 158:143
     - Tick of the last CNP request
   * - ``np_stale``
     - 142
     - The age of ``t_last_cnp`` is past the suppression interval
   * - ``rc``
     - 141:122
     - Current rate, fraction of the line rate (2^20 is the line rate)
   * - ``rt``
     - 121:102
     - Target rate
   * - ``alpha_cut``
     - 101:92
     - Alpha (Q0.10) right after the last cut
   * - ``t_stage``
     - 91:82
     - Timer firings since the last cut, saturating at 1,023
   * - ``b_stage``
     - 81:78
     - Byte firings since the last cut, saturating at 15
   * - ``byte_count``
     - 77:54
     - Bytes since the last byte firing
   * - ``t_ref``
     - 53:38
     - Tick of the last cut or of the last applied timer firing
   * - ``state``
     - 37:36
     - 0 INVALID, 1 IDLE, 2 BUSY, 3 BUSY_DB
   * - ``incarnation``
     - 35
     - Toggled by every create, carried by grants
   * - ``tc``
     - 34:32
     - Traffic class of data grants
   * - ``t_next``
     - 31:0
     - Next eligible time, ``{tick, frac}``

A QP is valid when its state is not INVALID. BUSY means the QP holds a scheduler node, which is either
waiting for its due time, ready, or out as a grant. BUSY_DB is BUSY with a doorbell that arrived
meanwhile.

The current alpha is not stored. It is ``alpha = decay^t_stage(alpha_cut)``, the decay step applied
``t_stage`` times. Because each step lowers a positive alpha by at least one, 1,023 steps reach zero
and the saturating count loses nothing.

Between the block's reset and its first use, software must zero slots 0 to ``QP_COUNT - 1``. The scrub
command does this.

Notification point
------------------

A receive event with ``i_rx_cnp`` set is a CNP. Otherwise an event with ``i_rx_ecn`` equal to ``11`` is
a CE mark. Any other event is counted in ``RX_OTHER`` and has no other effect. An event whose QPN is at
or above ``QP_COUNT`` is accepted, counted in ``RX_RANGE_DROP`` only, and dropped.

A CE mark for a valid QP asks for a CNP if ``np_stale`` is set or the age of ``t_last_cnp`` is at least
``NP_INTERVAL``. The request is placed in the CNP queue (64 entries, plus one more in the arbiter's
output stage), ``t_last_cnp`` becomes the stamp's
tick and ``np_stale`` is cleared. If the queue is full, the mark is counted as suppressed by a full queue
and the context is not written. A mark that does not ask for a CNP is counted as suppressed by interval.
A mark for a QP that is not valid is counted as suppressed by invalid QP.

The on-chip NP state of a QP is also written when its context is fetched and when a sweeper visit
ages it. A visit's change applies to every later event of the QP at once. A fetched context's NP
state waits while receive events write the same part of the NP array, and it reaches the array no
later than 24 cycles after the fetch completes, the block using it meanwhile as if it were there. To
keep this bound, a fetch's update that has waited 8 cycles closes ``o_rx_ready`` for one cycle, and
again every fifth cycle while it still waits, three times at most. Apart from one cycle, the update
can only have waited in cycles in which receive events or a command wrote the NP array. With no
command running, such a cycle with ``o_rx_ready`` low therefore follows 8 cycles (those ending five
cycles before it) in which at least 7 accepted receive events wrote the NP array. It also needs a
context being fetched, so with every context resident ``o_rx_ready`` is never low for this reason.

The CNP queue drains through ``o_cnp_*``. While ``i_xoff[CNP_TC]`` is set the output stage takes no
request, so the queue holds 64. ``CNP_SENT`` counts transfers on that port. At every moment

``CE_RX = CNP_SENT + CE_SUPP_INTERVAL + CE_SUPP_FULL + CE_SUPP_INVALID + queued requests``

and at quiescence the queue is empty. Whether the queue is full at a given mark depends on timing at
``o_cnp_*``, so a test that lets the queue fill can check the equation and the per-QP rule but not which
marks were suppressed. A test that never fills the queue can predict every request exactly.

Reaction point
--------------

A CNP for a QP that is not valid is counted as ignored (invalid QP). A CNP for a valid QP is ignored
(hold-off) if ``t_stage`` is zero and the age of ``t_ref`` is below ``HOLDOFF``, both evaluated before
catch-up. A QP counts as cut at its creation, so a CNP within ``HOLDOFF`` ticks of the create is
ignored too. Every other CNP is handled. The counters obey

``CNP_RX = CNP_HANDLED + CNP_IGN_INVALID + CNP_IGN_HOLDOFF``.

A handled CNP first catches the QP up to its stamp (see Recovery), then computes
``alpha = decay^t_stage(alpha_cut)`` and cuts:

#. ``rt = rc``
#. ``rc = max(RATE_MIN, rc - ((rc * alpha) >> 11))``
#. ``alpha_cut = min(1023, alpha + ((1024 - alpha) >> ALPHA_GAIN))``
#. ``t_stage = 0``, ``b_stage = 0``, ``byte_count = 0``
#. ``t_ref = tick of the stamp``

For example, with ``rc = 0x80000`` (half the line) and ``alpha = 512``, the cut gives
``rt = 0x80000`` and ``rc = 0x80000 - 0x20000 = 0x60000``, and with ``ALPHA_GAIN = 4`` the new
``alpha_cut`` is ``512 + (512 >> 4) = 544``.

Recovery
--------

Recovery is driven by timer firings and byte firings. A timer firing happens every ``TIMER`` ticks after
``t_ref``. A byte firing happens when ``byte_count`` reaches ``BYTE_THRESH``. A firing does this:

#. A timer firing sets ``t_stage = min(1023, t_stage + 1)`` and a byte firing sets
   ``b_stage = min(15, b_stage + 1)``.
#. If both ``t_stage`` and ``b_stage`` are above ``STAGE_F``, hyper increase:
   ``rt = min(RATE_MAX, rt + RATE_HAI)``. If exactly one of them is above ``STAGE_F``, additive
   increase: ``rt = min(RATE_MAX, rt + RATE_AI)``. Otherwise fast recovery leaves ``rt`` alone.
#. ``rc = floor((rc + rt) / 2)``.

Alpha decays by one step ``alpha = alpha - ceil(alpha / 2^ALPHA_GAIN)`` per timer firing. This is
implied by ``t_stage`` and needs no write.

Timer firings are applied lazily. Whenever an event touches the RP fields of a QP with stamp ``now``
(a handled CNP, a completion, a sweeper visit, a modify or a read), the block first applies
``k = floor(age(t_ref) / TIMER)`` timer firings, where ``age(t_ref) = (now.tick - t_ref) mod 2^16``,
and advances ``t_ref`` by ``k * TIMER`` modulo 2^16. The result equals applying the ``k`` firings one
at a time, bit for bit, for every ``k`` from 0 to 65,535. The sweeper touches every QP again within
half the wrap (see Sweeper), and a catch-up leaves less than ``TIMER`` of age behind, so with
``TIMER`` at most 2^15 the age never wraps and no firing is lost.

A completion adds its bytes to ``byte_count`` after the catch-up. If the sum reaches ``BYTE_THRESH``,
exactly one byte firing is applied and ``byte_count`` becomes
``min(sum - BYTE_THRESH, BYTE_THRESH - 1)``. A completion never applies more than one byte firing.

The rates always satisfy ``RATE_MIN <= rc <= rt <= RATE_MAX``.

Scheduling and pacing
---------------------

A QP sends data through grants. A QP that is BUSY holds one scheduler node. The node carries the QPN,
traffic class, incarnation, the byte allowance and the due time. The node's index is its tag. Grants
carry the tag and completions echo it. The node is kept from the moment the QP becomes BUSY until it
becomes IDLE or is destroyed.

Doorbell
   A doorbell for a QP that is not valid, or with a QPN at or above ``QP_COUNT``, is counted in
   ``DB_INVALID`` and dropped. For an IDLE QP the block takes a free node of the QP's class. A node is
   free for class ``c`` if the pool has one and fewer than ``NODE_QUOTA[c]`` nodes are held by class ``c``.
   With a node, the QP becomes BUSY and the node is due at ``max(t_next, now)``. Without one, the
   doorbell is handed back on ``o_dbr_*``, counted in ``DB_RETURNED``, and the QP stays IDLE. The
   doorbell is handed back by the cycle in which it finishes, behind any hand-back not yet taken. The
   transmit engine may post it again later. For a BUSY QP the state becomes BUSY_DB, and for a BUSY_DB QP
   nothing changes. Both are counted in ``DB_MERGED``. Every accepted doorbell is counted in
   ``DOORBELLS``.

Grant
   A node becomes eligible at its due time and then waits in its class's ready list. The arbiter
   presents at most one transfer per cycle, on ``o_cnp_*`` or ``o_gnt_*``. The grant's allowance was
   computed when the node was scheduled:
   ``allowance = max(ALLOW_MIN, (rc * GRANT_BYTES) >> 20)``, saturated to 16 bits. The transmit engine
   sends whole packets of the QP until the allowance is used. It sends at least one packet and may
   overrun the allowance by less than one packet. It then returns one completion. Each QP has at most
   one grant outstanding.

Completion
   A completion is stray if the QP is neither BUSY nor BUSY_DB, or its incarnation differs from
   ``i_cpl_incarnation``. A stray completion is counted in ``CPL_STRAY``, frees node ``i_cpl_tag`` and
   clears the tombstone of ``{i_cpl_qpn, i_cpl_incarnation}`` (see Commands). Otherwise the QP is caught
   up, the bytes are added (with a possible byte firing), and the next eligible time is computed:

   ``t_next = max(t_next, now - SLACK) + bytes * TPB * 2^20 / rc``

   The interval is in ticks with 16 fraction bits. ``TPB`` is the number of ticks per byte at the
   line rate, in Q8.24. The block computes the interval with a reciprocal and rounds it down to
   2^-16 tick. The result is never above the exact quotient and at most 2^-10 of it, relative, plus
   one 2^-16 tick below it. Zero bytes or a zero ``TPB`` give a zero interval, and the interval
   saturates at ``0x7FFF_FFFF`` (just under 2^15 ticks). The fraction of ``t_next`` carries the
   remainder forward, so the rounding to 2^-16 tick does not add up over many packets. If
   ``i_cpl_more`` is set or the state was BUSY_DB, the QP stays BUSY and its node is scheduled again,
   due at the new ``t_next``, with a new allowance. Otherwise the QP becomes IDLE, the node is freed,
   and ``t_next`` is kept as debt for the next doorbell. Every accepted completion is counted in
   ``COMPLETIONS``, strays included.

The block holds no per-QP memory of a doorbell that arrives while the QP is BUSY apart from BUSY_DB.
A doorbell that overtakes a completion saying that no work remains therefore still leads to another
grant.

``SLACK`` lets a QP that was granted late catch up by up to ``SLACK`` ticks. With ``SLACK`` at least the
grant-to-completion loop, a backlogged QP is paced exactly at ``rc``.

A node is eligible from the later of two cycles: the first cycle whose count ``c`` satisfies
``{c >> TB_SHIFT, frac(c)}`` not before its due time, and the cycle in which the block has finished the
event that scheduled it. A doorbell finishes 8 cycles and a completion 24 cycles after its own
acceptance, or later while an earlier event of its QP is still in the block, but no later than 8 or
24 cycles after the finish of that event. A CNP's cut finishes when its new rate is written, which on
a hit is at most 20 cycles after the CNP's acceptance (see Targets), and a sweeper visit when its
context is written. A completion right behind a cut of its QP, for example, can finish 44 cycles after the CNP's acceptance, because
the block processes one QP's context updates one after another. When no other node competes and the outputs are ready, the grant is
presented within 16 cycles after the node becomes eligible. A node due more than 2^20 cycles ahead
waits in the wheel's last slot and is rescheduled, which adds no delay. ``o_cpl_ready`` and
``o_db_ready`` may be low for some cycles even with every context resident, for example while a cut
of the same QP is in flight.

Arbiter and PFC
---------------

At most one of ``o_gnt_valid`` and ``o_cnp_valid`` is high in any cycle. A queued CNP request goes
first, unless ``i_xoff[CNP_TC]`` is set. Otherwise the eight classes share
the data grants by deficit-weighted round robin with byte quanta ``QUANTUM[c]``. A class is
backlogged while its ready list holds a node, whether or not its head is presented in that cycle.
In a cycle in which no backlogged unpaused class has credit left, every backlogged unpaused class
earns its quantum (a round). A class is charged the allowance at grant and credited
``allowance - bytes`` at the completion.

The grant port does not wait for a round. While a backlogged unpaused class whose head is not
presented (its head buffer refilling, say) still has credit, no round starts. If no unpaused class
with a presented head has credit meanwhile, the grant goes to one that would have credit after a
round, and that grant counts against its next quantum. Over any window in which a set of classes stays
backlogged and unpaused, the bytes granted to each class are therefore proportional to its quantum
within two quanta plus one allowance per class. For example, with quanta of 1,000 and allowances of
600, a class with a deficit of -200 is granted while another class waits for its head with credit
left. Its deficit goes to -800, and the next round brings it back to 200.

The arbiter sees a class's backlog one cycle late. A class that gains its first node therefore
joins the rounds from the next cycle, which it does with no credit, and a class that loses its last
node can hold back a round for one cycle with the credit it had left.

Within a class, QPs are granted in the order in which their nodes became eligible, that is in the
order of their due cycles, where a node inserted after its due time counts as due in the cycle it is
placed in the wheel. The order of nodes that become eligible in the same cycle is free. A node due
within the current or the next 1,024-cycle period is placed when it is inserted, and a node due later
is placed when its coarse slot is moved down, up to two nodes per cycle from the start of the period
before its due period. A node moved down after its due cycle counts as due in the cycle after the
move, or later while nodes that became eligible before it are still on their way to the arbiter, so
that it never overtakes them.
Removing a destroyed QP's node changes the order of none of the others.

A class whose ``i_xoff`` bit is set keeps its ready list, is skipped, and earns no quantum while
paused. No node is dropped by a pause. A class with an empty ready list has its deficit reset. A
transfer already presented on ``o_gnt_*`` or ``o_cnp_*`` stays presented until it is taken, even if
its class is paused afterwards. The MAC's pause therefore takes effect from the next grant on. A
grant of a class is not newly presented from the fourth cycle after its ``i_xoff`` bit is sampled
high, and no CNP request from the fourth cycle after ``i_xoff[CNP_TC]`` is sampled high.

Sweeper
-------

The sweeper visits QPN 0 to ``QP_COUNT - 1`` in a loop. One visit falls due every ``SWEEP_INTERVAL``
cycles from the cycle in which ``CTRL.ENABLE`` takes effect. A visit that the block cannot take at
once is made up as soon as it can, at up to one visit every second cycle, and the visits after it keep
their due times, so a pass in which no visit is held at its end takes exactly
``QP_COUNT * SWEEP_INTERVAL`` cycles. The sweeper runs only
while ``CTRL.ENABLE`` is set and starts again at QPN 0 when enabled.
A visit is an event of its QP stamped like the others. It counts in ``SWEEP_VISITS`` in the cycle in
which the block takes it, before its context is read, and does this to a valid QP:

* The QP is caught up (timer firings applied, as for any event).
* A ``t_next`` before ``now - SLACK`` is raised to ``now - SLACK``. This has no effect on pacing
  while ``SLACK`` is not raised, because every use of ``t_next`` takes the maximum with
  ``now - SLACK`` or ``now``, but it keeps ``t_next`` within half the wrap of the current time.
* If the age of ``t_last_cnp`` is at least ``NP_INTERVAL`` and below 2^15, ``np_stale`` is set. If a
  CE mark of the same QP is handled between the visit's read and its write, the visit leaves the NP
  fields alone.

An age of 2^15 or more is left alone because it can be the stamp of a younger CE mark that was
handled first. The limit on ``NP_INTERVAL`` follows from this. A QP is visited again within
``7 * 2^12`` ticks (see below), so some visit finds an age between ``NP_INTERVAL`` and 2^15 only
while ``NP_INTERVAL + 7 * 2^12 <= 2^15``. A mark more than 2^16 ticks after the last CNP request
then still finds ``np_stale`` set, although its age read modulo 2^16 can be small.

The rule ``QP_COUNT * SWEEP_INTERVAL <= 3 * 2^(13 + TB_SHIFT)`` (three eighths of the tick wrap) and
``SLACK < 2^12`` keep every stored tick within half the wrap of the current time, with a margin for
visits delayed by misses. Visits of non-resident QPs fetch the context through 8 fetch slots of their
own. At 1 us of memory latency, these sustain one visit per 75 cycles, so ``SWEEP_INTERVAL`` must be at
least 96. In general the sweep keeps its schedule while the store answers a read within about
``8 * SWEEP_INTERVAL`` cycles (768 cycles at the minimum interval). The full large build can meet the
sweep rule only with ``TB_SHIFT`` 10 and ``SWEEP_INTERVAL`` 96, so it needs a store at least that fast.

A visit that has not been taken ``2^(12 + TB_SHIFT)`` cycles after its due time (4,096 cycles at
``TB_SHIFT`` 0) sets ``STATUS.SWEEP_LATE`` and ``IRQ_STATUS.SWEEP_LATE`` as soon as that time has
passed, while the visit still waits. The due time is the cycle in which the visit is offered when no
earlier visit is owed, so a visit taken at once has waited 0 cycles. The
bound is the margin that the sweep rule leaves. After a visit, ``t_next`` lies at most ``SLACK`` ticks
behind the visit's stamp, and it must stay less than 2^15 ticks old. A QP must therefore be visited
again within ``2^15 - 2^12 = 7 * 2^12`` ticks, which is ``7 * 2^(12 + TB_SHIFT)`` cycles. Two visits of a
QP fall due one pass apart, at most ``6 * 2^(12 + TB_SHIFT)`` cycles under the rule, and the earlier one
is never taken before its due time. The later one can thus wait ``2^(12 + TB_SHIFT)`` cycles. Stamps
taken in whole ticks can add one tick to the distance, which the strict bound ``SLACK < 2^12``
absorbs. The other stored ticks have more room, because ``t_ref`` is less than ``TIMER`` old after a
visit and ``TIMER`` is at most 2^15.

The visits of the first pass have no earlier visit to count from, so that pass is timed as a whole.
``SWEEP_LATE`` is also set when the last QPN of a pass has not been taken ``7 * 2^(12 + TB_SHIFT)``
cycles after the last QPN of the previous pass fell due, or after ``CTRL.ENABLE`` took effect for the
first pass. After the first pass, only a configuration that breaks the sweep rule (the reset values,
for example) can cross this limit without a visit crossing its own. Software must treat the stored
ticks as suspect once ``SWEEP_LATE`` is set, because a QP that was not touched within half the tick
wrap can have its recovery firings and ``t_next`` misread.

Commands
--------

Commands manage QPs through the APB port. Software writes ``CMD_QPN``, ``CMD_ARG`` and ``CMD_RATE``,
then the opcode to ``CMD``. ``CMD_STATUS.BUSY`` is set until the command is done, then ``DONE`` is set
with an error code and ``IRQ_STATUS.CMD_DONE`` is raised. Writing ``CMD`` while a command is busy gives
PSLVERR and is ignored.

Each command except scrub is an event of its QP. Its stamp is taken when it enters the block's pipeline,
which happens after the APB write of ``CMD`` and before ``DONE`` is set. The stamp is returned in
``CMD_STAMP``. Events of the QP accepted at the ports before the write of ``CMD`` take effect before the
command, and events accepted after ``DONE`` is set take effect after it. For events accepted in between,
the order is free, but the stamp places the command exactly: the command takes effect after every event
of its QP with an earlier stamp and before every event with a later one, and an event with an equal
stamp goes first.

.. list-table:: Commands
   :header-rows: 1
   :widths: 12 8 80

   * - Command
     - Opcode
     - Effect
   * - Create
     - 1
     - Needs ``CMD_QPN < QP_COUNT`` (else ``RANGE``) and a QP that is not valid (else ``EXISTS``). Waits
       while a tombstone for the QPN exists. Sets ``rc = rt = RATE_INIT``, ``alpha_cut = ALPHA_INIT``,
       ``t_stage = b_stage = byte_count = 0``, ``t_ref`` to the stamp's tick, ``t_last_cnp = 0``,
       ``np_stale = 1``, state IDLE, ``tc = CMD_ARG.TC``, ``t_next`` to the stamp, and toggles
       ``incarnation`` from its stored value.
   * - Modify
     - 2
     - Needs a valid QP (else ``INVAL``). Catches the QP up to the stamp, then sets ``tc`` if
       ``CMD_ARG.SET_TC``, and ``rc = rt = CMD_RATE`` if ``CMD_ARG.SET_RATE`` (which must lie in
       ``RATE_MIN`` to ``RATE_MAX``, else ``ARG`` and nothing changes). A new ``tc`` applies from the
       next scheduling of the QP.
   * - Destroy
     - 3
     - Needs a valid QP (else ``INVAL``). Sets the state to INVALID and keeps the other fields. If the
       QP was BUSY or BUSY_DB, ``{QPN, incarnation}`` enters the tombstone table. If the table (16
       entries) is full, the command waits until an entry frees.
   * - Read
     - 4
     - Returns the context caught up to the stamp in ``CMD_DATA0`` to ``CMD_DATA4``. A QP that is not
       valid returns its stored context with ``INVAL``. A read changes nothing that can be seen.
   * - Scrub
     - 5
     - Needs ``CTRL.ENABLE = 0`` and no valid QP (else ``STATE``). Writes zero to slots 0 to
       ``QP_COUNT - 1`` and invalidates the cache. Before the writes it waits until every event taken
       earlier has been applied and every context read and write-back has completed, and then clears
       the cache tags, which takes 1,024 cycles (256 in the small build).

Every command needs ``CMD_QPN < QP_COUNT`` (scrub excepted), else ``RANGE``. The outcome of a
command after a fatal error is given under Errors.

A tombstone stands for the node of a destroyed QP. Exactly one of two things exists for it: the node in
the scheduler, or a grant outstanding at the transmit engine. The node is freed without a grant at the
arbiter, in any class, paused or not. In a class that is not paused this happens when the node reaches
the head of its class. In a paused class the node does not wait for the live nodes ahead of it. The
block walks the waiting nodes of the paused classes in turn, and the node is freed while its class
stays paused, at most ``2 * (34 * N + 8 * P)`` cycles after the destroy, where ``N`` is the number of
nodes waiting in the paused classes and ``P`` the number of paused classes. A discard that finds the
node pool's discard queue full, or a lower class discarding in the same cycle, adds its wait to that.
The walk takes at most one cycle in 32 from the refills of other classes in a way that can cost a
grant, and only in the walks that follow a destroy. The grant's completion is stray and frees it. Either way the tombstone is cleared. A create of the same QPN waits for that, so the one-bit
incarnation never aliases.

Registers
---------

Registers are 32 bits wide. Every read and write takes exactly one wait state, so ``o_pready`` is
low in the first access cycle and high in the second. A write to ``TB_SHIFT``, ``QP_COUNT`` or
``SWEEP_INTERVAL`` that passes its other checks takes four wait states instead, while the sweep rule
is checked. ``o_prdata`` and ``o_pslverr`` are driven from flops, and ``o_pready`` from a flop through the reset gate.

A read returns the value that the register holds in the first access cycle. ``o_prdata`` is valid
only in the PREADY cycle of a read. A write that is kept is stored at the end of its PREADY cycle, so
the register reads the new value, and its effect starts, from the next cycle on. Cycle counts given
for the effect of a write, such as the input readies following ``CTRL.ENABLE`` within 2 cycles,
count from its PREADY cycle. A write gives PSLVERR and is discarded when

* the address is not mapped, or the register is read-only,
* the register is static (S) and any QP is valid or a command is busy, or
* the configuration after the write would break a rule in the table.

Reads never fail at a mapped address. A read of an unmapped address gives PSLVERR and returns zero.
Fields not listed read as zero and ignore writes.

.. list-table:: Control and status
   :header-rows: 1
   :widths: 8 18 44 12 8

   * - Offset
     - Name
     - Fields
     - Reset
     - Access
   * - 0x000
     - ``ID``
     - 31:0 ``0x47564343``
     - 
     - RO
   * - 0x004
     - ``BUILD``
     - 4:0 QPN width, 8 large build, 23:16 log2 of the cache lines
     - 
     - RO
   * - 0x008
     - ``CTRL``
     - 0 ``ENABLE``: accept receive events, doorbells and completions. The three input readies
       follow a write of this bit within 2 cycles
     - 0
     - RW
   * - 0x00C
     - ``STATUS``
     - 0 ``INIT_BUSY``, 1 ``FATAL``, 2 ``CMD_BUSY``, 3 ``QP_VALID_ANY``, 4 ``SCRUB_BUSY``,
       5 ``SWEEP_LATE``
     - 0x1
     - RO
   * - 0x010
     - ``IRQ_STATUS``
     - 0 ``FATAL``, 1 ``CMD_DONE``, 2 ``SWEEP_LATE``
     - 0
     - W1C
   * - 0x014
     - ``IRQ_ENABLE``
     - 2:0, one bit per ``IRQ_STATUS`` bit
     - 0
     - RW
   * - 0x018
     - ``ERR_ADDR_LO``
     - 31:0 AXI address of the failing transfer
     - 0
     - RO
   * - 0x01C
     - ``ERR_ADDR_HI``
     - 7:0 address bits 39:32
     - 0
     - RO
   * - 0x020
     - ``ERR_INFO``
     - 17:0 QPN, 24 write, 26:25 response
     - 0
     - RO

.. list-table:: Configuration
   :header-rows: 1
   :widths: 8 18 44 12 8

   * - Offset
     - Name
     - Fields and rule
     - Reset
     - Access
   * - 0x040
     - ``TB_SHIFT``
     - 3:0, at most 10. A tick is 2^TB_SHIFT cycles
     - 4
     - RW S
   * - 0x044
     - ``TIMER``
     - 15:0 ticks, at least 1, at least ``HOLDOFF`` and at most 2^15
     - 64
     - RW S
   * - 0x048
     - ``ALPHA_GAIN``
     - 3:0 ``J``, at most 10. The gain is 2^-J
     - 4
     - RW S
   * - 0x04C
     - ``STAGE_F``
     - 9:0 stage threshold F
     - 5
     - RW S
   * - 0x050
     - ``RATE_AI``
     - 19:0 additive step
     - 0x00400
     - RW S
   * - 0x054
     - ``RATE_HAI``
     - 19:0 hyper step
     - 0x01000
     - RW S
   * - 0x058
     - ``RATE_MIN``
     - 19:0, at least 1 and at most ``RATE_INIT``
     - 0x00100
     - RW S
   * - 0x05C
     - ``RATE_MAX``
     - 19:0, at least ``RATE_INIT``
     - 0xFFFFF
     - RW S
   * - 0x060
     - ``QP_COUNT``
     - 18:0, 1 to 2^Q
     - 2^Q
     - RW S
   * - 0x064
     - ``CTX_BASE_LO``
     - 31:5 base address bits 31:5 (bits 4:0 read zero)
     - 0
     - RW S
   * - 0x068
     - ``CTX_BASE_HI``
     - 7:0 base address bits 39:32
     - 0
     - RW S
   * - 0x080
     - ``NP_INTERVAL``
     - 15:0 CNP suppression interval in ticks, at most 4,096
     - 32
     - RW
   * - 0x084
     - ``HOLDOFF``
     - 15:0 ticks, at most ``TIMER``
     - 16
     - RW
   * - 0x088
     - ``RATE_INIT``
     - 19:0 rate of a new QP, ``RATE_MIN`` to ``RATE_MAX``
     - 0xFFFFF
     - RW
   * - 0x08C
     - ``ALPHA_INIT``
     - 9:0 alpha of a new QP
     - 1023
     - RW
   * - 0x090
     - ``BYTE_THRESH``
     - 23:0 bytes per byte firing, at least 1
     - 0x100000
     - RW
   * - 0x094
     - ``TPB``
     - 31:0 ticks per byte at the line rate, Q8.24
     - 12,583 (large), 50,332 (small)
     - RW
   * - 0x098
     - ``SLACK``
     - 15:0 ticks, below 4,096
     - 0
     - RW
   * - 0x09C
     - ``GRANT_BYTES``
     - 15:0 allowance at the full line rate
     - 4,096
     - RW
   * - 0x0A0
     - ``ALLOW_MIN``
     - 15:0 smallest allowance (one packet), at least 1
     - 64
     - RW
   * - 0x0A4
     - ``CNP_TC``
     - 2:0 class whose pause holds CNP requests
     - 7
     - RW
   * - 0x0A8
     - ``SWEEP_INTERVAL``
     - 23:0 cycles, at least 96, and ``QP_COUNT * SWEEP_INTERVAL <= 3 * 2^(13 + TB_SHIFT)``
     - 96
     - RW
   * - 0x0C0 + 4c
     - ``QUANTUM[c]``
     - 15:0 DWRR quantum of class c in bytes, at least 1
     - 4,096
     - RW
   * - 0x0E0 + 4c
     - ``NODE_QUOTA[c]``
     - 12:0 nodes class c may hold, at most the node count
     - node count
     - RW

The reset values of ``TPB`` are the 400 and 100 Gb/s line rates at 600 MHz and ``TB_SHIFT`` 4. A rule
is checked on a write of one of the registers it names, against the configuration that the write would
leave. The reset values of ``QP_COUNT``, ``TB_SHIFT`` and ``SWEEP_INTERVAL`` break the sweep rule, so
software must write a legal combination before it sets ``ENABLE``, in an order that keeps the rule at
every write (for example ``QP_COUNT`` first when lowering it). A pass that runs past its limit sets
``SWEEP_LATE``.

A counter shows a transfer at a port to a read whose access phase starts two cycles after the edge
that took the transfer. ``CMD_STAMP`` holds the stamp with which the last
command entered the pipeline. A command that ends before entering it (``RANGE``, ``STATE`` for scrub, or
``FATAL``) leaves ``CMD_STAMP`` unchanged.

Dynamic registers (without S) can be written at any time. An event uses the value in force when it is
applied, which lies between its acceptance and the end of its processing, so tests change them only
while the block is idle.

.. list-table:: Counters (read-only, 32-bit, wrapping, cleared by reset)
   :header-rows: 1
   :widths: 10 22 68

   * - Offset
     - Name
     - Counts
   * - 0x100
     - ``CE_RX``
     - CE marks accepted (QPN in range)
   * - 0x104
     - ``CNP_SENT``
     - CNP requests transferred on ``o_cnp_*``
   * - 0x108
     - ``CE_SUPP_INTERVAL``
     - CE marks within the suppression interval
   * - 0x10C
     - ``CE_SUPP_FULL``
     - CE marks that found the CNP queue full
   * - 0x110
     - ``CE_SUPP_INVALID``
     - CE marks for a QP that is not valid
   * - 0x114
     - ``CNP_RX``
     - CNPs accepted (QPN in range)
   * - 0x118
     - ``CNP_HANDLED``
     - CNPs that cut the rate
   * - 0x11C
     - ``CNP_IGN_INVALID``
     - CNPs for a QP that is not valid
   * - 0x120
     - ``CNP_IGN_HOLDOFF``
     - CNPs within the hold-off
   * - 0x124
     - ``RX_RANGE_DROP``
     - Receive events with QPN at or above ``QP_COUNT``
   * - 0x128
     - ``RX_OTHER``
     - Receive events that are neither CE nor CNP
   * - 0x12C
     - ``DOORBELLS``
     - Doorbells accepted
   * - 0x130
     - ``DB_MERGED``
     - Doorbells for a BUSY or BUSY_DB QP
   * - 0x134
     - ``DB_RETURNED``
     - Doorbells handed back for want of a node
   * - 0x138
     - ``DB_INVALID``
     - Doorbells for a QP that is not valid or out of range
   * - 0x13C
     - ``GRANTS``
     - Grants transferred on ``o_gnt_*``
   * - 0x140
     - ``COMPLETIONS``
     - Completions accepted
   * - 0x144
     - ``CPL_STRAY``
     - Stray completions
   * - 0x148
     - ``CACHE_HITS``
     - Events that found their context resident
   * - 0x14C
     - ``CACHE_MISSES``
     - Events that did not find their context resident
   * - 0x150
     - ``EVICTIONS``
     - Contexts written back to make room
   * - 0x154
     - ``SWEEP_VISITS``
     - Sweeper visits

Hits, misses and evictions depend on timing and are not predicted by the model. A replayed event is not
counted as a hit again.

.. list-table:: Command registers
   :header-rows: 1
   :widths: 8 18 44 12 8

   * - Offset
     - Name
     - Fields
     - Reset
     - Access
   * - 0x200
     - ``CMD_QPN``
     - 17:0
     - 0
     - RW
   * - 0x204
     - ``CMD_ARG``
     - 2:0 ``TC``, 8 ``SET_TC``, 9 ``SET_RATE``
     - 0
     - RW
   * - 0x208
     - ``CMD_RATE``
     - 19:0
     - 0
     - RW
   * - 0x20C
     - ``CMD``
     - 2:0 opcode. A write starts the command. An opcode outside 1 to 5 gives PSLVERR
     - 
     - WO, reads 0
   * - 0x210
     - ``CMD_STATUS``
     - 0 ``BUSY``, 1 ``DONE`` (cleared by the next start), 7:4 error code
     - 0
     - RO
   * - 0x220 to 0x230
     - ``CMD_DATA0`` to ``CMD_DATA4``
     - Context bits 31:0, 63:32, 95:64, 127:96 and 158:128 of the last read
     - 0
     - RO
   * - 0x234
     - ``CMD_STAMP``
     - ``{tick, frac}`` of the last command's stamp
     - 0
     - RO

Error codes are 0 ``OK``, 1 ``RANGE``, 2 ``INVAL``, 3 ``EXISTS``, 4 ``ARG``, 5 ``STATE`` and
6 ``FATAL``.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Receive event with QPN at or above ``QP_COUNT``
     - Accepted, counted in ``RX_RANGE_DROP``, dropped
   * - Completion that is stray
     - Counted in ``CPL_STRAY``, frees its node, clears its tombstone
   * - Completion with QPN at or above ``QP_COUNT``
     - Counted in ``CPL_STRAY`` and dropped
   * - Doorbell for an invalid QP
     - Counted in ``DB_INVALID``, dropped
   * - Doorbell without a free node
     - Handed back on ``o_dbr_*``, counted in ``DB_RETURNED``
   * - CE mark with the CNP queue full
     - Counted in ``CE_SUPP_FULL``, context unchanged
   * - Ordering-queue share of a lane full (misses only)
     - That lane's inputs are held (``o_rx_ready`` for receive events, ``o_cpl_ready`` and
       ``o_db_ready`` for the transmit side) until entries free
   * - An event not yet applied was accepted at least 1,024 cycles earlier
     - An order hold may occur, see Time and event order
   * - Tombstone table full at a destroy
     - The destroy waits
   * - AXI error response (``RRESP`` or ``BRESP`` not OKAY)
     - Fatal, see below

An AXI error response is fatal. We call the cycle in which the first response with ``RRESP`` or
``BRESP`` other than OKAY is taken (``RVALID`` and ``RREADY``, or ``BVALID`` and ``BREADY``, high)
the error cycle. The block latches the address (``CTX_BASE + 32 * QPN``), QPN, direction and response of
that transfer in ``ERR_ADDR_*`` and ``ERR_INFO``. When a read error and a write error are taken in
the same cycle, the read is latched. Later error responses are not latched. ``o_rx_ready``,
``o_db_ready`` and ``o_cpl_ready`` are low from the second cycle after the error cycle.
``STATUS.FATAL`` and ``IRQ_STATUS.FATAL`` read as set, and ``o_irq`` is high if
``IRQ_ENABLE.FATAL`` is set, from the third cycle after the error cycle. From that cycle on no
``o_gnt_valid`` or ``o_cnp_valid`` rises, but a transfer already presented stays presented until taken. The APB port
keeps working, so the counters and error registers can be read. Commands end with ``FATAL``,
except one already applied, which ends with its own result. Only a
reset leaves this state, after which the backing store must be scrubbed.

The AXI valids are registered, so what is presented in the error cycle was decided before the
error. These rules hold from the cycle after the error cycle until reset.

* No ``ARVALID``, ``AWVALID`` or ``WVALID`` rises. No new read or write starts, including reads for
  misses that are already waiting and write-backs that are already queued. Their data is discarded.
* A read address whose ``ARVALID`` is high in the error cycle stays presented until ``ARREADY``, as
  AXI requires. It is the only AR handshake that can follow the error cycle.
* The block presents the AW and W beats of a write in the same cycle. A write whose ``AWVALID`` or
  ``WVALID`` is high in the error cycle completes the handshake still missing on each of the two
  channels. No other AW or W handshake follows, so no W beat is sent for a write whose address was
  not presented by the error cycle.
* ``RREADY`` and ``BREADY`` are high. Every response of a transaction already issued is taken and
  dropped. Read data taken in or after the error cycle installs nothing.
* Of the events that wait for a context, at most two are still applied: on each side (receive
  events and commands, or completions, doorbells and sweeper visits) the one offered to the
  pipeline in the error cycle. The others are never applied, so the counters need not balance after
  a fatal error.
* A scrub in progress stops and its command ends with ``FATAL``.

Conflicts on shared state
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - Receive event and completion or doorbell of one QP at the same edge
     - Receive event first
   * - Completion and doorbell of one QP at the same edge
     - Completion first
   * - Doorbell accepted before a completion that says no work remains
     - The doorbell sets BUSY_DB, and the completion schedules the QP again
   * - Command and port events of its QP
     - Ordered by the command's stamp, see Commands
   * - Two CE marks of one QP in consecutive cycles
     - The second sees the first's ``t_last_cnp``
   * - Two CNPs of one QP in consecutive cycles
     - The second sees the first's cut for the hold-off decision and for the rates
   * - CNP and completion of one QP in consecutive cycles, either order
     - Both take effect, in acceptance order
   * - Sweeper visit and CE mark of one QP
     - The visit leaves the NP fields alone if the mark is handled between its read and its write
   * - Destroy while the QP's node waits in a paused class
     - The node is discarded at the arbiter even while paused
   * - Create while a tombstone for the QPN exists
     - The create waits
   * - Static register write while a command is busy or any QP is valid
     - PSLVERR
   * - CNP request and data grant ready in one cycle
     - The CNP request goes first unless ``i_xoff[CNP_TC]`` is set
   * - Pause raised while a grant is presented
     - The grant stays presented
   * - Pop of the CNP queue and a CE mark that finds it full in one cycle
     - The mark counts as suppressed by a full queue
   * - Two events of different QPs
     - Order free
   * - CNP requests of different QPs
     - Order free

Targets and how they are measured
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Definition
   * - Receive throughput
     - With every context resident and random traffic over 4 to 4,096 QPs, receive events are never
       back-pressured, ``o_rx_ready`` never low after initialisation.
   * - Grant throughput
     - With every context resident, one grant per cycle whenever at least one node is eligible and
       ``i_gnt_ready`` is high.
   * - CNP latency
     - On a cache hit, at most 20 cycles from the acceptance of a handled CNP to the first cycle from
       which every allowance and pacing interval computed for that QP uses the cut rate. A node
       already waiting in the scheduler keeps its due time and allowance for that one grant.
   * - Pacing accuracy
     - A backlogged QP at a fixed ``rc`` from 1% to 100% of the line, with ``SLACK`` at least its
       grant-to-completion loop, sends within 1% of ``rc`` over 2,000 packets. The measurement starts
       ``2 * SLACK`` ticks after the first grant, because the first completion may legally catch up by
       up to ``SLACK`` ticks.
   * - Per-QP state
     - 159 bits, at most 160
