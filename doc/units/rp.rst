Reaction point: catch-up, alpha decay and the cut
=================================================

The reaction-point arithmetic turns a QP's stored RP fields into its state at the stamp of the event
that touches it. Timer firings are never applied as they happen. Instead, whoever reads the RP
fields first applies all the firings that fell due since ``t_ref`` in one pass, and the result must
equal applying them one at a time, bit for bit. Four modules do this work.

.. list-table:: Modules
   :header-rows: 1
   :widths: 22 18 60

   * - Module
     - Latency
     - Job
   * - ``gv_catchup``
     - ``CATCHUP_LAT`` = 6
     - Applies the ``k`` due timer firings. Lane T has its own instance for completions and sweeper
       visits, and ``gv_rp_cut`` holds another.
   * - ``gv_rp_cut``
     - ``CUT_PATH_LAT`` = 7
     - Lane F plug-in for CNPs and commands. It catches up, looks up the current alpha, and for a
       ``CUT`` applies the cut and the alpha update.
   * - ``gv_alpha_decay``
     - 6
     - Tables that give ``decay^t(alpha)`` for the current gain ``J`` in two dependent reads.
   * - ``gv_timer_recip``
     - 18 cycles per result
     - Reciprocal of ``TIMER`` for the firing count, recomputed when ``TIMER`` is written.

Both plug-ins take one op per cycle and never stall. ``i_tag`` comes back unchanged on ``o_tag``
with the result. The stage constants live in ``gv_pkg``, and each module checks them at elaboration.

Counting the firings
--------------------

A catch-up to stamp ``now`` applies ``k = floor(age / TIMER)`` firings, where
``age = (now - t_ref) mod 2^16``, and advances ``t_ref`` by ``k * TIMER``. We avoid a divider by
multiplying with a reciprocal that ``gv_timer_recip`` computes when ``TIMER`` changes. With
``l = ceil(log2 TIMER)`` and ``m = ceil(2^(16+l) / TIMER)``, the quotient is

    ``k = (age * m) >> (16 + l)``

and it is exact for every ``age`` below 2^16 and every ``TIMER`` from 1 to 65,535. The reason is
that ``m * TIMER`` exceeds ``2^(16+l)`` by less than ``TIMER``, which is at most ``2^l``, so the
error term stays below ``1 / TIMER`` for any 16-bit age (the round-up method of Granlund and
Montgomery, "Division by Invariant Integers using Multiplication", section 4). No correction step is
needed. ``m`` always has bit 16 set and fits 17 bits, so the product is one 16 by 17 multiply, and
the shift by ``l`` is static.

.. list-table:: ``cfg.timer_recip`` format
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 16:0
     - ``m = ceil(2^(16+l) / TIMER)``
   * - 21:17
     - ``l = ceil(log2 TIMER)``, 0 to 16
   * - 31:22
     - Zero

For example ``TIMER = 10`` gives ``l = 4`` and ``m = 104858`` (register value 0x9999A), and an age
of 67 ticks gives ``(67 * 104858) >> 20 = 6`` firings.

``gv_timer_recip`` does restoring division one quotient bit per cycle. The first bit is always one
because ``TIMER <= 2^l``, so the division is loaded with the quotient 1 and the remainder
``2^l - TIMER``, which is the complement of ``TIMER - 1`` under a mask of its bit length and needs no
subtractor. The next 16 bits take 16 cycles, and the quotient's first bit reaching bit 16 ends the
division, so no cycle counter is kept. A final cycle rounds up if the remainder is not zero and
writes the result back into the quotient register, which drives ``o_recip`` directly.

The division is loaded while reset is held and again on every ``i_start``, and ``o_busy`` covers the
whole computation. ``o_recip`` is only valid while ``o_busy`` is low, and the divider reads
``i_timer`` in every step, so ``TIMER`` must not change while it runs. The register file starts the
unit on every write of ``TIMER``, and lane activity waits for ``o_busy`` through the block's init
busy, so both hold in place. An assertion checks the first.

The firings in closed form
--------------------------

One firing first raises ``rt`` by a step ``a`` (0 in fast recovery, ``RATE_AI`` in additive
increase, ``RATE_HAI`` in hyper increase), capped at ``RMAX``, and then sets
``rc = floor((rc + rt) / 2)``. The floors nest, because ``floor((floor(x/2) + b) / 2)`` is
``floor((x + 2b) / 4)`` for any integer ``b``. So after ``k`` firings, with ``rt_i`` the target rate
after firing ``i``,

    ``rc_k = floor((rc_0 + sum(rt_i * 2^(i-1))) / 2^k)``.

It is easier to follow the gap ``g = rt - rc``. Written with the increments ``D_i = rt_i - rt_(i-1)``
the same identity reads

    ``g_k = ceil((g_0 + sum(D_i * 2^(i-1))) / 2^k)``.

With a constant step ``a`` and no cap this gives ``g_k = a + ceil((g_0 - a) / 2^k)``. The excess over
``a`` halves each firing and is rounded up. In fast recovery (``a = 0``) a gap of 1 therefore never
closes. From ``rc = 1000``, ``rt = 1011`` the gaps run 11, 6, 3, 2, 1, 1, ... and ``rc`` stalls at
``rt - 1``. Only a gap of 0 is kept at 0. With ``a > 0`` the gap settles at ``a`` or ``a + 1``.

Segments and the cap
~~~~~~~~~~~~~~~~~~~~

``b_stage`` does not change during a catch-up, so the phase can change at most once, when
``t_stage`` passes ``F``. The ``k`` firings form a first segment of ``n1`` firings with step ``a1``
and a second one of ``n2`` firings with step ``a2``. Here ``n1 = min(k, F - t_stage)`` (0 once
``t_stage`` is above ``F``, all of ``k`` when ``F`` is 1,023), and the steps follow from whether
``b_stage`` is above ``F``.

.. list-table:: Segment steps
   :header-rows: 1
   :widths: 30 35 35

   * - ``b_stage > F``
     - First segment ``a1``
     - Second segment ``a2``
   * - no
     - 0 (fast recovery)
     - ``RATE_AI``
   * - yes
     - ``RATE_AI``
     - ``RATE_HAI``

Both steps are taken as 0 when ``rt`` already equals ``RMAX``. Without the cap, rt after firing
``i`` is ``L(i) = rt_0 + a1 * min(i, n1) + a2 * max(0, i - n1)``, and the gap sum unrolls into two
nested ceilings:

    ``g_k = a2 + ceil((a1 - a2 + ceil((g_0 - a1) / 2^n1)) / 2^n2)``.

The cap adds a firing with a short step ``delta = RMAX - rt`` just before ``rt`` reaches ``RMAX``,
followed by ``z`` firings that add nothing. If the cap falls in the second segment,

    ``g_k = ceil((a2 + delta + ceil(y / 2^(n2 - 1 - z))) / 2^(z+1))``,
    ``y = a1 - a2 + ceil((g_0 - a1) / 2^n1)``,

and if it falls in the first,

    ``g_k = ceil((a1 + delta + ceil((g_0 - a1) / 2^(n1 - 1 - z1))) / 2^(z1 + 1 + n2))``.

The numerator of the outer ceiling is ``RMAX`` minus the rc just before the cap, so it lies between
1 and 2^20. Once ``z`` reaches 19 the outer ceiling is therefore 1 whatever the numerator is, and the
result is ``rc = RMAX - 1``. We only need to locate the cap exactly when it lies within the last 19
firings.

With ``D = L(end of segment) - RMAX``, the cap lies ``z = floor(D / a)`` firings before the end of
the segment and ``delta = (z + 1) * a - D``. Because only ``z < 19`` matters, we find
``min(19, z)`` in two steps. Four coarse lanes test ``D >= 4m * a`` for ``m = 1 .. 4``, and the
last lane set gives ``q`` and the residual ``D - 4q * a``. Three fine lanes then test the residual
against ``a``, ``2a`` and ``3a`` and give ``r``, so ``z = 4q + r``, and ``z = 19`` means
saturation. Both lane groups read as thermometer codes. The multiple ``3a`` is formed a stage
early, and ``12a`` is the same register shifted by two. Seven lanes replace the 19 a single bank
would need, at the cost of one more carry chain in series.

Stage 4 ends at the sign bits of the fine lanes, because two carry chains already fill it. The
shift before the cap (``n2 - 1 - z``) is registered for each of the four values of ``r``, and
stage 5 picks one. Stage 5 also needs ``(z + 2) * a - D - 1``, which is ``(r + 2) * a`` less the
residual less one, so a four-way select of ``2a``, ``3a``, ``4a`` and ``5a`` takes the place of a
multiply. For example, with ``a = 1000`` and ``D = 6500`` the coarse lanes give ``q = 1`` and a
residual of 2500, the fine lanes give ``r = 2``, and stage 5 forms ``4000 - 2500 - 1 = 1499``,
which is ``(6 + 2) * 1000 - 6500 - 1``.

Example
~~~~~~~

Take ``F = 2``, ``RATE_AI = 100``, ``RATE_HAI = 1000``, ``RMAX = 5000`` and a QP with
``rc = 1000``, ``rt = 3000``, ``t_stage = 0`` and ``b_stage = 5``, caught up over six firings.

.. list-table:: Six firings one at a time
   :header-rows: 1
   :widths: 15 15 20 15 15 20

   * - Firing
     - ``t_stage``
     - Phase
     - ``rt``
     - ``rc``
     - Gap
   * - 0
     - 0
     -
     - 3000
     - 1000
     - 2000
   * - 1
     - 1
     - additive
     - 3100
     - 2050
     - 1050
   * - 2
     - 2
     - additive
     - 3200
     - 2625
     - 575
   * - 3
     - 3
     - hyper
     - 4200
     - 3412
     - 788
   * - 4
     - 4
     - hyper
     - 5000
     - 4206
     - 794
   * - 5
     - 5
     - hyper
     - 5000
     - 4603
     - 397
   * - 6
     - 6
     - hyper
     - 5000
     - 4801
     - 199

In closed form, ``n1 = 2`` and ``n2 = 4``. ``L(6) = 3000 + 200 + 4000 = 7200``, so ``D = 2200`` and
``z = floor(2200 / 1000) = 2``. The cap is firing 4, with ``delta = 3 * 1000 - 2200 = 800``. Next,
``y = -900 + ceil(1900 / 4) = -425``, and ``ceil(-425 / 2) = -212`` is the gap after firing 3 less
``a2``. The outer numerator is ``1000 + 800 - 212 = 1588``, and ``ceil(1588 / 2^3) = 199`` gives
``rc = 4801``.

Catch-up pipeline
~~~~~~~~~~~~~~~~~

No stage has more than one multiply or one add on its longest path, and no multiply is wider than
16 by 17 bits. Products with a 20-bit rate and the 16-bit ``k`` are split into a 16-bit and a 4-bit
part for that reason.

.. list-table:: ``gv_catchup`` stages
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - ``age``, ``rt - rc``, ``rt - RMAX``, ``F - t_stage`` and the segment selects. This is the
       only logic on the inputs.
   * - 2
     - ``k = (age * m) >> (16 + l)``. ``D1 = L(n1) - RMAX`` and ``n1 * a2``. A nonzero ``a1``
       needs ``b_stage > F``, so ``F < 15`` and ``n1 * a1`` is a 4 by 20 product.
   * - 3
     - Segment split (``k <= n1``), which segment holds the cap if it lies in the first,
       ``t_stage = min(1023, t_stage + k)``, ``k * TIMER``, ``D1 - n1 * a2 + k * a2`` with
       ``k * a2`` in two parts, the step of the capped segment and three times it, and the inner
       ceiling ``y``.
   * - 4
     - Coarse and fine lanes, the residual, five times the step, and the first shift amount for
       every ``r``. ``t_ref + k * TIMER``.
   * - 5
     - ``z``, and ``(r + 2) * a - (D - 4q * a) - 1 + ceil(y / 2^w)``.
   * - 6
     - ``rc = rt - ceil(sum / 2^v)``, or ``RMAX - 1`` when saturated.

The lanes only use the low 26 bits of ``D``, which is exact while ``0 <= D < 2^25``. A larger ``D``
means the cap is at least 19 firings old, and the result is saturated.

Current alpha
-------------

Alpha is stored as ``alpha_cut`` and the current value is ``decay^t_stage(alpha_cut)`` with
``decay(a) = a - ceil(a / 2^J)``. The decay maps every value to a smaller one and 0 to itself, so
the 1,024 values form a tree rooted at 0 in which ``decay^t(a)`` is the ancestor ``t`` levels up.
``decay`` is also monotone, so the values that nothing decays to (the leaves) are exactly those above
``decay(1023)``. For ``J = 1`` they are 512 to 1023, and for ``J = 10`` only 1023.

We split the tree into long paths. Taking the leaves from 1023 downwards, each leaf starts a path
that climbs until it meets a node already on a path, so every path runs from its top down to the
deepest leaf below it. Each path of ``L`` nodes gets a ladder of ``2L - 2`` entries, the path itself
read upwards and continued past its top. A node ``j`` steps above the bottom of its path can read
any ancestor up to ``j - 1`` further steps off its own ladder.

A query ``decay^t(a)`` then takes three reads.

#. The node table gives the leaf ``x`` at the bottom of ``a``'s path and the height ``h`` of ``a``
   above it. This read needs only ``alpha_cut``, so it happens before ``t`` is known.
#. With ``d = t + h`` and ``i = floor(log2 d)``, the jump table gives the ladder position of the
   ``2^i``-th ancestor of ``x``. That ancestor has ``x`` at least ``2^i`` below it, so its ladder
   reaches ``d - 2^i`` further up.
#. The ladder entry at that position plus ``d - 2^i`` is the answer.

A jump past the root points at the root, whose ladder continues with zeros. When ``i`` exceeds the
deepest level in the tree the answer is 0 without any read, and ``t = 0`` returns ``alpha_cut``.

.. list-table:: Alpha tables
   :header-rows: 1
   :widths: 18 14 12 56

   * - Table
     - Entries
     - Bits
     - Contents
   * - node
     - 1,024
     - 32
     - path bottom ``x`` and height ``h`` for the query, and ladder position plus an in-use flag for
       the build (``gv_ram_1r1w``)
   * - jump
     - 2,048
     - 11
     - ladder position of the ``2^i``-th ancestor of each leaf, row ``(i << (10 - J)) | (1023 - x)``
       (``gv_ram_1rw``)
   * - ladder
     - 2,048
     - 10
     - alpha values, ``2L - 2`` per path (``gv_ram_1rw``)

In total the tables hold 75,776 bits. Leaf count times jump levels stays at or below 2,048 for every
gain (``J = 1`` has 512 leaves and depth 10, so it uses 4 levels of 512 rows). Jump pointers for
every node would need 10 levels of 1,024 entries.

The build clears the node table (1,024 cycles) and then walks up from each leaf one step per cycle.
A step reads the node table to see whether the node is already on a path, writes the path entries,
writes the ladder two steps behind (by then the path length is known), and writes a jump entry
whenever the step count is a power of two. After reset and after every ``i_rebuild``,
``o_busy`` is high until the build ends. The build takes between 3,073 cycles (``J = 10``) and 6,209
cycles (``J = 1``). A rebuild pulse during a build starts it again with the new gain. Jump and ladder
writes are registered before they reach their tables, so no path runs from one macro into another.

The query is pipelined to match the catch-up. The node read is issued with the op, ``t`` arrives two
cycles later from ``gv_catchup`` (``o_stage_early``, the new ``t_stage`` formed as soon as ``k`` is
known), and the alpha is registered in the same cycle as the caught-up rates.

The cut
-------

``gv_rp_cut`` adds two stages after the catch-up. The first multiplies ``rc * alpha`` (20 by 10 bits)
and computes ``alpha_cut_update(alpha, J)`` and ``rc - RMIN``. The second subtracts
``(rc * alpha) >> 11`` and clamps at ``RMIN`` by comparing the drop with ``rc - RMIN``, and its
result leaves the unit without a register, so the unit's latency is seven cycles. For a
``CUT`` it then sets ``rt`` to the caught-up ``rc``, clears ``t_stage``, ``b_stage`` and
``byte_count``, and sets ``t_ref`` to the stamp. A ``CATCHUP`` op returns the caught-up context.
Both report the current alpha on ``o_alpha``. In the example above, ``alpha_cut = 800`` with
``J = 4`` has decayed to 541 after six firings, and the cut gives ``rt = 4801``,
``rc = 4801 - 1268 = 3533`` and ``alpha_cut = 571``.

From the receive handshake to the written-back rate a cut takes at most 14 cycles on an idle line
and 20 on a busy one. The cut path section of :doc:`cache` breaks these figures down.

Assertions
----------

.. list-table:: Concurrent assertions
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Property
   * - ``gv_catchup``
     - ``o_valid`` follows ``i_valid`` by exactly six cycles. If ``RMIN <= rc <= rt <= RMAX`` held on
       entry it holds on exit, and ``rc``, ``rt`` and ``t_stage`` never decrease. The coarse and
       fine lanes are thermometer codes, and a capped segment has a nonzero step. Ops need a
       loaded reciprocal.
   * - ``gv_rp_cut``
     - Seven-cycle latency, the rate order after a cut, no op while ``o_busy``, and both copies of
       the new ``t_stage`` agree.
   * - ``gv_alpha_decay``
     - Every node joins exactly one path, ladder and jump writes stay inside their tables, the
       ladders fill exactly ``2 * (decay(1023) + 1)`` entries, and no query arrives while busy.
   * - ``gv_timer_recip``
     - ``TIMER`` is nonzero at a load and stable during a division, the remainder stays below
       ``TIMER``, and every result has bit 16 set and a shift of at most 16.

Verification
------------

The unit testbench in ``dv/unit/rp`` runs cocotb on Verilator. Its reference model
(``rp_model.py``) applies firings one at a time exactly as the arithmetic rules state them. The only
shortcut it takes is for a firing that leaves ``rc`` and ``rt`` unchanged: the same firing repeats
until the phase can change, so the model skips to that point. Expected values never come from the
closed form above. ``make regress`` in that folder runs everything below.

.. list-table:: Tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``recip_check``
     - C program, every ``TIMER`` from 1 to 65,535 with every age from 0 to 65,535 (about 4.3e9
       pairs) against integer division
   * - ``alpha_exhaustive``
     - SystemVerilog bench on ``gv_alpha_decay``, every gain, alpha and ``t_stage`` (11,534,336
       queries) against repeated ``alpha_decay_step``
   * - ``test_timer_recip``
     - Powers of two and neighbours plus 3,000 random ``TIMER`` values, the start after reset, a
       restart while busy, and every ``TIMER`` from 1 to 65,535 in turn
   * - ``test_catchup``
     - Lane T instance, 40 random configurations and about 5,400 ops, then long gaps in every phase
   * - ``test_rp_cut``
     - ``k = 0`` and 1 with the tick wrap, a context carried through all three phases with byte
       firings between catch-ups, the cap placed at random within the last 25 firings of either
       segment,
       large steps that reach ``RMAX`` 15 to 22 firings before the end with a wide gap,
       ``t_stage`` saturation, ``TIMER`` 1 and 65,535, ``k`` up to 65,535, alpha decaying to 0, the
       ``RMIN`` clamp, gap fixed points, 2,500 alpha queries for every gain, rebuilds during a
       build, reset with ops in flight, and 30 random configurations

Each directed test also checks that the model saw the cases it targets (phases and their
crossings, cap position, saturation, clamp and wrap), so a change to the stimulus cannot quietly
drop them.

Limitations
-----------

The catch-up takes about 12,500 cells in ASAP7 synthesis, and lane F's ``gv_rp_cut`` about 17,400
plus the table macros. Most of it is the multipliers and the pipeline registers. The tables map to
16 one-port macros (512 x 8) and 8 register-file tiles. Synthesized alone, the catch-up meets the
clock at the slow corner with about 38 ps to spare once high-fanout nets are buffered before
placement. The longest paths are the cap search of stage 4 (two carry chains in series), the sum of
stage 5, and the uncapped ``rt`` of stage 4 (``RMAX + D``).
