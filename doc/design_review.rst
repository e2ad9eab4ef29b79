Design review
=============

The plan was reviewed twice before design work, each time by reviewers who had only the requirements
and the plan. They worked concrete cases through it and reported faults with a failing case each. The
table keeps every case that held, with the fix that went into the plan or the design and the test that
covers it. Tests are under ``dv/tests`` unless a unit testbench is named.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A CNP and a completion of one QP in adjacent cycles. The younger reads the line before the older
       has written it, and either the cut or the completion's bytes are lost. Also a completion saying
       no work, then a doorbell, and two CNPs two cycles apart with ``HOLDOFF`` 0.
     - high
     - Per-line write scoreboard. Cuts issue only after older lane T events and older writes. Lane T
       stalls at issue on an older pending write. The hold-off copy is written at the decision.
     - ``TxCnpNextToCompletion``, ``TxDoorbellOvertakes``, ``RpHoldoffZero``, ``CmdOrderByStamp``; the lanes protocol model
   * - 2
     - Grants leave the wheel without touching the context, so a destroy after a grant leaves a
       tombstone nothing frees, and two destroy/create cycles alias the one-bit incarnation.
     - high
     - One BUSY state for node or grant. The tombstone is freed by the node at the arbiter or by the
       stray completion. Create waits for the tombstone. Tombstoned heads are discarded when paused.
     - ``TxDestroyInFlight``, ``TxDestroyCreatePaused``
   * - 3
     - A paused class holds every scheduler node, and the next doorbell or completion stalls lane T
       and with it every other class.
     - high
     - Per-class node quotas. A QP keeps its node until idle, so completions never need one, and a
       doorbell without a node is handed back to the engine.
     - ``TxQuotaHandBack``
   * - 4
     - The sweeper reads a stale NP age, a CE then writes a fresh ``t_last_cnp``, and the sweeper's
       later ``np_stale`` write lets a second CNP out within the interval.
     - high
     - The sweeper's NP write is dropped if lane F wrote the entry after the sweeper read it.
     - Random CE storms with the sweeper running (``NpStormOneQp``, ``NpStormManyQps``); no directed test
   * - 5
     - A CNP for a QP already waiting in the wheel leaves its next grant on the old rate for up to one
       old interval.
     - medium
     - None in the design, because re-pacing a queued node needs a context read at every expiry. The
       latency target is defined to the first interval computed with the cut rate.
     - ``PerfCnpLatency``
   * - 6
     - Writing J, TIMER, RMAX or TB_SHIFT while QPs exist re-interprets firings not yet applied.
     - high
     - Static register class, PSLVERR while any QP is valid or a command is busy.
     - ``RegStatic``
   * - 7
     - Reset in mid-traffic leaves BUSY contexts and old timestamps in the store. A fill error drops a
       completion, and a write-back error releases a miss that reads a stale context.
     - high
     - The store is zeroed by the scrub command after reset. Every AXI error is fatal.
     - ``ResetMidTraffic``, ``ResetMidScrub``, ``ErrFillResponse``, ``ErrWriteResponse``
   * - 8
     - The wheel at 4,096 QPs with 64-byte frames needs one insertion, one cascade move, one expiry and
       one grant per cycle, which single linked-list arrays cannot give.
     - high
     - Nodes carry their due time. Link arrays per role, free-node FIFO, payload copies, bitmaps.
     - ``PerfGrantRate``, ``MeasureSinglePacketMessages`` (``make measure``), wheel unit testbench
   * - 9
     - Sweeping the non-resident contexts through the spare event MSHRs takes longer than half the wrap.
     - high
     - Eight sweeper fetch slots and the sweep rule enforced by the register file.
     - ``PerfIdlePastWrap``, ``MissEvictTraffic``, ``RegRules``
   * - 10
     - One single-packet grant per QP caps one QP at a fraction of the line.
     - high
     - Grants carry a byte allowance and completions report the bytes sent.
     - ``PerfPacingLine1K``, ``PerfPacingLine64``
   * - 11
     - Doorbells, fills and sweeps on the one lane T slot take capacity from completions.
     - medium
     - A light slot in lane T for doorbells, fills and evictions.
     - ``PerfGrantRate``, ``MeasureSinglePacketMessages`` (``make measure``)
   * - 12
     - A ten-level alpha jump table puts the cut at 19 cycles with the line idle.
     - medium
     - Level-ancestor tables answer the k-fold decay in two dependent lookups.
     - ``PerfCnpLatency``
   * - 13
     - A doorbell overtakes a completion that says no work remains. The doorbell is dropped as the QP
       is busy, the completion makes it idle, and the QP has work but is never granted again.
     - high
     - The fourth state code BUSY_DB records the doorbell, and the completion then schedules the QP
       whatever its work flag says. Zero-byte completions are legal.
     - ``TxDoorbellOvertakes``
   * - 14
     - Node waits of one paused class fill lane T's share of the ordering queue, so completions of
       every class are held and traffic stops, or deadlocks with the engine's grant limit.
     - high
     - A QP keeps its node from doorbell to idle, and a doorbell without a node is handed back. The
       ordering queue holds misses only.
     - ``TxQuotaHandBack``
   * - 15
     - An idle QP's old ``t_next`` wraps into the apparent future after half the tick wrap and delays
       its next send by tens of milliseconds. The clamp as planned can never see an age over half the
       wrap.
     - high
     - Every sweeper visit raises a ``t_next`` older than ``now - SLACK`` to that value. The sweep rule
       is tightened to three eighths of the wrap and ``SLACK`` is held below 2^12.
     - ``PerfIdlePastWrap``
   * - 16
     - A busy list fills faster than replays drain it, so receive events are held with every context
       resident.
     - high
     - No busy lists. Lane T stalls briefly at issue instead, lane F never waits for lane T, and CNPs in
       the hold-off are decided without queueing.
     - ``PerfRxFourQps``, ``PerfRxManyQps``
   * - 17
     - The sweep rule accepts intervals that the eight fetch slots cannot sustain at 1 us of memory
       latency, so a context can go a whole wrap without a visit.
     - high
     - ``SWEEP_INTERVAL`` must be at least 96 cycles, and a pass that runs past its limit sets
       ``SWEEP_LATE``.
     - ``RegRules`` (interval floor); a sweep at the limit with slow memory has no test yet
   * - 18
     - Every CNP reads the RP banks, so a CNP flood starves the lane T main slot and caps grants.
     - high
     - The hold-off decision reads only the NP line, so only handled CNPs use the RP banks, and lane T
       wins a bank after waiting two cycles.
     - ``PerfGrantRate`` (CNP flood during the measurement)
