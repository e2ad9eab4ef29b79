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
     - Per-line write scoreboard. Cuts issue only after older lane T events and older writes, except
       that a cut may issue a cycle before the main slot's RP write to its line and take that word
       from the write port. Lane T stalls at issue on an older pending write. The hold-off copy is
       written at the decision.
     - ``TxCnpNextToCompletion``, ``TxDoorbellOvertakes``, ``RpHoldoffZero``, ``CmdOrderByStamp``,
       ``test_cut_beside_completion`` (``dv/unit/cache_latency``); the lanes protocol model
   * - 2
     - Grants leave the wheel without touching the context, so a destroy after a grant leaves a
       tombstone nothing frees, and two destroy/create cycles alias the one-bit incarnation.
     - high
     - One BUSY state for node or grant. The tombstone is freed by the node at the arbiter or by the
       stray completion. Create waits for the tombstone. Tombstoned heads are discarded when paused.
     - ``TxDestroyInFlight``, ``TxDestroyCreatePaused``, ``TxDestroyPausedFarNode``,
       ``TxTombstoneTableFull``, ``TxRandomArbiter``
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
     - ``SweepRaceCeMark`` (the mark at every phase from -8 to +8 cycles around a visit), ``NpStormOneQp``, ``NpStormManyQps``
   * - 5
     - A CNP for a QP already waiting in the wheel leaves its next grant on the old rate for up to one
       old interval.
     - medium
     - None in the design, because re-pacing a queued node needs a context read at every expiry. The
       latency target is defined to the first interval computed with the cut rate.
     - ``PerfCnpToRate``, ``PerfCnpToRateDecayed``, ``PerfCnpLatency``, ``dv/unit/cache_latency``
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
     - ``ResetMidTraffic``, ``ResetMidScrub``, ``ResetWithFillOutstanding``, ``ErrFillResponse``,
       ``ErrWriteResponse``, and with misses waiting ``ErrReadArHeld``, ``ErrEvictionWriteBack``
   * - 8
     - The wheel at 4,096 QPs with 64-byte frames needs one insertion, one cascade move, one expiry and
       one grant per cycle, which single linked-list arrays cannot give.
     - high
     - Nodes carry their due time. Link arrays per role, free-node FIFO, payload copies, bitmaps.
     - ``PerfGrantRate``, ``PerfGrantRateLongIntervals``, ``MeasureSinglePacketMessages`` and
       ``MeasureGrantRateManyQps`` (``make measure``), wheel unit testbench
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
     - ``PerfCnpToRate``, ``PerfCnpToRateDecayed``, ``PerfCnpLatency``, ``dv/unit/cache_latency``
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
     - ``RegRules`` (interval floor), ``SweepLimitFastStore``, ``SweepLimitSlowStore``
   * - 18
     - Every CNP reads the RP banks, so a CNP flood starves the lane T main slot and caps grants.
     - high
     - The hold-off decision reads only the NP line, so only handled CNPs use the RP banks, and lane T
       wins a bank after waiting two cycles.
     - ``PerfGrantRate``, ``PerfGrantRateFourQps``, ``MeasureGrantRateManyQps`` (CNP flood during
       the measurement)

Findings on the built design
----------------------------

Reading the landed RTL, its tests and its measurements gave the cases below. Rows 19 to 29 come from
that reading and from the top-level tests written for it, and rows 30 to 43 from a review of the
revised ordering design by a reviewer who had only the requirements and the design documents.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - Events of one QP wait behind a fill for more than 2,048 cycles (a store slower than 3 us, or
       a fill queued behind others). The 12-bit sequence keys wrap, so a younger event looks older
       and is applied first.
     - high
     - The sequence advances only in accepting cycles, outstanding events are counted per quarter of
       the key space, and an order hold closes the inputs before a key could reach half a wrap past
       the oldest outstanding one (``gv_ctx_order``, ``dv/model/gv_order.m``).
     - ``SlowOneQp1500``, ``SlowOneQp5k``, ``SlowOneQp40k``, ``SlowRandomInOrder``,
       ``SlowRandomJitterReceive``; ``dv/unit/cache`` ``test_slow_memory_5k``, ``test_slow_memory_40k``
   * - 20
     - An AXI error response arrives while misses wait on a low ``ARREADY``. The waiting misses still
       issue their reads after the error, and queued write-backs their writes.
     - high
     - No ``ARVALID``, ``AWVALID`` or ``WVALID`` rises after the error cycle. Later responses are taken
       and dropped, and at most the replay already offered is applied.
     - ``ErrReadArHeld``, ``ErrEvictionWriteBack``; ``dv/unit/ctx_miss``
       ``test_read_error_stops_reads``, ``test_write_error_stops_writes``
   * - 21
     - Reads of different IDs return out of order from a store whose latency varies from 300 to 5,000
       cycles. The fill at the head of the fill queue finds every way of its set pinned by parked
       events that need a free MSHR, ``RREADY`` stays low and the inputs stall for good.
     - high
     - See the known issues in the README for the state of the fix.
     - ``SlowRandomJitter``
   * - 22
     - A fill of a set returns while a list of that set is replaying, and the fill needs a victim
       (protocol-model case C3 b).
     - medium
     - None needed, the victim rules already exclude a line with queued replays.
     - ``SlowReplayWhileFillEvicts``
   * - 23
     - An event of a resident QP hits in the cycle in which a fill of its set returns and picks its
       victim (protocol-model case C3 c).
     - medium
     - None needed.
     - ``SlowHitAsFillReturns``
   * - 24
     - A completion and a modify of one QP enter in the same cycle (protocol-model case L5).
     - medium
     - None needed, the port rank orders them.
     - ``OrderCompletionModifySameCycle``
   * - 25
     - While a list replays, an event of another set and one of the list's own set miss.
     - medium
     - None needed.
     - ``SlowMissDuringReplay``
   * - 26
     - ``QP_COUNT * SWEEP_INTERVAL`` at the limit of the sweep rule with a 1 us store. Visits come
       every ``SWEEP_INTERVAL + 1`` cycles, so a legal configuration raises ``SWEEP_LATE``.
     - medium
     - Visits fall due on a fixed schedule, and a refused visit is made up without moving later ones.
     - ``SweepLimitFastStore``, ``SweepLimitSlowStore``; ``dv/unit/sweeper``
   * - 27
     - The closed-loop test checked that the two shares were within 0.1 of each other and summed to at
       least 0.7, weaker than each flow within 10% of half the port. Its settings left a sixth of the
       port idle, because ``RATE_MIN`` stayed at its reset value and the suppression interval was
       shorter than the feedback delay.
     - medium
     - The required check (each share between 0.45 and 0.55, queue below the marking range), the
       reference case's settings, and the same loop run around the reference model for comparison.
     - ``LoopTwoSenders`` (``make test`` and ``make -C dv/tests measure``)
   * - 28
     - The mutant runner reported a passing baseline as failing, because a caller's ``BUILD_DIR`` reached
       a test folder's own make variable of that name. The reaction-point rows stayed out of CI, and
       ``dv/unit/rp`` ran only one of its five checks by default.
     - medium
     - The runner and ``dv/run_tests.py`` drop the caller's make variables, and ``dv/unit/rp`` runs every
       check by default.
     - ``make mutants``, ``make test``
   * - 29
     - Targets were measured only in part: pacing at two rates, receive throughput without cuts back
       to back, and the single-packet grant rate without knowing where the idle grant slots go.
     - medium
     - One measurement target with pacing at 1%, 10%, 50% and 100% of line for 64-byte and 1 KB
       packets, receive runs with CNPs that cut on different QPs back to back, and an account of every
       idle grant slot.
     - ``make -C dv/tests measure`` (``MeasurePacing*``, ``MeasureRxCuts*``,
       ``MeasureSinglePacketMessages``)
   * - 30
     - With every context resident, thousands of QPs whose doorbells fill one level-1 slot make its
       cascade take thousands of cycles with priority on both push ports. A completion waits for the
       wheel, lane T stalls, and the order hold closes ``o_rx_ready``.
     - high
     - An insertion that has waited a cycle goes before the cascade, so placement never waits two
       cycles in a row. The order unit asserts that lane T gets a wheel insertion within 256 cycles.
     - ``dv/unit/wheel`` (a 3,000-node level-1 slot cascading while four fast QPs insert),
       ``MeasureWheelSlotCascade`` (``make measure``)
   * - 31
     - The sweep rule cannot be met by 8 fetch slots when the store answers in more than about
       ``8 * SWEEP_INTERVAL`` cycles, so with a slow store idle QPs age past the wrap.
     - high
     - The store latency that the sweep rule needs is specified, and ``SWEEP_LATE`` tells software that
       stored ticks are suspect.
     - ``SweepLimitSlowStore``
   * - 32
     - A legal ``TIMER`` above 40,960 ticks loses timer firings, because ages are compared modulo 2^16
       and the sweeper keeps them only below three eighths of the wrap.
     - high
     - ``TIMER`` is at most 2^15, checked on write.
     - ``RegRules``
   * - 33
     - A command and a CE of one QP in the same cycle. The registered ``o_rx_ready`` still accepts the
       CE while lane F takes the command, so the CE is applied after a destroy.
     - high
     - Lane F raises the receive hold and takes the command only a cycle later, with the intake empty.
     - ``dv/unit/cache`` ``test_command_beside_receive``
   * - 34
     - Lane F refuses new events while its park share is short or a command runs. Read literally, that
       includes replays, which would deadlock with a full share.
     - high
     - Replays are exempt from both refusals, stated and asserted.
     - ``dv/unit/cache`` (assertion in every test)
   * - 35
     - A completion or doorbell that is dropped (QPN out of range) is never released from its quarter
       count, so the order hold rises and never falls.
     - medium
     - Every drop point releases its count, and the tests check that every count is zero after a
       drain. A completion or doorbell with a QPN at or above ``QP_COUNT`` is dropped at the port and
       never enters the cache.
     - ``dv/unit/cache`` (every test), ``HoldOutOfRangeTransmit``
   * - 36
     - Events waiting in front of the lanes (intake, completion and doorbell skids) are outside the
       counts for a cycle, so the sequence can enter a new quarter with an old event outstanding.
     - medium
     - Those entries are checked directly in the cycle they are present, and the skids drain during a
       hold. The receive port is also closed in the first cycle of a hold.
     - ``gv_ctx_order`` assertions in every top-level test; not in the Murphi model
   * - 37
     - A hold can wait for a doorbell that cannot be handed back while ``i_dbr_ready`` is low.
     - medium
     - The requirement on ``i_dbr_ready`` is specified.
     - Specification only
   * - 38
     - The hold threshold was stated as 1,024 accepting cycles, while the design raises it after 1,025 to
       2,048, so a verifier could not check it.
     - medium
     - The specification gives the "only if" bound.
     - Specification only
   * - 39
     - The error rule said issuing stops in the error cycle itself, which needs a combinational path from
       the response to ``ARVALID``.
     - medium
     - Issuing stops from the cycle after the error cycle, and an address already valid completes.
     - ``ErrReadArHeld``, ``ErrEvictionWriteBack``
   * - 40
     - A fill already offered could still be installed after a fatal error and its list replayed, while
       the specification said nothing is applied.
     - medium
     - At most the replay offered in the error cycle is applied, as specified.
     - ``dv/unit/ctx_miss`` ``test_read_error_stops_reads``
   * - 41
     - The lane F compare-stage wait was described two ways, and one of them lets a CNP overtake a sweep
       that waits for a fetch slot.
     - medium
     - One rule: the wait happens in the park queue.
     - ``dv/unit/cache``
   * - 42
     - The Murphi model's check that every hold ends is a reachability check, and the model's fills are
       unconditional.
     - low
     - Stated in the architecture page. A bounded assertion checks that a hold ends within 2,048 cycles
       once the store is idle.
     - ``gv_ctx_order`` ``a_hold_drains``
   * - 43
     - The width of the quarter counts and the largest number of outstanding events were not given.
     - low
     - 10-bit counts for about 300 outstanding events at most, asserted against overflow.
     - ``gv_ctx_order`` ``a_no_overflow``
   * - 44
     - Random traffic behind slow memory hangs for good. A fill waits for the light slot, whose
       doorbell waits for an older completion of its QP in the main skid. That completion needs park
       room, the park port is held by a lane F event waiting for a park stage, that stage waits behind
       a sweeper visit that needs a sweep slot, and every sweep slot waits for a fill.
     - high
     - An event enters its lane only when no older event of its QP waits at any input (CE marks
       excepted, as they touch only the NP word), a fill whose ways are all pinned goes back to the end
       of the fill queue, and a sweeper visit is taken only while a sweep slot is sure to be free.
     - ``SlowRandomInOrder``, ``SlowRandomJitter``, ``HoldRandomSlowInOrder``,
       ``HoldRandomSlowJitter``, ``SlowOneQp5k``; ``a_entry_in_order`` in every test
   * - 45
     - With a completion of the same QP in lane T, a CNP took 23 cycles from the port to its new rate,
       against 20.
     - medium
     - A cut may issue one cycle before the main slot's RP write to its line and takes that word from
       the write port, and the cut result drives the RP write without an output register.
     - ``dv/unit/cache_latency`` ``test_cut_beside_completion``, ``PerfCnpToRate``; the lanes model
   * - 46
     - Under a CNP flood lane T's oldest entry loses its RP bank to a queued cut, and the window does not
       try a younger entry on a free bank, so grant slots are lost.
     - medium
     - The window also offers its oldest ready entry on another bank, granted only when the oldest
       entry is refused.
     - ``PerfGrantRate``, ``dv/unit/bank_sched``
   * - 47
     - Sweeper visits enter the main slot only in cycles without a completion, so under a full
       completion load the sweep rule breaks.
     - high
     - A visit that has waited four cycles closes the completion port until it is taken. Lateness is
       timed per visit from its due time, with the bound in the specification, so that wait no
       longer raises ``SWEEP_LATE`` at the exact limit of the sweep rule.
     - ``SweepLimitUnderCompletions``, ``SweepLateClearUnderLoad``, ``dv/unit/sweeper``
   * - 48
     - After an AXI error ``o_rx_ready`` fell one cycle late, and new grants and CNP requests were
       presented up to 30 cycles after the error cycle. The specification gave no cycle for the latter.
     - medium
     - The receive ready closes with the fatal flag, the arbiter loads no new transfer once it is set,
       and the specification names the third cycle after the error cycle.
     - ``ErrTimingFirstLatched``, ``ErrTimingWriteBack``, ``dv/unit/tc_arb`` ``test_fatal``
   * - 49
     - A scrub zeroes the store but leaves the destroyed QPs' lines valid in the cache, so a read after
       it returns the old context and a later eviction would write it back over the zeroed slot.
     - high
     - A scrub first waits until the lanes, the misses and the write-backs have drained, then clears
       the tags with the walk used after reset, and only then writes the store.
     - ``CmdScrubInvalidatesCache``
   * - 50
     - A destroyed QP's node waiting behind live nodes of a paused class is not discarded until the
       resume, so a create of the same QPN waits for the resume.
     - medium
     - While a class is paused, a walk of its buffered and listed nodes unlinks dead ones and shows each
       to the arbiter's discard, which frees it and clears its tombstone. The walk takes read cycles
       the refills do not need, and after 30 refused cycles one that they do.
     - ``TxDestroyBehindPausedHead``, ``TxPausedDestroyMix``, ``TxPausedDestroyQuota``,
       ``TxPausedDestroyBusyPort``, ``dv/unit/wheel`` ``test_walk``
   * - 51
     - The finish of a doorbell or completion (8 and 24 cycles after acceptance) cannot hold when an
       earlier event of the same QP is still in the block, because lane T runs one QP's updates one
       after another without forwarding.
     - medium
     - The specification chains the finish to the previous event's finish. Forwarding between
       consecutive lane T operations of one line is not built.
     - ``PerfGrantRateFourQps``, ``TxPauseCascade``, ``PerfGrantRate`` (the model applies the rule)
   * - 52
     - The entry rule holds a CNP at the receive head while an older completion of its QP waits in the
       main skid, and such a completion waits a cycle there behind a CE mark of its QP taken in the
       same cycle, so ``o_rx_ready`` falls for a cycle with every context resident.
     - medium
     - Completions and doorbells no longer wait for CE marks of their QP, at the inputs or in the hazard
       checks. Sweeper visits still do, because they write the NP word.
     - ``HoldReset``, ``MixCompletionMarkCnp`` (fails for the case of row 53),
       ``test_transmit_beside_ce_mark`` (``dv/unit/cache``)
   * - 53
     - The entry rule holds a CNP at the receive head while an older completion or doorbell of its QP
       waits in a lane T skid, and a doorbell waits there for the main slot's TX write to its line, so
       the receive port closes with every context resident.
     - high
     - The light slot has a four-entry issue window, so a doorbell waits inside the lane, and a
       doorbell leaving the light skid counts as entered in that cycle. A completion waiting in the
       main skid still holds the CNP (known issue). Letting the CNP pass the skids was reviewed and
       rejected, because its cut would then wait for an event outside the lanes, which can deadlock
       with the replays through the cut queue.
     - ``MixReceiveRandom``, ``MixCompletionMarkCnp``, ``MixTransmitThenCnp``, ``dv/unit/cache_skid``
       (all fail)
   * - 54
     - The sweeper flagged a late pass from the pass length alone, so a store held for longer than the
       margin in the second pass went unflagged while visits were tens of thousands of cycles late, and
       a lowered ``SWEEP_INTERVAL`` let the interval counter run to its wrap and stall the sweep.
     - medium
     - Each visit is timed from its due time and may wait ``2^(12 + TB_SHIFT)`` cycles, and the first
       pass as a whole. The interval ends at once when it is lowered below the current phase.
     - ``SweepLateHeldReads``, ``SweepLateSlowStore``, ``SweepLateFirstPassHeld``,
       ``SweepLateHeldBelowBound``, ``dv/unit/sweeper``

Review of the ordering and scheduler revision
---------------------------------------------

A revision of the plan moves the cache's ordering to a dispatch stage with per-line tickets and
victims chosen at dispatch, and lets the wheel's cascade run on push ports of its own. It was
reviewed once before its RTL, against the requirements and the revised plan alone.
The wheel part of the revision is built. The cache part is not: the cache still keeps order with
acceptance keys, so rows 55 to 58 are tested against the current cache, and their fixes apply to
the dispatch-order cache when it is built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 55
     - A list holds one event. The fill lands, the last replay leaves and the list closes while a
       completion of the QP routed to the list a cycle earlier still waits to be appended. The
       completion is stranded, runs after a younger CNP, or reaches another QP's context once the
       line is a victim again.
     - high
     - Each list counts the events routed to it and not yet replayed, and the list is closed only in a
       cycle in which that count is zero and nothing is routed to its line.
     - ``RaceReplayAppend`` (a completion, doorbell, CE and CNP at every offset from two cycles
       before to three after the fill's read beat, behind a store that answers in a few cycles)
   * - 56
     - A miss of QP B picks the way of QP V in the same cycle in which another input hits V, or
       while a CE of V is still in lane F's NP path. V's later event then runs on a line that was
       read out, or V's fields are written into B's context.
     - high
     - A way hit by another input in that cycle or in the cycles before its entry is visible, or with
       an event in the NP path, is no victim. The victim's NP word is read after lane F's last write.
     - ``RaceMissHitVictim`` (both port orders, and a CE of V followed by hits on the set's other
       lines and then B's miss)
   * - 57
     - A destroy of QP A, then a CE of A a cycle later. The CE reads the NP word before the destroy's
       write and sends a CNP request for a destroyed QP. Likewise a CE after a create is counted as
       invalid, and a read shows a later CE's ``t_last_cnp``.
     - high
     - The NP word holds a validity copy and the hold-off copy, commands pass through the NP path in
       order and write the NP word, and a line's CE marks wait behind an outstanding command.
     - ``RaceCommandThenMarks`` (create, destroy, modify and read, each followed by CE marks one to
       four cycles after the ``CMD`` write), ``HoldCommandWithEvents``
   * - 58
     - A CNP one cycle behind a completion of its QP waits for the completion's RP write and misses
       20 cycles, and CNPs spread over four QPs at one per cycle back up the cut queue and close the
       receive port.
     - medium
     - The cut takes the older operation's RP word from its write port and may issue a cycle before
       that write. The design assumes handled cuts of a QP at least the cut loop apart
       (``HOLDOFF * 2^TB_SHIFT >= 32`` cycles), which the receive and latency targets do not require
       (see the README's known issues).
     - ``PerfCnpBehindCompletion``, ``PerfCnpBehindVisit``, ``PerfCnpBehindQueuedCompletion``,
       ``PerfRxCutLimitFourQps``, ``PerfRxCutLimitManyQps``, ``test_cut_beside_completion``
       (``dv/unit/cache_latency``)
   * - 59
     - 4,096 QPs at their fair share have intervals of about 4,000 cycles, so every node goes
       through level 1, and after a synchronized cut about 2,048 nodes share one level-1 slot. One
       cascade move per cycle cannot clear it in its period, so the grant port idles or nodes land a
       revolution late.
     - medium
     - Level 1 is split in two halves by the tag's low bit, each with a cascade on push ports of its
       own, so about 2,040 nodes move ahead of their period, and insertions never wait for either. A
       node still in level 1 when it falls due goes straight to its ready list when the expiry walk
       is idle, and otherwise into the next cycle's level-0 slot behind the walk's nodes.
     - ``test_every_node_one_level1_slot``, ``test_every_node_one_cycle`` and
       ``test_late_nodes_straight_to_ready`` (``dv/unit/wheel``),
       ``PerfGrantRateOneSlot``, ``MeasureGrantRateOneSlot``, ``MeasureGrantRateManyQps``

Review of the dispatch stage
----------------------------

Once the dispatch stage was built, a reviewer who had no part in it went through the cache and
interface documents alone and reported the cases below. We checked each against the RTL and wrote
the ``test_review`` tests for most of them. Several did not hold for the design as built, and they
stay in the table with the reason. Where the text was at fault, the documents are corrected.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 60
     - Replays have no room check. A replay taken in a cycle without a port event pushes a 17th cut
       queue entry or a fifth main window entry.
     - high
     - None needed. Lane F takes a replayed CNP or command only while the cut queue has room for it
       beside the CNPs and commands in its stages, and the main slot takes a replay only while its
       window and compare stage hold fewer than four. The replay then counts in the next cycle's
       port credits like a port event.
     - ``ReviewReplayIntoFullCutQueue``, ``ReviewReplayIntoFullCplWindow``
   * - 61
     - The cache page said that ``o_sweep_ready`` follows ``i_cpl_valid``. With a completion offered
       in every cycle a visit would never be taken, and after four cycles it would hold
       ``o_cpl_ready`` low for good.
     - high
     - None in the RTL. A visit is refused only for a completion taken in the same cycle. A visit
       that has waited four cycles closes the completion credit from the next cycle until it is
       taken, which is at once unless window or park room is short, and that room comes back without
       any port input. The page now says so.
     - ``ReviewVisitBehindHeldCompletions``
   * - 62
     - A fill and a doorbell need the light compare stage in the same cycle, and the doorbell credit
       does not count the fill. The doorbell is delayed, and a later completion (more work 0) of its
       QP overtakes it.
     - high
     - None needed. A fill is taken only in a cycle without a doorbell or replay and with the window
       and compare stage empty, so the two never meet there. A doorbell taken behind the fill waits
       in the window while the fill holds the issue register, and a completion of its QP waits at
       main issue, which checks the light slot's compare stage and window.
     - ``ReviewFillBesideDoorbell``
   * - 63
     - Four fills of one set fill the fill queue, so ``RREADY`` is low. All four ways of the set are
       pinned by parked events of resident QPs that need event MSHRs, and all 64 are held by misses
       whose reads cannot return. No MSHR frees and the cache hangs.
     - high
     - Open, found by reading the RTL and not yet reproduced. A refused fill goes back behind the
       other fills, but with every queued fill in the pinned set the retry only reorders them.
       Nothing reserves an event MSHR for a parked event of a resident QP, or fill queue room for a
       fill of another set.
     - None yet
   * - 64
     - A CE incast over 4,096 resident QPs in which every mark requests a CNP has lane F write the NP
       array in every cycle, so the NP side entries never land, and a third post by a sweep or fill
       has nowhere to go.
     - high
     - There is no third post, because a sweep issues only with the sweep side entry free and a
       fill only with the fill side entry free or holding its own line. The wait was real: an entry
       landed only in a cycle without a lane F or command NP write, and the waiting fill closed the
       doorbell, completion and command readies. The NP array is now banked by way, an entry lands
       in any cycle in which lane F writes another bank, and an entry 32 cycles old claims a cycle
       in which lane F takes nothing, so every posted update lands within 47 cycles.
     - ``IncastPortsOpen``, ``HoldLeaveRecent``, ``dv/unit/cache`` ``test_np_bank_flood``
   * - 65
     - A parked command's NP write at its result stage meets the NP write of a replayed CE. Also, the
       receive port is closed for a whole context read while a command is parked, not for about 20
       cycles as the page said.
     - high
     - The clash cannot happen. While a command runs, replays are taken only while the command is
       parked, so every such CE decides before the command's own replay is taken, and from then on
       replays and the receive port wait for its answer (``a_np_single_writer``). The long closure is
       real and open, because ``o_rx_hold`` stays high from the command's valid to its answer. The
       cache page and the interface now say so.
     - ``ReviewCommandParkedWithReplays`` for the clash, none yet for the closure
   * - 66
     - CNP latency above 20 cycles on a hit. (a) With ``HOLDOFF`` 0, six handled CNPs of QP A just
       ahead of a CNP of idle QP Z. Only the first four cut queue entries may issue. (b) Cuts of
       other QPs on every bank around the cut's forwarding cycle.
     - medium
     - (a) The cut queue's window holds one leader per QP and A's later cuts wait in the backlog,
       so Z's cut issues beside A's first (see rows 73 to 76). (b) Not seen. Lane F has
       bank precedence unless the main slot has waited two cycles or the light slot one, and Z's rate
       was usable after 13 cycles.
     - ``ReviewCnpLatencyBehindSameQpCuts``, ``CutBehindOtherQpCuts``, ``ReviewCnpLatencyBehindBankCuts``
   * - 67
     - A visit waiting for a sweep slot counts toward the four-cycle rule and holds ``o_cpl_ready``
       low.
     - medium
     - None needed. The main slot sees a visit only while a sweep slot is sure to be free, so its
       wait count stays at zero while the visit waits for one.
     - ``ReviewVisitsMissingSlowStore`` (``o_cpl_ready`` high in 0.946 of the cycles with reads of
       1,200 cycles)
   * - 68
     - The receive port is refused with every context resident, and since the dispatch stage a CE
       mark is refused too, because the receive credit counts every receive event as a CNP.
     - medium
     - Open in principle. The credit keeps backlog room for one more receive event of unknown kind,
       so a nearly full backlog closes the port for CE marks as well. With the leader window, the
       chained cuts and the bank rule of the cut path the backlog no longer fills in these cases.
     - ``CacheCnpBehindCompletionEveryQp``, ``CutBehindCompletionEveryQp``, ``CutFloodFourQps``,
       ``TargetRxFourQps``, ``TargetRx64Qps``, ``TargetRx4096Qps``
   * - 69
     - The command ready is high when "the command raised ``o_rx_hold`` in this cycle". Read as an
       edge, a command refused once is never taken.
     - low
     - None in the RTL. The ready follows the level of ``o_rx_hold``, which a waiting command's
       valid keeps high except in the open cycle after an answer. The credit table now says so.
     - ``ReviewCommandAfterRefusal``
   * - 70
     - Stale text. The cut queue is called 8-entry in one place and 16 in another, the outstanding
       bound counts 8 in the cut queue, the key table has main and light issue check the other slot's
       compare and issue stages, and lane T is said to decide on a visit after the bank grant.
     - low
     - Text only. The cut queue has 16 entries, main and light issue check the other slot's compare
       stage and issue window, and the sequence counter steps only after a cycle in which an event
       was accepted, so the sentence about visits is gone.
     - None, text only
   * - 71
     - ``STATUS`` has reset value 0 and a read in the first cycle after reset returns reset values,
       yet ``INIT_BUSY`` is set during initialisation.
     - low
     - Specification. ``INIT_BUSY`` comes from a flop that reset sets, so ``STATUS`` reads 0x1 from
       the first cycle after reset until initialisation ends. The register table gives that value.
     - ``ResetFirstCycleAccess``
   * - 72
     - Destroy with a full tombstone table. The interface says the command waits, and the cache
       page says it answers ``CMD_ERR_STATE`` without any change.
     - low
     - None needed. Lane F answers ``CMD_ERR_STATE`` and changes nothing, and ``gv_cmd`` issues the
       destroy again after eight cycles, so at the registers the command waits. The cache page now
       says so.
     - ``CmdTombstoneTableFull``, ``TxTombstoneTableFull``

Review of the cut path revision
-------------------------------

The cut path was revised so that handled CNPs of one QP no longer hold up cuts of other QPs and
chain two cycles apart. The revised design was reviewed before its RTL against the requirements,
the revised cut path section and the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 73
     - Cut queue with a leader window: push and move enter the window in one cycle. Window
       {A1, X, Y, Z}, follower A2. A1 issues, and in the next cycle A2 is released and moves while a
       leader B1 of a new QP is pushed, so five entries would be needed or A2 would wait behind B1.
     - high
     - None in the RTL, which tests for a waiting backlog leader after the release, so B1 goes to the
       backlog. The cache page now says so. ``a_queue_conserved`` and ``a_window_count`` check that
       nothing is lost and the window never overflows.
     - ``test_release_beside_push`` and ``test_random`` (``dv/unit/cut_queue``)
   * - 74
     - A chain loses its one cycle to window order. A1 issues, and two cycles later both A2, which
       could chain, and C1 of another QP are ready. C1 is earlier in the window and takes the cycle,
       so A2 waits for A1's write.
     - medium
     - An entry that can chain goes ahead of all others in its cycle. Only one can, because only one
       line sits in stage 2 of the cut pipe.
     - ``a_one_chain`` in ``gv_cut_path``; ``CutBehindOtherQpCuts``
   * - 75
     - Released followers take window entries: with the window full and older followers of the
       window's QPs in the backlog, a new leader waits for all of them.
     - medium
     - None. Backlog leaders move in acceptance order, released followers included, and the cache
       page now states the bound that way.
     - ``test_random`` (``dv/unit/cut_queue``)
   * - 76
     - The latency bounds assume every cut is near. With stamps ``TIMER`` or more ticks apart no cut
       chains and each waits for the previous write, and a small ``HOLDOFF`` spaces handled CNPs only
       within a tick.
     - medium
     - Listed as a miss on the cache page (nine cycles per cut), together with one QP's CNPs faster
       than one every two cycles and a cut behind a completion that waits for a cut of the QP.
     - ``CutBehindOtherQpCuts`` (fails at n = 16, 1 cycle); ``ReviewCommandAfterRefusal`` fills the
       queue with cuts one tick apart
   * - 77
     - Text: any older lane T event between two cuts breaks the chain, not only a completion.
       ``TIMER`` cannot be 0. The credit inequality for the registered ready is not stated, and
       ``near`` does not name the tick it compares.
     - low
     - Text only, on the cache page.
     - None, text only

Review of the NP stale array
----------------------------

Sweeper visits now leave their NP change as a request in a stale array instead of waiting for an
NP bank (see the NP paragraphs of :doc:`units/cache`). The design was reviewed before its RTL
against the requirements and the design text alone.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 78
     - Neither array is reset and only visits write the stale array, so its two copies keep their
       different power-up contents. Lane F applies a request from copy 1 that copy 2 does not
       hold, or the eviction writes back one that lane F never saw, and CNPs are sent or cuts
       handled against the interval and the hold-off.
     - high
     - A fill clears its line's request and writes the whole stale word to both copies. Every
       line a reader uses was filled after the last reset or scrub, and every later write writes
       both copies alike. The testbench's random initial state showed the fault at once.
     - ``test_misses_and_evictions``, ``test_pending_request_commands`` (``dv/unit/cache``)
   * - 79
     - A visit does not issue while lane F's read stage holds its line, so a QP that takes a
       receive event in every cycle holds its visit until the order hold closes ``o_rx_ready``.
     - medium
     - The check is removed. The lane F event that decides in the cycle the visit makes its request
       is younger and decides the same way with or without the change, and the stale write
       register moves the request onto its word, less the field that write replaced.
     - ``test_visit_beside_receive_event`` (``dv/unit/cache``)
   * - 80
     - One fill entry that waits 32 cycles for a bank busy with CE marks holds every later fill, so
       fills into that way run at one per 36 cycles against one miss per ten.
     - medium
     - The entry claims after 8 cycles and lands within 24 cycles of its fill, before a fill
       behind it starves. A claim still needs a fill.
     - ``test_np_bank_flood`` (``dv/unit/cache``)
   * - 81
     - The text has only lane F's write drop a pending fill entry, so a DESTROY of the line would be
       overwritten when the entry lands.
     - low
     - None in the RTL, where any write through the NP write register, a command's included, drops
       the entry. The cache page now says so.
     - ``a_fill_entry_single``, ``test_pending_request_commands``
   * - 82
     - A visit of the victim that looks up between the fill's read and its commit writes a request
       that applies to the new QP's word.
     - low
     - None needed. A lookup before the read cycle makes the victim busy, and one in the read cycle
       compares in the commit cycle, where the new tag shows, so it parks.
     - ``test_misses_and_evictions``
   * - 83
     - The NP macro count in the text was 128, where four banks in two copies of eight 128 x 64
       macros make 64.
     - low
     - Text only.
     - None, text only
   * - 84
     - Lane F synthesized alone misses 1,667 ps before and after with the unit input and output
       delays, so its worst path says nothing about the clock.
     - low
     - ``gv_ctx_cache``, which holds lane F and the NP write register, is synthesized before and
       after, and the slack of that path is given on the cache page.
     - None, figures on the cache page

Review of the chain link
------------------------

The cut chain was revised so that a cut chains on its QP's previous cut across up to eight timer
firings and two to six cycles behind it, through the chain link of ``gv_rp_cut``. The revised
design was reviewed before its RTL against the requirements and the design text alone, with a small
queue model of the issue rules for the figures. The arithmetic (the nested-floor form, the split at
the clamp, the width of ``X``, both examples and the tick-to-cycle gap) was found correct.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 85
     - A chain-first pick starves other entries. At ``TIMER`` 1,000 with a handled CNP in every
       cycle over five QPs, a cut that waits for its predecessor's write is passed over by chained
       followers from cycle 13 to 32 and lands 34 cycles after its CNP.
     - high
     - The pick takes the oldest ready entry, so no chain goes ahead of an older cut. A follower
       that misses its last chain cycle takes its predecessor's result at ``d = 8``.
     - ``test_chain_flags`` (``dv/unit/cut_queue``), ``test_cut_stream_oldest_first``
       (``dv/unit/cache``), ``TargetRxShortTimer``, ``CutRunTwoCyclesApart``
   * - 86
     - Two handled CNPs of one QP in consecutive cycles lose an issue cycle, and with no idle
       receive cycle the losses add up. A A B B A A B B at ``TIMER`` 1: the 18th cut lands 21
       cycles after its CNP.
     - high
     - Mended by the one-cycle chain (row 93): a follower with at most one firing issues in the
       cycle after its predecessor.
     - ``CutBehindOtherQpCuts``, ``CutBurstOneQp``, ``TargetRxShortTimerAllCnps``
   * - 87
     - The listed misses are requirement misses: a burst of one QP's handled CNPs in consecutive
       cycles, a cut behind a completion that waits for a cut of the QP (about 28 cycles), and a
       receive stream of handled CNPs only.
     - high
     - Mended in the next revision (rows 93 to 104), apart from a cut behind a completion with a
       byte firing and the cases of rows 95 and 96.
     - ``CutBurstOneQp``, ``CutRunCompletionAmong``, ``RxAllCnpsFourQps``,
       ``TargetRxShortTimerMixed`` (fails)
   * - 88
     - At ``TIMER`` 1 and ``TB_SHIFT`` 0 a queued follower with nine or more firings waits for the
       write, and with handled CNPs in nine cycles of ten over four QPs the backlog grows.
     - medium
     - Such a follower issues in its predecessor's write cycle and takes its result from a
       register. It was accepted nine or more cycles after its predecessor, so with the oldest-ready
       pick it never falls behind.
     - ``TargetRxShortTimerAllCnps``, ``RxAllCnpsFourQps``
   * - 89
     - ``k`` is wrong if the hold copy's ``t_cut`` holds the decide time of a late CNP instead of
       its stamp.
     - low
     - Text. Lane F writes ``t_cut`` from the CNP's stamp tick, and the cache page says so.
     - ``a_chain_firings`` in ``gv_cut_path``, the ``CutChain`` tests
   * - 90
     - Widths of the static registers: ``8 * RATE_AI`` needs 23 bits and ``RMAX`` less a step can be
       negative, and ``9 * TIMER`` needs 20 bits.
     - low
     - 23-bit steps with a flag for a step that reaches ``RMAX``, and 20-bit multiples of ``TIMER``.
     - ``test_chained_cuts`` (``RATE_AI`` up to ``2^20 - 1`` with ``STAGE_F`` 0), ``a_link_exact``
   * - 91
     - ``since`` of a follower released while the window is full, and of a CNP pushed in the cycle
       its predecessor issues.
     - low
     - Text. A follower is released in its predecessor's issue cycle and has ``since = 1`` in the
       next, ``since`` counts in the backlog too, and a CNP pushed in its predecessor's issue cycle
       enters the window directly with ``since = 1``.
     - ``test_chain_flags``, ``test_random`` (``dv/unit/cut_queue``)
   * - 92
     - The latency budget's end points: the receive port and the grant, not lane F and the write.
     - low
     - Text. The intake adds no cycle, and the interface defines a cut as finished at its RP write.
     - None, text only

Review of the one-cycle chain and the passes
--------------------------------------------

The cut path was revised so that one QP's cuts chain one cycle apart for at most one firing and up
to seven cycles apart for eight, that cuts pass sweeper visits and completions that apply no byte
firing, and that lane T takes a cut's result in its write cycle. The revised design was reviewed
before its RTL against the requirements and the design text alone, with a queue model of the issue
rules. The arithmetic of the one-cycle link (the ceil form of the cut, the nested-floor form for one
firing and the clamp test) was checked against firings one at a time over two million random cases
and an exhaustive sweep of small rates, with no mismatch. The lanes model was extended with the new
rules, and rows 97 and 98 come from its counterexamples.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 93
     - A follower exactly seven cycles behind its predecessor can neither chain nor take, so in a
       stream of one handled CNP per cycle the lost cycle is never recovered (backlog full at cycle
       765 at ``TIMER`` 1 in the queue model).
     - high
     - ``CHAIN_DISTANCE_MAX`` is 7. The window entry seven cycles behind the op in the multiply
       stage marks it for the link from flops, whether or not it issues then.
     - ``test_distance_seven`` (``dv/unit/rp``), ``test_cut_distance_seven_*``,
       ``test_late_mark`` (``dv/unit/cut_queue``), ``a_late_follower``
   * - 94
     - Lane T shares the RP bank ports with the cut path, so under full transmit load a handled CNP
       in every cycle loses issue cycles for good.
     - high
     - In part. Chained cuts and takes read no RP, visits that skip RP neither read nor book it,
       and the pick takes the oldest ready entry. The cut path still issues one cut per cycle, and
       beside a transmit side at full rate the backlog fills (listed).
     - ``CutFloodBesideTransmit`` (fails), ``test_cut_chain_spacing``
   * - 95
     - A cut behind a completion with a byte firing lands 28 cycles after its CNP, and a soft
       completion issued a cycle late costs the cut behind it the 20-cycle bound.
     - high
     - In part. A lane T operation in its take cycle goes first in its slot and at the bank
       scheduler. The byte firing case is listed (27 and 28 cycles), and so is a take that meets a
       write already booked on its bank (21 and 22 cycles).
     - ``test_soft_completion_busy_main_slot``, ``test_doorbell_busy_light_slot``,
       ``test_firing_completion_between_cuts``, ``unit/cache_booked`` (fails)
   * - 96
     - A visit can catch a word up past the stamp of an older CNP that is not yet in the cut queue.
     - high
     - A visit waits for every older lane F event of its QP up to the push and for every older cut
       of its line, and takes that cut's result in its write cycle.
     - ``test_visit_beside_cuts`` (CNP 1 to 10 cycles before the visit)
   * - 97
     - An older visit held behind a completion reads a word that a younger cut wrote, and its age
       wraps (lanes model).
     - high
     - A cut that issues while an older visit of its line waits marks the visit, and a marked visit
       neither reads nor writes RP.
     - ``test_visit_beside_cuts``, ``test_random_cut_mix``, ``gv_lanes.m``
   * - 98
     - A cut writing in the visit's issue cycle, or issuing with it, falls outside the drop window
       (lanes model).
     - medium
     - A visit takes the result of a cut issued eight cycles before it, waits for cuts issued one to
       seven cycles before it, and drops its RP write for a cut issued in its own cycle or the next.
     - ``test_visit_beside_cuts`` (offsets -10 to 20), ``a_no_lost_cut``, ``a_drop_after_cut``
   * - 99
     - The latency end point is not defined, and the soft completion case has no slack.
     - medium
     - Text. The interface defines a cut as finished at its RP write. The soft completion case
       stays at exactly 20 cycles.
     - ``test_soft_completion_between_cuts``, ``CutRunCompletionAmong``
   * - 100
     - Passing a visit or a soft completion needs a catch-up that keeps the timer remainder.
     - medium
     - ``gv_catchup`` advances ``t_ref`` by exactly ``k * TIMER``, which an assertion checks.
       Ages at or past 2^15 ticks are not tested.
     - ``test_visit_beside_cuts`` (``TIMER`` 4, unaligned stamps), ``test_random_cut_mix``,
       ``RpOrder*``
   * - 101
     - The one-cycle loop has no timing figure.
     - medium
     - ``gv_rp_cut`` alone meets 1,667 ps with the loop at +81 ps, with four copies of the alpha and
       digit flops that feed the rows.
     - ``make synth SYNTH_TOP=gv_rp_cut``
   * - 102
     - Soft from issue relies on the main slot's wait for the line's writes, and its window needs a
       number.
     - low
     - Text. A cut write of the line in the last eight cycles and no command or fill write in them.
     - ``test_random_cut_mix`` (bytes around ``BYTE_THRESH``), ``a_soft_no_firing``
   * - 103
     - Chain followers take a bank read they do not need.
     - low
     - Chained cuts and takes neither read nor book RP.
     - ``test_cut_chain_spacing`` (RP reads per run)
   * - 104
     - ``dmin`` and ``step_1`` assume ``TIMER`` of at least one tick and "above ``STAGE_F``" as
       strictly greater.
     - low
     - Text. The interface gives both.
     - ``test_one_cycle_chains`` (``STAGE_F`` 0 and 1)
