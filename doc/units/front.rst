Front end: registers, commands and receive intake
=================================================

The front end is where software and the packet parser meet the block. ``gv_regs`` is the APB4 slave
that holds the configuration, status, interrupts, error capture and counters. ``gv_cmd`` runs one
queue-pair command at a time and hands it to lane F as an ordered event. ``gv_rx_intake`` takes one
receive event per cycle from the parser, stamps it, sorts it into CE marks and CNPs and passes those to
lane F. ``gv_np`` is the 64-entry CNP request queue that lane F fills and the arbiter drains. The
register map itself is in :doc:`../interface`, and this page explains how it is built.

Register file
-------------

The register file takes ``i_paddr``, ``i_pwrite``, ``i_pwdata`` and ``i_pstrb`` into flops in the
setup phase, because the APB inputs arrive late in the cycle and the decode, read multiplexer and
rules do not fit behind them at 600 MHz. The first access cycle then decodes the captured request,
selects the read value and checks the rules, and the second presents the response from flops. Every
transfer therefore has one wait state. Address bits 1:0 are ignored. A write is merged with the
current value of the register under ``i_pstrb`` (an unstrobed byte keeps its value), and the merged
value is what the rules see and what is stored. Two registers act instead of store: for
``IRQ_STATUS`` and ``CMD`` an unstrobed byte counts as zero.

A write that passes is stored one cycle after its check, in the PREADY cycle. Nothing else can
write the register file in between, so each register merges the captured request with its own old
value when it stores it, and the read multiplexer is not on the write path at all. The static lock
cannot rise in that cycle either, because only a command can raise it and a command starts only
after a write of ``CMD``.

Every write is checked against the configuration it would produce, and it is discarded with PSLVERR
if that breaks a rule. We check only the rules that involve the register being written, in
``gv_reg_rules``. The configuration in force always keeps every rule, so a write only has to be
compared with the registers that its own rules name, and each rule becomes a lower and an upper
bound on the written field. For example, a write of ``RATE_INIT`` must lie between ``RATE_MIN`` and
``RATE_MAX``, and a write of ``TIMER`` between the larger of 1 and ``HOLDOFF`` and 2^15. One pair of
24-bit comparators then serves every register. The old value for the unstrobed bytes comes from the
part of the read multiplexer that covers the configuration registers, so the counters and
``CMD_DATA`` stay off the path to PSLVERR. The read multiplexer, the address decode and the class of
each address (unmapped, read-only, static) sit in ``gv_reg_map``, a combinational unit of their own. The reset
configuration breaks the sweep rule (``QP_COUNT * SWEEP_INTERVAL`` is far above the limit at
``TB_SHIFT`` 4), and checking every rule on every write would lock out all writes until software had
fixed it.

.. list-table:: Write checks
   :header-rows: 1
   :widths: 30 70

   * - Written register
     - Rule checked on the resulting configuration
   * - ``TB_SHIFT``
     - ``TB_SHIFT <= 10`` and the sweep rule
   * - ``TIMER``, ``HOLDOFF``
     - ``1 <= TIMER <= 2^15`` and ``HOLDOFF <= TIMER``
   * - ``ALPHA_GAIN``
     - ``ALPHA_GAIN <= 10``
   * - ``RATE_MIN``, ``RATE_INIT``, ``RATE_MAX``
     - ``1 <= RATE_MIN <= RATE_INIT <= RATE_MAX``
   * - ``QP_COUNT``
     - ``1 <= QP_COUNT <= 2^Q`` and the sweep rule
   * - ``SWEEP_INTERVAL``
     - ``SWEEP_INTERVAL >= 96`` and the sweep rule
   * - ``BYTE_THRESH``, ``ALLOW_MIN``, ``QUANTUM[c]``
     - At least 1
   * - ``SLACK``
     - Below 4,096
   * - ``NODE_QUOTA[c]``
     - At most the node count of the build
   * - Static registers (0x040 to 0x068)
     - No QP valid and no command busy
   * - ``CMD``
     - Opcode 1 to 5 and no command busy
   * - Read-only registers, unmapped offsets
     - Always PSLVERR

The sweep rule is ``QP_COUNT * SWEEP_INTERVAL <= 3 * 2^(13 + TB_SHIFT)``. It needs a 19 by 24 bit
product, which does not fit in one cycle, so a write to ``TB_SHIFT``, ``QP_COUNT`` or
``SWEEP_INTERVAL`` that passes its other checks holds ``o_pready`` low for four cycles instead of one.
``gv_reg_sweep_rule`` uses those cycles to take the interval a byte at a time, from the top, through
one 19 by 8 multiplier. The product of a byte is registered and added to the partial sum, shifted
by a byte, in the next cycle, so the three products are formed in the first access cycle and the two
after it, and the last sum is compared in the fourth. Because the limit is below 2^25, a partial sum
of 2^17 or more can only end above it, so the sum keeps 17 bits and a sticky flag. The limit
``3 * 2^t`` (``t = 13 + TB_SHIFT``) has two bits set, so the last compare needs no subtractor. The
sum passes when it has no bit at or above ``t + 2``, and when bits ``t + 1`` and ``t`` are both set
only if every bit below them is clear. The answer comes three cycles after the start and sets PSLVERR
in the PREADY cycle as for any other write. The multiplier reads the candidates straight from the
captured request and the configuration, which both hold while the write waits, so no copy of them is
kept. A shift-and-add form over 19 cycles needs no multiplier, but its 21 wait states move the start
of every test's traffic, so it was left out. For example, lowering ``QP_COUNT`` from the reset value to 256 passes (256 * 96 is below
``3 * 2^17``), and after that ``TB_SHIFT`` 0 passes too, because 256 * 96 equals ``3 * 2^13``
exactly. Writing ``TB_SHIFT`` 0 first would fail.

``CTRL.ENABLE`` has no rule and can be written at any time. The static registers are locked while
``STATUS.QP_VALID_ANY`` is set or a command is busy. Busy here starts with the accepted write of
``CMD``, so a static write right behind it is already refused.

Status, interrupts and errors
-----------------------------

``IRQ_STATUS`` bits are set by events and cleared by writing ones. An event in the same cycle as the
clear wins. ``o_irq`` is a flop that always equals ``|(IRQ_STATUS & IRQ_ENABLE)`` of the same cycle.

.. list-table:: Event sources
   :header-rows: 1
   :widths: 20 40 40

   * - Bit
     - ``IRQ_STATUS`` is set by
     - ``STATUS`` shows
   * - ``FATAL``
     - The first cycle of ``i_fatal`` after reset
     - Sticky until reset
   * - ``CMD_DONE``
     - Every command done pulse
     - Not in ``STATUS`` (see ``CMD_STATUS``)
   * - ``SWEEP_LATE``
     - Every pulse from the sweeper, raised as a visit or a pass runs late
     - Sticky until reset

``ERR_ADDR_LO``, ``ERR_ADDR_HI`` and ``ERR_INFO`` show the miss unit's capture of the first error, which
it holds from the rise of ``i_fatal`` until reset, so a second error never overwrites it. The register
file keeps no copy. The three registers read zero until its own ``STATUS.FATAL`` flop has followed
``i_fatal``, one cycle later, which is when the copy used to be loaded.

The counters sit in ``gv_reg_counters`` and take one ``cnt_ev_t`` strobe vector from each of
``CNT_SRC`` sources (a parameter set by ``gv_top``). Each vector is registered at the input, so a
strobe that arrives late in its cycle only drives a flop. The first field of ``cnt_ev_t`` is the
counter at 0x100, so counter ``k`` takes bit ``21 - k`` of each packed source vector.

The 32-bit values are kept in a 32-word ``gv_ram_1r1w`` (one ASAP7 register-file macro), because 22
counters of 32 bits in flops, each with its own incrementer and a 22-way read multiplexer, cost
about 4,000 cells. Every counter has a small delta register in flops instead, which adds the number
of sources that raised its field in each cycle. One read-modify-write engine runs every cycle: in
the pick cycle it reads a counter's word and takes its delta together with that cycle's events (the
delta starts again from zero), and in the next cycle it adds the two and writes the sum back. It
picks the counters in turn, except in the setup cycle of an APB read of a counter, when it picks
that counter. The sum it writes in the first access cycle is then the read value, and it includes
every strobe registered up to the setup cycle. A counter therefore still shows an event two cycles
after its strobe, as before the change. For example, with ``CE_RX`` at 5 and one CE mark strobed in
cycle 10, a read whose setup cycle is 11 returns 6.

A counter picked in two cycles in a row takes its old value from the previous sum, because the RAM
answers a read with the word from before a write in the same cycle. A word that has not been written
since reset counts as zero, so the RAM needs no clearing pass and is never reset. An APB transfer
takes at least three cycles, so the engine visits every counter at least once in 35 cycles. The delta
registers are sized for the events of that gap, 6 bits for a counter with one source and 7 bits for
the six counters that two or three sources raise in ``gv_top``. An assertion checks that none of them
wraps.

Most sources raise only a few of the 22 fields. ``gv_top`` therefore gives the register file a mask
per source (``CNT_USED``), and a field outside it is neither registered nor added. For example, the
arbiter raises only ``GRANTS`` and ``CNP_SENT``, so 20 of its 22 strobe flops are left out, and a
counter that no source raises has no delta register.

The register file pulses ``o_cfg_j_written`` and ``o_cfg_timer_written`` on every accepted write of
``ALPHA_GAIN`` and ``TIMER``, and both once in the first cycle after reset. The alpha tables and the
timer reciprocal are therefore built for the reset values before software touches anything.
``o_cfg.timer_recip`` is the reciprocal returned by ``gv_timer_recip`` and is not a register. The
top replaces ``o_cfg.timer`` by the ``TIMER`` of that reciprocal before the configuration reaches the
lanes, so the lanes switch to a written ``TIMER`` in the cycle its reciprocal is ready.

Commands
--------

``gv_cmd`` is a small state machine, because commands arrive at APB rate. The register file takes
the QPN and arguments with the accepted write of ``CMD`` and holds the start while ``i_init_busy`` is
high, so a command written during initialisation starts when it ends. ``CMD_STATUS.BUSY`` covers that
wait as well. A write of ``CMD`` is refused while a command is busy, so the register file's copy of
the opcode, QPN and arguments holds until the done pulse, and ``gv_cmd`` reads it rather than
keeping its own.

.. list-table:: Command sequencing
   :header-rows: 1
   :widths: 15 85

   * - State
     - What happens
   * - ``CHECK``
     - One cycle. A fatal error ends the command with ``FATAL``. Scrub goes to ``SCRUB`` if
       ``CTRL.ENABLE`` is 0 and no QP is valid, else it ends with ``STATE``. A QPN at or above
       ``QP_COUNT`` ends any other command with ``RANGE``. Create goes to ``TOMB``, the rest to
       ``ISSUE``.
   * - ``TOMB``
     - Create only. We wait while ``i_tomb_hit`` is set for the QPN. The answer is registered
       through this state, so lane F never sees a valid that depends on the tombstone CAM.
   * - ``ISSUE``
     - The event is presented to lane F. It is stamped from the timebase in the cycle lane F takes
       it, and that stamp is kept for ``CMD_STAMP``.
   * - ``WAIT``
     - We wait for lane F's answer. ``CMD_ERR_STATE`` means "try again" (for example the tombstone
       table is full at a destroy), and it sends us to ``RETRY``. Any other answer ends the command
       with that code. A read keeps the returned context for ``CMD_DATA0`` to ``CMD_DATA4``. The
       context flops are not reset, and the five registers read zero until the first read has
       stored one.
   * - ``RETRY``
     - Eight cycles of back-off, then ``TOMB`` for a create or ``ISSUE`` otherwise. The retried event
       gets a fresh stamp.
   * - ``SCRUB``
     - ``o_scrub_req`` is held until ``i_scrub_done``. ``i_scrub_err`` ends the scrub with
       ``FATAL``, otherwise it ends with ``OK``.

Lane F's ready arrives late in the cycle, so in ``gv_cmd`` it drives a single flop. The state, done
and error flops take the outcome of ``ISSUE`` as if the event had not been taken, and that flop
overrides them in the next cycle. The stamp of every cycle is likewise kept for one cycle and becomes
the command's stamp after a handshake. The registers read the same in every cycle as they would
without the split.

The done pulse and the end of busy come in the same cycle. ``CMD_STATUS.DONE`` also reads the pulse
itself, so a read in that cycle never sees neither busy nor done.

``gv_cmd`` counts the valid QPs: plus one for every create that ends with ``OK``, minus one for every
destroy that ends with ``OK``. The count drives ``STATUS.QP_VALID_ANY`` and the scrub check. It
assumes the backing store was scrubbed after reset. A stale context that software destroys without a
scrub would otherwise take the count below zero, so the count stops at zero instead.

A fatal error ends a command with ``FATAL`` unless lane F has already answered it, and a command
presented to lane F but not yet taken is withdrawn. Lane F stops taking events after a fatal error, and without this a command
would stay busy until reset.

The modify rate check (``CMD_RATE`` within ``RATE_MIN`` to ``RATE_MAX``) is made in lane F, after
the QP's validity, so a modify of an invalid QP answers ``INVAL`` whatever its rate.

Receive intake
--------------

``gv_rx_intake`` accepts an event when ``i_rx_valid`` and ``o_rx_ready`` are both high, and stamps it
with ``i_stamp`` and ``i_seq`` of that cycle. It sorts it as follows.

.. list-table:: Classification, first match wins
   :header-rows: 1
   :widths: 40 30 30

   * - Event
     - Result
     - Counter strobe
   * - QPN at or above ``QP_COUNT``
     - Dropped
     - ``rx_range_drop``
   * - ``i_rx_cnp`` set
     - CNP to lane F
     - ``cnp_rx``
   * - ``i_rx_ecn == 11``
     - CE mark to lane F
     - ``ce_rx``
   * - Anything else
     - Dropped
     - ``rx_other``

Every accepted event raises exactly one strobe, one cycle after acceptance. ``i_rx_tc`` and
``i_rx_len`` are not used.

``o_accept_ce`` is high in the cycle a CE mark for lane F is accepted. The context cache uses it to
let a completion or doorbell of the same QP taken in that cycle enter its lane at once (see
:doc:`cache`).

The events for lane F go through a two-entry buffer. The second entry catches the event accepted in
the cycle lane F stalls. The entries never move: an event is written behind the head, and a head
pointer picks ``o_ev`` and ``o_skid``. Lane F's ready arrives late in the cycle (about 1.6 ns in the
last full run), so it reaches only the two valid flags, the head pointer and ``o_rx_ready``, each
as the last select between the next state for a taken and for a held head. The 124 payload flops see
only the write position, which the ready does not change. ``o_rx_ready`` is a flop loaded with

``!skid_full_next && cfg.enable && i_block_ready``

so it is high exactly when the skid entry is empty, and a drop of ``cfg.enable`` or
``i_block_ready`` reaches the parser one cycle late. The event accepted in that cycle lands in the
buffer like any other. It is older than a command that caused the hold, and lane F takes it before
the command because a command waits until the intake holds no event. While lane F takes an event
every cycle, the skid entry stays empty and ``o_rx_ready`` never drops. A stall of lane F costs the
parser one cycle per stalled cycle, after the skid entry has filled. Two registered signals also close the port
directly, without the flop's cycle of delay: the order hold, whose first cycle must take no event,
and the fatal flag, so that the port is closed from the second cycle after an AXI error cycle as
the specification requires.

CNP request queue
-----------------

``gv_np`` is a ``gv_fifo`` of 64 QPNs. Lane F pushes, and the arbiter pops the head through
``o_req_valid`` and ``i_req_ready``. ``o_full`` is ``o_count == 64``, taken from the registered count
only, and lane F uses it combinationally in the cycle it decides. A pop in the same cycle does not
make room. For example, with 64 requests queued, a CE mark that wants a CNP in the cycle the arbiter
takes the head is still counted as suppressed by a full queue, and the next mark finds 63 entries.

Unit testbenches
----------------

The register file is tested at the top level (``test_regs``), but two of its parts have small
benches of their own, because their corner cases are hard to reach through APB. The intake has one
too, because the order of its two entries on ``o_ev`` and ``o_skid`` is seen only by the context
cache's entry rule, and no top-level test notices a wrong ``o_skid`` (mutant M143 survives
``test_np``).

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Test
     - Checks
   * - ``dv/unit/reg_counters``, reads from the first cycle after reset
     - Every counter reads zero
   * - ``dv/unit/reg_counters``, random strobes on four sources at 5%, 50% and 95%, a read in half
       the cycles that APB allows
     - Every read returns the strobes of every cycle before its setup cycle
   * - ``dv/unit/reg_counters``, every strobe in every cycle for 4,000 cycles, a read every third
       cycle
     - As above, at the longest gap between two visits of the engine
   * - ``dv/unit/reg_counters``, 300 reads of the counter that the engine picked in the cycle
       before
     - As above, through the previous sum
   * - ``dv/unit/reg_sweep_rule``, products at the limit and one either side of it for every
       ``TB_SHIFT``, operands at their ends, and 600 random checks
     - The answer comes exactly three cycles after the start and matches the rule. The operands
       hold until the answer, as the register file holds them, and change right after it
   * - ``dv/unit/rx_intake``, parser events in 70% of cycles with 10% out of range, lane F ready in
       40% and in 95% of cycles, block ready and order hold random
     - ``o_rx_ready``, ``o_accept_ce``, both entries with their valid flags and the strobes match
       a cycle model of the classification and the two-entry buffer in every cycle

Assertions
----------

Each module checks its own handshakes at the end of its file. ``gv_regs`` checks the APB protocol on
both sides, that every configuration rule holds at all times, that static registers never change
while a QP is valid. ``gv_cmd`` checks that the
event to lane F holds while it waits, that lane F answers only when asked, that a create is never
presented while a tombstone matches, and that scrub runs only with no valid QP.
``gv_reg_counters`` checks that no source raises a field outside its mask, that counter reads come
at most every third cycle and return the counter asked for, and that no delta register wraps.
``gv_reg_sweep_rule`` checks that its answer comes exactly three cycles after its start and that its
operands hold meanwhile. ``gv_regs`` checks that the miss unit's error capture holds once its fatal
flag is set, and ``gv_cmd`` that the register file's copy of the command holds while it is busy and
that a retry's back-off counts down one a cycle. ``gv_rx_intake`` checks
the parser's handshake, that the ready follows the enable and block conditions of the cycle before,
the skid buffer and the one-strobe-per-event rule. ``gv_np`` checks its
count against pushes and pops and that nothing is pushed into a full queue.
