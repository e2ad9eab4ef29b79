Gavotte-CC top-level test plan
==============================

The top-level tests drive ``gv_top`` through its ports only and check every result against a
transaction-level reference model written from the interface specification. The model applies each
accepted event with its own stamp, in port order, and steps every recovery-timer and byte firing one
at a time. It keeps time in absolute ticks, so it needs neither the 16-bit wrap nor the sweeper, and
the block must match it whenever the sweeper keeps every stored tick within half the wrap.

Environment
-----------

The testbench is cocotb with pyuvm on Verilator, in ``dv/tb`` (environment and model) and
``dv/tests`` (tests). One coroutine runs each clock cycle. It drives the stream inputs after the
rising edge, samples every handshake in the read-only phase, and passes the transfers to the model in
the specification's order: outputs first, then receive event, completion and doorbell.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Job
   * - ``gv_model.py``
     - Reference model: registers and write rules, counters, per-QP context, NP decisions, cuts,
       stepwise recovery, pacing bounds, node and grant bookkeeping, command placement by
       ``CMD_STAMP``
   * - ``gv_regmap.py``
     - Register map, reset values and rules
   * - ``gv_env.py``
     - Bench (clock, reset, streams, port monitor, AXI watch), APB agent on cocotbext-apb, backing
       store on cocotbext-axi with latency and error injection, helpers for commands and draining
   * - ``gv_stimulus.py``
     - Stimulus helpers: QPNs of one cache set, eviction of a chosen QP, held and released
       completions, AXI offer watch for the fatal-error tests
   * - ``gv_engine.py``
     - Transmit engine (grants to whole packets, completions after a random latency, doorbells when
       work reaches an empty queue, re-post of handed-back doorbells) and the RED bottleneck
   * - ``test_gv_model.py``
     - pytest self-checks of the model against the specification's worked examples

The engine fixes the more-work flag when it serves a grant, and work that reaches an empty queue
posts a doorbell at once. So a doorbell can overtake the completion that said no work remained,
which is the case the BUSY_DB state exists for.

The backing store answers reads in one of two ways. By default it serves one read at a time after
a random wait (``store.latency``). With ``store.read_latency`` set to a range, every read gets its own
latency drawn from the range, so reads overlap and reads of different IDs may return out of order,
while reads of one ID keep their order. ``store.hold_reads`` holds ``i_axi_arready`` low.

A drain fails at once when nothing has moved at any port for 20,000 cycles while work is pending, no
read waits out its latency in the store and no node waits for its due time. A block that stalls for good then fails 20,000 cycles
after the stall instead of at the drain's limit, with the same summary of the ports.

Outputs are checked for a held offer (valid and payload stable until taken) and for X after reset.
While ``i_rst_n`` is low and while ``CTRL.ENABLE`` is clear, ``o_rx_ready``, ``o_db_ready`` and
``o_cpl_ready`` must be low. The reset check starts one cycle into the reset, because outputs only
change on the edge that samples ``i_rst_n`` low. ``o_gnt_valid`` and ``o_cnp_valid`` must never be
high in the same cycle. AXI requests must be single 32-byte INCR beats inside the context slots.

The bench starts the clock low, so its first rising edge comes half a period after the reset and
the inputs are set. With a rising edge at time 0, the gate-level simulation in Icarus raced it
against the reset and left the outputs X at the first edge of the reset.

The RTL assertions are off from power-up and from every fall of ``i_rst_n`` until an edge at which
every unit samples its reset copy low, because the units run for two edges after the pin falls while
a source may already drop its valid. The testbench numbers cycles with the block's own count, so the
first edge that samples ``i_rst_n`` high is cycle -2, and the tests start their traffic at cycle 0,
when the block leaves reset.

What the model checks
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Context read-back
     - Every field bit-exact against the model caught up to the command's stamp, except
       ``t_next`` (within the accumulated pacer tolerance, or raised by the sweeper up to
       ``now - SLACK``) and ``np_stale`` (may be set by the sweeper once the age reaches
       ``NP_INTERVAL``, and exact in tests that follow the visits)
   * - CNP requests
     - Per QP, the exact number predicted from the CE marks, none unasked for. With
       ``i_cnp_ready`` held low the block may hold 64 or 65 requests (the arbiter's output stage
       holds one), so the 65th requesting mark is left open until the queue drains
   * - Grants
     - QP BUSY with a node of this incarnation, class as scheduled, allowance between the values
       for the stored and the caught-up ``rc`` (doorbell) or exact (completion), not presented
       before the due cycle minus the pacing tolerance, not newly presented from the fourth cycle after
       its class's ``i_xoff`` bit was sampled high (while the bit stays high), and in
       ``TxOneQp`` within 16 cycles of the due cycle
   * - Completions
     - Tag of the outstanding grant, stray only for a destroyed incarnation
   * - Creates after a destroy
     - Not stamped while the old incarnation's grant is out, nor before the earliest due cycle of
       its node still in the scheduler, because the tombstone lasts until the node reaches the
       arbiter
   * - Hand-backs
     - Only when the class quota or the pool is surely exhausted; near the edge the outcome is left
       open and taken from the ports
   * - Counters
     - Every counter except hits, misses, evictions and sweeps equals the model at quiescence, and
       the two counter equations hold
   * - Rates
     - ``RATE_MIN <= rc <= rt <= RATE_MAX`` after every model step and in every read-back

Tests that follow the sweeper read ``SWEEP_VISITS`` back to back (``VisitTracker`` in
``gv_stimulus.py``) and hand each visit to the model with the cycles in which it can have been taken,
two cycles wider on each side than the counter's lag allows. The model then sets ``np_stale`` where
the visit's age test passes after the QP's last requesting mark, and checks it exactly in read-backs.
Where a mark falls inside the visit's window and the order decides, either value passes until the
next requesting mark.

Events of a QP accepted while one of its commands is open are held and applied on the side of the
command that ``CMD_STAMP`` gives. A destroy takes effect by its DONE at the latest, so a node of the
destroyed QP may still be granted up to then. That is later than the stamp when the destroy waited
for a fill behind events that schedule the node. A test that leaves an outcome to timing (a CNP queue near full
while it drains, a doorbell for a QP whose previous outcome is open) fails as a test defect.

Running
-------

``make -C dv/tests`` runs the regression on both builds (``make large`` and ``make small`` run one).
``run_suite.py`` compiles the two builds at once and then runs every test in its own simulator
process, as many at a time as there are cores (``SUITE_JOBS``), longest first by the durations of
the last run. An RTL assertion stops the simulator, so in one shared process it would fail every
later test of the module. The tests keep the model compiled at the start even if the RTL changes
during the run. Per-test logs go to ``$(GV_BUILD_DIR)/suite/<build>/logs``.
``make -C dv/tests sim COCOTB_TEST_MODULES=test_cmd`` still runs one module in one process. Every
log names the cycle of each command start, and ``GV_TRACE=1`` adds every stream transfer at the
ports with its cycle. The long measurement runs are ``make -C dv/tests measure``.
``pytest dv/tb/test_gv_model.py`` checks the model alone. All seeds are fixed (``SEED``, default 1).
Another ``SEED`` changes the ready patterns and memory latencies, and in tests that draw their
stimulus from ``env.random`` the stimulus too. Seed 1 keeps the regression's stimulus.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Stimulus and check
     - Module
   * - ``RegResetValues``
     - Every register reads its reset value after initialisation
     - ``test_regs``
   * - ``RegUnmapped``
     - Every unmapped word gives PSLVERR on read and write
     - ``test_regs``
   * - ``RegAccess``
     - Read-only writes fail, random values on every RW register, byte strobes, address bits 1:0,
       bad opcodes
     - ``test_regs``
   * - ``RegRules``
     - Each rule at its edge and one past it, sweep rule ordering
     - ``test_regs``
   * - ``RegStatic``
     - Static writes with no QP, with a valid QP, during a busy scrub
     - ``test_regs``
   * - ``RegEnableToggle``
     - ``CTRL.ENABLE`` cleared and set 20 times at random gaps under a receive event offered in every
       cycle over 8 resident QPs. No input ready may be high from the second cycle after the PREADY
       cycle of a write of 0, and ``o_rx_ready`` must be high from the second cycle after a write of 1.
       Counters and read-backs
     - ``test_regs``
   * - ``RegWaitStates``
     - Every register read, unmapped and read-only accesses, and writes of ``TB_SHIFT``, ``QP_COUNT``
       and ``SWEEP_INTERVAL`` that pass, that break only the sweep rule, that break their own range
       and that are static while a QP is valid. One wait state each, 21 where the sweep rule is
       checked
     - ``test_regs``
   * - ``CmdScrub``
     - Slots 0 to ``QP_COUNT - 1`` at a nonzero ``CTX_BASE`` zeroed, guards untouched, refusals
     - ``test_cmd``
   * - ``CmdLifecycle``
     - Create, read, modify, destroy, every error code, incarnation toggling, ``CMD_DONE`` interrupt
     - ``test_cmd``
   * - ``CmdBusy``
     - ``CMD`` while busy gives PSLVERR, DONE cleared by the next start
     - ``test_cmd``
   * - ``CmdOrderByStamp``
     - Receive bursts meeting reads and modifies of their QP
     - ``test_cmd``
   * - ``CmdScrubInvalidatesCache``
     - Twice: 22 QPs created, given receive and transmit traffic, and destroyed, so their cached lines
       hold incarnation 1. Then a scrub with receive events and doorbells offered that must not be
       taken. Every slot must still be zero 2,000 cycles after the scrub, and the next creates must
       give incarnation 1 again
     - ``test_cmd``
   * - ``CmdKeepsRegisters``
     - ``CMD_STAMP`` is unchanged by commands that end with ``RANGE`` or a scrub refused with
       ``STATE``. ``CMD_DATA0`` to ``CMD_DATA4`` keep the last read through modifies, a create and a
       destroy. A modify refused with ``ARG`` for its rate also leaves the class it asked for unset
     - ``test_cmd``
   * - ``CmdTombstoneTableFull``
     - 17 QPs with grants out and their completions held, 16 of them destroyed. The 17th destroy must
       stay busy for 1,000 cycles and end only after a stray completion frees a tombstone. Every QP
       is then created again, each create waiting for its own tombstone
     - ``test_cmd``
   * - ``NpStormOneQp``, ``NpStormManyQps``
     - CE every cycle on one QP; random CE, CNP and other events over 32 QPs with invalid and
       out-of-range QPNs and CNP back-pressure
     - ``test_np``
   * - ``NpQueueFull``
     - ``i_cnp_ready`` held low, 100 requesting marks: 64 or 65 held and the rest suppressed, counter
       equation, no QP over its own marks, exactly the held requests after the drain, queue usable
       after
     - ``test_np``
   * - ``NpTwoMarksBackToBack``
     - Bursts of CE marks of one QP in consecutive cycles
     - ``test_np``
   * - ``NpOneWayFlood``
     - The flood of ``IncastOneWayShift2`` in the large build, with the same checks
     - ``test_np``
   * - ``NpIntervalLimit``
     - ``TB_SHIFT`` 0, 64 QPNs, ``SWEEP_INTERVAL`` 384. Writes of 4,097 to 65,535 to
       ``NP_INTERVAL`` must give PSLVERR and leave the register, and 4,096 must be kept. Then 16 QPs
       get a first CE mark and a second one 4,096 to 69,536 ticks later, including ages just under
       and over 2^15 and past 2^16, and every second mark must ask for a CNP again (32 requests)
     - ``test_np``
   * - ``RpCutGain0``, ``RpCutGain4``, ``RpCutGain10``
     - CNPs at random gaps, some inside the hold-off, read-back after each
     - ``test_rp``
   * - ``RpHoldoffZero``
     - Two CNPs of one QP one and two cycles apart both cut
     - ``test_rp``
   * - ``RpRateFloor``
     - Cuts down to ``RATE_MIN``, recovery up to ``RATE_MAX``
     - ``test_rp``
   * - ``RpCatchUpFastToAdditive``
     - One catch-up across fast recovery, additive increase and the cap; ``t_stage`` saturation
     - ``test_rp``
   * - ``RpCatchUpAdditiveToHyper``
     - Byte firings lift ``b_stage``, then one catch-up across additive, hyper and the cap
     - ``test_rp``
   * - ``TxOneQp``, ``TxManyQps``
     - Paced grants for one QP; 64 QPs with random work, rates, latencies and back-pressure
     - ``test_tx``
   * - ``TxDoorbellOvertakes``
     - Work added right after each grant, completion latency 30 to 40 cycles
     - ``test_tx``
   * - ``TxZeroBytes``
     - A grant that finds no work
     - ``test_tx``
   * - ``TxQuotaHandBack``
     - Six QPs on a quota of two in a paused class, another class keeps granting
     - ``test_tx``
   * - ``TxDestroyWhileWaiting``
     - Destroy with the node due far ahead; the create waits for the node to reach the arbiter
     - ``test_tx``
   * - ``TxDestroyInFlight``
     - Destroy between grant and completion; stray completion releases the create
     - ``test_tx``
   * - ``TxDestroyCreatePaused``
     - Destroy, create, destroy, create with the nodes in a paused class
     - ``test_tx``
   * - ``TxPauseWhileDue``
     - Class paused for 3,000 cycles while its nodes fall due; pause of ``CNP_TC``
     - ``test_tx``
   * - ``TxDwrrShares``
     - Three backlogged classes with quanta 1:2:4 at a narrow grant port
     - ``test_tx``
   * - ``TxCnpNextToCompletion``
     - CNPs two cycles before to two cycles after each completion of their QP
     - ``test_tx``
   * - ``TxPauseCascade``
     - 32 QPs of class 2 paced 8,000 to 32,000 cycles apart, paused for 34,000 cycles while their
       nodes move down the wheel and fall due, with class 0 bursts beside them. No class 2 grant
       while paused, no lost grant slot for class 0, every waiting node granted within 200 cycles
       of the resume and no lost slot after it
     - ``test_tx``
   * - ``TxPauseCnpClassFullQueue``
     - ``CNP_TC`` paused with 16 backlogged data QPs of classes 0 to 3, then 100 requesting CE
       marks: 64 or 65 held, none sent, no lost grant slot. After the resume exactly the held
       requests leave, and no data grant is newly presented between the first and the last
     - ``test_tx``
   * - ``TxDwrrEightfoldPause``
     - Quanta 512, 4,096 and 1,024 bytes, 24 backlogged QPs at a grant port ready 5% of cycles, five
       windows of 8,000 cycles with none, class 1, none, class 0 and none paused. In each window
       the unpaused classes' bytes lie within one quantum plus one allowance of their quantum share
     - ``test_tx``
   * - ``TxDestroyPausedFarNode``
     - A QP of a paused class destroyed while its node is due 12,000 cycles ahead. The create of
       the same QPN must wait for the due time and finish while the class is still paused. The new
       incarnation's node, ready in the paused class, is destroyed and the QPN created again, and
       only the last incarnation is granted after the resume
     - ``test_tx``
   * - ``TxRandomArbiter``
     - 40 QPs of random classes and rates, quotas of 3 to 8 nodes a class, 60 steps of random work,
       random pause masks (``CNP_TC`` included), CE marks and CNPs, back-pressure on the grant,
       hand-back and CNP ports, and destroys and creates of QPs with nodes or grants out
     - ``test_tx``
   * - ``TxDestroyBehindPausedHead``
     - Nodes of QPs 1, 2 and 3 wait in that order in paused class 3. The QPs of the last and of the
       middle node are destroyed and created again, and each create must finish within 3,000
       cycles with the class still paused. After the resume only QP 1 is granted
     - ``test_tx``
   * - ``TxPausedDestroyMix``
     - Seven QPs of paused class 3 get nodes in turn, and the QPs of the head, the tail and two
       middle nodes are destroyed and created again. One QPN is then destroyed and created twice
       with its node at the tail, and two dead nodes (one in the middle, one at the tail) are left
       at a resume. Two more rounds follow, one with a dead head at the resume and one with
       destroy, create, destroy, create behind a live node. Every create must finish within 3,000
       cycles while the class is paused, and after each resume exactly the live nodes are granted,
       in the order they became eligible. With ``NODE_QUOTA[3]`` 8, eight doorbells must then get
       nodes in the paused class and the ninth must be handed back
     - ``test_tx``
   * - ``TxPausedDestroyQuota``
     - Six rounds in which paused class 5 holds its whole quota of six nodes, queued in random order.
       One to four of its QPs at random places (the head and the tail in the first two rounds) are
       destroyed and created again with the class still paused, each create within 3,000 cycles.
       Their new doorbells must get nodes without a hand-back, and at the resume the survivors must
       be granted first and then the new nodes, each in the order they became eligible
     - ``test_tx``
   * - ``TxPausedDestroyBusyPort``
     - Classes 2, 4 and 6 paused with four nodes each (``TPB`` 0) while 32 backlogged class 0 QPs
       take 64-byte grants. The QPs of the head, a middle node and the tail of each paused class are
       destroyed and created again, each create within 10,000 cycles with its class paused, and two
       of them per class get a doorbell again. After the resume each paused class must grant
       exactly its live nodes, in the order they became eligible
     - ``test_tx``
   * - ``TxTombstoneTableFull``
     - 17 QPs destroyed while their grants are out for 5,000 cycles. The first 16 destroys must not
       wait, the 17th must be stamped after the first stray completion, and each create of the same
       QPN after its own stray completion
     - ``test_tx``
   * - ``ArbQuantumWrites``
     - 64 resident QPs over the eight classes with endless work, ``TPB`` 0, and 400 writes of a
       random value to a random ``QUANTUM[c]``, one every 1 to 60 cycles. Then eight more writes set
       quanta of 1,024 to 8,192 bytes and the grant port is ready in 15% of cycles, and every
       2,000-cycle window is checked as in ``ArbBacklogEarn``. Grants, counters and 16 read-backs
       against the model
     - ``test_arb``
   * - ``ArbBacklogEarn``
     - Eight classes of 30 resident QPs with endless work, ``TPB`` 0, ``GRANT_BYTES`` 0,
       ``ALLOW_MIN`` 1,883, quanta from 500 to 9,000 bytes (6,997, 1,877 and 7,420 for classes 2, 4
       and 7), completions 1 to 4 cycles after each grant with bytes equal to the allowance, and a
       grant port ready in 30% to 70% of cycles in bursts of up to 16. Each class in turn is paused
       for 3,000 of 12,000 cycles. A class counts as backlogged in a cycle if the model holds a node
       of it that has been eligible for 16 cycles and is not granted. In every window of 2,000
       cycles (in steps of 50) the classes that stay backlogged and unpaused throughout must admit
       one share ``r`` with bytes within ``QUANTUM[c] + allowance`` of ``r * QUANTUM[c]`` for each
     - ``test_arb``
   * - ``ResetFirstCycleAccess``
     - APB reads set up in each of the first three cycles after ``i_rst_n`` rises, each with its
       ``o_pready`` edge from the interface specification (Clock and reset), a ``STATUS`` read and a write in the first
       cycle, and a command during initialisation
     - ``test_reset``
   * - ``ResetMidTraffic``, ``ResetMidScrub``, ``ResetShortPulses``
     - Reset with traffic and grants out, with AXI writes outstanding, and one-cycle pulses
     - ``test_reset``
   * - ``ResetInitTime``
     - ``INIT_BUSY`` clears within 8,192 cycles at power-up and after a reset in operation
     - ``test_reset``
   * - ``ResetWithFillOutstanding``
     - Reset while 40 events of a QP that is not valid wait behind a 4,000-cycle fill, with grants
       out on other QPs. A CNP and a doorbell of that QP are offered from the first cycle after the
       reset and stay offered through the initialisation, the scrub and the creates. No input ready
       may rise before ``CTRL.ENABLE``, the CNP must be taken exactly once after it, and none of the
       parked events may take effect. Traffic, counters and read-backs after
     - ``test_reset``
   * - ``ResetDuringCommand``
     - Reset while a create waits for a 4,000-cycle fill of its slot. After the reset ``CMD_STATUS``,
       ``STATUS.CMD_BUSY``, ``STATUS.QP_VALID_ANY`` and ``IRQ_STATUS`` must stay clear for 4,000
       cycles, so the create never finishes. Scrub, creates and traffic after
     - ``test_reset``
   * - ``ErrFillResponse``, ``ErrWriteResponse``
     - SLVERR on a fill and on a scrub write: capture, interrupt, no events taken, commands FATAL
     - ``test_errors``
   * - ``ErrReadArHeld``, ``ErrEvictionWriteBack``
     - SLVERR on a fill, and on the write-back of an evicted context, while later misses wait with
       ``i_axi_arready`` low. From the error cycle on, only an AR or AW already offered in that cycle
       may complete and neither valid rises again. Then capture, interrupt and FATAL as above
     - ``test_errors``
   * - ``ErrTimingFirstLatched``
     - Two fills answer SLVERR 200 cycles apart while resident QPs get a receive event in every cycle
       and grants. Only the first is latched. No input ready is high from the second cycle after the
       first error cycle, and from the third ``o_irq`` is high and no grant or CNP request is newly
       presented
     - ``test_errors``
   * - ``ErrTimingWriteBack``
     - The same rules when the write-back of an evicted context answers SLVERR 300 cycles after its AW
       while resident QPs get a receive event in every cycle
     - ``test_errors``
   * - ``PerfRxFourQps``, ``PerfRxManyQps``
     - Receive event every cycle over 4 and 256 resident QPs, no back-pressure
     - ``test_perf``
   * - ``PerfRxCutLimitFourQps``, ``PerfRxCutLimitManyQps``
     - 4 or 4,096 resident QPs (``QP_COUNT`` the same), a receive event in every cycle for 3,000
       cycles. Each 32-cycle frame starts with CNPs of 4 or 16 QPs that keep their place for 16
       frames, so each is handled exactly ``HOLDOFF * 2^TB_SHIFT`` = 32 cycles after the last cut
       of its QP, and CE marks and other events fill the rest. ``o_rx_ready`` must stay high, every
       such CNP must be handled and at least one in 64 cycles must be at exactly that distance.
       Then 1,500 cycles each at 16 cycles (CNPs 16 cycles apart) and at 0 (pairs of CNPs of one
       QP in consecutive cycles), below the condition. There only the counters, the read-backs and
       the absence of misses are checked, and the cycles with ``o_rx_ready`` low are logged
     - ``test_perf``
   * - ``PerfGrantRate``
     - 96 backlogged QPs, 64-byte grants, 1,000 cycles without and 2,000 under a CNP flood: no lost
       grant slot (see below). The grant rate and the idle cycles are logged
     - ``test_perf``
   * - ``PerfGrantRateFourQps``
     - Random bursts of 64 to 1,024-byte packets on 4 QPs of random classes, 3,000 cycles without and
       3,000 under a CNP flood: no lost grant slot, so a lone node is offered within 16 cycles
     - ``test_perf``
   * - ``PerfGrantRateLongIntervals``
     - 1,024 backlogged QPs of eight classes with 64-byte grants paced 256 to 32,768 cycles apart
       (log-uniform, about 0.8 grants a cycle in all), 20,000 cycles: no lost grant slot
     - ``test_perf``
   * - ``PerfGrantRateOneSlot``
     - As ``MeasureGrantRateOneSlot`` with 2,048 QPs, so 1,024 nodes are due in one cycle and 1,024
       spread over the same level-1 slot. No lost grant slot, every node granted
     - ``test_perf``
   * - ``PerfPacingLine1K``, ``PerfPacingLine64``, ``PerfPacingTenth``
     - Pacing within 1% at the line rate (1 KB and 64 B) and at 10%, short runs
     - ``test_perf``
   * - ``PerfCnpLatency``
     - CNPs against a backlogged QP at the line rate, idle and busy line; at most one grant after
       the CNP keeps the old allowance
     - ``test_perf``
   * - ``PerfCnpToRate``
     - CNP latency at the ports (see below). A doorbell probe with the line idle, a doorbell probe
       after a no-more-work completion of the QP taken 1, 2, 4 or 8 cycles before the CNP, and a
       completion probe, each offered 0 to 24 cycles after the CNP and without it. The cut rate
       must be usable at most 20 cycles after the CNP
     - ``test_perf``
   * - ``PerfCnpToRateDecayed``
     - The same with ``TIMER`` 2 and ``ALPHA_GAIN`` 10, so each cut decays alpha through about 300
       timer firings since the last cut
     - ``test_perf``
   * - ``PerfCnpBehindCompletion``, ``PerfCnpBehindVisit``, ``PerfCnpBehindQueuedCompletion``
     - The ``PerfCnpToRate`` measurement with the CNP 1 to 20 cycles behind a no-more-work
       completion of its QP, behind a sweeper visit of its QP (``QP_COUNT`` 1, ``SWEEP_INTERVAL``
       256), or behind a completion that waits for a cut of its QP taken one cycle before it
       (``HOLDOFF`` 0). The doorbell probe follows the CNP by 0, 2, 4, 8, 12 or 16 cycles. The
       visit's edge is found first: a doorbell at that edge goes ahead of the visit and one a cycle
       later is delayed by it. A CNP at the same edge as the completion or visit goes first, so the
       doorbell probe would also wait for what is queued behind the cut. That offset is measured
       with the completion as the probe in ``PerfCnpToRate`` and cannot be seen for a visit. The cut
       rate must be usable at most 20 cycles after the CNP
     - ``test_perf``
   * - ``PerfIdlePastWrap``
     - ``TB_SHIFT`` 0, a QP idle for 70,000 cycles, then CE, CNP and a doorbell
     - ``test_perf``
   * - ``MissEvictTraffic``
     - Small build, 1,280 QPs on 1,024 lines, sweep rule at its limit, slow store. Receive events
       are spread out (half the cycles idle), because marks held behind misses would otherwise
       leave the CNP queue's fill level to timing
     - ``test_miss``
   * - ``MissCommandsSlowJitter``
     - Small build, 600 valid QPs among 3,072 QPNs on 1,024 lines, reads taking 100 to 1,500 cycles
       and returning out of order. Random receive events, doorbells and completions, and 60 commands
       (read, modify, destroy, create) of QPs that get receive events at the same time. Counters,
       CNP requests and read-backs against the model, at least 500 misses and three commands of
       each opcode
     - ``test_miss``
   * - ``SlowOneQp1500``, ``SlowOneQp5k``, ``SlowOneQp40k``
     - Small build. One QP with a grant out is evicted, then a fill of 1,500, 5,000 or 40,000 cycles.
       CE marks, CNPs, commands, its completion and a doorbell arrive before, during and after the
       fill. The completion and the doorbell come in the first 300 cycles of the miss, before an
       order hold may start. Final context and counters against the model, and at least five
       receive events parked behind the fill
     - ``test_slow``
   * - ``SlowRandomJitter``, ``SlowRandomInOrder``, ``SlowRandomJitterReceive``
     - Small build, 300 valid QPs among 1,536 QPNs on 1,024 lines, reads taking 300 to 5,000 cycles
       and returning out of order, or a fixed 2,500 cycles. Random receive events, doorbells and
       completions (receive events in range only in the last). Counters, counter equations and
       88 read-backs against the model
     - ``test_slow``
   * - ``SlowReplayWhileFillEvicts``
     - A list of 40 events replays while five fills of its own set look for victims (C3 b)
     - ``test_slow``
   * - ``SlowHitAsFillReturns``
     - Receive events and a completion of a resident QP in every cycle from 12 before to 24 after
       the R beat of a fill of its set, five fills, every offset from -4 to 11 reached (C3 c)
     - ``test_slow``
   * - ``SlowMissDuringReplay``
     - While a list of 30 events replays, a QP of another set and one of the same set miss
     - ``test_slow``
   * - ``RaceReplayAppend``
     - Small build, store answering in 4 to 12 cycles and 8 for the victim. The victim is evicted
       with a grant out, then one event of it (CE mark, CNP, completion or doorbell) misses, and a
       second event of it is offered from two cycles before to three after the R beat of the fill,
       for every pair of kinds (90 rounds). Read-backs and counters against the model, at least
       three rounds in four must miss, and every kind of second event must be taken at every
       offset from -2 to 3
     - ``test_race``
   * - ``RaceMissHitVictim``
     - Small build, fast store. V and three other QPs of its set are used after B, so B is out and
       V is the oldest line. Then a CNP of V with a completion of B in one cycle (B has a grant out),
       a completion of V with a CNP of B in one cycle, a CE mark of V with a CNP of B 1 to 3 cycles
       later, and a CE mark or CNP of V followed by CE marks of the three others and a CNP of B, so V
       is the oldest line again while its event may still be in flight. Each shape must meet at the
       planned cycles with a miss of B at least twice. Read-backs of V and B after every round and
       counters against the model. The rounds in which V was written back are logged
     - ``test_race``
   * - ``RaceCommandThenMarks``
     - One QP at ``TB_SHIFT`` 0, 24 commands (destroy, create, modify, read in turn, two destroys
       with a grant out), ``NP_INTERVAL`` 0, 2 or 5. A CE mark of the QP is offered in every one of
       the 20 cycles from the ``CMD`` write on. CNP requests, read-backs and counters against the
       model, which places each mark by ``CMD_STAMP``. Every opcode must have marks taken one to
       four cycles after the PREADY cycle of its ``CMD`` write
     - ``test_race``
   * - ``CacheCreateBehindTombstone``
     - A destroy of a QP whose grant is out, then a create written at once and the stray completion
       1 to 30 cycles after it. The create ends with OK and each round adds one to ``CPL_STRAY``
     - ``test_cache_cases``
   * - ``CacheCnpPastWrapLongTimer``, ``CacheCnpPastWrapShortTimer``
     - A resident QP at ``TB_SHIFT`` 0 is cut and gets its next CNP 2^16 + 1 ticks later, with
       ``TIMER`` 2^15 and ``HOLDOFF`` 16, or ``TIMER`` 64 and ``HOLDOFF`` 32. Only the sweeper's
       catch-up keeps the CNP out of the hold-off, so ``CNP_IGN_HOLDOFF`` must stay zero
     - ``test_cache_cases``
   * - ``CacheTimerRewrite``
     - ``TIMER`` written between 2^15, 64 and 16 with ``CTRL.ENABLE`` set and no QP valid, each
       time followed by a create, a CNP and a read-back of one QP
     - ``test_cache_cases``
   * - ``CacheVictimLastWords``
     - Small build, 1,280 valid QPs among 2,048 QPNs, reads taking 4 to 16 cycles. A CE mark or CNP
       every cycle, in turn over every QPN and then over the eight QPNs of one set. At least half the
       events must miss and R beats must come back to back. Every slot whose last transfer is a
       write-back holds the model's context (at least 256 of them), allowing for a sweeper visit's
       catch-up
     - ``test_cache_cases``
   * - ``CacheCommandOnMissingQp``
     - Small build, store answering in 4 to 12 cycles. Read, modify, destroy and create of a QP
       pushed out of the cache, with a CE mark of it offered in every cycle from before the ``CMD``
       write to well after DONE, ``NP_INTERVAL`` 1 to 4 ticks. CNP requests, read-backs and counters
       against the model
     - ``test_cache_cases``
   * - ``CacheCnpBehindCompletionEveryQp``
     - 64 resident QPs at ``TB_SHIFT`` 0, ``HOLDOFF`` 32. In every cycle k a completion of QP
       k mod 64, and at k + 1 a CNP of that QP, for 6,000 cycles. ``o_rx_ready`` stays high
     - ``test_cache_cases``
   * - ``CacheMarksRoundRobin``
     - A CE mark every cycle in turn over 512 resident QPs, ``NP_INTERVAL`` 500 ticks,
       ``i_cnp_ready`` high, ``SWEEP_INTERVAL`` 96. ``o_rx_ready`` stays high, requests and counters
       against the model
     - ``test_cache_cases``
   * - ``CacheMarksAfterMiss``
     - A QP out of the cache with a CE mark offered every cycle behind a fill of 300 and of 1,500
       cycles. ``o_rx_ready`` must rise again while the marks go on. The time from the R beat to the
       rise is logged, because the specification gives no bound for it
     - ``test_cache_cases``
   * - ``CacheCnpBehindCompletion``, ``CacheCnpBehindCompletionVisit``,
       ``CacheCnpBehindCompletionDoorbell``
     - 200 resident QPs at ``TB_SHIFT`` 0. A CNP 0 to 24 cycles behind a completion of its QP
       (alone, in the cycle of a sweeper visit of the QP, or with a doorbell of the QP a cycle
       before), and a probe 0 to 16 cycles after the CNP, measured as in ``PerfCnpToRate``.
       Completions of 150 QPs of class 1 are offered in nine cycles in ten or more around the CNP,
       and class 1 is paused from 12 cycles before the completion until the probe's grant so that
       the probe never waits for a grant slot. The cut rate must be usable within 20 cycles
     - ``test_cache_cases``
   * - ``CacheReplayRaceEveryInput``
     - Small build. A QP out of the cache gets one CE mark whose 8-cycle fill lands within three
       cycles of a sweeper visit of the QP, and its held completion, a doorbell, a CE mark and a CNP
       arrive from two cycles before to three after the R beat, 14 QPs. Read-backs, counters,
       written-back slots against the model, no node left after the drain
     - ``test_cache_cases``
   * - ``CacheMissHitVictimStore``
     - ``RaceMissHitVictim``, then both QPs of the race are pushed out of the cache and their slots
       must hold the model's contexts
     - ``test_cache_cases``
   * - ``SlowCommandsDuringFill``
     - Small build. One QP is evicted six times by CE marks of five valid QPs of its set, and each
       time its receive events park behind a 1,500-cycle fill. A read, a modify, a destroy (with a grant out, so the stray completion
       clears a tombstone), a create, a destroy and a read are written a third of the way into the
       fills. At least three events must be parked ahead of each ``CMD`` write. Read-backs and
       counters against the model
     - ``test_slow``
   * - ``SlowDestroyParkedDoorbell``
     - Small build, four rounds. A doorbell of an idle QP parks behind a 1,500-cycle fill, a destroy
       is written halfway through the fill and a create follows. The doorbell goes first, so the
       node becomes a tombstone. A grant may be presented until the destroy's DONE (its completion
       is then stray), none after it, and the create waits for the tombstone
     - ``test_slow``
   * - ``SweepRaceCeMark``
     - The only QP (``QP_COUNT`` 1, ``TB_SHIFT`` 0) gets pairs of CE marks at random gaps. The first
       of each pair asks for a CNP and the second, 1 to 10 cycles later, is inside
       ``NP_INTERVAL``. The first marks land at every phase from -8 to 8 cycles of a visit's due
       time, which is counted from the cycle after the write of ``CTRL.ENABLE``. The visit's count
       in ``SWEEP_VISITS`` is not used as the reference, because a mark at or just after the due
       edge may hold the visit back a few cycles. ``SWEEP_VISITS`` must never count a visit before
       its due time, nor after the next visit falls due. Review case 4
     - ``test_sweep``
   * - ``SweepLimitUnderCompletions``
     - 256 QPs at the sweep limit (``TB_SHIFT`` 0, ``SWEEP_INTERVAL`` 96), every QP backlogged with
       64-byte grants, so a completion is offered in at least 90% of cycles. Over two passes no
       visit falls more than 16 behind one every ``SWEEP_INTERVAL`` and ``SWEEP_LATE`` stays clear
     - ``test_sweep``
   * - ``SweepLimitFastStore``, ``SweepLimitSlowStore``
     - Small build, ``QP_COUNT`` 256, ``SWEEP_INTERVAL`` 96 and ``TB_SHIFT`` 0, so
       ``QP_COUNT * SWEEP_INTERVAL`` equals ``3 * 2^(13 + TB_SHIFT)``. After the scrub every visit
       of the first pass misses. With 600 cycles of memory latency no visit falls more than 16
       behind one every ``SWEEP_INTERVAL`` and ``SWEEP_LATE`` stays clear. With 1,000 cycles the
       pass runs late and ``SWEEP_LATE`` is set, but not before the limit has run out
     - ``test_sweep``
   * - ``SweepLateHeldReads``, ``SweepLateHeldBelowBound``
     - Small build, 1,280 QPs on 1,024 lines (``SWEEP_INTERVAL`` 96, ``TB_SHIFT`` 3), none created, so
       the visits keep fetching after the first pass. ``i_axi_arready`` is held low from 3,000 cycles
       into the second pass for 2,000 cycles more or less than the bound of 32,768, and then the
       store answers at once, so the visits catch up. ``SWEEP_VISITS`` is read every 128 cycles
       against one visit due every ``SWEEP_INTERVAL`` cycles from one interval after the enable, and
       must fall behind by the hold less nine intervals (eight fetch slots take visits ahead of the
       held reads). With the longer hold ``SWEEP_LATE`` must be raised by 2,000 cycles after the
       release and not before a visit can be past the bound, with the shorter it must stay clear
     - ``test_sweep``
   * - ``SweepLateFirstPassHeld``
     - At the sweep limit (``QP_COUNT`` 256, ``SWEEP_INTERVAL`` 96, ``TB_SHIFT`` 0) reads are held in the
       first pass for 6,000 cycles, so visits wait more than the bound of 4,096. The first pass is
       timed as a whole, must be counted within ``7 * 2^12`` cycles of the enable, and
       ``SWEEP_LATE`` must stay clear
     - ``test_sweep``
   * - ``SweepLateSlowStore``
     - The same configuration with every read taking 1,500 cycles, so the first pass takes about
       48,000 cycles. ``SWEEP_LATE`` must be raised, not before ``7 * 2^12`` cycles after the enable
       and not after the pass's last visit is counted
     - ``test_sweep``
   * - ``SweepLateClearUnderLoad``
     - 128 of 256 QPs created before the enable and backlogged with 64-byte grants (a completion
       offered in at least 90% of cycles), CNPs and some CE marks on them, the other 128 fetched
       from a store answering in 300 to 500 cycles. Over two passes no visit may wait half the bound
       and ``SWEEP_LATE`` must stay clear
     - ``test_sweep``
   * - ``SweepMeetsMarksAndCnps``
     - ``QP_COUNT`` 16, ``TB_SHIFT`` 0, ``NP_INTERVAL`` 48, ``HOLDOFF`` 0. In rounds of one pass each,
       QP 5 gets a CE mark and a CNP in either order and then a second mark and a second CNP, in
       consecutive cycles starting -12 to 12 cycles from its visit's due cycle, while handled CNPs of
       QPs 1, 9 and 13 (the same way) take the remaining cycles. Each second mark is inside the interval
       and must be suppressed. Read-back every round. Refused receive cycles can move the events, so
       the rounds go on (at most 90) until every offset from -8 to 8 in both orders has had its first
       event accepted or refused there
     - ``test_np_sweep``
   * - ``SweepStaleReadAndEviction``
     - Small build, ``QP_COUNT`` 1,088, ``TB_SHIFT`` 3, ``NP_INTERVAL`` 0, five valid QPs in each of 13
       cache sets. Over two passes each victim gets a CE mark 150 cycles before its visit, and then
       either a read whose stamp falls 7 to 31 cycles after the visit's due cycle, or CE marks of the
       other four QPs of its set, twice, 1 to 36 cycles after it, with or without a second mark of the victim
       first. Read-backs exact, and at least four victims must be written back within 64 cycles of
       their visit's due cycle
     - ``test_np_sweep``
   * - ``SweepRandomWithEvictions``
     - Small build, ``QP_COUNT`` 1,088, ``TB_SHIFT`` 3, ``NP_INTERVAL`` 0, five valid QPs in each of 16
       cache sets, reads of 20 to 200 cycles. Random receive events over the 80 QPs in about two
       cycles of three, transmit work, and a read 24 cycles after each visit of a valid QP or else
       every 300 cycles, for 60,000 cycles. Read-backs exact, with at least 1,000 evictions, half the
       reads with ``np_stale`` certain and ten of them set
     - ``test_np_sweep``
   * - ``SweepStaleLineReused``
     - Small build, ``QP_COUNT`` 1,088, ``TB_SHIFT`` 3, ``NP_INTERVAL`` 0, five valid QPs in each of 7
       cache sets, two passes. The four other QPs of a victim's set get a CE mark, then the victim,
       and the victim's visit sets its ``np_stale``. From 4 cycles after the visit's due cycle the
       four others are read, so that their fills push lines out of the set, and then the victim.
       Read-backs exact, so no QP may show another's ``np_stale``
     - ``test_np_sweep``
   * - ``SweepVisitThenRecreate``
     - ``QP_COUNT`` 16, ``TB_SHIFT`` 2, ``HOLDOFF`` and ``TIMER`` 16, ``NP_INTERVAL`` 8. QP 5 is cut long
       before its visit, which finds the hold-off over and the CNP age past the interval. In 13 rounds
       QP 5 is destroyed and created again from 0 to 24 cycles after the visit's due cycle, and a CNP
       and two CE marks follow the create at once. The CNP falls in the create's hold-off and must be
       ignored, the first mark asks and the second must not. CE marks of QPs 1, 9 and 13 take the
       remaining cycles
     - ``test_np_sweep``
   * - ``SweepStaleAcrossWrap``
     - ``QP_COUNT`` 32, ``TB_SHIFT`` 0, ``NP_INTERVAL`` 4,096. QPs 1, 5, 9 and 13 get CE marks 1,000 to
       9,000 ticks apart, and about one in eight 2^16 to 2^16 + 4,000 ticks after the last, where
       only ``np_stale`` makes it ask. Handled CNPs and CE marks of QPs 17, 21, 25 and 29 (the same
       way) take the remaining cycles. 150,000 cycles, read-backs every 20,000, and ``o_rx_ready``
       must stay high outside the reads
     - ``test_np_sweep``
   * - ``SweepEndsHoldoff``
     - ``QP_COUNT`` 8, ``TB_SHIFT`` 0, ``HOLDOFF`` and ``TIMER`` 32. In 80 rounds QP 5 gets a CNP whose
       hold-off ends -6 to 6 cycles from its visit's due cycle, then two CNPs two cycles apart from
       -6 to 6 cycles of it, while CE marks of QP 1 take the remaining cycles. Counters and a read-back
       every round, with both hold-off outcomes seen
     - ``test_np_sweep``
   * - ``SweepUnderCnpFlood``
     - ``QP_COUNT`` 4, ``TB_SHIFT`` 4, ``HOLDOFF`` 0, ``SWEEP_INTERVAL`` 96. A handled CNP in every cycle
       for one of the four QPs for 12,000 cycles, so every visit meets cuts of its QP. ``o_rx_ready``
       must never be low, counters and read-backs against the model
     - ``test_np_sweep``
   * - ``SweepOneQpEveryCycle``
     - ``QP_COUNT`` 4, ``TB_SHIFT`` 4, ``NP_INTERVAL`` 0, ``HOLDOFF`` and ``TIMER`` 64. QP 2 takes a
       receive event in every cycle for 20,000 cycles, 70% CE marks and 30% CNPs, most of them in the
       hold-off. Its visits must be counted within ``SWEEP_INTERVAL`` cycles of their due cycles,
       ``o_rx_ready`` must never be low, and requests, counters and read-backs must match the model
     - ``test_np_sweep``
   * - ``SweepFloodReset``
     - The flood of ``IncastOneWayShift0`` for 6,000 cycles and a reset in it. After the scrub and
       the same creates, 12,000 cycles more of the flood with ``o_rx_ready`` never low, and requests,
       counters and read-backs against the model
     - ``test_np_sweep``
   * - ``OrderCompletionModifySameCycle``
     - A modify (alternating rates) of a QP whose completion with a byte firing comes 0 to 15
       cycles after the ``CMD`` write, 32 rounds, read-back each round. The completion and the
       command's stamp must meet within one cycle at least once (L5)
     - ``test_order``
   * - ``OrderCommandsDuringWriteBack``
     - A read, modify, destroy, create and modify of one QP, each written while the QP's write-back
       waits 300 cycles for its BRESP, with a CNP of the QP right after the ``CMD`` write. No read of
       its slot before the BRESP, read-backs and counters against the model
     - ``test_order``
   * - ``LoopTwoSenders``
     - Small build, two senders at the line rate into one port that marks with RED from 8 KB to
       every packet at 20 KB, with 300 cycles of feedback delay plus the queueing delay. Each
       sender's share of the port over the last third of the run must lie between 0.45 and 0.55,
       and the queue must average below 20 KB. The same loop around the reference model alone is
       run beside it for comparison
     - ``test_loop``
   * - ``MeasurePacing``, ``MeasureRxThroughput``, ``MeasureSinglePacketMessages``
     - 2,000 packets at 1%, 10%, 50% and 100% (64 B and 1 KB, the 1% 1 KB point both at the build's
       ``TPB`` and against a line 16 times faster); 4,096 resident QPs; single-packet messages over
       4,096 QPs, no lost grant slot and at least 0.95 grants per cycle
     - ``test_measure`` (``make measure``)
   * - ``MeasureGrantRateManyQps``
     - 4,096 QPs of eight classes, 3,072 backlogged and paced 1,024 to 262,144 cycles apart, 1,024
       with random bursts at the line rate, 40,000 cycles without and 20,000 under a CNP flood: no
       lost grant slot
     - ``test_measure`` (``make measure``)
   * - ``MeasureWheelSlotCascade``
     - 3,000 resident QPs go idle with ``t_next`` 50,000 cycles ahead and get a doorbell each, so
       their nodes fall due within a few thousand cycles, while 4 QPs run at the line rate and a
       receive event comes every cycle. ``o_rx_ready`` must stay high, no grant slot may be lost
       and every node must be granted (review case 30 at the ports)
     - ``test_measure`` (``make measure``)
   * - ``MeasureGrantRateOneSlot``
     - All 4,096 QPs of the large build, ``TPB`` at one cycle per byte and ``SLACK`` 0. Each QP
       sends once and its completion carries as many bytes as cycles remain to its next due time,
       which puts every next due time in one 1,024-cycle level-1 slot about 24 slots ahead (half
       the QPs in one cycle, the others spread over the slot). Doorbells then give every QP a node
       with a 64-byte allowance, placed at least two slots ahead. From 64 cycles before the slot for
       6,144 cycles, no grant slot may be lost and every node must be granted
     - ``test_measure`` (``make measure``)
   * - ``HoldNoneFourQps``, ``HoldNoneManyQps``
     - Receive events in every cycle (half CE marks, a fifth CNPs) over 4 or 4,096 resident QPs,
       with grants and completions on all 4 (``RATE_MIN`` at 1/32 of the line, so that a cut QP is
       granted within the drain) or on 48 of them, ``HOLDOFF * 2^TB_SHIFT`` of 32 cycles.
       ``o_rx_ready`` must stay high in every cycle, no order hold may occur, and
       ``CACHE_MISSES`` must not move. Counters and 24 read-backs against the model
     - ``test_hold``
   * - ``HoldStartDense``, ``HoldStartLight``
     - 6,144 QPNs on 4,096 lines. One evicted QP gets a 9,000-cycle fill (every other read takes 4 to
       12 cycles) and eight receive events, while resident QPs get a receive event in every cycle,
       or in every fourth. Every hold must start after one of the slow QP's events has waited 1,024
       accepting cycles, and must end within 4,096 cycles of the fill. Counters and read-backs
     - ``test_hold``
   * - ``HoldEndsWithoutInput``
     - The same with dense traffic. Once a hold is seen, every input not yet taken is withdrawn, and
       the hold must end after the fill returns with no input offered
     - ``test_hold``
   * - ``HoldHandBackHeld``
     - The same with a 6,000-cycle fill while ``NODE_QUOTA[1]`` is 1 and its node is out as a grant,
       so doorbells of 15 other class 1 QPs are handed back. ``i_dbr_ready`` stays low until
       1,500 cycles after the fill, then rises on its own. The hold must end within 4,096 cycles of
       that, and the hand-backs must match the model
     - ``test_hold``
   * - ``HoldOutOfRangeTransmit``
     - Completions and doorbells with QPNs at or above ``QP_COUNT``, every 70 cycles among receive
       events in every cycle, first with no slow read (no hold allowed), then during a 7,000-cycle
       fill (the hold must end). ``CPL_STRAY`` and ``DB_INVALID`` against the model
     - ``test_hold``
   * - ``HoldCommandWithEvents``
     - 48 commands (modify, read, destroy, create) of one QP while its CE marks and CNPs arrive in
       three cycles of four, ``NP_INTERVAL`` 0, so a mark before the destroy asks for a CNP and one
       after it is suppressed as invalid. The model places each command by ``CMD_STAMP``, and the
       log gives how many events of the QP were taken one or two cycles from the stamp
     - ``test_hold``
   * - ``HoldCommandWaits``
     - As ``HoldStartDense``, with a read of a resident QP written 20 cycles into the order hold. The
       hold must still be on at the ``CMD`` write, and the read's stamp must not lie more than two
       cycles before the end of the hold
     - ``test_hold``
   * - ``HoldReset``
     - As ``HoldStartDense`` until a hold is seen, then a reset 200 cycles into it. After the scrub,
       four resident QPs get a receive event in every cycle for 4,000 cycles with grants, with
       ``RATE_MIN`` at 1/32 of the line so that a cut QP is granted within the drain. No hold, no
       cycle with ``o_rx_ready`` low, no miss, counters and read-backs against the model
     - ``test_hold``
   * - ``HoldRandomSlowInOrder``, ``HoldRandomSlowJitter``
     - Seven valid QPs in each of 40 cache sets (280 QPs thrashing four ways), random receive
       events, doorbells and completions, reads taking 6,000 cycles, or 2,000 to 6,000. Counters,
       equations and 40 read-backs (rate bounds included), at least 100 evictions, every hold
       ended, and no hold without a read outstanding or recently returned
     - ``test_hold``
   * - ``IncastPortsOpen``
     - ``QP_COUNT`` twice the cache lines, ``SWEEP_INTERVAL`` 96, ``TB_SHIFT`` 4 (5 in the large
       build), ``NP_INTERVAL`` 0, ``TPB`` 50, ``HOLDOFF`` 8, reads of 50 to 300 cycles. 48 QPs at
       random QPNs get a CE mark offered in every cycle for 20,000 cycles, work for three of them
       every 100 cycles and a read command every 2,000. Outside cycles in which all three inputs are
       low, ``o_cpl_ready`` and ``o_db_ready`` must not stay low for more than 412 cycles (the
       slowest read, the 48-cycle bound of a posted NP update and a margin), no offered completion or
       doorbell may wait longer, and every read must be done within 824 cycles. Every mark asks for
       a CNP, so ``CNP_SENT`` must equal ``CE_RX``
     - ``test_incast``
   * - ``HoldLeaveRecent``, ``HoldLeaveRecentSlowReads``
     - The incast of ``IncastPortsOpen`` for 30,000 cycles with work for three QPs every 50 cycles,
       reads of 50 to 300 cycles, or of 900 to 2,500 with ``NODE_QUOTA`` 2 in every class and
       ``i_dbr_ready`` low for 3,000 of every 4,000 cycles. No RTL assertion, every per-QP check of
       the model, counters and read-backs of the 48 QPs
     - ``test_incast``
   * - ``IncastOneWayShift0`` to ``IncastOneWayShift4``
     - ``QP_COUNT`` 64 with QPs 0 to 63 created in order, so that QPs 0, 4, ..., 60 share a cache
       way, ``TB_SHIFT`` 0 to 4, ``SWEEP_INTERVAL`` 96, ``HOLDOFF`` 0, ``TIMER`` 64, ``NP_INTERVAL``
       0, ``TPB`` 200 and ``i_cnp_ready`` high. From 2,000 cycles after the enable a CE mark in every
       cycle, 97% on QPs 0, 8, ..., 56 and the rest on QPs 4, 12, ..., 60, for 20,000 cycles, and then
       for 9,216 more on QPs 0, 8, ..., 56 alone. ``o_rx_ready`` must never be low and no miss may
       occur. Requests, counters and read-backs against the model with the visits followed, so each
       of QPs 4, 12, ..., 60 must show the ``np_stale`` that a visit under the flood set
     - ``test_incast``
   * - ``IncastOneWayMisses``
     - ``QP_COUNT`` 2,048, ``TB_SHIFT`` 4, reads of 50 to 300 cycles. QPs 0 to 63 created in order,
       then 48 QPs at random QPNs from 1,024 up. A CE mark in every cycle, 97% on QPs 0, 8, ..., 56
       and the rest on the 48, which miss, with work for three of the 48 every 100 cycles and a read
       every 2,000, for 20,000 cycles. The bounds of ``IncastPortsOpen`` apply, and there must be at
       least 100 misses
     - ``test_incast``
   * - ``MixReceiveRandom``
     - Four resident QPs (``QP_COUNT`` 4), 16 windows of 1,500 cycles with a receive event in nearly
       every cycle. Each window draws its own mix of CE marks and CNPs, how often they meet a
       completion or doorbell of their QP one cycle before, in or after its cycle, the extra
       doorbells, the completion latency, ``NP_INTERVAL`` (0 to 16), ``HOLDOFF`` (8 to 16 ticks at
       ``TB_SHIFT`` 2) and ``TPB`` (zero or the line). ``o_rx_ready`` must stay high in every
       cycle and ``CACHE_MISSES`` must not move. Read-backs of every QP and counters after each
       window, and at least 20 meetings of each kind of mark with each port at each offset
     - ``test_mix``
   * - ``MixCompletionMarkCnp``
     - The same four QPs, six windows of 1,000 cycles. Every completion and doorbell is taken with a
       CE mark of its QP in the same cycle, followed by a CNP of that QP one or two cycles later (or
       a second mark and then the CNP). ``o_rx_ready`` must stay high. At least 40 and 20 of the
       two shapes with a completion, 20 and 10 with a doorbell
     - ``test_mix``
   * - ``MixTransmitThenCnp``
     - As ``MixCompletionMarkCnp`` without CE marks. A CNP of the QP comes in the cycle of each
       completion and doorbell, or one or two cycles after it. ``o_rx_ready`` must stay high, at
       least 40 CNPs in the cycle of a completion and 40 one cycle after it, 20 and 20 for doorbells
     - ``test_mix``
   * - ``MixManyQpsCnpBehind``
     - 64 resident QPs (``QP_COUNT`` 64) at ``TB_SHIFT`` 4 with ``HOLDOFF`` 2 to 4, 10 windows of
       1,500 cycles of random shape over groups of up to 8 QPs, in which CNPs come 1 to 4 cycles
       behind a completion or doorbell of their QP, alone, in pairs, after a CE mark in the cycle
       of the completion, and around it. ``o_rx_ready`` must stay high, at least 20 CNPs at each
       offset from 1 to 4 behind each port, and read-backs and counters after each window
     - ``test_mix``
   * - ``TargetRxFourQps``, ``TargetRx64Qps``, ``TargetRx4096Qps``
     - 4, 64 or 4,096 resident QPs (``QP_COUNT`` the same, so sweeper visits hit) with
       ``HOLDOFF * 2^TB_SHIFT`` at 32 cycles. Three fixed seeds, each with a zero ``TPB`` and the line's
       (4,096 QPs only zero), 1,500 or 2,000 cycles each. A receive event in every cycle (CE marks, CNPs
       and others), every QP (1,024 of the 4,096) backlogged with completions back 1 to 8 cycles after
       their grants and a node held before each window, a doorbell offered in every cycle, and CNPs
       planned 0 to 4 cycles behind completions and doorbells of their QP. ``o_rx_ready`` must stay
       high, at least 10 CNPs at each offset behind each port, no miss, read-backs and counters after
       each window
     - ``test_targets``
   * - ``TargetRxBelowCondition``
     - The 64-QP traffic of ``TargetRx64Qps`` with ``HOLDOFF * 2^TB_SHIFT`` at 16, 8 and 0 cycles. The
       cycles with ``o_rx_ready`` low are logged only. At least 20 handled cuts must come closer to the
       previous cut of their QP than the condition allows (28 cycles at ``TB_SHIFT`` 2, because the
       hold-off is counted in whole ticks), and the model checks hold
     - ``test_targets``
   * - ``TargetCnpBehindDoorbell``, ``TargetCnpBehindDoorbellLoaded``
     - The ``PerfCnpToRate`` measurement with the CNP 1 to 14 cycles behind a doorbell of its QP. The
       doorbell either takes a node, and the completion of its grant (more work left) is the probe, or
       merges into a QP whose grant is out, and the held completion is the probe, 0 or 8 cycles after
       the CNP. 200 QPs, idle line, or 150 of them in class 1 backlogged with a completion offered in
       every cycle and a doorbell of one of them in every free cycle (loaded). Class 1 is paused
       around each trial so the probe never waits for a grant slot. A loaded pair whose delay puts the
       cut past the target runs up to three times, and the smallest delay counts. The cut rate must be
       usable within 20 cycles
     - ``test_targets``
   * - ``TargetCnpBehindCompletionLoaded``
     - The same loaded ports, with the CNP 3 cycles before to 14 after a completion of its QP. The
       completion is the probe up to its own edge, a doorbell 0, 4 or 8 cycles after the CNP after it
     - ``test_targets``
   * - ``TargetTransmit4096Qps``
     - 4,096 resident QPs of eight classes, all backlogged with 64-byte grants at a zero ``TPB``,
       completions back 2 to 8 cycles after their grants, a doorbell offered in every cycle, sweeper
       visits, no receive traffic. Over 6,000 cycles ``o_cpl_ready`` and ``o_db_ready`` must be high in
       every cycle, completions must be offered in nine cycles in ten, and no grant slot may be lost.
       No miss, read-backs and counters after the drain
     - ``test_targets``
   * - ``TargetOrderReads40k``, ``TargetOrderReadsJitter40k``
     - The traffic of ``HoldRandomSlowInOrder`` (280 QPs thrashing 40 sets) behind reads of 40,000
       cycles, or of 5,000 to 40,000 returning out of order. Counters, equations and 40 read-backs
       against the model, at least 100 evictions, no hold without a read outstanding or recently
       returned, and every hold ended within 4,096 cycles of the last read issued before its end
     - ``test_targets``

Order hold at the ports
-----------------------

The order hold is seen at the ports as a cycle in which ``o_rx_ready``, ``o_cpl_ready`` and
``o_db_ready`` are all low while ``CTRL.ENABLE`` is set. ``test_hold`` watches every cycle and numbers
the accepting cycles, those in which a receive event, completion or doorbell is taken. Sweeper
visits and commands count as accepting cycles too but cannot be seen, so a wait is credited with one
visit per ``SWEEP_INTERVAL`` cycles and two more, and no command runs while a hold is checked.

At the first cycle of each hold the watch looks for an event taken at least 1,024 accepting cycles
earlier that can still be waiting. An event can be waiting if the first read of its slot returning
after its acceptance is still out, or came back less than 302 cycles before the hold, which leaves
time for a parked list to replay. In the random tests a resident QP's event may wait behind a lane
that other misses fill, so any read out or recently returned counts there. The specification gives
no bound on how soon a hold ends after its reads return, so the tests allow 4,096 cycles, which
only tells a late end from none.

Three tests aim at cases from the review of the order hold. ``HoldCommandWithEvents`` offers receive
events of a QP in the cycles around its command's stamp. ``HoldOutOfRangeTransmit`` sends
completions and doorbells that never touch a context while a hold may be raised.
``HoldHandBackHeld`` keeps ``i_dbr_ready`` low with doorbells handed back while a hold waits for its
fill, then raises it without looking at ``o_db_ready``, which is the condition the specification
puts on the end of a hold.

When inputs are withdrawn, a receive event already presented stays presented. The specification
states the hold-until-taken rule for the block's outputs only, and the receive intake asserts it for
``i_rx_valid`` too.

Grant slots and CNP latency at the ports
----------------------------------------

The grant throughput tests account for every cycle of the grant port with ``i_gnt_ready`` high. A
cycle carries a grant offer, a CNP request, or nothing. An idle cycle is a lost grant slot if the
model holds a node of an unpaused class that has been eligible for 16 cycles or more, because a lone
node must be offered within 16 cycles of becoming eligible and a node that old cannot be waiting for
the pipeline. A node counts as eligible from the later of its latest possible due time (within the
pacer tolerance) and 8 cycles after its doorbell or 24 after its completion, as the specification
defines it, and a class that was paused counts its nodes as eligible from its resume at the earliest.
An event taken while an earlier event of its QP is still in the block starts when that one
finishes, so a doorbell finishes 8 cycles and a completion 24 cycles after the later of its own
acceptance and that finish. A handled CNP counts as finished 20 cycles after its acceptance, the
bound on a hit. Sweeper visits cannot be seen at the ports, and the model does not follow their
schedule, so they are not accounted.
The tests fail on any lost slot and log the grant rate and the idle cycles by the age of the oldest
eligible node (``GrantSlots`` in ``gv_measure.py``).

The CNP latency can be seen at the ports only through the QP's next doorbell or completion, because
events of one QP take effect in acceptance order and so a probe taken after the CNP must always use
the cut rate. ``PerfCnpToRate`` sets ``TPB`` and ``SLACK`` to zero, so every node is due at once and
a probe's grant follows its acceptance by a fixed number of cycles. For each offset ``d`` from 0 to
24 it runs the probe without a CNP and then ``d`` cycles after one. If the probe is held at the port
or its grant comes later than without the CNP, the cut was not yet usable at ``d`` plus that extra
delay. The largest such sum is the latency, and it must not exceed 20 cycles.

Requirement targets and corner cases
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target or case
     - Tests
   * - Lazy catch-up equals the stepwise model
     - Every read-back, most directly ``RpCatchUpFastToAdditive``, ``RpCatchUpAdditiveToHyper``
   * - No event lost, duplicated or reordered per QP
     - Model checks in every test, under misses in ``MissEvictTraffic``, under slow fills in
       ``SlowOneQp*`` and ``SlowRandomJitter``, with commands behind slow fills in
       ``SlowCommandsDuringFill`` and ``MissCommandsSlowJitter``
   * - Counter equations
     - ``check_counters`` at the end of every traffic test
   * - Rate bounds
     - Every read-back, ``RpRateFloor``
   * - Receive throughput (4 to 4,096 QPs)
     - ``PerfRxFourQps``, ``PerfRxManyQps``, ``MeasureRxThroughput``, ``MixReceiveRandom``,
       ``MixCompletionMarkCnp``, ``MixTransmitThenCnp``
   * - One grant per cycle
     - ``PerfGrantRate``, ``PerfGrantRateFourQps``, ``PerfGrantRateLongIntervals``,
       ``MeasureSinglePacketMessages``, ``MeasureGrantRateManyQps``
   * - CNP latency
     - ``PerfCnpToRate``, ``PerfCnpToRateDecayed``, ``PerfCnpLatency``
   * - The same targets with the completion and doorbell ports at full rate, and order behind reads of
       40,000 cycles
     - ``TargetRxFourQps``, ``TargetRx64Qps``, ``TargetRx4096Qps``, ``TargetRxBelowCondition``,
       ``TargetTransmit4096Qps``, ``TargetCnpBehindDoorbell``, ``TargetCnpBehindDoorbellLoaded``,
       ``TargetCnpBehindCompletionLoaded``, ``TargetOrderReads40k``, ``TargetOrderReadsJitter40k``
   * - Pacing accuracy
     - ``PerfPacing*``, ``MeasurePacing``
   * - CNP for a context being written back
     - ``OrderEventDuringWriteBack``, ``MissEvictTraffic``
   * - Catch-up over all three phases
     - ``RpCatchUpFastToAdditive``, ``RpCatchUpAdditiveToHyper``
   * - QP idle past the wrap
     - ``PerfIdlePastWrap``
   * - Class paused while its slots expire
     - ``TxPauseWhileDue``, ``TxDestroyCreatePaused``, ``TxPauseCascade``, ``TxDestroyPausedFarNode``,
       ``TxDestroyBehindPausedHead``, ``TxPausedDestroyMix``, ``TxPausedDestroyQuota``,
       ``TxPausedDestroyBusyPort``
   * - Pause of ``CNP_TC`` with a full CNP queue
     - ``TxPauseCnpClassFullQueue``
   * - DWRR shares under pause and resume
     - ``TxDwrrEightfoldPause``
   * - QP destroyed with events pending
     - ``TxDestroyWhileWaiting``, ``TxDestroyInFlight``, ``HoldCommandWithEvents``,
       ``SlowCommandsDuringFill`` (``CmdOrderByStamp`` has reads and modifies only)
   * - Full CNP queue
     - ``NpQueueFull``
   * - Full tombstone table
     - ``CmdTombstoneTableFull``, ``TxTombstoneTableFull``
   * - Commands behind a fill or a write-back of their QP
     - ``SlowCommandsDuringFill``, ``OrderCommandsDuringWriteBack``, ``MissCommandsSlowJitter``
   * - Closed loop
     - ``LoopTwoSenders``

Design review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Case
     - Tests
   * - 1
     - ``TxCnpNextToCompletion``, ``TxDoorbellOvertakes``, ``RpHoldoffZero``, ``CmdOrderByStamp``
   * - 2
     - ``TxDestroyInFlight``, ``TxDestroyCreatePaused``
   * - 3, 14
     - ``TxQuotaHandBack``
   * - 4
     - ``SweepRaceCeMark``, and CE storms in ``NpStormOneQp`` and ``NpStormManyQps``
   * - 5, 12
     - ``PerfCnpToRate``, ``PerfCnpToRateDecayed``, ``PerfCnpLatency``
   * - 6
     - ``RegStatic``
   * - 7
     - ``ResetMidTraffic``, ``ResetMidScrub``, ``ResetWithFillOutstanding``,
       ``CmdScrubInvalidatesCache``, ``ErrFillResponse``, ``ErrWriteResponse``, ``ErrReadArHeld``,
       ``ErrEvictionWriteBack``
   * - 8, 11
     - ``PerfGrantRate``, ``PerfGrantRateLongIntervals``, ``MeasureSinglePacketMessages``,
       ``MeasureGrantRateManyQps``
   * - 9, 17
     - ``PerfIdlePastWrap``, ``MissEvictTraffic``, ``SweepLimitFastStore``, ``SweepLimitSlowStore``,
       ``SweepLateHeldReads``, ``SweepLateSlowStore``
   * - 10
     - ``PerfPacingLine1K``, ``PerfPacingLine64``
   * - 13
     - ``TxDoorbellOvertakes``
   * - 15
     - ``PerfIdlePastWrap``
   * - 16
     - ``PerfRxFourQps``, ``PerfRxManyQps``
   * - 18
     - ``PerfGrantRate``, ``PerfGrantRateFourQps``, ``MeasureGrantRateManyQps`` (CNP flood during the
       measurement)

Cases of the cache and scheduler revision
-----------------------------------------

The revision of the context cache, the wheel and the arbiter added cases 13 to 17 to the review.
Their tests drive the ports only, so they run unchanged on any cache or wheel behind the same
interface.

.. list-table::
   :header-rows: 1
   :widths: 8 42 50

   * - Case
     - What it covers
     - Tests
   * - 13
     - A replay draining while events of its QP are appended
     - ``RaceReplayAppend``, and with a sweeper visit and every input at once in
       ``CacheReplayRaceEveryInput``
   * - 14
     - A miss and a hit on the victim line in one cycle, and a CE mark followed by a miss that picks
       its line
     - ``RaceMissHitVictim``, with the written-back slots in ``CacheMissHitVictimStore``, and
       victims with events in flight under a miss every cycle in ``CacheVictimLastWords``
   * - 15
     - A command followed by CE marks of its QP
     - ``RaceCommandThenMarks``, with marks around the stamp in ``HoldCommandWithEvents``, and on a
       QP out of the cache in ``CacheCommandOnMissingQp``
   * - 16
     - CNP latency sweep, and receive throughput at and below the cut-loop condition
     - ``PerfCnpBehindCompletion``, ``PerfCnpBehindVisit``, ``PerfCnpBehindQueuedCompletion``,
       ``PerfCnpToRate``, ``PerfRxCutLimitFourQps``, ``PerfRxCutLimitManyQps``,
       ``MixManyQpsCnpBehind``, ``CacheCnpBehindCompletion``, ``CacheCnpBehindCompletionVisit``,
       ``CacheCnpBehindCompletionDoorbell``, ``CacheCnpBehindCompletionEveryQp``,
       ``CacheMarksRoundRobin``
   * - 17
     - Every scheduler node in one level-1 slot
     - ``MeasureGrantRateOneSlot``, and ``PerfGrantRateOneSlot`` with half the nodes

Cases of the dispatch stage
---------------------------

A review of the dispatch stage raised the cases below. Each has one test in ``test_review`` on the
large build, checked against the model (read-backs, counters and their identities), and none may
trip an RTL assertion or hang.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``ReviewReplayIntoFullCutQueue``
     - 6,144 QPs on 4,096 lines, ``HOLDOFF`` 0. Handled CNPs of resident QP A in 20 consecutive
       cycles fill the cut queue, while a CNP of QP Z, evicted just before, misses behind a store
       answering in 4 to 8 cycles. Z's CNP enters at offsets -10 to 14 from the burst, and its fill
       must land inside the burst in at least four rounds
   * - ``ReviewReplayIntoFullCplWindow``
     - The lane T form. CNPs of resident QPs A to D in consecutive cycles, each QP's completion a
       cycle after its CNP, and the completion of Z (evicted with its grant out) at offsets -4 to 9.
       Z's completion must miss in at least four rounds
   * - ``ReviewVisitBehindHeldCompletions``
     - 64 QPs at ``TB_SHIFT`` 0 and ``SWEEP_INTERVAL`` 96, ``i_cpl_valid`` high in every cycle for
       20,000 cycles (48 backlogged QPs, and completions with a QPN at or above ``QP_COUNT`` in the
       gaps). Completions are taken in every 1,000 cycles, the visits taken fall short of those due
       by no more than 4,096 cycles' worth, and ``SWEEP_LATE`` stays clear
   * - ``ReviewFillBesideDoorbell``
     - 6,144 QPs, 200-cycle reads. A fill of X's set lands while doorbells come in every cycle for
       QPs of the set and others. X has a grant out and gets a doorbell at offsets -6 to 9 from the
       fill and its completion (more work 0) a cycle later, so the BUSY_DB rule must schedule X again
       and X must get another grant
   * - ``ReviewCommandParkedWithReplays``
     - 6,144 QPs, 300-cycle reads. A create of a QP that was never resident, while CE marks of six
       untouched QPs and of one evicted valid QP miss from 16 cycles before to 16 after the ``CMD``
       write. The create ends OK and reads back as the model has it, and every mark is counted as the
       model decides
   * - ``ReviewCnpLatencyBehindSameQpCuts``
     - Measured as in ``PerfCnpToRate`` (``HOLDOFF`` 0, ``TB_SHIFT`` 0, zero ``TPB``). Six CNPs of
       QP A in consecutive cycles, then a CNP of idle QP Z and a doorbell probe of Z 0 to 23 cycles
       later. The cut rate of Z must be usable within 20 cycles
   * - ``ReviewCnpLatencyBehindBankCuts``
     - The same with CNPs of six other QPs in turn in every cycle from 12 cycles before Z's CNP to 12
       after it, so every bank sees cuts, and a completion (more work 0) and a CNP of a seventh QP in
       the two cycles before Z's CNP
   * - ``ReviewVisitsMissingSlowStore``
     - 261,120 QPs at ``TB_SHIFT`` 10 and ``SWEEP_INTERVAL`` 96, reads of 1,200 cycles, so most
       visits miss, and a completion offered in every cycle for 30,000 cycles. The share of cycles
       with ``o_cpl_ready`` high and the visits taken are logged, because the specification bounds
       neither with such a store. Completions must be taken in every 2,000 cycles
   * - ``ReviewCommandAfterRefusal``
     - 6,144 QPs, ``HOLDOFF`` 0. QP 40 is evicted and its slot answers reads in 600 cycles, so its
       CNPs, one in every cycle for 1,200 cycles, fill the receive lane's share of the ordering queue
       and close ``o_rx_ready``. Read, modify, destroy and create of a resident QP, and read and
       modify of QP 40, are written 0, 40 and 200 cycles after the port has been low for 8 cycles in
       a row. Each must be done within 2,000 cycles of the ``CMD`` write, and the port must be low in
       the 12 cycles before every write

Cut queue cases
---------------

These tests load the cut path with handled CNPs of one QP or of several, mostly at ``HOLDOFF`` 0,
where a QP can be cut in every cycle, and check the three targets at the ports. A node's eligibility
and the finish of each event are taken from the interface specification (Scheduling and pacing), as
the model computes them.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and check
   * - ``CutBehindOtherQpCuts``
     - QPs 9 and 10 at ``TB_SHIFT`` 4, zero ``TPB`` and ``SLACK``. For n from 0 to 16, CNPs of QP 10
       in n consecutive cycles, then a CNP of QP 9 whose grant is out, and QP 9's completion (more
       work) offered one cycle after that CNP is taken. QP 9's next grant must be presented within
       60 cycles of its CNP. A second trial per n offers a doorbell of idle QP 10 one cycle after its
       last CNP instead, and its grant must be presented within 44 cycles of that CNP with the
       allowance of all n cuts. The cycles from the CNP to the grant and past the bound are logged
       per n
   * - ``CutFloodFourQps``
     - Four QPs of four classes with endless work, ``GRANT_BYTES`` 1,000, ``NP_INTERVAL`` 0,
       completions 1 to 3 cycles after their grants carrying exactly the allowance, and a receive
       event in every cycle for a random one of them, half CNPs and half CE marks, for 12,000 cycles.
       The sweeper visits none of them in the window. No grant slot may be lost and ``o_rx_ready``
       must stay high
   * - ``CutBehindCompletionEveryQp``
     - 64 QPs with endless work, zero ``TPB``, 100-byte grants, ``HOLDOFF`` 2 at ``TB_SHIFT`` 4. Every
       completion is offered one cycle after its grant and a CNP of its QP one cycle after the
       completion is taken, for 6,000 cycles. ``o_rx_ready`` must stay high
   * - ``TargetRxHoldoffZero``, ``TargetRxHoldoffZero4096Qps``
     - The mixed traffic of ``test_mix`` over 4 backlogged QPs (1,024 of 4,096) at ``TB_SHIFT`` 4,
       ``TIMER`` 64, ``TPB`` 200: a receive event in every cycle (20% CNPs, 50% CE marks), receive
       patterns of a QP around half its completions and doorbells, ten windows of 2,000 cycles (five
       for 4,096 QPs) with ``NP_INTERVAL`` stepping through 0 to 8. Over 4,096 QPs the receive events
       stay on one or two random QPs for up to 200 cycles at a time, because spread evenly they
       seldom load the cuts of any one QP. ``o_rx_ready`` must stay high
   * - ``CutRunTwoCyclesApart``
     - QP 10 of 64 at ``TB_SHIFT`` 0, ``TIMER`` 1, ``HOLDOFF`` 0, zero ``TPB`` and ``GRANT_BYTES``
       60,000. For n from 1 to 16, CNPs of QP 10 in n cycles two apart, so that their stamps lie two
       firings apart, and a doorbell of QP 10 with 1,000 bytes one cycle after the last. The
       doorbell finishes at most 28 cycles after the last CNP, and its grant must be presented at
       most 16 cycles after that. A modify sets QP 10 back to the line rate before each trial
   * - ``TargetRxShortTimer``, ``TargetRxShortTimerAllCnps``
     - Four resident QPs at ``HOLDOFF`` 0, ``SWEEP_INTERVAL`` 384 and ``TPB`` 200, and a receive event
       in every cycle for a random one of them, half CNPs and half CE marks (every one a CNP in the
       second test). For each (``TB_SHIFT``, ``TIMER``) pair of (2, 1), (2, 2), (3, 2), (4, 4),
       (0, 1), (0, 2) and (0, 4), ten windows of 2,000 cycles with ``NP_INTERVAL`` stepping through 0
       to 8. ``o_rx_ready`` must stay high. Refused cycles that follow 31 NP array writes in 32 cycles
       are logged apart, to tell a refusal for the NP array from one for the cut queue, and they fail
       the test as well
   * - ``TargetRxShortTimerMixed``
     - The same pairs over the mixed traffic of ``test_mix``, half CNPs and half CE marks, with the
       four QPs backlogged and receive patterns of a QP around half its completions and doorbells
   * - ``CutChainTimerOneTick``, ``CutChainTimerTwoTicks``, ``CutChainRateMin``, ``CutChainLongTick``,
       ``CutChainHoldoff``, ``CutChainTickWrap``
     - 40 trials each (8 in ``CutChainTickWrap``) over four resident QPs of class 0, with the
       settings in the table below. A trial sends 1 to 16 CNPs of one QP, each 0 to 10 firings after
       the one before, with CNPs of the other three QPs in some of the cycles between, and a doorbell
       of the QP one cycle after its last CNP. In two trials of five the QP's grant is out when the
       chain starts, and its completion, with or without more work, is offered in the cycle of one of
       the CNPs or the next. Every grant of the QP must be presented within 16 cycles of its node's
       eligibility, and its allowance and due time must agree with the model. The four QPs are read
       back after each trial, and ``o_rx_ready`` must stay high. A grant is not checked when a
       sweeper visit of its QP fell due in the 64 cycles before the finish of the event that
       scheduled it, because no finish of a visit is specified. Each test also fails when it misses
       its coverage: cuts within 20 cycles of the previous cut of their QP at each number of firings
       the time base allows in that span, catch-ups that reach additive increase or ``RATE_MAX``,
       cuts clamped to ``RATE_MIN``, completions and visits between two cuts, and chains across the
       tick wrap
   * - ``CutChainCompletionAfter``
     - The settings of ``CutChainTimerOneTick``. The QP's grant is out with more work, and 15 CNPs of
       the QP come with fixed gaps of 1 to 9 cycles or two cycles apart. In half the trials its
       completion is offered d cycles after the last CNP, d from 0 to 31. In the other half it is
       offered with the fifth CNP, and the completion of the grant that follows is offered d cycles
       after the last CNP or one cycle after that grant, whichever is later. The grants are checked
       as in the other chain tests
   * - ``CutBurstOneQp``
     - QP 10 of 64 at ``TB_SHIFT`` 4, ``TIMER`` 64, ``HOLDOFF`` 0, ``NP_INTERVAL`` 0, zero ``TPB``,
       ``RATE_MIN`` 0x100 and ``GRANT_BYTES`` 60,000. ``SWEEP_INTERVAL`` is 6,144, so no visit of the
       QP falls in the test. For n from 1 to 24, CNPs of QP 10 in n consecutive cycles and a doorbell
       with 1,000 bytes one cycle after the last. The doorbell finishes at most 27 cycles after the
       last CNP, and its grant must be presented at most 16 cycles after that. A modify sets QP 10
       back to the line rate before each trial, and the cycles past the bound are logged per n
   * - ``CutRunCompletionAmong``
     - QP 10 of 64 at ``TB_SHIFT`` 0, ``TIMER`` 1, ``HOLDOFF`` 0, zero ``TPB`` and ``GRANT_BYTES``
       60,000, with its grant out for its last 1,000 bytes. 15 CNPs of QP 10 come two cycles apart,
       or with the gaps 4, 2, 1, 1, 3, 5, 3, 1, 3, 9, 9, 2, 3 and 2. The completion (no more work) is
       offered with CNP k, for k from 0 to 14, and a doorbell with 1,000 bytes one cycle after the
       last CNP. The doorbell's grant must be presented within 16 cycles of its node's eligibility,
       taken from the finish rules as in the chain tests. A trial that meets a sweeper visit or a
       miss of QP 10 fails as a test defect
   * - ``CutRunFiringCompletionAmong``
     - As ``CutRunCompletionAmong`` with ``BYTE_THRESH`` 1,000, so that the completion's 1,000 bytes
       apply a byte firing between two cuts
   * - ``RxAllCnpsFourQps``
     - As ``TargetRxShortTimerAllCnps``, at (``TB_SHIFT``, ``TIMER``) (0, 1), (0, 2) and (1, 4)
   * - ``CutFloodBesideTransmit``
     - 64 QPs of eight classes at ``TB_SHIFT`` 4, ``TIMER`` 64, ``HOLDOFF`` 0 and zero ``TPB``, all
       backlogged with one-byte packets and ``GRANT_BYTES`` 1,000. Every completion comes 1 or 2
       cycles after its grant, a doorbell is offered in every cycle (half of them for QPs 60 to 63),
       and a CNP of one of QPs 60 to 63 comes in every cycle, so the cut path and lane T work on the
       same QPs at full rate. For 20,000 cycles ``o_rx_ready`` must stay high, no grant slot may be
       lost, and every grant of QPs 60 to 63 must be presented within 16 cycles of its node's
       eligibility as in the chain tests. No visit of those QPs falls in the window

.. list-table:: Settings of the chain tests
   :header-rows: 1
   :widths: 28 10 8 10 10 12 22

   * - Test
     - ``TB_SHIFT``
     - ``TIMER``
     - ``HOLDOFF``
     - ``STAGE_F``
     - ``ALPHA_GAIN``
     - Other
   * - ``CutChainTimerOneTick``
     - 0
     - 1
     - 0
     - 1
     - 4
     - ``RATE_AI`` 0x20000
   * - ``CutChainTimerTwoTicks``
     - 0
     - 2
     - 2
     - 0
     - 0
     - ``RATE_MAX`` 0xC0000, ``RATE_MIN`` 0x10000, byte firing at every completion, paced grants,
       a visit of each QP every 384 cycles
   * - ``CutChainRateMin``
     - 1
     - 3
     - 1
     - 2
     - 10
     - ``RATE_MIN`` 0x60000
   * - ``CutChainLongTick``
     - 4
     - 1
     - 0
     - 0
     - 7
     - ``RATE_MIN`` 0x10000, paced grants, a visit of each QP every 384 cycles
   * - ``CutChainHoldoff``
     - 2
     - 4
     - 4
     - 0
     - 2
     - ``RATE_AI`` 0x4000
   * - ``CutChainTickWrap``
     - 0
     - 3
     - 0
     - 1
     - 3
     - Every chain starts 4 to 64 cycles before the 16-bit tick wraps

Each test reads back the QPs it used and checks the counters against the model after a drain.

Event order around close cuts
-----------------------------

``test_rp_order`` checks that every event of a QP still takes effect in acceptance order when its
cuts come close together and its other events fall between them. One to eight QPs are resident at
``HOLDOFF`` 0, with ``QP_COUNT`` equal to their number and ``SWEEP_INTERVAL`` 96, so a QP is
visited every ``96 * QP_COUNT`` cycles. The receive port carries runs of two to eight CNPs of one QP, mostly
one to three cycles apart, and runs of different QPs interleave. Some runs are placed around the due
cycle of a visit of their QP. The engine holds every completion and releases it into a gap of at
most four cycles between two CNPs of its QP when such a gap comes within 40 cycles, and doorbells
are planned into such gaps as well. A completion carries a random byte count, zero included, and a
random more-work flag. In two bursts of three, read commands of random QPs run beside the traffic.

Each test runs one (``TB_SHIFT``, ``TIMER``) pair through six rounds of two bursts of 3,000 cycles.
A round sets its own QP count, ``STAGE_F`` (0 and 1 in the first two rounds), ``ALPHA_GAIN``,
``ALPHA_INIT``, ``RATE_AI``, ``RATE_HAI`` and ``RATE_MAX``, and a ``RATE_MIN`` high enough that cuts
clamp, and ``SLACK`` (0, 8 or 64 ticks). The first burst of a round uses a ``BYTE_THRESH`` of 1 to
4,000, so most completions apply a byte firing, and the second the reset value, so few do. ``TPB``
is zero or paces a grant of 4 KiB at the line rate 8 or 32 cycles on in the first burst, and one of
64 KiB 16 or 32 cycles on in the second. A modify sets most QPs to a random rate before each burst. After the burst the block settles, every QP is read back and the counters are
checked. The model also checks each grant's allowance, which must equal the value for the ``rc``
left by the completion that scheduled its node.

.. list-table:: Settings of ``test_rp_order``
   :header-rows: 1
   :widths: 30 10 10 50

   * - Test
     - ``TB_SHIFT``
     - ``TIMER``
     - Other
   * - ``RpOrderShift0Timer1``
     - 0
     - 1
     - ``RATE_MIN`` 0x20000 to 0x90000
   * - ``RpOrderShift0Timer2``
     - 0
     - 2
     - As above
   * - ``RpOrderShift1Timer1``
     - 1
     - 1
     - As above
   * - ``RpOrderShift2Timer3``
     - 2
     - 3
     - As above
   * - ``RpOrderShift4Timer64``
     - 4
     - 64
     - ``RATE_MIN`` 0x1000 to 0x30000, ``ALPHA_INIT`` mostly 8 to 128, ``ALPHA_GAIN`` 6 to 10 and
       sparser runs, because within a burst only byte firings recover a QP. Only the lighter
       ``TPB`` of each burst, because grants at such rates would be paced thousands of cycles apart

A test also fails when it misses its coverage. It needs at least 200 cuts that come 1, 2 and 3
cycles after the previous cut of their QP, 150 completions and 100 doorbells taken between two cuts
of their QP at most four cycles apart (40 of the completions with a byte firing), 20 visits due
between such cuts, 200 clamped and 200 unclamped cuts, 500 grants whose allowance is checked
exactly, and 200 completions with a byte firing and 200 without. Visits are counted at their due
cycles, which the block may pass by a few cycles, and no miss may occur.

Protocol-model cases
--------------------

The counterexamples of the Murphi models (see the design description) have these directed tests.

.. list-table::
   :header-rows: 1
   :widths: 12 38 50

   * - Case
     - Test
     - What it checks
   * - L1
     - ``OrderCnpAroundCompletion``
     - CNPs from three cycles before to three cycles after a completion of the same QP, every offset
       reached, contexts and grant times against the model
   * - L4
     - ``OrderCompletionDoorbellBanks``
     - Completions and doorbells of different QPs 0 to 12 cycles apart, at least five pairs per offset
   * - C2
     - ``OrderEventDuringWriteBack``
     - A completion and a CNP while the QP's write-back waits for its BRESP, one read of its slot after
       the BRESP
   * - L3
     - ``OrderMarksPastQueuedCuts``
     - CE marks among queued cuts with ``HOLDOFF`` 0, per-QP results (refusals are logged)
   * - C1
     - ``OrderStalledLookupThenCnp``
     - A completion held at lookup and a CNP of its QP one cycle later
   * - L2
     - ``NpTwoMarksBackToBack``
     - Two CE marks of one QP in consecutive cycles
   * - C3 b
     - ``SlowReplayWhileFillEvicts``
     - Fills of a set return while a list of that set replays
   * - C3 c
     - ``SlowHitAsFillReturns``
     - Hits of a resident QP in every cycle around a fill of its set
   * - L5
     - ``OrderCompletionModifySameCycle``
     - A completion and a modify of one QP with stamps in the same cycle

Before the counters are read, the ``Slow`` tests wait until the counters account for every CE mark
and CNP accepted, because a mark or CNP parked behind a fill leaves nothing for the model to wait
for. A miss while a list replays has its own test, ``SlowMissDuringReplay``. The ``Slow`` tests reach a
set through the fold of the QPN described in the cache design, and they check that the intended
misses, fills and write-backs happened at the AXI port, so a changed fold fails them rather than
letting them pass without reaching their case.

Bounded proofs
--------------

``make formal`` runs every task of every ``dv/formal/*/*.sby`` in its own folder under
``build/formal``, ``JOBS`` at a time, and prints each task's result, depth and seconds. Only a pass
counts. A failed or unknown result, an error, a missing status file or a task still running after
``FORMAL_TIMEOUT`` seconds (900 by default) fails the target, and so does a tree without a ``.sby``
file. The files are found by name, so a new proof joins by adding its folder. CI runs the target
beside lint and elaboration, and ``.ci/run`` stops before the checks if ``sby`` or a solver that an
``[engines]`` line names is not on ``PATH``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 10 10 46

   * - Proof
     - Task
     - Depth
     - Seconds
     - The same properties in Verilator
   * - ``dv/formal/order_queue``
     - ``bmc``
     - 14
     - 36
     - Partly, see below
   * - ``dv/formal/order_queue``
     - ``cover``
     - 14
     - 13
     - Cover points only
   * - ``dv/formal/wheel``
     - ``slots4``
     - 16
     - 61
     - The properties of ``gv_wheel_formal`` (nothing invented or duplicated, never early, class
       order by effective due cycle, release within ``PROGRESS``), in the ``sva`` variant of
       ``dv/unit/wheel``
   * - ``dv/formal/wheel``
     - ``slots8``
     - 16
     - 65
     - As above
   * - ``dv/formal/key_order``
     - none
     - 1
     - under 1
     - None, the simulations use the compare tree itself

The seconds are from the CI run of ``.ci/run`` on an 8-core machine that other runs kept busy,
except for the key order proof, which is newer than that run and takes under a second in ``make
formal``. It proves ``key_older`` of ``gv_cache_pkg``, a compare tree, equal to the subtraction of
the two sequence numbers for every pair of keys.

The wheel proof wraps ``gv_wheel_levels`` with 8 nodes and 2 classes, 4 or 8 slots a level, and
checks at the release port into the ready lists. Step 17 took more than 8 minutes, so the depth
is 16. The progress property cannot fire within that depth, so progress rests on the concurrent
assertion in the unit testbench. The ready lists, the node pool and the insert skids lie outside
the proof.

Every property of the ordering-queue proof is also a concurrent assertion. The ``sva`` variant of
``dv/unit/order_queue`` runs them in Verilator under random legal stimulus with 2, 4 and 72 lists,
beside ``a_replay_in_order``, ``a_replay_after_go``, ``a_one_list_per_stream``,
``a_done_all_replayed``, ``a_reserve_kept`` and ``a_empty_nothing_parked`` of the queue itself.

Gate-level simulation
---------------------

``make gates`` runs the netlist that ``make synth`` leaves in ``SYNTH_DIR``
(``results/asap7/gavotte_cc_large/base/1_2_yosys.v``, or the file given as ``GATES_NETLIST``) in
Icarus. The netlist is compiled with the ASAP7 RVT cell models and ``empty.v`` from the flow's
platform folder, and with the macro models listed in ``rtl/gv_macros.f``. Icarus takes them with
``-gno-specify``, because it cannot parse every specify block of the cell models and no delays are
simulated, and with ``-gsupported-assertions``, which drops the concurrent assertions of the macro
models. The RTL assertions are not in a netlist at all. Before compiling, the runner
(``dv/gates/run.py``) fails if the netlist or any model holds an ``initial`` block or ``$readmem``,
so every flop and macro word starts at X. The two simulations below then run side by side on the
one compiled model, and the target fails unless both pass.

The reset check (``dv/gates/test_gate_reset.py``) holds every input idle, with the stream valids
low and the readies of the output streams and of AW, W and AR high. It drives ``i_rst_n`` low for
one edge, the shortest reset the specification allows, and samples the outputs in the read-only
phase of every cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycles
     - Check
   * - Before the first edge
     - At least one control output is X, which shows that the state starts unknown
   * - From the reset edge to edge 1
     - The outputs behind the reset gate are 0
   * - 1,000 cycles from edge 2 (``GATES_IDLE_CYCLES``)
     - Every control output is 0 or 1, and those that idle inputs cannot raise are 0. Every payload
       output is known while its valid is high

The control outputs are ``o_pready``, ``o_pslverr``, the three input readies, the three output
valids, the AXI ``AWVALID``, ``WVALID``, ``ARVALID``, ``BREADY`` and ``RREADY``, and ``o_irq``.
Every other output is the payload of one of these (``o_prdata`` of ``o_pready``). The check reads
the port list from the netlist and fails if a control output is missing or an output is neither.
Without any reset it fails, with every gated output X.

The top-level test (``GATES_TEST``, by default ``test_order.OrderMarksPastQueuedCuts``) runs with
cocotb on Icarus in the same environment and against the same model as in Verilator, after the
bench's reset of 8 cycles from X. It uses the top's ports only. It creates 40 QPs and reads each
back, grants 300 packets of QP 0 against completions, sends 180 CNPs and 90 CE marks, takes the CNP
requests that the marks ask for, and reads every counter.

These results are from ``make gates`` on the netlist of ``make synth`` of the present design
(241,368 cells and 819 macros) at seed 1, on an 8-core machine that other runs kept busy. The
netlist simulates at about 18 cycles a second. A netlist of an intermediate design, whose arbiter
picked among per-outcome copies selected by flags from unreset flops, failed both checks with
``o_gnt_valid`` at X, which is why that arbiter was not kept.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Step
     - Result
     - Time
   * - Compile
     - Done
     - 71 s
   * - Reset check
     - Pass, 14 control outputs and 27 payload outputs checked
     - 74 s
   * - ``OrderMarksPastQueuedCuts``
     - Pass
     - 760 s

Cover points
------------

Each cover point below is hit by the named test by construction. The run does not yet collect
functional coverage, so a changed test could drop one without notice.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - Points
   * - Registers
     - Every address read and written, each rule at edge and past edge, strobes, static in all
       three conditions
   * - Commands
     - Each opcode, each error code, busy write, DONE clear, stamps inside the window with events
       of the same QP before and after
   * - NP
     - Request, interval, full, invalid, range drop, other, consecutive marks
   * - RP
     - Handled, hold-off, invalid, gains 0, 4 and 10, floor, cap, each phase, phase change inside one
       catch-up, ``t_stage`` saturation
   * - Transmit states
     - IDLE to BUSY, BUSY to BUSY_DB, BUSY_DB with a no-work completion, zero bytes, hand-back,
       stray, tombstone freed by the arbiter and by a completion, full tombstone table
   * - Arbiter
     - Pause of a data class, pause of ``CNP_TC`` with an empty and a full CNP queue, pause while
       nodes move down the wheel, DWRR with three classes and with quanta 8 to 1 under pause
   * - Reset and errors
     - Reset in traffic, in a scrub, with a fill outstanding, one-cycle pulse, first-cycle access and
       first-cycle receive event, fill and write errors

Status
------

The table gives the result of ``make test ONLY="tests"`` (every top-level test, both builds, seed 1)
on the design in which one QP's cuts can issue in consecutive cycles and pass some sweeper visits
and completions. 199 tests passed and 8 failed, all of them known issues. The unit folders were not
run on this design, so their row and the rows marked as earlier give the result of the design with
the dispatch stage.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Test
     - Result
   * - Every unit folder under ``dv/unit``, including ``cache_skid`` rebuilt for the dispatch stage,
       ``cut_queue`` and the chained cuts of ``test_rp_cut``
     - Pass. Behind queued completions and doorbells of other QPs, the new rate comes 18 cycles after
       the CNP's acceptance behind a completion of its QP and 12 behind a doorbell
   * - ``MixReceiveRandom``, ``MixCompletionMarkCnp``, ``MixTransmitThenCnp``, ``MixManyQpsCnpBehind``
     - Pass (they failed on the entry rule before the dispatch stage)
   * - ``TargetRxFourQps``, ``TargetRx64Qps``, ``TargetRx4096Qps``
     - Pass (before the dispatch stage ``o_rx_ready`` was low in 2,821, 2,124 and 1,146 cycles)
   * - ``CacheCnpBehindCompletionEveryQp``, ``CutBehindCompletionEveryQp``, ``CutFloodFourQps``,
       ``TargetRxHoldoffZero``, ``TargetRxHoldoffZero4096Qps``
     - Pass with the leader window and chained cuts of the cut path (before it, ``o_rx_ready`` was low
       in 238 and 773 of 6,000 cycles in the first two, and the flood lost 6,177 grant slots in
       12,000 cycles)
   * - ``CutBehindOtherQpCuts``, ``SweepUnderCnpFlood``
     - Pass. Before one QP's cuts could issue in consecutive cycles, the doorbell behind 16
       back-to-back CNPs of its QP was granted 1 cycle past its bound, and ``o_rx_ready`` was low in
       676 of 12,000 cycles under the CNP flood with sweeper visits
   * - ``CutRunTwoCyclesApart``, ``TargetRxShortTimer``, ``CutChainTimerTwoTicks``,
       ``CutChainRateMin``, ``CutChainLongTick``, ``CutChainHoldoff``, ``CutChainTickWrap``
       (``make test ONLY="tests/test_cuts tests/test_rp"``, large build)
     - Pass with the chain link. The doorbell behind n CNPs two cycles apart is granted 2 cycles
       after its latest finish for every n up to 16, half-CNP receive traffic is never refused, and
       every grant of a chain comes at most 11 cycles after its node's eligibility. Before the chain
       link the doorbell came 2, 9 and 16 cycles after its latest finish for n = 1 to 3 and 7 cycles
       later for each further CNP (107 at n = 16), ``o_rx_ready`` was low in 1,584, 3,773, 2,300
       and 25 of 20,000 cycles at (``TB_SHIFT``, ``TIMER``) (2, 1), (0, 1), (0, 2) and (0, 4), and
       the chain tests at ``TIMER`` 2 and 3 found grants up to 25 cycles past their bound and
       ``o_rx_ready`` low in up to 178 cycles (98 in the tick-wrap test)
   * - ``CutChainTimerOneTick``
     - Passes at seeds 1, 4 and 5 (``make test SEED=4 ONLY=tests/test_cuts.CutChainTimerOneTick``). On
       the earlier design seeds 4 and 5 failed, with one grant 1 and 4 cycles past its bound
   * - ``CutChainCompletionAfter``, ``CutBurstOneQp``, ``CutRunCompletionAmong``
     - Pass. Before, 23 of 447 chain grants were 1 or 2 cycles past their bound, the doorbell behind
       n CNPs in consecutive cycles was granted 2n + 28 cycles after the first CNP against a bound of
       n + 43, and the doorbell behind a run with a completion among the CNPs came up to 2 cycles late
   * - ``TargetRxShortTimerAllCnps``, ``RxAllCnpsFourQps``, ``SweepUnderCnpFlood``
     - Pass. With every receive event a handled CNP, ``o_rx_ready`` was low in 2,041 and 2,021 of
       20,000 cycles at ``TB_SHIFT`` 0 with ``TIMER`` 1 on the earlier design, and in 676 of 12,000
       under the flood with sweeper visits
   * - ``TargetRxShortTimerMixed``
     - Fails. Over the mixed traffic ``o_rx_ready`` is low in 38, 1 and 1 of 20,000 cycles at
       (0, 1), (2, 1) and (0, 4) (3 to 779 on the earlier design)
   * - ``CutRunFiringCompletionAmong``
     - Passes. With the completion applying a byte firing, the cut behind it is written 27 or 28
       cycles after its CNP (``test_firing_completion_between_cuts``), but every doorbell's grant stays
       within the bound that the finish rules give, because the completion ahead of the cut may finish
       up to 24 cycles after the cut before it
   * - ``PerfGrantRateFourQps``
     - Fails. Under a CNP flood over 4 QPs the grant port idles in 6 of 3,000 cycles with a node
       eligible for 16 cycles or more, and in 2 without the flood (39 and 2 on the earlier design)
   * - ``PerfGrantRate``
     - Fails. Under the CNP flood the grant port idles in 1 of 2,000 cycles while QP 78 has been
       eligible for 17 cycles (cycle 14,332), because its completion waited in the main window for
       the TX write of a sweeper visit of its QP. Without the flood it reaches 0.989 with no lost
       slot. It passed at seed 1 on the earlier design, which lost slots the same way at seed 2
   * - ``CutFloodBesideTransmit``
     - Fails. ``o_rx_ready`` is low in 4,344 of 20,000 cycles, 689 grant slots are lost and 248 of
       810 grants of the cut QPs are up to 17 cycles past their bound (8,063, 1,609 and 380 of 801 up
       to 49 cycles past on the earlier design). With no transmit traffic it is never low
   * - ``ReviewCommandAfterRefusal``
     - Passes. The port closes 199 cycles into the burst and stays low until every write. Commands
       of the resident QP are done 216 to 432 cycles after the write, and those of QP 40 in 816 to
       1,032, behind its 600-cycle read
   * - ``TxPauseCascade``
     - Fails. While a class is paused, 10 of 34,000 cycles are lost for a lone node of another class
       (23 before the dispatch stage)
   * - ``TargetTransmit4096Qps``
     - Fails. ``o_db_ready`` is low in 1,640 of 6,000 cycles and ``o_cpl_ready`` in 70, 62 of them
       for sweeper visits. No grant slot is lost (0.988 grants per cycle)
   * - ``ReviewCnpLatencyBehindSameQpCuts``, ``ReviewCnpLatencyBehindBankCuts``
     - Pass. Before the leader window, the cut rate behind six cuts of another QP in consecutive
       cycles (``HOLDOFF`` 0) was usable only 24 cycles after the CNP
   * - ``TargetRxBelowCondition``
     - Pass. At 16, 8 and 0 cycles ``o_rx_ready`` is low in 279, 373 and 356 of 1,500 cycles (logged
       only, measured before the dispatch stage)
   * - ``TargetCnpBehindDoorbell``, ``TargetCnpBehindDoorbellLoaded``, ``TargetCnpBehindCompletionLoaded``
     - Pass. The cut rate is usable at most 12, 17 and 17 cycles after the CNP (measured before the
       dispatch stage). The loaded figures include a few cycles by which the background moves the
       probe either way
   * - ``ReviewVisitsMissingSlowStore``
     - Pass. ``o_cpl_ready`` is high in 0.946 of 30,103 cycles and 207 visits are taken against 313
       due (logged only)
   * - ``CutBehindOtherQpCuts``, ``CutFloodFourQps``, ``CutBehindCompletionEveryQp``,
       ``TargetRxHoldoffZero``, ``TargetRxHoldoffZero4096Qps`` (run alone on the design with the
       dispatch stage)
     - Fail. QP 9's grant comes 44 cycles after its CNP for n up to 4, then 8 cycles more per cut of
       QP 10 ahead of it, past the bound from n = 7 (77 cycles past at n = 16). QP 10's grant comes
       past its bound from n = 3 (106 cycles at n = 16). Under the flood the grant rate is 0.052 per
       cycle with 6,177 lost slots in 12,000 cycles and ``o_rx_ready`` low in 4,742. Behind
       completions of every QP ``o_rx_ready`` is low in 773 of 6,000 cycles, and at ``HOLDOFF`` 0 in
       the mixed traffic in 44 of 20,000 cycles over 4 QPs and 16 of 10,000 over 4,096
   * - ``PerfGrantRateOneSlot`` and the other top-level tests, including ``test_cache_cases``,
       ``test_targets`` and ``test_review``
     - Pass
   * - ``MeasureGrantRateOneSlot``, ``MeasureGrantRateManyQps``, ``MeasureSinglePacketMessages``
       (``make -C dv/tests measure``, run alone on the final wheel)
     - The first passes with no lost slot over 4,096 nodes. The others fail: 0.938 grants per cycle
       with 78 lost slots in 40,000 cycles (0.957 with 1 lost in 20,000 under a CNP flood), and 0.931
       with 591 lost slots in 9,999 cycles with single-packet messages
   * - The other tests of ``make -C dv/tests measure`` (run on earlier designs that pace and
       schedule the same way, and ``MeasurePacing*`` on the final pacer)
     - Pass, with the figures in the README
   * - ``RpOrderShift0Timer1``, ``RpOrderShift0Timer2``, ``RpOrderShift1Timer1``,
       ``RpOrderShift2Timer3``, ``RpOrderShift4Timer64``
       (``make test ONLY="tests/test_rp_order"``, large build)
     - Pass at seeds 1 to 6, in about 2.5 CPU minutes per seed for the five tests. Each test fails on
       a copy of the model that drops the byte firing of a completion taken within three cycles after
       a cut of its QP, first at a grant allowance and, with that check off, at a read-back. A copy
       that paces such a completion with the rate from before the cut fails four of the five at seed
       1 (all but ``RpOrderShift4Timer64``), at the ``t_next`` of a read-back
   * - Model self-checks (``test_gv_model.py``, 10 checks)
     - Pass

The receive-side and transmit-side random tests were run on seeds 2 to 6 on an earlier design, before
integration, and have not been run on other seeds since. ``TxRandomArbiter`` at seed
5, which then hung a create behind a paused class, passes with the paused-class walk.

The cut cases of ``test_cuts`` also ran on the small build with the first revision of the chain
link, with the same results, and the chain tests ran on seeds 2 to 5.

Known gaps
----------

* The pacing runs measure from the first grant that comes at least twice ``SLACK`` ticks after the
  first one. The first completion may raise ``t_next`` to ``now - SLACK``, and the catch-up that
  follows is allowed.
* The grant throughput check counts a node as eligible from its due time or from the doorbell or
  completion that scheduled it, whichever is later. The time the block needs to accept a
  completion is not bounded by the specification, so a throttled completion port is logged
  (completion stalls) but does not fail the test.
* The CNP latency at the ports counts from the CNP to the acceptance of the QP's next doorbell or
  completion that uses the cut rate without waiting for it. The probe's own pipeline may read the
  rate a few cycles after its acceptance, so the internal figure can be a little higher.
* Hits, misses, evictions and sweep visits are checked for presence, not predicted.
