Transmit path: pacer, wheel, arbiter and sweeper
================================================

The transmit path turns paced QPs into grants. Lane T calls ``gv_pacer`` on every completion to get
the QP's next eligible time and the allowance of its next grant. A BUSY QP holds one scheduler node
in ``gv_wheel``, which keeps the node in a two-level timing wheel until it is due and then appends it
to the ready list of its traffic class. ``gv_tc_arb`` picks one transfer per cycle from the CNP
request queue and the ready-list heads, ``gv_tombstones`` marks the nodes of destroyed QPs, and
``gv_sweeper`` walks all QPNs in the background.

.. code-block:: text

    lane T --alloc/insert/free--> gv_wheel: insert skids -> placement -> level 1 --cascade--+
                                            |                 ^                          |
                                            |                 +---- repark queue <-------+
                                            +--> level 0, insertion set   cascade set <--+
                                                             | cursor, records, expiry walk
                                                             v
                                      ready lists -> head buffers --> gv_tc_arb --> o_gnt_*
                                                                        ^   ^  |
                                      gv_np CNP queue ------------------+   |  +--> o_cnp_*
                                      gv_tombstones (head check) -----------+

Pacer
-----

``gv_pacer`` takes one operation per cycle and returns it ``PACER_LAT`` (7) cycles later, with no
stall. It computes

``t_next = max(t_next, now - SLACK) + interval``, with ``interval`` at most ``bytes * TPB * 2^12 / rc``

in units of 2^-16 tick. This is the interface formula ``bytes * TPB * 2^20 / rc`` with ``TPB`` read as
Q8.24 and ``rc`` as a fraction of 2^20. The maximum uses the modular stamp order. We carry each
operand as a mantissa with its leading one at the top and an exponent. ``bytes`` and ``TPB`` keep 14
bits of mantissa, and ``1/rc`` comes from a 64-entry seed table and one Newton step as a 14-bit
mantissa. The interval is then two 14 by 14 products and a shift by the summed exponent. The
fraction of ``t_next`` carries whatever the truncations leave below 2^-16 tick into the next interval.

.. list-table:: Pacer stages
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Leading-one detection and shift of ``rc`` and ``bytes``, ``now - SLACK``. The ``TPB`` mantissa
       and its triple are kept in registers in the background.
   * - 2
     - Seed lookup and its triple, ``bytes * TPB`` (radix-4 rows, top 14 bits kept), base selection
   * - 3
     - Newton product ``d = (m + 2^-13) * seed``, exact
   * - 4
     - ``y = seed * (2 - d)``, where the one's complement of ``d`` stands in for ``2 - d``
   * - 5
     - Quotient ``(bytes * TPB) * y`` (radix-4 rows)
   * - 6
     - Shift by the exponent and saturate
   * - 7
     - Add to the base

Here ``m`` is the mantissa of ``rc`` in [1, 2). Seed entry ``i`` covers ``m`` in
``[1 + i/64, 1 + (i+1)/64)`` and holds ``round(2^9 / (1 + (2i + 1)/128))``, the reciprocal of the
midpoint with 9 bits (257 to 508). The seed is therefore within 2^-7 of ``1/m`` relative, plus 2^-9
for its rounding, and one Newton step squares that to below 2^-13.3. The step works on 14 bits of
``m`` raised by one LSB, so ``d`` never falls below ``m * seed`` and the reciprocal stays below ``1/m``.
Because ``d`` is within 2^-6 of one, ``2 - d`` lies in [16128, 16640) in units of 2^-14 and only its
offset from 16128 needs partial products. The unit test runs every 14-bit mantissa of ``rc``, which
is all the reciprocal reads, with ``bytes * TPB`` at 2^26 so that no other step truncates. The
reciprocal is never above ``1/m`` and at most 3.0e-4 (0.31 of 2^-10) below it.

The products use radix-4 rows, one row per two multiplier bits picking 0, 1, 2 or 3 times the
multiplicand. Each has a multiplicand whose triple is at hand: ``TPB`` in the background, the seed
beside the table, and the ``bytes * TPB`` mantissa one stage before the quotient. The two mantissa
products leave out the bits of their 9 lowest columns, less than 7 * 2^9 against products of at
least 2^26. Their rows meet in carry-save form and one prefix add (``gv_arith_pkg``), and so do
the allowance's. With a chain of adds in their place, ``make synth SYNTH_TOP=gv_pacer`` (flat,
``TAG_W`` 13) gives +117.2 ps of slack and 6,628 cells, against +138.5 ps and 6,390 cells now. The
worst path ends in the allowance's scaled product in both.

Every step rounds down, so the interval is never above the exact value. Its shortfall is below the
sum of the relative errors, which are less than 2^-13 for each of the ``bytes``, ``TPB`` and product
mantissas, 2^-14 for each of the two truncated products and 3.0e-4 for the reciprocal, in all at
most 7.9e-4. The interface promises 2^-10 (9.8e-4) plus one LSB, and the unit test checks that
bound. For example, 1,024 bytes at 1% of the 400 Gb/s line give an interval of 76.8 ticks, and the
shortfall is at most 0.06 ticks, or 0.08% of the rate, against the 1% requirement. An interval of
2^31 or more saturates at ``0x7FFF_FFFF``, just under 2^15 ticks, to keep ``t_next`` within half the
stamp wrap. A zero byte count or zero ``TPB`` gives a zero interval, and ``rc = 0`` is taken as 1.
``TPB`` passes through two registers, so an operation uses the ``TPB`` of two cycles before it was
issued. In the main slot ``i_cfg`` is registered once more, which makes it three.

The allowance ``max(ALLOW_MIN, (rc * GRANT_BYTES) >> 20)`` comes from ``gv_allowance``, a two-cycle
pipeline without handshake. It is exact, with ten radix-4 rows of ``GRANT_BYTES`` and its triple,
which are registered in the background with ``ALLOW_MIN``. The comparison with ``ALLOW_MIN`` takes
the second cycle. The pacer feeds it ``rc`` from its first stage register and delays the result by
four more cycles.

.. list-table:: gv_pacer ports (plus ``i_clk``, ``i_rst_n``, ``i_cfg``)
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Meaning
   * - ``i_valid``, ``i_tag[TAG_W]``
     - in
     - Operation and an opaque tag returned with it
   * - ``i_rc``, ``i_bytes``, ``i_t_next``, ``i_now``
     - in
     - Current rate, bytes of the completion, stored ``t_next``, stamp of the completion
   * - ``o_valid``, ``o_tag``
     - out
     - The operation, ``PACER_LAT`` cycles later
   * - ``o_t_next``, ``o_allowance``
     - out
     - New ``t_next`` and the allowance for ``i_rc``

Nodes and the pool
------------------

A node is identified by its tag. Its payload (QPN, class, incarnation, allowance and due stamp) is
written when the node leaves its insert skid, into one copy per reader, so no array is read by two
units. The pool hands out tags 0 to N-1 in order after reset and then reuses tags from a free FIFO.
``o_alloc_ok`` is combinational on ``i_alloc_tc``: a node is available when the pool has one and the
class holds fewer than ``NODE_QUOTA[tc]`` nodes. Every class is compared with its quota in
parallel, so that only the class select lies between ``i_alloc_tc`` and ``o_alloc_ok``. The class charged for a node is recorded at
allocation and credited back when the node returns, so a class change of the QP in between cannot
unbalance the counts. A returned node counts against its class for two more cycles.

Nodes return on ``i_free`` (lane T) and by discard (arbiter). A discarded node waits in a 4-entry
FIFO for a cycle without ``i_free_valid``, because the free FIFO takes one push per cycle.

Wheel time and placement
------------------------

The wheel runs on its own cycle count, which matches the timebase. An inserted node's due stamp is
turned into a wheel cycle: the stamp difference ``due - now`` is shifted right by
``16 - TB_SHIFT`` and rounded up, then added to the current cycle. The node is therefore eligible in
the first cycle whose stamp is not before its due stamp.

Each insert port has a one-entry skid, and the skids are drained one per cycle, in turn when both
hold a node. The insert pipeline has no stall, so an accepted node is placed four cycles after it
leaves its skid, and a port is refused at most for the one cycle in which the other port's skid
goes first.

Level 0 has 2,048 slots of one cycle each, which hold the cursor's period and the next one. Level 1
has 1,024 slots of one period (1,024 cycles) each. A node is placed by the distance ``e`` of its due
period from the current period:

.. list-table:: Placement
   :header-rows: 1
   :widths: 35 65

   * - Due time
     - Destination
   * - The current cycle or earlier
     - Level-0 slot of the next cycle
   * - ``e`` = 0 or 1
     - Level-0 slot ``due mod 2048``
   * - ``2 <= e <= 1023``
     - Level-1 slot ``(due >> 10) mod 1024``
   * - ``e > 1023``
     - Level-1 slot of period ``current + 1023``. When it is cascaded, the node is placed again by the
       same rule.

For example, at cycle 5,000 (period 4) a node due at cycle 9,300 has ``e = 5`` and goes to level-1
slot 9. At the start of period 8 the cascade moves it to level-0 slot 9,300 mod 2,048 = 1,108, and
the cursor takes that slot in cycle 9,300.

Slot stacks
-----------

Every slot holds a stack of nodes rather than a list, because the nodes of one slot are due in the
same cycle (level 0) or are placed again one by one (level 1), so their order within the slot does
not matter. A push reads the slot's head entry, writes the node as the new head, and writes the
node's link: the old head, or a bottom mark when the slot was empty. A take reads the head entry and
hands the whole stack over as a chain, which the taker walks through the link array until the bottom
mark. Both are two-stage operations, a read in the first cycle and the writes in the second.

The slot state lives in RAM only, with no occupancy flops. A head entry holds the node and a toggle
written by pushes, and a second array holds a toggle written by takes. A slot is empty when the two
toggles agree. A push into an empty slot writes the inverse of the take toggle, and a take writes the
head toggle it read into the take toggle, so a take never writes the head arrays and each array has
one writer. The head and the take toggle have one copy for pushes and one for takes, which gives
every copy one read and one write port. Writes of the cycle before are forwarded to both readers,
and a push that meets a take of its slot in the same cycle starts a new stack. Any order of pushes
and takes on one slot therefore keeps every node.

The arrays are split into banks of 128 slots, and after reset every bank writes one empty slot per
cycle. The wheel keeps its insert ports and its cursor idle for those 128 cycles.

Level 1 is split into two halves by the node's low tag bit, each with its own stack set and its own
cascade, so two nodes can move down in one cycle. Both halves are pushed by the placement stage,
which takes insertions and, in cycles without one, nodes that a cascade places back into level 1.
Level 0 has three stack sets with the same slots, one pushed by insertions and one by each cascade
half, so none of them waits for another. Their links go to a link array of two banks by the node's
low tag bit, and the set of the even half always writes bank 0 and the set of the odd half bank 1.
A cascade move into level 0 waits a cycle when an insertion pushes a node of its half into level 0
in the same cycle.

Cursor and expiry walk
----------------------

The cursor is the wheel's cycle count: in every cycle it takes the level-0 slot of the current cycle
in all three sets. There is no search and no stop, so the cursor never falls behind. The three
chains of a slot are queued together as one record in a FIFO of 4,096 entries, the number of nodes,
because each pending record holds a node of its own.

The expiry walk takes the records in order and follows the insertion chain and then the chains of
the even and the odd cascade half, one node per cycle, reading the level-0 link and the class copy,
and appends each node to its class's ready list. It holds while the ready lists use their link write
port to unlink a dead node. Nodes therefore leave level 0 in due order, and a node due in a cycle
without other nodes is presented seven cycles after its due cycle.

Cascade
-------

At the start of period ``p`` each cascade half takes its level-1 slot of period ``p + 1`` and walks
its chain one node per cycle through its own link array and due copy, which hold the nodes of that
half only (2,048 entries each). Each node is placed again by the rule above: into level 0 through
the half's own set, or, when it belongs to a later period, through a 2-entry repark queue back into
level 1. The repark queue takes one node per cycle, the even half's first, and enters the placement
stage in a cycle without an insertion. The distance of a moved node from the current period is
computed as it is read and follows the period while the move waits.

A node that is already due when it is moved goes to the cursor's late stage, one per cycle, the even
half's first. It waits there one cycle, so that the chain of the slot taken in its move cycle has
arrived. When the expiry walk then holds nothing (no node in hand, no chain pending, no record and no
chain arriving), every node that became eligible before it has been released, so the late node goes
straight to its class's ready list and counts as due in the cycle after its move. Its class is read
from the class copy in the move cycle, when the walk has no read of its own on that port. When
nothing competes, such a node is granted four cycles after its move
(``test_late_nodes_straight_to_ready``). Otherwise the late node is pushed into its half's level-0
set in the slot of the next cycle, ahead of that half's own move, and counts as due in that slot,
behind the nodes the walk still holds.

A level-1 slot of ``n`` nodes is cascaded in about ``n / 2 + 3`` cycles, so up to about 2,040 nodes
per slot are in level 0 before their period starts. A larger slot keeps the cascades busy into their
own period, and the next slot is taken when a half's walk ends. For example, when all 4,096 nodes of
the large build fall due within one period, about 2,040 of them are in level 0 when the period starts
and the rest arrive at two per cycle, many of them after their due cycle. The grant port takes one
node per cycle, so the ready lists never run dry while nodes are due
(``test_every_node_one_level1_slot``).

Reads and writes per cycle
--------------------------

The table lists every array of the wheel and which operation uses which port. All of them are
``gv_ram_1r1w`` wrappers. An insertion, a cascade move of each half, an expiry step and a grant pop
of the same cycle never share a port, so the wheel sustains one insertion, two cascade moves, one
expiry step and one grant pop per cycle. The waits are a cascade move into level 0 behind an
insertion of a node of the same half, a move behind a late node of its half that the late stage
hands back, and a second late node or repark in one cycle. Each costs the waiting cascade one
cycle.

.. list-table:: Array ports per operation (R read, W write), large build
   :header-rows: 1
   :widths: 30 12 14 14 12 18

   * - Array (entries x bits, RAM)
     - Insertion
     - Cascade move
     - Expiry step
     - Grant pop
     - Per cycle
   * - Level-1 head, push copy, per half (1,024 x 13, 1r1w)
     - R, W
     - (repark R, W)
     -
     -
     - 1 R, 1 W
   * - Level-1 head, take copy, per half (1,024 x 13, 1r1w)
     - W
     - R (take)
     -
     -
     - 1 R, 1 W
   * - Level-1 take toggles, two copies per half (1,024 x 1, 1r1w)
     - R
     - R, W (take)
     -
     -
     - 1 R, 1 W each
   * - Level-1 link, per half (2,048 x 13, 1r1w)
     - W
     - R (walk)
     -
     -
     - 1 R, 1 W
   * - Due copy, per half (2,048 x 26, 1r1w)
     - W
     - R (walk)
     -
     -
     - 1 R, 1 W
   * - Level-0 heads and toggles, insertion set (2,048 slots, as level 1)
     - R, W
     -
     - R, W (take)
     -
     - 1 R, 1 W per copy
   * - Level-0 heads and toggles, cascade set per half (2,048 slots, as level 1)
     -
     - R, W
     - R, W (take)
     -
     - 1 R, 1 W per copy
   * - Level-0 link, two banks (2 x 2,048 x 13, 1r1w)
     - W
     - W (own bank)
     - R (walk)
     -
     - 1 R, 1 W per bank
   * - Expiry records (4,096 x 39, 1r1w)
     -
     -
     - W (take), R
     -
     - 1 R, 1 W
   * - Class copy (4,096 x 3, 1r1w)
     - W
     - (late R)
     - R (walk)
     -
     - 1 R, 1 W
   * - Ready link (4,096 x 12, 1r1w)
     -
     -
     - W (append)
     - R (refill)
     - 1 R, 1 W
   * - Arbiter payload (4,096 x 35, 1r1w)
     - W
     -
     -
     - R (refill)
     - 1 R, 1 W
   * - Allowance copy (4,096 x 16, 1r1w)
     - W
     -
     -
     -
     - completion R

The node class array (written at allocation, read at return) and the free FIFO sit in
``gv_node_pool``. The walker of paused classes (see below) reads the ready link and the arbiter
payload in cycles without a refill, and writes the ready link in a cycle in which the expiry walk
holds.

Ready lists
-----------

Each class has a FIFO list in the ready link array (head, tail and count in flops) and a 3-entry
circular head buffer of flops that holds the arbiter payload of its first nodes. One refill per
cycle moves a list head into its buffer, reading the link and the arbiter payload, and writes it
behind the last buffered entry. A pop only moves the buffer's read pointer, so the arbiter's pop
reaches no payload flop. A class whose buffer holds at most one entry is refilled first, then the
others in turn. A refill lands two cycles after it is chosen, so three entries let the arbiter pop
one node per cycle from one class. The arbiter can also pop a grant and a discard from two
different classes in the same cycle.

Nodes of destroyed QPs in paused classes
----------------------------------------

A paused class can hold live nodes for a long time, and a dead node behind them would otherwise wait
for the resume before it reaches the arbiter. We therefore walk the waiting nodes of paused classes
and take the dead ones out while the class stays paused. One walker in ``gv_ready_lists`` serves all
classes. Every class has an unclean flag, which a tombstone insert sets for all classes and a push
sets for its own class. The walker takes the paused unclean classes in turn and makes one lap over
each, clearing the flag when the lap starts.

A lap first looks at the head buffer. The first dead entry behind the head is presented to the
arbiter in place of the head, with its dead mark, and the arbiter discards it as it discards any dead
head. The discarded entry stays in its slot, marked as spent, and when it reaches the head it is
dropped without being shown to the arbiter, so the live entries keep their order and no buffer flop
needs a second input. A spent head therefore costs its class one cycle without a head after the
resume.

When no dead entry is left behind the head and no refill of the class is in flight, the walker goes
down the list from its head to its tail. It reads a node in a cycle that the refill leaves free,
checks it against the tombstone table in the next cycle (the same lookup port as a refill) and either
keeps it as the previous node or presents it for discard. The walker also takes the read port ahead
of a refill when every class that wants one has three entries buffered or on the way, which costs no
grant. After a tombstone insert, and until every paused class has had its lap, it takes the port
anyway once it has been refused 30 cycles in a row, so a lap costs at most 34 cycles per node even
when another class is refilled in every cycle. That can cost a grant in one cycle of 32. A discarded node is unlinked by moving the list head, by
moving the tail back to the previous node, or by one link write from the previous node to the
successor. The link write takes a cycle in which the expiry walk holds its push.

The class whose victim is presented is also kept as a one-hot register beside the walker state.
The head flags and the pops read that copy, because ``walk_tc_r`` fans out across the whole walker
and its buffer tree would otherwise sit in the loop from the heads through the arbiter back into the
buffer counts.

While the walker is on a class, that class is not refilled, so the list head cannot move under it.
Pushes can still append to the node in hand, and the walker then takes the pushed node as its
successor. A tombstone inserted during the lap marks the class unclean again, so a node that the lap
has passed is found by the next one. A resume ends the lap at the next node and leaves the class
unclean. A presented node is never granted, because the arbiter sees a dead head, and after a resume
it only holds the class for the cycle of its discard.

For example, with QPs 1, 2 and 3 waiting in that order in paused class 3, all three in the head
buffer, a destroy of QP 3 marks its entry dead. The walker presents it, the arbiter discards it in the
next cycle and the tombstone is cleared, so a create of QP 3 can go ahead while class 3 stays paused.
A lap without competing refills takes two cycles per live node in the list, about four per dead one
and a few cycles to start, so in a class of 40 waiting nodes a destroyed QP's node is freed within
about 100 cycles. The bound of the specification, ``2 * (34 * N + 8 * P)`` cycles for ``N`` nodes
waiting in ``P`` paused classes, covers a lap in progress that has passed the node and one lap of
every paused class.

Arbiter
-------

``gv_tc_arb`` has one output register that holds either a CNP request or a grant until it is taken,
so ``o_gnt_valid`` and ``o_cnp_valid`` are never high together and the payload is stable while valid.
A new transfer is loaded when the register is empty or being taken. A grant already in the register
stays presented even if its class is paused afterwards, and a class paused at cycle ``t`` is not
loaded from cycle ``t`` on.

A queued CNP request is loaded first unless ``i_xoff[CNP_TC]`` is set. Otherwise the classes share by
deficit round robin. A class is eligible when it has a ready head, is not paused and its head is not
tombstoned. A class is active when it is eligible, or when it is not paused and was backlogged in
the cycle before (``i_class_backlog``). Each class has a signed deficit.

* A grant goes to the first eligible class with a positive deficit, searching from the class granted
  last, so a class keeps the turn while its deficit is positive.
* When no active class has a positive deficit, every active class earns its quantum in that cycle
  (a round), and the grant goes to the first eligible class whose deficit is positive after the round.
  If none is, that cycle has no grant.
* While an active class that is not eligible still has a positive deficit, no round starts. Its head
  is on its way from the list or a dead head is being discarded. If no eligible class has a positive
  deficit meanwhile, the grant goes to the first eligible class whose deficit would be positive
  after a round, and nobody earns. That grant is charged as usual, so it counts against the class's
  next quantum, and the grant port does not idle.
* A grant charges the head's allowance. A completion adds ``allowance - bytes`` (``o_corr_delta`` of the
  wheel, two cycles after ``i_cpl``). The correction passes through a register and counts one cycle
  later, as if the completion had come a cycle later.
* A class with no node in its ready list or buffer has its deficit held at zero, so it neither keeps
  credit nor debt. A paused class earns nothing in a round.
* Deficits saturate at -(2^19 - 1) and 2^19, eight of the largest quanta either way.

A class whose head buffer runs dry for a cycle or two while its list still holds nodes stays in
the rounds that way. If the rounds followed the presented heads alone, such a class would miss the
quantum of every round that fell in those cycles, and a round could start while it still held
credit. Waiting for it without a grant would cost grant slots instead, because a class granted in
every cycle can run dry when other classes' refills come first. A grant taken ahead of a round
leaves a deficit above minus one quantum less one allowance, which is where the specification's
bound of two quanta plus one allowance comes from.

The backlog vector is registered in the arbiter, which keeps the ready lists' counters off the
decision. A class that gains its first node is active from the cycle after. It has no credit and
no head in its first cycle, so it only misses a round that falls in that cycle. A class whose last
node was granted stays active for one more cycle, and if it had credit left, it holds off a round
for that cycle.

The decision of a cycle uses two flags per class from flops: the deficit is positive, and it would
be positive after a round. We store the deficit negated, as a debt, so that the first flag is the
sign bit of the stored value. Each flag vector goes through two one-hot picks side by side, one over
the classes from the turn on and one over all of them, so the inputs reach ``o_grant_pop`` through a
handful of gate levels and no adder sits between them. The active classes only decide whether a
round is earned, which reaches the debts and not the ports. ``o_grant_tc`` does not encode the pick.
It comes from four index trees of halves (credit from the turn on, credit, round from the turn on,
round) over a second copy of the eligible classes, so the fanout of the pick into the payload and
the debts stays off the output path.

In the cycle of the decision a class can only earn, so each class adds up its debt less its quantum
beside the decision, which picks that or the debt as it stands. The allowance of a grant is charged
in the next cycle. The grant copies its class's new debt and quantum into two charge registers, and
in the next cycle a shared adder adds the allowance, which is still in the output register, with and
without a quantum. Two carry trees over the same flops give the charged class's flags before the
inputs arrive, and they replace that class's registered flags for the cycle. The corrected class is
known from the register at the start of the cycle, so a second shared adder takes its debt less the
correction, plus the allowance if it is also the charged class. Only these two sums can leave the
debt range, so only they saturate. A correction beyond 2^20 + 2^17 bytes either way saturates
the debt whatever else is added, so it is clamped there in its register to keep the sums at 22
bits. The arbiter keeps its own copies of the quanta and of the CNP class, loaded in every cycle, so
a register write reaches it one cycle later. The charged class works with the quantum in its charge
register, which was loaded in the grant cycle. A class that earns in the cycle after its grant can
therefore still earn the quantum of the cycle before a ``QUANTUM`` write, which the rule for dynamic
registers allows.

For example, a class with a deficit of 200 is granted a head with an allowance of 9,000 in cycle
``t``. In cycle ``t+1`` its stored deficit is still 200 and the carry trees see -8,800, so the class
has lost the turn, and at the end of ``t+1`` its stored deficit becomes -8,800. A correction of -300
that counts for the same class in ``t+1`` would leave -9,100.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Register
     - Bits
     - Contents
   * - ``debt_r``
     - 8 x 20
     - Debt of each class, without the allowance of a grant in the last cycle
   * - ``positive_r``, ``positive_after_round_r``
     - 8 + 8
     - Flags from the last update
   * - ``from_turn_r``
     - 8
     - The class granted last and every class above it
   * - ``charged_r``, ``charge_earned_r``
     - 8 + 1
     - One-hot class granted in the last cycle, and whether it earned in that cycle
   * - ``charge_debt_r``, ``charge_quantum_r``
     - 20 + 16
     - Debt and quantum of the class granted in the last cycle
   * - ``corr_valid_r``, ``corr_tc_r``, ``corr_delta_r``
     - 1 + 3 + 22
     - Correction of the last cycle, clamped to 2^20 + 2^17 either way
   * - ``quantum_r``, ``cnp_class_r``
     - 128 + 8
     - Copies of the quanta and of the one-hot CNP class
   * - ``backlog_r``
     - 8
     - Backlog of each class in the last cycle

After a class has earned its quantum, its flag for a round in the next cycle is its own sign rather
than the sign after a second quantum. This saves an adder per class. It only matters in a round
that directly follows a round, which needs an eligible class whose debt is larger than its quantum,
and it can then put off that class's grant by a cycle. For example, with a quantum of 1,000 and a
deficit of -1,500, a round leaves -500, the next cycle has a second round with no grant for that
class, and the class is granted in the cycle after. Cycles without a grant therefore only happen
while an eligible class owes more than its quantum.

A head whose ``{qpn, incarnation}`` matches a tombstone is discarded in any class, paused or not, the
lowest such class first. The discard frees the node, clears the tombstone and does not use the output
register. The head of a paused class can also be a dead node that the ready lists found behind it and
present in its place.

After a fatal error the arbiter loads neither a grant nor a CNP request, so it pops neither.
The flag comes from a register of the miss unit and is set in the second cycle after the error cycle,
so a transfer loaded in the first cycle is still offered in the second, and from the third cycle on
no offer rises. A transfer in the output register stays presented until it is taken, as usual.
Discards go on, because they only return nodes to the pool.

Tombstones
----------

``gv_tombstones`` holds 16 entries of ``{qpn, incarnation}``. Lane F inserts one when it destroys a
BUSY QP (``o_full`` makes it wait), ``gv_cmd`` queries by QPN before a create, and two clear ports
serve lane T's stray completions and the arbiter's discards. Because a create waits while a
tombstone of its QPN exists, no two entries ever share a QPN.

The ready heads are not compared with the table in every cycle, which would take 128 comparators.
Instead the wheel marks each node in a head buffer as dead or alive. A node is checked against the
table (one lookup port) and against a tombstone inserted in the same cycle when it enters its head
buffer, and every inserted tombstone is compared with the 32 buffered nodes. A node still in a
level cannot be at a head, so it is checked when it gets there. A node in the list of a paused class
is checked by the walker. The insert therefore goes to both ``gv_tombstones`` and ``gv_wheel``.

Sweeper
-------

``gv_sweeper`` offers QPN 0 to ``QP_COUNT - 1`` in a loop on a valid/ready port while ``CTRL.ENABLE``
is set. A free-running counter makes one visit due every ``SWEEP_INTERVAL`` cycles, and the sweeper
counts the visits that are due and not yet taken. A visit that lane T refuses is offered until it is
taken, the next one follows in the second cycle after if it is already due, and the visits after it
keep their times. With ``SWEEP_INTERVAL`` 96, for example, visits are due 96, 192 and 288 cycles after
the start. If lane T takes the second one only in cycle 250, the third one is still offered in cycle
288. The first visit is offered ``SWEEP_INTERVAL + 1`` cycles after the first cycle in which
``i_cfg.enable`` is set, because the sweeper registers the enable. A pass whose visits are all taken
when offered therefore takes exactly ``QP_COUNT * SWEEP_INTERVAL`` cycles, and at the limit of the
sweep rule it ends on its limit. The count of visits owed saturates at 2^19 - 1. A lowered
``SWEEP_INTERVAL`` makes the next visit due at once when the counter is already past it.

Only two flops see ``i_visit_ready``, because it comes late from the lanes. They hold the valid and a
taken flag, and the sweeper applies a taken visit to its count, its QPN and its timers in the next
cycle, in which it offers nothing. This costs nothing at the schedule's pace and halves only the rate
at which owed visits are made up.

Two timers follow the schedule. The wait counts the cycles since the oldest owed visit was first
offered and drops by one interval when a visit is taken with more owed. The pass time counts from the
cycle in which the last QPN of the previous pass was first offered, which is its take cycle minus its
wait, or from the start of the sweep. ``o_sweep_late`` pulses when an offered visit's wait passes
``2^(12 + TB_SHIFT)`` cycles outside the first pass, or when the pass time passes
``7 * 2^(12 + TB_SHIFT)`` cycles before the last QPN is taken (see the Sweeper section of the
interface for the margin). A visit taken with a wait of exactly 4,096 cycles at ``TB_SHIFT`` 0 raises
nothing, and one taken a cycle later pulses ``o_sweep_late`` in the next cycle. The wait saturates at
2^25 - 1, far past either limit. Disabling the block restarts the sweep at QPN 0 and clears the count
and both timers.

Ports
-----

.. list-table:: gv_wheel ports (plus ``i_clk``, ``i_rst_n``, ``i_cfg``)
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``i_now``
     - in
     - Current stamp from ``gv_timebase``
   * - ``i_xoff[8]``
     - in
     - Per-class pause from the MAC, which selects the classes to walk for dead nodes
   * - ``i_alloc_valid``, ``i_alloc_tc``, ``o_alloc_ok``, ``o_alloc_tag``
     - in/out
     - Combinational allocation. The tag is taken when valid and ok are both high.
   * - ``i_ins_valid[2]``, ``i_ins_node[2]``, ``i_ins_tag[2]``, ``o_ins_ready[2]``
     - in/out
     - Insertion, port 0 for lane T's main slot and port 1 for its light slot. Each port has a
       one-entry skid. Ready is low in reset, while the slot arrays clear, and for one cycle when
       both skids hold a node and the other port goes first.
   * - ``i_free_valid``, ``i_free_tag``
     - in
     - Node returned to the pool, always accepted
   * - ``i_cpl_valid``, ``i_cpl_tc``, ``i_cpl_tag``, ``i_cpl_bytes``
     - in
     - Accepted completion, for the deficit correction
   * - ``o_corr_valid``, ``o_corr_tc``, ``o_corr_delta``
     - out
     - ``allowance - bytes`` of that completion, to the arbiter
   * - ``o_head_*[8]``, ``o_class_backlog[8]``
     - out
     - Ready heads (valid, QPN, incarnation, allowance, tag, dead) and classes with any ready node.
       The head of a paused class can be a dead node from behind it, with the real head's allowance.
   * - ``i_tomb_ins_valid``, ``i_tomb_ins_qpn``, ``i_tomb_ins_incarnation``
     - in
     - Tombstone insert, the same signals as at ``gv_tombstones``
   * - ``o_tomb_check_qpn``, ``o_tomb_check_incarnation``, ``i_tomb_check_hit``
     - out/in
     - Lookup of the node entering a head buffer
   * - ``i_grant_pop``, ``i_grant_tc``, ``i_discard_pop``, ``i_discard_tc``, ``o_discard_ready``
     - in/out
     - Pops from the arbiter. A discarded node returns to the pool.

.. list-table:: gv_tc_arb ports (plus ``i_clk``, ``i_rst_n``, ``i_cfg``)
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``i_xoff[8]``
     - in
     - Per-class pause from the MAC
   * - ``i_fatal``
     - in
     - Fatal error flag of the block (``o_fatal`` of the cache). Nothing is loaded while it is set.
   * - ``i_cnp_req_valid``, ``i_cnp_req_qpn``, ``o_cnp_req_ready``
     - in/out
     - Head of the CNP request queue, popped when it is loaded
   * - ``i_head_*[8]``, ``i_class_backlog[8]``, ``i_head_dead[8]``
     - in
     - Ready heads from the wheel, with their tombstone marks, and the classes with any node in
       their ready list, head buffer or refill
   * - ``o_grant_pop``, ``o_grant_tc``, ``o_discard_pop``, ``o_discard_tc``, ``i_discard_ready``
     - out/in
     - Pops to the wheel
   * - ``o_tomb_clr_valid``, ``o_tomb_clr_qpn``, ``o_tomb_clr_incarnation``
     - out
     - Tombstone of a discarded head
   * - ``i_corr_valid``, ``i_corr_tc``, ``i_corr_delta``
     - in
     - Deficit correction from the wheel
   * - ``o_gnt_*``, ``i_gnt_ready``, ``o_cnp_valid``, ``o_cnp_qpn``, ``i_cnp_ready``
     - out/in
     - The two output streams, as at the top level
   * - ``o_cnt_grant``, ``o_cnt_cnp_sent``
     - out
     - One pulse per transfer taken

.. list-table:: gv_tombstones and gv_sweeper ports (plus ``i_clk``, ``i_rst_n``)
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``i_ins_valid``, ``i_ins_qpn``, ``i_ins_incarnation``, ``o_full``
     - in/out
     - Insert at a destroy. ``o_full`` is also high in reset.
   * - ``i_query_qpn``, ``o_query_hit``
     - in/out
     - Any entry for the QPN, for a create
   * - ``i_clr_valid[2]``, ``i_clr_qpn[2]``, ``i_clr_incarnation[2]``
     - in
     - Clears, port 0 from stray completions and port 1 from the arbiter
   * - ``i_check_qpn``, ``i_check_incarnation``, ``o_check_hit``
     - in/out
     - Lookup for the wheel's head buffers
   * - ``o_visit_valid``, ``o_visit_qpn``, ``i_visit_ready``
     - out/in
     - Sweeper visits (``gv_sweeper``, with ``i_cfg``)
   * - ``o_sweep_late``
     - out
     - One-cycle pulse as a visit or a pass runs past its limit

The allocation, discard and arbiter outputs stay low in reset and in the cycle in which it ends.

Insertion to placement takes five cycles, one in the skid and four in the pipeline. A node due in
the future is presented seven cycles after its due cycle when nothing competes. After reset the
insert ports stay low for the 128 cycles in which the slot arrays are cleared.

Verification
------------

The unit testbenches drive the wheel, tombstones and arbiter together (``dv/unit/wheel``) and the
pacer alone (``dv/unit/pacer``). The bench plays lane T and the transmit engine and checks every
grant against the rules: no grant before the due cycle, the payload of the node, no node overtaken in
its class by one inserted at least 16 cycles later with a later due cycle, no grant from a paused
class, no tombstoned grant, quotas, and one transfer per cycle. Expected shares come from the quanta.
The harness also shows the bench the pushes into level 1, the moves of both cascade halves and the
late nodes that the late stage hands back to level 0, so a node moved after its due cycle counts as
due in the cycle after its move or in the slot it is later placed in, and a node still in level 1 is
not yet due for the order check.

``test_walk`` in ``dv/unit/wheel`` fills a paused class with one node per QP in a known order,
destroys some of them and checks that every destroyed QP's node is discarded and its tombstone
cleared while the class stays paused, that the paused class is never granted, and that after the
resume the class grants exactly its live QPs in their order. The cases are dead nodes in the buffer
and along the list, every node behind the head dead, destroys behind, at and ahead of the walker, a
resume during a walk followed by a second pause, nodes arriving during walks (some destroyed before
they arrive), two paused classes walked while two other classes are granted, and a walk while the
other classes need a refill in every cycle.

``dv/unit/tc_arb`` runs the arbiter alone against a cycle model of the rules above, written in
Python. Heads, pauses, tombstones, CNP requests, corrections, quanta and the output handshakes are
random, and every cycle the bench compares the pops, the presented transfer and all eight deficits
with the model. The bench can also hide a class's head while the class stays backlogged, as while
its buffer refills. ``dv/unit/sweeper`` checks the sweeper against the visit schedule: visit ``n`` is offered
in cycle ``max(start + (n + 1) * SWEEP_INTERVAL, acceptance of visit n - 1 + 1)``.

.. list-table:: Results
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Result
   * - Pacer rate sweep, 1% to 100% in 1% steps, 9 byte counts
     - All within tolerance, worst shortfall 0.30 of 2^-10
   * - Pacer random operands, 9,000 ops over 6 configurations
     - All within tolerance, allowance exact
   * - Pacer chained completions at 6 rates
     - Summed intervals within 2^-10 of the exact sum
   * - Pacer, every 14-bit mantissa of ``rc`` with its low bits clear and set (16,384 rates), exact
       ``bytes`` and ``TPB``
     - All within tolerance, worst shortfall 0.31 of 2^-10
   * - Alone latency, 14 due offsets
     - 7 cycles from the due cycle, 13 from a late insertion
   * - 4,096 QPs, intervals 3,000 to 4,500 cycles
     - 0.9999 grants per cycle
   * - DWRR shares, quanta 2:4:8:6, engine ready half the time
     - Within 0.001 of the quantum shares
   * - DWRR with completion bytes from 512 to 5,596
     - Byte shares within 0.001
   * - Pause and resume
     - No grant while paused, no node lost, normal share after resume
   * - Quota 5 in a paused class
     - Exactly 5 nodes held, the rest handed back
   * - Tombstones
     - Two heads of a paused class discarded, a node destroyed in level 1 discarded behind the live
       nodes of its paused class, a stray completion clears its tombstone
   * - Paused class of 40 nodes, 11 of them destroyed in the buffer and along the list
     - All freed while paused, within 93 cycles of the last destroy, and the 29 live nodes granted in
       order after the resume
   * - Paused class of 300 nodes, destroys during the walk behind, at and ahead of the walker
     - All freed while paused, within 459 cycles of the last destroy, order kept
   * - Resume during a walk over 200 nodes, then a second pause
     - Nothing dead granted, all dead nodes freed, live order kept
   * - 240 nodes arriving in a paused class, 51 of them destroyed on the way or after arrival
     - All freed while paused, live order kept
   * - Two paused classes of 80 nodes walked while two other classes are granted (engine ready 90%)
     - Dead nodes freed within 1,580 cycles, 0.905 grants per cycle
   * - Paused class of 80 nodes walked while two other classes take a grant in every cycle
     - Dead nodes freed within 2,469 cycles (bound 5,456), 0.969 grants per cycle during the walk
   * - Reset in mid-traffic, then traffic from the first cycle
     - Clean restart, first allocation refused in that cycle
   * - Level-0 page and ring boundaries, one node at a time and 54 together
     - 7 cycles from the due cycle alone, at most 11 together
   * - Every level-0 slot of both pages full, three rounds
     - 0.996 grants per cycle, at most 10 cycles from the due cycle
   * - A level-1 slot of 3,000 nodes cascaded while four fast QPs insert into level 0
     - The main insert port never refuses an insertion, 26 grants of each fast QP meanwhile
   * - All 4,096 nodes due at random in one period, inserted through one level-1 slot
     - No lost grant slot, 1,285 nodes moved after their due cycle (2,576 with one cascade), all
       granted by 3,080 cycles after the period ends
   * - All 4,096 nodes due in the same cycle of one level-1 slot
     - No lost grant slot, 1,020 nodes moved after their due cycle (2,558 with one cascade)
   * - A level-1 slot of 2,200 nodes whose 100 nodes due in the period's second cycle are moved
       last, while level 0 holds nothing due
     - 99 moved after their due cycle, all released straight to the ready lists, each granted 4
       cycles after its move
   * - Small wheel (32 slots a level): due times up to 30 horizons ahead, stamp wrap
     - All on time
   * - Small wheel, all 256 nodes through level 1
     - 0.9998 grants per cycle
   * - Arbiter against its model, 6,000 cycles of random traffic with pauses, tombstones and CNPs
     - Every pop, transfer and deficit as modelled
   * - Arbiter with corrections up to 2^24 bytes
     - Deficits saturate at -(2^25 - 1) and recover, as modelled
   * - Arbiter, eight backlogged classes, quanta 1,000 to 8,000, allowances up to 1,000
     - Byte shares within one quantum and one allowance, a grant in every cycle
   * - The same with every head hidden for 0 to 3 cycles after each grant of its class
     - Byte shares within one quantum and one allowance
   * - Arbiter against its model, heads hidden for 0 to 3 cycles after each grant, 6,000 cycles
     - Every pop, transfer and deficit as modelled
   * - Two classes, quanta 1,000, allowances 600, the head of class 1 hidden for 40 cycles
     - Class 1 earns 1,000 in the first round. No round follows while it holds that credit, class 0
       takes two grants against its next quantum and waits at -1,400, then class 1 is granted twice
   * - Arbiter with a random ``QUANTUM[c]`` written every 1 to 60 cycles, 8,000 cycles
     - Every pop, transfer and deficit as modelled
   * - Arbiter with the fatal flag set after 2,000 cycles, output taken 30% of the time
     - No transfer loaded or offered after the flag, the one presented when it rose is taken
   * - Sweeper order and schedule, lane T ready 30% of the time
     - Every visit offered at its modelled cycle
   * - Sweeper at the limit of the sweep rule (256 QPs, interval 96, ``TB_SHIFT`` 0)
     - Passes of exactly 24,576 cycles, with visits taken at once or refused at random away from
       the last QPNs, and no late pulse
   * - Sweeper at the limit, last QPN held for 300 cycles
     - That pass runs 300 cycles past the limit and pulses ``o_sweep_late`` once, and the next one is
       300 cycles short of it
   * - Sweeper enable and late flag
     - All as specified

The proof harness ``dv/formal/wheel`` wraps ``gv_wheel_levels`` (insert pipeline, placement, both
levels, both cascade halves, the late stage, cursor and expiry walk) with eight numbered nodes of two classes and ghost state,
and checks at the release port into the ready lists: every release is a queued node of its class
(nothing invented or duplicated), no release is early, no release overtakes a node of its class
that was inserted more than 6 cycles earlier with an earlier due cycle, and every queued node is
released within ``PROGRESS`` cycles of its due cycle or its insertion, whichever is later (nothing
lost). A node moved after its due cycle counts as due in the cycle after its move, or in the slot
it is placed in when the late stage hands it back to level 0, and a node still in level 1 is left
out of the order check. Late nodes released straight from the late stage leave through the same
release port, so the same checks cover them. The environment inserts free tags while the wheel is
ready and holds the release for at most one cycle in a row, as an unlink does. The ready lists,
the pool and the skids are outside the proof and are covered by the unit tests.

SymbiYosys runs two bounded model checks with bitwuzla (``wheel.sby``). Task ``slots4`` has 4
slots a level, due times from 4 cycles behind to 40 ahead (every placement, parking beyond the
horizon included) and ``PROGRESS`` 12. Task ``slots8`` has 8 slots a level, due times up to 80
ahead and ``PROGRESS`` 16. Both use slot banks of two entries, so the slot arrays clear in two
cycles after reset. Both pass to depth 16 (steps 0 to 15) with two cascade halves and three
level-0 sets, in 1 min 30 s and 1 min 52 s (``make formal``) on a loaded machine. A step takes about twice as long as
the one before. The proofs are bounded by that depth. A node inserted in the first cycle after the
clear is released at the earliest eight cycles later, so within 16 steps the order and the ghost
checks see the first releases, while the progress assertion cannot fire yet. Progress therefore
rests on the simulation below and on the unit tests. The same properties run as concurrent SVA in
Verilator (``make -C dv/unit/wheel VARIANT=sva sva``)
under random legal stimulus for 200,000 cycles, at 4 slots a level with ``PROGRESS`` 20 and at 8
slots a level with ``PROGRESS`` 40, with due times up to 120 cycles ahead (several horizons).

Size
----

``make synth SYNTH_TOP=gv_wheel`` synthesizes the wheel alone in the large build through the ASAP7
flow. The table gives the standard cells of each instance before buffering, with the RAM wrappers'
glue inside it, and the worst slow-corner slack at 600 MHz after ``repair_design -pre_placement``.
The whole wheel has 35,817 cells (3,226 of them flops) and 576 register-file macros and meets timing
with 161 ps to spare and no violating endpoint. The same run before the cascade was split into two
halves gave 31,815 cells (2,968 flops) and 63 ps, and the design with occupancy words and one push
port per level gave 61,682 cells and 13 ps.

.. list-table:: gv_wheel, large build, ASAP7 synthesis
   :header-rows: 1
   :widths: 50 20 30

   * - Instance
     - Cells
     - Worst slack (ps)
   * - ``gv_wheel`` (insert skids, completion correction)
     - 1,127
     - 175
   * - Allowance copy (4,096 x 16)
     - 1,001
     - 917
   * - ``gv_wheel_levels`` (pipeline, placement, both level-1 halves and cascades, three level-0
       sets, cursor, late stage)
     - 16,515
     - 421
   * - ``gv_node_pool``
     - 3,307
     - 307
   * - ``gv_ready_lists``
     - 13,867
     - 161

Most of the cells are the read multiplexers of the node-indexed RAM wrappers. A 1r1w array of 4,096
entries is built from 32 register-file tiles of 128 entries, and its read multiplexer costs about
60 cells per bit of width: the expiry records (39 bits) about 2,300, the arbiter payload (35 bits)
1,973, and each 12 to 16-bit array 760 to 1,000. The two halves of the due copy and of the level-1
link cost about as much as one array of the full depth. The second cascade half with its level-1
set, the third level-0 set and the wider expiry records added about 4,000 cells to
``gv_wheel_levels``. The ready lists' own logic is about 11,000 cells, most of them the 24
head-buffer entries of 48 bits and their tombstone compares. With four entries per buffer the ready
lists had 16,577 cells. ``gv_tombstones`` alone has 2,839 cells with 307 ps of slack, so the
scheduler of the budget (wheel, pool, ready lists and tombstones) comes to 38,656 cells.

With ``GV_ASAP7_MACROS`` the wheel's arrays take 576 register-file tiles, most of them 128 x 64 bits.
A 4,096 x 12 array is built from 32 tiles of which 52 of the 64 bits go unused, and every bank of
128 slots of a slot array is one tile.

The pacer, the arbiter, the tombstones and the sweeper were each synthesized alone with the ASAP7
flow (``make synth SYNTH_TOP=...``, large-build parameters) and timed at the slow corner. The
pacer's figure includes ``gv_allowance``, and cells exclude macros. A unit alone gets an
input delay of 30% of the period on every port, which is far more than the heads, the ready and
the configuration take in the block, so paths from inputs show less slack here than in place.

.. list-table:: ASAP7 alone, slow corner, 1,667 ps
   :header-rows: 1
   :widths: 22 13 13 13 39

   * - Unit
     - Cells
     - Flops
     - Worst slack (ps)
     - Worst path
   * - ``gv_pacer``
     - 6,403
     - 741
     - 228
     - ``bytes * TPB`` mantissa product into its stage register
   * - ``gv_tc_arb``
     - 5,530
     - 444
     - 9
     - Pause input through the class index tree to ``o_grant_tc``, against the output budget
   * - ``gv_tombstones``
     - 2,839
     - 321
     - 307
     -
   * - ``gv_sweeper``
     - 839
     - 149
     - 524
     -

The head buffers have three entries since the wheel was rebuilt around slot stacks. Four entries
cost about 2,800 more cells, and the 4,096-QP throughput test gives 0.9999 grants per cycle with
three against 1.0000 with four. Two entries lose grants whenever one class is popped in every cycle.

Limitations
-----------

* The wheel, pool, ready lists and tombstones take 38,656 cells against 22,000 (34,266 before the
  cascade was split, which added about 4,000). The node-indexed arrays cost about 60 cells per bit
  of width in read multiplexers, because the only one-read one-write macros are 128 entries deep,
  and the ready lists' head buffers cost about 11,000. One-port banks of the deeper macros were tried for the arbiter payload and the due copy,
  with writes deferred past reads, and cost more than the arrays they replaced, because the
  one-port wrapper picks 256-entry tiles for them.
* A level-1 slot of more than about 2,040 nodes keeps the cascades busy into their own period. Its
  later nodes are moved after their due cycle and count as due when moved, so nodes of one class
  can leave in a different order than their due cycles, and the next level-1 slot is taken late.
  While the expiry walk holds earlier nodes, a late node goes through level 0 behind them rather
  than straight to its ready list, so it is presented about seven cycles after its move.
* Two late nodes or two reparks in one cycle take turns, the even half first, so the odd half's
  cascade waits a cycle.
* The expiry records FIFO has 4,096 entries, one per node, because a pending record always holds a
  node of its own. A smaller bound has not been shown.
* After reset the insert ports stay low for 128 cycles while the slot arrays clear.
* A discarded node returns to the pool only in a cycle without ``i_free_valid``.
* While other classes are refilled in every cycle, the walker of paused classes takes one read in
  31 cycles after a destroy, which can cost a grant each time, and makes no progress at all in laps
  that only follow pushes. A lap starts from the list head again after every tombstone insert, and
  every push into a paused class that is not being walked costs a whole lap of reads.
* Alone, ``gv_tc_arb`` meets 600 MHz on ``o_grant_tc`` with only 9 ps to spare against the output
  budget of 30% of the period. The class index comes from its own copy of the eligible classes,
  which synthesis keeps apart from the decision's copy only through a ``keep`` attribute.
* The wheel's longest path runs from the ready lists' counts through the refill choice and the list
  head select into the read address of the 32 link RAM tiles. Alone and flat
  (``make synth SYNTH_TOP=gv_wheel SYNTH_HIERARCHICAL=0``) it meets 600 MHz with 158 ps of margin,
  and it has not been through placement.
