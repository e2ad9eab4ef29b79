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
   * - ``gv_cut_link``
     - 1
     - Inside ``gv_rp_cut``. The cut product, and the pre-cut ``rc`` and alpha of a chained cut one
       to seven cycles behind the cut it follows.
   * - ``gv_alpha_decay``
     - 6
     - Tables that give ``decay^t(alpha)`` for the current gain ``J`` in two dependent reads.
   * - ``gv_timer_recip``
     - 18 cycles per result
     - Reciprocal of ``TIMER`` for the firing count, recomputed when ``TIMER`` is written.
   * - ``gv_byte_step``
     - 3
     - The byte count of a completion and its byte firing, after lane T's catch-up.

Both plug-ins take one op per cycle and never stall. ``i_tag`` comes back unchanged on ``o_tag``
with the result. The stage constants live in ``gv_pkg``, and each module checks them at elaboration.

Counting the firings
--------------------

A catch-up to stamp ``now`` applies ``k = floor(age / TIMER)`` firings, where
``age = (now - t_ref) mod 2^16``, and advances ``t_ref`` by ``k * TIMER``. We avoid a divider by
multiplying with a reciprocal that ``gv_timer_recip`` computes when ``TIMER`` changes. The unit
keeps showing the last finished pair of ``TIMER`` and reciprocal while it divides, and the top
passes that pair to the lanes, so a catch-up never sees a ``TIMER`` without its own reciprocal. A
legal ``TIMER`` write with ``CTRL.ENABLE`` set (no QP valid) can still meet a catch-up in flight at
the one edge where the pair changes. That result belongs to an invalid QP and is dropped, so the
exactness assertions of ``gv_catchup`` skip events that saw a change. With
``l = ceil(log2 TIMER)`` and ``m = ceil(2^(16+l) / TIMER)``, the quotient is

    ``k = (age * m) >> (16 + l)``

and it is exact for every ``age`` below 2^16 and every ``TIMER`` from 1 to 65,535. The reason is
that ``m * TIMER`` exceeds ``2^(16+l)`` by less than ``TIMER``, which is at most ``2^l``, so the
error term stays below ``1 / TIMER`` for any 16-bit age (the round-up method of Granlund and
Montgomery, "Division by Invariant Integers using Multiplication", section 4). No correction step is
needed. ``m`` always has bit 16 set and fits 17 bits, so the product is one 16 by 17 multiply, and
the shift by ``l`` is static.

The catch-up wants the length of the second segment (below) more than ``k`` itself. Because
``thr * 2^(16+l)`` is a whole multiple of the divisor,

    ``n2 = k - thr = (age * m - thr * 2^(16+l)) >> (16 + l)``

and the subtraction joins the multiply as one more row of its carry-save tree. ``n2`` lies between
``-thr`` and 65,535 and is kept as 17 signed bits. ``k`` follows one stage later as ``n2 + thr``.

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
the segment and ``delta = (z + 1) * a - D``. ``D`` comes from one multiply and add,
``D = D1 + n2 * a``, where ``D1 = L(n1) - RMAX = rt - RMAX + thr * a1`` is a 4 by 20 product
because a nonzero ``a1`` needs ``F < 15``.

.. list-table:: Step of the rate multiply
   :header-rows: 1
   :widths: 50 15 35

   * - Case
     - ``a``
     - ``D``
   * - One segment (``n2 <= 0`` or ``F`` = 1,023)
     - ``a1``
     - ``rt - RMAX + (thr + n2) * a1 = L(k) - RMAX``
   * - Two segments, cap in the first (``D1 >= 0``)
     - 0
     - ``D1``
   * - Two segments otherwise
     - ``a2``
     - ``L(n1) + n2 * a2 - RMAX``

``n2`` enters the multiply signed, and with ``n2 = 0`` the step does not matter, so the select
only looks at the sign of ``n2``. The search below divides by ``a1`` in the first two cases and by
``a2`` in the last.

Because only ``z < 19`` matters, we find
``min(19, z)`` in two steps. Four coarse lanes test ``D >= 4m * a`` for ``m = 1 .. 4``, and the
last lane set gives ``q`` and the residual ``D - 4q * a``. Three fine lanes then test the residual
against ``a``, ``2a`` and ``3a`` and give ``r``, so ``z = 4q + r``, and ``z = 19`` means
saturation. Both lane groups read as thermometer codes. The multiple ``3a`` is formed a stage
early, and ``12a`` is the same register shifted by two. Seven lanes replace the 19 a single bank
would need, at the cost of one more carry chain in series.

The lanes are only as wide as the ranges allow. ``a`` is a 20-bit rate, so ``19a`` is below
``19 * 2^20 < 2^25``, and a ``D`` of ``2^25`` or more saturates at once. The coarse lanes therefore
work on the low 25 bits of ``D``. Below the last lane the residual is less than ``4a < 2^22``, so
it is kept to 22 bits. Past the last lane it can be wider, but then it is past ``3a`` as well, so
any of its bits above 21 sets all three fine lanes.

Every ceiling of the inner term is taken as a floor. For an integer ``y``,
``ceil(y / 2^w) = floor((y - 1) / 2^w) + 1``, so we carry ``y - 1`` in place of ``y`` and
shift it arithmetically, with no sticky bits. Stage 2 forms ``g_0 - a1 - 1`` as ``g_0 + ~a1``, and
stage 3 adds ``a1 - a2`` to the shifted term for two segments, which again gives the new inner
term less one. The ``+ 1`` is left for stage 5.

Stage 4 ends at the compare bits of the fine lanes, because two carry chains already fill it. The
shift before the cap (``n2 - 1 - z``) depends on ``r``, but once ``q`` is known the four amounts
differ by at most three. So stage 4 already shifts the inner term by the amount for ``r = 3``, next
to the fine lanes, and stage 5 applies the remaining zero to three halvings. Two nested floors of
halvings are one floor of their product, so the split changes nothing. Stage 5 also needs
``(z + 2) * a - D - 1``, which is ``(r + 2) * a`` less the residual less one, and the ``- 1`` cancels
the ``+ 1`` of the inner ceiling. ``(r + 2) * a`` is ``2a`` or ``4a`` plus ``a`` for odd ``r``, which
enter the stage's sum as two more rows. For example, with ``a = 1000`` and ``D = 6500`` the coarse
lanes give ``q = 1`` and a residual of 2500, the fine lanes give ``r = 2``, and stage 5 forms
``4000 - 2500 = 1500``, which is ``(6 + 2) * 1000 - 6500 - 1 = 1499`` plus the ``+ 1`` of the
inner ceiling, and adds the shifted inner term to it.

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
16 by 20 bits, with its addend taken into the multiply's own tree. ``RATE_AI``, ``RATE_HAI``, ``TIMER`` and the reciprocal are static, so the unit keeps
its own copy of them, one cycle behind ``i_cfg``, and an op carries only two phase bits.

.. list-table:: ``gv_catchup`` stages
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - ``age``, ``rt - rc``, ``rt - RMAX``, ``F - t_stage`` and the phase. The compares with
       ``RMAX`` and ``F`` are the signs of these subtractions, and the two with ``rt`` use prefix
       adders (``gv_arith_pkg``). This is the only logic on the inputs.
   * - 2
     - ``n2`` from the reciprocal multiply with ``thr * 2^(16+l)`` as an addend,
       ``D1 = rt - RMAX + thr * a1``, and the gap less ``a1`` less one.
   * - 3
     - Segment split (``n2 <= 0``) and whether the cap is in the first segment,
       ``D = D1 + n2 * a`` from the rate multiply, the far flag, ``k = n2 + thr``, ``t_stage = min(1023, max(t_stage, F) + n2)``,
       three times the step, and the inner term ``y`` for two segments.
   * - 4
     - Coarse and fine lanes, the residual, the inner term shifted by all but the last three
       halvings, and what is left of the shift for every ``r``.
       ``t_ref + k * TIMER`` (the stamp itself on ``i_restart``), and ``rt`` at the end.
   * - 5
     - ``z``, the last halvings of the inner term, and
       ``(r + 2) * a - (D - 4q * a) + floor((y - 1) / 2^w)``.
   * - 6
     - ``rc = rt - ceil(sum / 2^v)``, or ``RMAX - 1`` when saturated.

``o_stage_early`` is the new ``t_stage`` of stage 3, formed from stage 2's registers. With
``i_restart`` set, stage 4 takes the stamp itself as the new ``t_ref``. The cut sets this for a
``CUT``, which restarts the stage counts at its stamp, so the stamp does not have to ride beside
the catch-up. Lane T ties it low.

.. list-table:: Datapath widths
   :header-rows: 1
   :widths: 28 12 60

   * - Value
     - Bits
     - Range
   * - ``n2``
     - 17, signed
     - ``-thr`` to 65,535
   * - ``D1``
     - 25, signed
     - above ``-2^20``, below ``15 * 2^20``
   * - ``D``
     - 27, signed
     - above ``-2^20``, below ``2^26`` unless the far flag is set
   * - ``g - a1 - 1``, inner term ``y - 1``
     - 21 and 22, signed
     - from ``-2^20`` and ``-2^21``, below ``2^20`` and ``2^21``
   * - lanes, residual
     - 26 and 22
     - ``D`` below ``2^25``, residual below ``4a`` (or wider past the last lane)
   * - stage 5 sum
     - 23, signed
     - above ``-2^21``, below ``2^22``

The stage 5 sum may wrap on the way, because ``5a`` alone can pass ``2^22``, but its final value is
in range. Shifts of the inner term stop at 21 and the outer shift at 22, where a further halving no
longer changes a value of that width.

Only the bits that can matter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both large multiplies use radix-4 rows with their addend in the same carry-save tree, so 16
multiplier bits give eight or nine rows where an array multiply has sixteen, and the tree is
shallower. In the reciprocal multiply the multiplicand ``m`` is static, so its triple is formed in
the background and each pair of bits of ``age`` picks 0, ``m``, ``2m`` or ``3m``. The eight rows are
19 bits wide and need no sign. The rate multiply has a signed multiplier and a step that changes
with every op, so it is a Booth multiply. Each pair of multiplier bits picks 0, ``a``, ``2a``,
``-a`` or ``-2a``. A negative row is the inverted multiple plus one, and one constant replaces the
sign extension of all rows. Triples of the two steps, kept in the background, would save the
Booth logic, but their selects cost more than they save. We leave the sum of the rows to
synthesis, which builds its own adder tree. With the rows reduced one after another in carry-save
form and a prefix add at the end, ``s3_dist_r`` had -11.5 ps of slack instead of +142.4 ps (``make
synth SYNTH_TOP=gv_catchup`` flat, ``TAG_W`` 13, ``CARRY_ALPHA`` 0), because that chain has one
full adder level per row.

The rate multiply is kept to 27 bits. ``n * a`` only matters while it is below ``2^20 + 19a``.
Above that ``D`` is at least ``19a``, so the cap is 19 or more firings back and the result
saturates. A product whose leading ones are bits ``i`` of ``n`` and ``j`` of ``a`` is at least
``2^(i+j)``, and ``a < 2^(j+1)``. So once ``2^(i+j) >= 2^20 + 19 * (2^(j+1) - 1)`` the product is
past the bound, and stage 3 raises the far flag from the two leading-one positions alone, through
a table of one threshold per ``j``. Without the flag ``i + j`` is at most 24, the product is below
``2^26`` and the 27-bit result is exact. The flag is only raised with two segments, where
``n = n2``. For example, with ``a = 0x400`` (leading one at bit 10) the product is far once ``n2``
has a bit at 11 or above, since ``2^21`` already passes ``2^20 + 19 * 2047``.

The span ``k * TIMER`` needs even less. A catch-up sets ``t_ref`` to ``now - rem`` with
``rem = age mod TIMER < 2^l``, and ``rem = (age - k * TIMER) mod 2^l``. Only product bits below
``l`` count, and a pair ``(i, j)`` of ``k`` and ``TIMER`` lands there only if ``i + j < l``.
``k < 2^(17-l)`` gives ``i <= 16 - l``, so every such pair has ``2i + j <= 15``. These are 72
pairs, and the mask by ``2^l - 1`` removes what the others add above bit ``l - 1``. Take
``TIMER = 10`` (``l = 4``), ``age = 67``, so ``k = 6``. The pairs with ``2i + j <= 15`` give
``6 * 10 = 60``, ``67 - 60 = 7``, ``7 mod 16 = 7``, and ``t_ref`` becomes ``now - 7``.

The assertions ``a_product_exact`` and ``a_span_exact`` compare the rate product and the new
``t_ref`` with full-width arithmetic on every op in simulation.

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
#. The ladder entry at that position plus ``d - 2^i`` is the answer. ``d - 2^i`` is ``d`` with its
   leading one cleared.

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
known), and the alpha is registered in the same cycle as the caught-up rates. Beside it are
``ROW_COPIES`` more copies of the alpha (``o_alpha_rows``, four in ``gv_rp_cut``) for the Booth rows
of the cut, and the ``alpha_cut`` that the query was issued with. The query pipeline carries that
value anyway for ``t = 0``, so the cut's catch-up does not carry it as well. Its
``CARRY_ALPHA`` parameter is 0 there, and its ``o_rp.alpha_cut`` is then zero.

The cut
-------

``gv_rp_cut`` adds two stages after the catch-up, a multiply stage and a cut stage. The result of
the cut stage leaves the unit without a register, so the unit's latency is seven cycles. With ``P``
the caught-up ``rc`` and ``a`` the current alpha, the cut is
``C = max(RMIN, P - floor(P a / 2048))``. Since ``P - floor(P a / 2048)`` equals
``ceil(P (2048 - a) / 2048)``, the multiply stage sums

    ``Q = 2048 P + 2047 - P a``

in ``gv_cut_link`` and takes ``C' = Q >> 11``. The rows are the radix-4 Booth digits of ``a`` with
their sign turned, so each row is 0, ``P`` or ``2P`` of either sign and no multiple of alpha needs an
add. The top digit of a 10-bit ``a`` is 0 or 1 and merges with ``2048 P`` into one row of ``P`` or
``2P``, which leaves six rows and three carry-save levels. A negative row is inverted and its
missing one sits in the low bits of the next row, and the sign extensions fold into constant bits
above the rows. The cut is clamped when ``Q < 2048 RMIN``, which is the sign of a second add on the
same carry-save words. The multiply stage also forms ``alpha_cut_update(alpha, J)``, so the cut
stage is left with the select ``max(RMIN, C')``.

For a ``CUT`` the result has ``rt`` set to the caught-up ``rc`` and ``t_stage``, ``b_stage`` and
``byte_count`` cleared. Its ``t_ref`` is already the stamp, from the catch-up's ``i_restart``. A
``CATCHUP`` op returns the caught-up context with the stored ``alpha_cut``. Both report the current
alpha on ``o_alpha``. In the example above, ``alpha_cut = 800`` with ``J = 4`` has decayed to 541
after six firings. The cut sums ``Q = 2048 * 4801 + 2047 - 4801 * 541 = 7,237,154`` and gives
``rt = 4801``, ``rc = Q >> 11 = 3533`` (a drop of 1268) and ``alpha_cut = 571``.

From the receive handshake to the written-back rate a cut takes at most 14 cycles on an idle line
and 20 on a busy one. The cut path section of :doc:`cache` breaks these figures down.

Chained cuts
~~~~~~~~~~~~

A cut may chain on the previous cut of its QP (its predecessor) when it issues ``d`` cycles after it
with ``k`` timer firings between their stamps, ``k <= 8`` and ``dmin(k) <= d <= 7``. ``dmin(k)`` is
1 for ``k <= 1`` and ``floor((k + 3) / 2)`` above (``chain_distance_min`` in ``gv_pkg``), because
the link applies two alpha decay steps per cycle. A chained cut does not use its RP word. Its
multiply takes ``rc`` and alpha from an operand register, which ``gv_cut_link`` loads from the
predecessor's values in the cycle before the follower's multiply stage, and its catch-up only
supplies ``t_ref``, which the cut restarts at the stamp anyway. So ``i_rp`` of a chained cut may hold
anything.

The link needs ``k`` while the predecessor is in the multiply stage, six cycles after it entered
the unit. A follower one to five cycles behind marks the op that entered ``d`` cycles before it, and
the mark travels there through a short shift register. A follower six cycles behind enters in that
very cycle and marks it directly. A follower seven cycles behind enters a cycle too late, so the
cut path marks the predecessor for it with ``i_late_mark``, from the flops of the one queue entry
that can be seven cycles behind that cut, whether or not the entry then issues. The link forms the
operand in every case, and when no follower comes nothing uses it.

.. list-table:: Chain inputs of ``gv_rp_cut``
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Bits
     - Meaning
   * - ``i_chain``
     - 1
     - With ``i_valid``, the op is a chained ``CUT``.
   * - ``i_chain_distance``
     - 3
     - ``d``, 1 to 7, with ``i_chain``.
   * - ``i_chain_firings``
     - 4
     - ``k``, 0 to 8, with ``i_chain``.
   * - ``i_late_mark``
     - 1
     - Asserted six cycles after a cut's ``i_valid``, while that cut is in the multiply stage, when
       a follower seven cycles behind it may come. Only for a cut that no follower one to five
       cycles behind has marked. Low when unused, which is also its default.
   * - ``i_late_firings``
     - 4
     - ``k`` of that follower, with ``i_late_mark``. A follower six cycles behind that issues in the
       same cycle, and the follower seven cycles behind, must carry the same ``k``.

The link works on the nested floors of the catch-up. Firing ``i`` of the follower sets
``t_stage = i`` and, since ``b_stage = 0``, raises ``rt`` to
``rt_i = min(RMAX, P + RATE_AI * max(0, i - STAGE_F))``, so

    ``rc_f = floor((C + S) / 2^k)``, with ``S = sum of rt_i * 2^(i-1)``.

For ``d >= 2`` the link forms ``X = P * 2^k + sum of (rt_i - P) * 2^(i-1)`` beside the multiply and
keeps it as two carry-save words. Each ``rt_i - P`` is ``RMAX - P`` or the static step, whichever is
smaller, and the steps, ``RMAX`` less each step, ``RMIN``, ``RMAX`` and the gain are kept in registers
a few cycles behind ``i_cfg``. The cut stage takes ``(X - P + C) >> k`` with one carry-propagate add,
on a prefix adder because a ripple carry over the 28 bits of ``X`` would not fit.

A follower one cycle behind multiplies in its predecessor's cut stage, so its operand comes from the
same rows in the multiply stage. It is ``C`` for ``k = 0``. For ``k = 1`` it is
``floor((Q + 2048 T) / 4096)`` with ``T = rt_1``, one more row and a third add, or
``floor((RMIN + T) / 2)`` when the cut is clamped. A run of such followers closes a loop of one
cycle through the operand register, the rows, their reduction, one add and two selects. The rows
are therefore formed twice, from the caught-up operands and from the operand register, whose alpha
is kept as Booth digits, and the select between the two comes after the reduction. Synthesis folds
the Booth recoding into the partial product bits, so every alpha bit drives about 40 of them. Both
sources of alpha come in four copies from flops of their own (``o_alpha_rows`` of
``gv_alpha_decay`` and the digit registers of the link), each serving a quarter of the columns.

The alpha of a follower is ``decay^k(upd(alpha))``. ``upd(alpha)`` and the first decay step are
formed in the multiply stage, the second in the cut stage and two more in each of the next three
cycles, so all eight are done three cycles after the cut stage. The last two link stages only hold
the operand for followers six and seven cycles behind. :doc:`cache` gives the schedule of a link
and a worked example.

A CNP whose predecessor is a cut may also issue eight cycles behind it, in the predecessor's write
cycle, with any ``k``. For ``gv_rp_cut`` it is an ordinary ``CUT``. The cut path passes the
predecessor's result as its RP word, and the catch-up applies the ``k`` firings in full.

The byte step
-------------

``gv_byte_step`` applies a completion's bytes in lane T after its catch-up, three stages with one add
each. The first adds the bytes to ``byte_count`` (a sweeper visit adds none) and picks the phase of
a byte firing from ``t_stage`` and the incremented ``b_stage``. The second fires when the sum
reaches ``BYTE_THRESH``, raises ``rt`` by the phase's step capped at ``RMAX``, and leaves
``min(sum - BYTE_THRESH, BYTE_THRESH - 1)``. The third moves ``rc`` halfway to ``rt``. ``alpha_cut``,
``t_stage`` and ``t_ref`` ride apart from the fields a step changes.

Assertions
----------

.. list-table:: Concurrent assertions
   :header-rows: 1
   :widths: 18 24 58

   * - Module
     - Assertion
     - Property
   * - ``gv_catchup``
     - ``a_valid_latency``
     - ``o_valid`` follows ``i_valid`` by exactly six cycles.
   * -
     - ``a_recip_loaded``
     - Ops need a loaded reciprocal.
   * -
     - ``a_count_range``
     - ``k = n2 + thr`` is never negative.
   * -
     - ``a_rate_order``
     - If ``RMIN <= rc <= rt <= RMAX`` held on entry, it holds on exit.
   * -
     - ``a_monotone``
     - For such a context ``rc``, ``rt`` and ``t_stage`` never decrease.
   * -
     - ``a_bank_thermometer``
     - The coarse and fine lanes are thermometer codes.
   * -
     - ``a_product_exact``, ``a_span_exact``
     - The rate product without the far flag, and the new ``t_ref``, equal full-width arithmetic.
   * - ``gv_rp_cut``
     - ``a_valid_latency``
     - Seven-cycle latency.
   * -
     - ``a_no_issue_busy``
     - No op while ``o_busy``.
   * -
     - ``a_stage_copy``
     - Both copies of the new ``t_stage`` agree.
   * -
     - ``a_cut_exact``
     - The cut and the alpha update equal the plain product and ``alpha_cut_update``.
   * -
     - ``a_rate_order``
     - The rate order holds after a cut or catch-up when it held before. For a chained cut the
       operand in ``[RMIN, RMAX]`` stands in for the RP word.
   * -
     - ``a_chain_distance``
     - A chained op is a ``CUT`` with ``d >= dmin(k)`` and ``k <= 8``.
   * -
     - ``a_chain_operand``
     - A chained cut multiplies an operand loaded for it, and no other op does.
   * -
     - ``a_link_source``
     - Every mark, a late one included, falls on a ``CUT`` in the multiply stage.
   * -
     - ``a_late_mark_alone``
     - A late mark comes only for a cut that no follower one to five cycles behind has marked, and
       with the ``k`` of a follower six cycles behind issued in the same cycle.
   * -
     - ``a_late_follower``
     - A follower seven cycles behind comes only after a late mark in the cycle before, with its
       own ``k``.
   * - ``gv_cut_link``
     - ``a_link_exact``
     - Every operand it loads equals ``k`` firings and decay steps applied one at a time to the
       predecessor's result.
   * -
     - ``a_distance_range``, ``a_one_cycle_firings``, ``a_link_firings``
     - The distance is not 0, a follower one cycle behind has ``k <= 1``, and ``k <= 8``.
   * -
     - ``a_decay_done``
     - Every decay step is done by the third link stage.
   * - ``gv_alpha_decay``
     - ``a_path_once``, ``a_ladder_fits``, ``a_ladder_full``, ``a_jump_fits``
     - Every node joins exactly one path, ladder and jump writes stay inside their tables, and the
       ladders fill exactly ``2 * (decay(1023) + 1)`` entries.
   * -
     - ``a_no_query_busy``, ``a_gain_range``
     - No query arrives while busy, and a build starts with ``J <= 10``.
   * - ``gv_timer_recip``
     - ``a_timer_nonzero``, ``a_timer_stable``
     - ``TIMER`` is nonzero at a load and stable during a division.
   * -
     - ``a_rem_below``, ``a_result_form``, ``a_pair_held``
     - The remainder stays below ``TIMER``, every result has bit 16 set and a shift of at most 16,
       and the published pair only changes when a division ends.

Verification
------------

The unit testbench in ``dv/unit/rp`` runs cocotb on Verilator. Its reference model
(``rp_model.py``) applies firings one at a time exactly as the arithmetic rules state them. The only
shortcut it takes is for a firing that leaves ``rc`` and ``rt`` unchanged: the same firing repeats
until the phase can change, so the model skips to that point. Expected values never come from the
closed form above. ``make regress`` in that folder runs everything below.

The bench checks a chained cut against the model applied to the result of the cut it follows, and
drives random bits on ``i_rp`` for every chained cut. It drives the late mark itself, in the
predecessor's multiply stage, and refuses a follower seven cycles behind that has none. On every
other cycle ``i_late_firings`` carries random bits with the mark low.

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
       queries) against repeated ``alpha_decay_step``, with the copies of the result and the
       queried alpha
   * - ``test_timer_recip``
     - Powers of two and neighbours plus 3,000 random ``TIMER`` values, the start after reset, a
       restart while busy, and every ``TIMER`` from 1 to 65,535 in turn
   * - ``test_catchup``
     - Lane T instance, 40 random configurations and about 5,400 ops, a fifth of them with
       ``i_restart``, then long gaps in every phase
   * - ``test_byte_step``
     - 60 random configurations with 9,000 steps, then sums just below, at and above one and two
       thresholds with ``b_stage`` at its limit, against the model's ``byte_step``
   * - ``test_rp_cut``
     - ``k = 0`` and 1 with the tick wrap, a context carried through all three phases with byte
       firings between catch-ups, the cap placed at random within the last 25 firings of either
       segment, large steps that reach ``RMAX`` 15 to 22 firings before the end with a wide gap,
       ``t_stage`` saturation, ``TIMER`` 1 and 65,535, ``k`` up to 65,535, alpha decaying to 0, the
       ``RMIN`` clamp, gap fixed points, 2,500 alpha queries for every gain, rebuilds during a
       build, reset with ops in flight, and 30 random configurations
   * - ``test_chained_cuts``
     - 16 configurations with up to four chains overlapping and other ops between, every firing
       count from 0 to 8 at every distance from ``dmin(k)`` to 7 at least five times, with the cap,
       the clamp and both phases, and late marks whose follower comes six cycles behind or never
   * - ``test_one_cycle_chains``
     - 24 configurations with runs of one-cycle links tens of cuts long (at least one run of 20),
       across zero and one firing with the clamp, the cap and an additive first firing
       (``STAGE_F = 0``), broken up by at least 20 links at each distance from 2 to 7
   * - ``test_distance_seven``
     - 12 configurations with a follower seven cycles behind in most cycles, at least 40 for each
       ``k`` from 0 to 8, including followers of such followers, late marks whose follower comes six
       cycles behind or never, and links at one to six cycles between
   * - ``test_alpha_link_every_value``
     - Every gain, every alpha a cut starts from and every firing count up to 8 (101,376 chained
       cuts), at the smallest distance and at random larger ones up to 7

Each directed test also checks that the model saw the cases it targets (phases and their
crossings, cap position, saturation, clamp and wrap, a capped byte count and a byte firing at
``RMAX``, late marks left unused), so a change to the stimulus cannot quietly drop them. The model
assumes the rate order ``RMIN <= rc <= rt <= RMAX`` on entry, as the block keeps it, and so does the
catch-up. The catch-up of a chained cut runs on whatever RP word comes with it, but nothing of its
result other than ``t_ref`` is used.

Limitations
-----------

Synthesized alone (``make synth SYNTH_TOP=gv_catchup``), the catch-up takes 9,409 cells, 984 of them
flops, and meets the clock at the slow corner with 83 ps to spare once high-fanout nets are buffered
before placement. That is still well above the arithmetic budget's share for two catch-up units.
Most of the logic is the rate multiply, the reciprocal multiply, the cap lanes, the span and the
last stage's shift and add, in that order of size. A third of the flops carry ``alpha_cut``,
``b_stage``, ``byte_count``, the tag and the stamp unchanged. Triples of the two
steps for a radix-4 rate multiply, and Booth digits of the static ``m``, were both tried and came
out larger. The longest paths are the stage 5 sum, the rate multiply of stage 3 and the
reciprocal multiply of stage 2, with its addend and the extraction shift by ``l``.

The catch-up is exact only for contexts that satisfy ``RMIN <= rc <= rt <= RMAX``, which the block
keeps at all times.

Lane F's ``gv_rp_cut`` (``make synth SYNTH_TOP=gv_rp_cut``) takes 23,921 cells plus the table
macros, 2,294 of them flops. Of these, 9,637 are in its catch-up, 2,398 in the alpha tables, 11,458
in the chain link and 428 in the cut stage. It meets the clock with 60 ps to spare, on the rate
multiply of the catch-up's stage 3, and the link's one-cycle loop into the operand register has
81 ps. The loop's margin depends on the fanout of the alpha and digit flops that feed the rows,
which is why they come in four copies. With one copy each, the loop misses the clock by about
50 ps. The tables map to 16 one-port macros (512 x 8) and 8 register-file tiles. Its catch-up still
carries ``b_stage`` and ``byte_count``, which only a ``CATCHUP`` op needs.

The byte step takes 1,714 cells, 317 of them flops, mostly the seven adders and compares of one
byte firing and the three copies of the fields it passes on unchanged.
