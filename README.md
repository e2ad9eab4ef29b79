# Gavotte-CC

Gavotte-CC is the congestion-control and pacing block of a RoCEv2 RDMA NIC, in SystemVerilog. It is
the notification point (CE marks in, rate-limited CNP requests out) and the reaction point (CNPs in,
DCQCN cut and recovery per queue pair, pacing of every queue pair under per-priority PFC pause). The
large build serves 262,144 queue pairs at 400 Gb/s and the small build 16,384 at 100 Gb/s, with 159
bits of state per queue pair. Both are designed for 600 MHz on ASAP7, which synthesis does not yet
meet (see the known issues).

```
 rx events --> gv_rx_intake --> lane F: NP path --------------> gv_np (CNP queue) --+
                                        cut queue --> gv_rp_cut                     |
 APB --> gv_regs --> gv_cmd --> lane F                                              v
 completions, doorbells --> lane T: gv_catchup, byte step, gv_pacer --> gv_wheel --> gv_tc_arb --> grants,
 gv_sweeper ------------->  lane T                                                  ^          CNP requests
                          gv_ctx_tags, gv_ctx_arrays, gv_ctx_miss (AXI), gv_order_queue   i_xoff
```

The ports and registers are specified in [doc/interface.rst](doc/interface.rst), the design in
[doc/architecture.rst](doc/architecture.rst) and its unit pages, the review cases in
[doc/design_review.rst](doc/design_review.rst) and the tests in [doc/testplan.rst](doc/testplan.rst).
Software sees the block through [sw/gv_cc_regs.h](sw/gv_cc_regs.h).

## Features

| Feature | State |
|---|---|
| APB4 register file with static registers, write rules and 22 counters | In the top level, tested (`test_regs`) |
| Commands: create, modify, destroy, read with catch-up, scrub, with stamps | In the top level, tested (`test_cmd`) |
| Receive intake, CE and CNP split, range drop, one event per cycle | In the top level, tested (`test_np`, `test_perf`) |
| Notification point: suppression interval, CNP queue, full-queue accounting | In the top level, tested (`test_np`) |
| Reaction point: hold-off, 20-by-10 cut, alpha update, k-fold alpha decay tables | In the top level, tested (`test_rp`, `dv/unit/rp`) |
| Exact lazy catch-up over all three recovery phases | In the top level, tested bit for bit (`test_rp`, `dv/unit/rp`) |
| Context cache with two lanes, banked arrays, misses, write-back, ordering queue | In the top level, tested (`test_miss`, `test_errors`, `test_slow`, `dv/unit/cache`, `dv/unit/order_queue`, `dv/unit/ctx_miss`) |
| Per-QP order and progress for any memory latency (order hold, entry rule) | In the top level, tested with directed slow fills and random traffic behind slow and jittered memory (`test_slow`, `test_hold`, `dv/unit/cache`) |
| Pacer with a seeded reciprocal and remainder carry, byte allowances | In the top level, tested (`test_tx`, `test_perf`, `dv/unit/pacer`) |
| Two-level timing wheel, per-class quotas, tombstones, dead nodes freed in paused classes | In the top level, tested (`test_tx`, `dv/unit/wheel`) |
| CNP priority, DWRR over eight classes, PFC pause | In the top level, tested (`test_tx`) |
| Background sweeper, lateness per visit | In the top level, tested (`PerfIdlePastWrap`, `test_sweep`, `dv/unit/sweeper`) |
| AXI error handling (fatal, no transaction after the error) and reset in mid-traffic | In the top level, tested (`test_errors`, `test_reset`) |

## Using it

| Command | What it does |
|---|---|
| `make ci` | The CI checks: `lint`, `test`, `elab`, `formal` and `mutants` (this is the test command `.ci/run` calls) |
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint/verilator.vlt` |
| `make test` | Every unit testbench under `dv/unit` and the top-level suite under `dv/tests`, seed 1, assertions on |
| `make elab` | Yosys (`read_slang`) on both builds: latches, loops, undriven and multiply driven nets |
| `make mutants` | The planted faults of `dv/mutants/mutants.md` for the units in `dv/mutants/enabled.txt` |
| `make formal` | Every task of every `dv/formal/*/*.sby`, each in its own folder under `build/formal`, `JOBS` at a time. Prints each task's result, depth and seconds, and fails unless every task passes |
| `make model` | The Murphi protocol models in `dv/model` (needs the `rumur` package, not in CI) |
| `make synth` | ORFS synthesis of the large build on ASAP7, then slow-corner timing and a table of cells and slack per unit (needs `FLOW_HOME`, not in CI) |
| `make synth SYNTH_TOP=gv_order_queue` | The same for one module alone, with its default parameters (the large build's) |
| `make synth-timing` | The timing step and table again, on the synthesis already in `SYNTH_DIR` |
| `make -C dv/tests measure` | Long measurement runs: pacing accuracy, throughput, closed loop |

The sources are listed in `rtl/gv_large.f` and `rtl/gv_small.f`, which select the build with
`-GBUILD=1` or `-GBUILD=0`. slang and Yosys's `read_slang` need `--relax-enum-conversions` for that
parameter, which the Makefile passes. Python packages are pinned in `dv/requirements.txt`.

`.ci/run` installs what the checks need (ccache and the Python venv of `dv/requirements.txt`) and
then runs `make ci`. Lint and elaboration run beside the tests, the mutants after them, and each
check prints its seconds at the end. `JOBS` sets how many jobs run at once (the core count by
default). `make test` puts the unit folders, the two top-level builds and every top-level test in
one pool, longest first by the CPU seconds of the last run (`dv/durations.json` on a fresh clone). Each
top-level build is compiled once for all its tests. Each variant of a unit folder is a job of its
own after one compile per distinct model, and folders that build the same model share it. Only the
top module's own signals are public to the testbench, except in the unit folders whose tests read
inside the design, which keeps Verilator's optimizations. The compiler cache lets mutant copies and
folders that share RTL reuse unchanged objects. Tests in `dv/known_issues.txt` run but do not fail
the run. Their list is printed at the end, and a line that names no existing test fails it. A
compile error, a crash, a time-out, a missing results file or a filter that selects no test is a
failure. `make test ONLY="tests/test_hold unit/cache"` runs only the tests whose ids start with
these prefixes.

## Measured results

Figures come from the named targets on seed 1. Test names refer to `dv/tests` unless a unit folder is
given. The `make test` figures are from the final design. `make -C dv/tests measure` was last run in
full on the design before the light issue window, the bank scheduler's light-slot rule and the entry
changes, which do not touch pacing. `MeasureSinglePacketMessages` and `MeasureGrantRateManyQps` were
run again on the final design, and the `MeasurePacing*` tests on the pacer with 14-bit mantissas.

| Target | Requirement | Measured | Where |
|---|---|---|---|
| Receive events with resident contexts | never back-pressured, 4 to 4,096 QPs | no refused cycle with random receive traffic over 4, 256 and 4,096 QPs with `HOLDOFF * 2^TB_SHIFT >= 32` cycles, also with bursts of CNPs on consecutive QPs that run a cut almost every cycle (2,000 of 2,000 CNPs handled over 4 QPs, 10,016 of 10,016 over 4,096). With CNPs right after completions or doorbells of their own QP, `o_rx_ready` is low in 1,128 of about 24,000 cycles (`MixReceiveRandom`), 3 of 6,000 (`MixCompletionMarkCnp`) and 1 of 6,000 (`MixTransmitThenCnp`) (fails) | `PerfRxFourQps`, `PerfRxManyQps`, `test_mix` (`make test`), `MeasureRxCutsFourQps`, `MeasureRxCutsManyQps` (`make -C dv/tests measure`) |
| Grants | one per cycle whenever one is eligible | no lost slot over 96 QPs without and under a CNP flood (0.988 and 0.969 grants per cycle offered) and over 1,024 QPs with intervals beyond level 0. Lost slots under a CNP flood over 4 QPs (7 in 3,000 cycles) and with a class paused (39 in 34,000). 0.929 grants per cycle with 615 lost slots in 9,999 cycles with single-packet messages against 0.95, and 0.788 with 3,386 lost slots in 40,000 cycles (0.811 and 1,743 in 20,000 under a CNP flood) over 4,096 QPs (fails) | `PerfGrantRate`, `PerfGrantRateLongIntervals`, `PerfGrantRateFourQps`, `TxPauseCascade` (`make test`), `MeasureSinglePacketMessages`, `MeasureGrantRateManyQps` (`make -C dv/tests measure`) |
| CNP to new rate, hit, idle line | at most 20 cycles | 12 cycles from lane F to the RP write, at most 14 from the port | `dv/unit/cache` `test_resident_throughput` (`make test`) |
| CNP to new rate, hit, busy line | at most 20 cycles | 18 cycles from lane F to the RP write, at most 20 from the port, at the worst of 18 offsets between the CNP and a completion of its QP. The ports see at most 12, a lower bound, because they see the rate only through the QP's next event | `dv/unit/cache_latency`, `PerfCnpToRate` (`make test`) |
| Pacing accuracy | within 1% over 2,000 packets, 1% to 100% of line | achieved rate within 0.02% of `rc` at 1%, 10%, 50% and 100% of line, with 64 B and 1 KB packets (table below) | `MeasurePacing*` (`make -C dv/tests measure`), `PerfPacingLine1K`, `PerfPacingLine64`, `PerfPacingTenth` (`make test`) |
| Closed loop, two senders into one port | each within 10% of half the port | sending shares 0.538 and 0.467 of the port over the last 40,000 of 120,000 cycles, 10,435 B queued on average; 0.504 and 0.501 with 9,706 B over the last 16,000 of 48,000 | `LoopTwoSenders` (`make -C dv/tests measure`, and `make test` for the shorter run) |
| State per QP | at most 160 bits | 159 bits (static check in `gv_top`) | `make lint` |
| Standard cells, large build | under 120,000 without macros | 284,484 (274,704 in the previous round's final run, 347,117 before the redesign), a miss | `make synth` |
| Clock | 600 MHz on ASAP7 | worst slack -947 ps, 5,677 violating endpoints at the slow corner after synthesis and pre-placement buffering (a miss); small build -928 ps with 4,881 violating endpoints (a miss) | `make synth`, `make synth SYNTH_BUILD=small` |

Pacing accuracy, achieved rate over `rc` for a backlogged QP on the large build, each point over at
least 2,000 packets (`make -C dv/tests measure`):

| `rc` | 64 B packets | 1 KB packets |
|---|---|---|
| 1% (`0x028F6`) | 1.00014 over 2,014 packets | 1.00014 over 2,008 packets, and 1.00014 over 2,014 with `TPB` / 16 |
| 10% (`0x1999A`) | 1.00020 over 2,065 packets | 1.00020 over 2,012 packets |
| 50% (`0x80000`) | 0.99999 over 2,304 packets | 1.00019 over 2,026 packets |
| 100% (`0xFFFFF`) | 1.00012 over 2,624 packets | 1.00011 over 2,044 packets |

The 1% point with 1 KB packets takes 2.5 million cycles at the build's `TPB` (`MeasurePacingOne1KLine`,
45 minutes), so it also runs with `TPB` divided by 16, which paces the same `rc` against a faster
line.

The closed loop follows the reference documents' case of two senders at the line rate into one
port. The bottleneck marks with RED from 8 KB to every packet at 20 KB, and the feedback delay is
300 cycles plus the queueing delay. The run-time settings are in `dv/tests/test_loop.py`. The same
loop closed around the reference model alone settles at 0.499 and 0.509, and the block follows the
model's trajectory window by window. The shares are measured on the sending side, because the
port's output splits evenly between the senders even when the queue grows without bound.

The Murphi models pass (`make model`, last run in the previous round with the machine otherwise
idle): the cache model explores 1.4 million states in 55 s, the lanes model (with the cut's forward of
the main slot's RP word) 0.9 million in 31 s and the order-hold model 17,580 states in under a
second. On a machine loaded by other simulations the lanes model ran past the 300 s limit. The
models are unchanged this round. They do not encode the entry rule or the light slot's issue window.

## Known issues

Each line gives the issue and its reason. Tests listed in `dv/known_issues.txt` run in CI without failing it.

- The large build has 284,484 standard cells against the 120,000 target, after two rounds of
  redesign (347,117 before them, 280,814 after the first round, 273,060 after the second, 274,704 in
  the previous round's final run). Arrays read one entry at a time sit in macros. The largest
  remaining parts, from the per-unit runs, are the miss unit with its ordering queue and write-back
  buffer, the hazard unit, the level-0 slot lists, the two catch-up units, the pacer and the ready
  lists. The target is missed.
- Timing misses 600 MHz after synthesis: a worst slack of -947 ps with 5,677 violating endpoints at
  the slow corner (-1,784 ps and 15,980 endpoints before the two rounds of redesign, -1,373 ps and
  5,799 in the previous round's final run). The worst path runs from lane T's issue views through
  the hazard unit's check of the cut queue heads, the cut path, the bank grant and lane T's issue to
  the read enable of the main slot's tag copy. This round took the hazard unit's lane T checks
  against the inputs out and registered the order unit's counts, which moved the worst slack from
  -1,373 ps. The wheel and the arbiter lost slack in this run (-90 ps and -236 ps, from +76 and
  -17), which has not been traced. The completion port's ready, the sweeper's visit ready and lane
  T's counter strobes still depend on the bank grant in the same cycle, which ended the
  failing paths of `u_sweeper` and `u_regs` where they were traced. The per-unit table is on the Memories and synthesis page. The small
  build gives 266,566 cells, -928 ps and 4,881 violating endpoints. `make pnr` has not been run.
- The receive port still closes with every context resident when a CNP follows a completion or
  doorbell of its own QP within a few cycles. The CNP waits at the receive head until that older
  event has entered lane T (the entry rule). With the light slot's four-entry issue window a
  doorbell no longer waits in its skid for the main slot's writes, and the cycles left have not been
  traced. `test_mix` over four QPs gives `o_rx_ready` low in 1,128 of about 24,000 cycles in random
  mixes (6,359 before this round's changes), 3 of 6,000 in `MixCompletionMarkCnp` and 1 of 6,000 in
  `MixTransmitThenCnp`. `HoldReset` and the CE-mark cases pass since completions and doorbells no
  longer wait for CE marks. A change of the entry rule that let the CNP pass was reviewed and
  rejected (it opened a deadlock through the cut queue and the replays), so the remaining waits have
  to go in lane T.
- A CNP whose QP has an older doorbell or completion held in a lane T skid gets its new rate later
  than 20 cycles after acceptance (31 cycles behind a held doorbell and 39 behind a held completion,
  measured before the light window). `dv/unit/cache_skid` fails as listed. Its
  `test_cut_behind_held_skid` no longer finds a doorbell held in the skid with the light window, so
  that case has to be built another way.
- The grant port loses slots, which the requirement of one grant per cycle whenever a node is
  eligible does not allow (a lost slot is an idle cycle while a node has been eligible for 16 cycles
  or more). Under a CNP flood over 4 QPs 7 of 3,000 cycles are lost (`PerfGrantRateFourQps`), and
  with a class paused 39 of 34,000 (`TxPauseCascade`). In both a completion waits in lane T for a
  cut or a sweeper visit of its own QP. Lane T runs the updates of one QP one after another: an
  operation issues only after the previous one on its line has made its TX write, 17 cycles after
  that one issued, because nothing is forwarded between lane T operations. The specification's
  finish times chain accordingly. Forwarding has not been designed.
- With 4,096 resident QPs the grant rate is 0.788 per cycle with 3,386 lost slots in 40,000 cycles,
  and 0.811 with 1,743 lost in 20,000 under a CNP flood (`MeasureGrantRateManyQps`, `make -C
  dv/tests measure`). The wheel takes lane T's inserts too slowly. In an accounting on the design
  before the light issue window, its insert pipeline was frozen in 6,126 of 40,000 cycles while a
  cascade move held the level's push port. Lane T's insert queue then backs up, and the main slot's
  admission limit, which counts that queue, closes the completion port. The main slot itself waited
  for order, its line or a bank in only 41 cycles. The wheel has not been changed for it.
- With single-packet messages over 4,096 QPs the rate is 0.929 grants per cycle against 0.95, with
  615 lost slots in 9,999 cycles (`MeasureSinglePacketMessages`, `make -C dv/tests measure`). The
  light slot now goes first at the bank scheduler after one refused cycle (0.928 with 149 lost slots
  before the issue window). The window holds up to four accepted doorbells whose nodes are already
  due, which raised the lost slots. Doorbells still wait when a completion has booked a write on
  their bank. Putting the light slot always first gave 0.959, but then `PerfGrantRate` lost two
  slots at seed 1.
- Each sweeper visit takes a main-slot cycle, so under a full completion load one grant slot in
  every `SWEEP_INTERVAL` cycles goes to the sweeper. Visits owed are made up at one every second
  cycle.
- `NP_INTERVAL` can be written up to 65,535 ticks, but the sweep keeps `t_last_cnp` readable only
  while `NP_INTERVAL` is at most 36,864 ticks (2^16 minus the 7 * 2^12 ticks a visit may take). No
  write rule enforces that. This was found by reasoning and has no test.
- A destroyed QP's node waiting in a paused class is freed while the class stays paused, within the
  bound that the specification gives. Under a grant in every cycle from other classes, the walk that
  finds it takes the read port only after 30 refused cycles, which can cost one grant in 32 while
  such a walk runs. A walk started by a push alone gets no such share. The bounded proofs in
  `dv/formal/wheel` tie `i_xoff` low, so the walk is covered by the cocotb tests only.
- With handled cuts at 20% of receive events, receive events are refused in about 3% of cycles. The
  receive-throughput target holds when `HOLDOFF * 2^TB_SHIFT` is at least 32 cycles.
- A command holds receive events for about 20 cycles.
- Every valid victim is written back, as there is no dirty bit.
- CI misses its ten-minute aim by 2 s. The last `.ci/run` on a fresh clone with an empty HOME took
  602 s on an 8-core machine with `JOBS` at its default (8). It printed 17 s for the tools and
  packages and 585 s for `make ci`: 513 s in `make test` (64 CPU minutes), 72 s in `make mutants`,
  and 61 s for lint and 70 s for elaboration beside the tests. A synthesis run used two cores in its
  first three minutes. The longest jobs are the compiles of the two top-level builds and of
  `dv/unit/cache`.
- The coverage and formal CI targets do not exist yet. The ordering-queue and wheel proofs in
  `dv/formal` are bounded (depth 14 for the ordering queue, 20 to 24 for the wheel) and are run by
  hand. The wheel proof ran to step 22 after the paused-class walk went in.
- Every planted fault of `dv/mutants/mutants.md` (deliberate test bugs, 35 rows) is killed or
  equivalent (M016, M028, M045 and M051, with reasons in `dv/mutants/waived.txt`). The rows were run
  in this round on two designs, the lanes, miss unit and cut path rows on the design before this
  round's changes and the register file, sweeper, arbiter, wheel and ready-list rows on the design
  after the sweeper, arbiter and register changes. M049 survived until `test_dead_heads_together`
  was added to `dv/unit/tc_arb`. The light issue window, the light-slot rule, the entry changes and
  the walk's read share came later and were not covered by a rerun, apart from the units of
  `dv/mutants/enabled.txt`, which `make mutants` runs in every CI run. CI runs only those units,
  because a mutant of the cache or of the register file takes 4 to 7 minutes.
- The closed loop passes with little margin (0.467 against the 0.45 bound in the long run). The
  senders' shares differ by 7 points (0.538 and 0.467), against 1 point in the model's own loop
  (0.499 and 0.509).
- The sweep rule needs a store that answers within about `8 * SWEEP_INTERVAL` cycles. With a slower
  store visits run late and `SWEEP_LATE` is set.
- Counters show an event a little later than "two cycles" in the specification suggests: a CE mark
  accepted in cycle t is first read in `CE_RX` by an access that starts in cycle t+3. No test checks
  counter latency.
