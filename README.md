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
| Per-QP order and progress for any memory latency (order hold, dispatch stage) | In the top level, tested with directed slow fills and random traffic behind slow and jittered memory (`test_slow`, `test_hold`, `dv/unit/cache`) |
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
| `make pnr` | Layout of every unit with the stock ORFS flow, setup and hold slack at both corners, DRC and routing checks and the hierarchy checks, then `make gates` (needs `FLOW_HOME`, not in CI) |
| `make pnr PNR_UNITS="gv_tc_arb gv_sweeper"` | The same for the units of these modules only |
| `make pnr-report` | The table of the layouts in `PNR_DIR` again |
| `make gates` | The netlist of the last `make synth` in `SYNTH_DIR` in Icarus with the ASAP7 cell models: a reset from X with every input idle, and one top-level test against the model (`GATES_TEST`). About 16 minutes, needs `FLOW_HOME`, not in CI |
| `make -C dv/tests measure` | Long measurement runs: pacing accuracy, throughput, closed loop |

The block is too large for one layout, so `make pnr` lays it out unit by unit. The units are the
children of `gv_top`, with the cache's children in place of the cache and the wheel and the
arbiter in place of the scheduler, each under 40,000 cells. `syn/pnr_units.txt` lists them with
their parameters, once for both builds or once per build where the parameters differ, and the run
fails when the list misses an instance or a parent keeps cells of its own. The Layout section of
[doc/synthesis.rst](doc/synthesis.rst) describes the checks and the results.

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
given. The `make test` figures are from the final design. Of the `make -C dv/tests measure` runs,
`MeasureGrantRateOneSlot`, `MeasureGrantRateManyQps` and `MeasureSinglePacketMessages` were run on
the final wheel with its split cascade, and the `MeasurePacing*` tests on the final pacer. The other measurements were last run in full on an earlier design that paces and
schedules the same way.

| Target | Requirement | Measured | Where |
|---|---|---|---|
| Receive events with resident contexts | with all contexts resident, random traffic over 4 to 4,096 queue pairs, never backpressure receive events | no refused cycle with random receive traffic over 4, 256 and 4,096 QPs, with bursts of CNPs on consecutive QPs (2,000 of 2,000 CNPs handled over 4 QPs, 10,016 of 10,016 over 4,096), with CNPs right after completions or doorbells of their own QP (`test_mix`, `TargetRx*`, `CacheCnpBehindCompletionEveryQp`, `CutBehindCompletionEveryQp`), at `HOLDOFF` 0 (`CutFloodFourQps`, `TargetRxHoldoffZero*`) and below the hold-off condition (`TargetRxBelowCondition`). A handled CNP in every cycle over four QPs is never refused at any tested `TIMER` and `TB_SHIFT`, down to `TIMER` 1 at `TB_SHIFT` 0, with sweeper visits in the window (`TargetRxShortTimerAllCnps`, `RxAllCnpsFourQps`, `SweepUnderCnpFlood`), and neither are half CNPs and half CE marks (`TargetRxShortTimer`) or a CE flood on one cache way (`IncastOneWayShift*`, `NpOneWayFlood`). Misses: half CNPs among completions and doorbells of the same four backlogged QPs are refused in 38, 1 and 1 of 20,000 cycles at (`TB_SHIFT`, `TIMER`) (0, 1), (2, 1) and (0, 4) (`TargetRxShortTimerMixed`, fails), and a handled CNP in every cycle beside a transmit side at full rate on 64 QPs in 4,344 of 20,000 cycles with 689 lost grant slots (`CutFloodBesideTransmit`, fails; 8,063 and 1,609 on the design before the one-cycle chain) | `PerfRxFourQps`, `PerfRxManyQps`, `PerfRxCutLimitFourQps`, `PerfRxCutLimitManyQps`, `test_mix`, `TargetRx*`, `RxAllCnpsFourQps`, `CacheCnpBehindCompletionEveryQp`, `test_cuts` (`make test`), `MeasureRxCutsFourQps`, `MeasureRxCutsManyQps` (`make -C dv/tests measure`) |
| Grants | one per cycle whenever one is eligible | no lost slot over 96 QPs without a CNP flood (0.989 grants per cycle), 1 under it at seed 1 (0.958) and over 1,024 QPs with intervals beyond level 0. No lost slot with every node due in one level-1 slot (2,048 and 4,096 nodes). Lost slots under a CNP flood over 4 QPs (6 in 3,000 cycles, and 2 without the flood) and over 96 QPs (1 in 2,000) and with a class paused (10 in 34,000). Over 4,096 QPs 0.938 grants per cycle with 78 lost slots in 40,000 cycles (0.957 with 1 lost in 20,000 under a CNP flood), and 0.931 with 591 lost slots in 9,999 cycles with single-packet messages against 0.95 (fails) | `PerfGrantRate`, `PerfGrantRateLongIntervals`, `PerfGrantRateFourQps`, `PerfGrantRateOneSlot`, `TxPauseCascade` (`make test`), `MeasureGrantRateManyQps`, `MeasureGrantRateOneSlot`, `MeasureSinglePacketMessages` (`make -C dv/tests measure`) |
| CNP to new rate, hit, idle line | at most 20 cycles | 12 cycles from lane F to the RP write, at most 14 from the port | `dv/unit/cache` `test_resident_throughput` (`make test`) |
| CNP to new rate, hit, busy line | at most 20 cycles | 18 cycles from lane F to the RP write, at most 20 from the port, at the worst of 18 offsets between the CNP and a completion of its QP. 18 from the port behind a completion of its QP still queued behind completions of other QPs, 12 behind a queued doorbell. The ports see at most 17 behind a loaded completion or doorbell port, a lower bound, because they see the rate only through the QP's next event. One QP's handled CNPs chain one cycle apart for at most one timer firing and up to seven cycles apart for eight, so every cut of a run is written 12 cycles after lane F takes its CNP at every spacing from 1 to 10 cycles and for runs of 1 to 24 in consecutive cycles (`test_cut_chain_spacing`, `test_cut_chain_consecutive`, `test_cut_distance_seven_*`), and after 1 to 24 such CNPs a doorbell is granted 14 cycles inside its bound (`CutBurstOneQp`, `CutBehindOtherQpCuts`). A cut behind a completion without a byte firing, or behind a doorbell, of its QP that sits between two CNPs one cycle apart is written 20 cycles after its CNP (19 two cycles apart), and runs of 15 CNPs with such a completion among them keep every grant within its bound (`test_cut_pass`, `CutRunCompletionAmong`, `CutChainCompletionAfter`). Misses: behind a completion that applies a byte firing the cut is written 27 or 28 cycles after its CNP (`test_firing_completion_between_cuts`), and when the completion or doorbell meets a write already booked on its bank in its take cycle, 21 or 22 (`unit/cache_booked`, fails) | `dv/unit/cache_latency`, `dv/unit/cache_skid`, `dv/unit/cache`, `PerfCnpToRate`, `TargetCnpBehind*`, `ReviewCnpLatencyBehind*`, `test_cuts` (`make test`) |
| Pacing accuracy | within 1% over 2,000 packets, 1% to 100% of line | achieved rate within 0.02% of `rc` at 1%, 10%, 50% and 100% of line, with 64 B and 1 KB packets (table below) | `MeasurePacing*` (`make -C dv/tests measure`), `PerfPacingLine1K`, `PerfPacingLine64`, `PerfPacingTenth` (`make test`) |
| Closed loop, two senders into one port | each within 10% of half the port | sending shares 0.538 and 0.467 of the port over the last 40,000 of 120,000 cycles, 10,435 B queued on average; 0.504 and 0.501 with 9,706 B over the last 16,000 of 48,000 | `LoopTwoSenders` (`make -C dv/tests measure`, and `make test` for the shorter run) |
| State per QP | at most 160 bits | 159 bits (static check in `gv_top`) | `make lint` |
| Standard cells, large build | under 120,000 without macros | 241,368, a miss | `make synth` |
| Clock | 600 MHz on ASAP7 | large build: worst slack -712.9 ps, 4,265 violating endpoints at the slow corner after synthesis and pre-placement buffering, all in the context cache (a miss); small build, synthesized before the latest changes: 220,982 cells, -694.8 ps with 3,305 violating endpoints (a miss). Unit by unit after layout: see the known issues (`make pnr` fails) | `make synth`, `make synth SYNTH_BUILD=small`, `make pnr` |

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
300 cycles plus the queueing delay. The block runs as the small build with 1 KB packets and
these register values (the others at reset):
`QP_COUNT` 256, `TB_SHIFT` 2 (ticks of 4 cycles), `TPB` 201,327 (the 100 Gb/s line at that tick),
`TIMER` 100, `HOLDOFF` 100, `NP_INTERVAL` 200, `SLACK` 32, `ALPHA_GAIN` 6, `ALPHA_INIT` 1023,
`STAGE_F` 5, `RATE_AI` 0x1000, `RATE_HAI` 0x1000, `BYTE_THRESH` 0x100000, `RATE_MIN` 0x4000,
`GRANT_BYTES` 4,096 and `ALLOW_MIN` 1,024. The same
loop closed around the reference model alone settles at 0.499 and 0.509, and the block follows the
model's trajectory window by window. The shares are measured on the sending side, because the
port's output splits evenly between the senders even when the queue grows without bound.

The Murphi models pass (`make model`, run beside other simulations): the cache model explores
324,094 states in 8 s, the lanes model (dispatch with its credits, the cut's forward of the main
slot's RP word, chained cuts, sweeper visits and soft completions that cuts pass, dropped writes and
takes of a cut's result) 1,699,507 in 87 s and the order-hold model 17,580 states in under a second.
The lanes model was cut from four events to three, with one main slot stall, and the cache model
from five to four to stay under the 300 s limit. Neither models the light slot's issue window.

## Known issues

Each line gives the issue and its reason. Tests listed in `dv/known_issues.txt` run in CI without failing it.

- The large build has 241,368 standard cells against the 120,000 target (`make synth`; 233,873
  before the timing work for the layout). The breakdown below is from the run before that work. The context cache is about
  182,200 of them, about 141,300 without the arithmetic inside it, against the cache control's share
  of 45,000. The cache keeps order in two steps: a dispatch stage that every port reaches one cycle
  after acceptance, and behind it the acceptance keys, hazard checks, park queues and order hold of
  the earlier design. The per-line tickets and the victim choice at dispatch of the revised plan,
  which would replace those, are not built, and the hazard checks (25,090 cells), the miss unit with
  its lookup CAM, write-back and ordering queue (39,234) and the park queues (10,321) hold most of the
  cache control's cells. The arithmetic is about 41,000 against 28,000, of which the cut path's chain
  link takes about 11,000. The other parts against their shares: the scheduler about 33,700 against
  22,000, the arbiter 5,410 against 6,000, and the periphery about 12,500 against 14,000. The
  per-unit table and the parts table are on the Memories and synthesis page.
- Timing misses 600 MHz after synthesis: a worst slack of -713 ps with 4,265 violating endpoints at
  the slow corner, all inside the context cache (`make synth`; -695 ps with 3,708 before the timing
  work for the layout, and -682 ps and -700 ps in two runs in between on the same cache logic). That
  work brought every unit outside the cache to at least 100 ps of slack (the ready lists from -70 to
  156 ps, the arbiter from -20 to 182 ps). The worst path runs from the main slot's issue window
  through the hazard checks, the picks and the bank scheduler's grant into the cut queue's backlog.
  The lane T issue loop (window, hazard checks, pick, scheduler, window update) is the same logic as
  before: moving the hazard results into flops a cycle early was designed and reviewed, the review
  found four cases that the design note got wrong, and it was not built. The small build was last
  synthesized before these changes (220,982 cells, -695 ps, 3,305 violating endpoints).
- `make pnr` fails. The block is laid out unit by unit (the Layout section of the Memories and
  synthesis page has the table). Of 31 rows, 13 were laid out on the present RTL and pass at both
  corners with no DRC violation or unrouted net: the reset tree, timebase, configuration, register
  file (large build), command path, receive intake (both builds), CNP queue, sweeper, tombstones,
  counter sources, bank scheduler and dispatch stage. `gv_lane_f` misses setup at WC by 414 ps
  (44 endpoints) and `gv_ctx_tags` by 15 ps (1 endpoint). `gv_ctx_arrays` stops in detailed
  placement among its macros (large build), and in the small build hold repair reaches the
  resizer's cap with -174 ps left on inputs that go straight into the TX write register, because
  the SDC's 20 ps minimum input delay meets the unit's own clock tree. The small build's
  `gv_ctx_tags` stops in macro placement (no valid tiling). The other rows, among them every large
  unit of the cache (miss unit, hazard checks, cut path, RP plug-in, main and light slots, park
  queues), the wheel, the arbiter and the small register file, were not laid out: a unit of
  20,000 to 40,000 cells takes one to several hours, which the runs could not fit. Alone before
  placement (`make synth SYNTH_TOP=...`) the main slot still misses by 339 ps (from `i_np2_data` to
  `o_np_sweep`), so its rows would fail too. `gv_ctx_cache` keeps 158 cells of its own outside
  every unit (the take-next compares and the cut's first key), and the parents' check fails on
  them.
- The grant port loses slots, which the requirement of one grant per cycle whenever a node is
  eligible does not allow (a lost slot is an idle cycle while a node has been eligible for 16 cycles
  or more). Under a CNP flood over 4 QPs 6 of 3,000 cycles are lost and 2 without the flood
  (`PerfGrantRateFourQps`; 39 and 2 before the one-cycle chain), under a CNP flood over 96 QPs 1 of
  2,000 (`PerfGrantRate`, none before), and with a class paused 10 of 34,000 (`TxPauseCascade`). In
  `PerfGrantRate` a completion that arrives a few cycles after a sweeper visit of its QP waits in the
  main window for the visit's TX write, and whether a seed meets this depends on where completions
  fall against the visits (seed 2 passes). In `TxPauseCascade` a completion waits
  in lane T for a sweeper visit of its own QP, because lane T runs the updates of one QP one after
  another. The larger loss under the flood has not been traced. A six-entry main window gives the
  same figures, so the shorter buffering in front of lane T is not its cause. With 4,096 resident
  QPs, a completion and a doorbell offered in every cycle, `o_db_ready` is low in 1,640 of 6,000
  cycles and `o_cpl_ready` in 70, though no grant slot is lost (0.988 grants per cycle,
  `TargetTransmit4096Qps`, `make test`; 2,095, 73 and 0.988 before the dispatch stage). Sweeper
  visits account for 62 of the refused completions. Most refused doorbells meet a TX write that
  the main slot has booked on their bank.
- With 4,096 resident QPs the grant rate is 0.938 per cycle with 78 lost slots in 40,000 cycles,
  and 0.957 with one lost slot in 20,000 under a CNP flood (`MeasureGrantRateManyQps`, `make -C
  dv/tests measure`; 0.936 with 78 and 0.956 with none before the cascade was split). The lost
  slots fall early in the window while lane T refuses completions. The one under the flood (cycle
  274,031, QP 981, eligible for 17 cycles) is new with the split cascade. Neither has been traced
  further. With every node due in one level-1 slot no slot is lost (`MeasureGrantRateOneSlot` with
  4,096 nodes, `PerfGrantRateOneSlot` with 2,048). A node still in level 1 when it falls due goes
  straight to its ready list only while the expiry walk is idle; under a backlog it goes into the
  next cycle's level-0 slot and reaches the arbiter about one cycle later than the direct path.
  Nodes due in the same cycle leave in the reverse order of their insertion, which the
  specification allows.
- With single-packet messages over 4,096 QPs the rate is 0.931 grants per cycle against 0.95, with
  591 lost slots in 9,999 cycles (`MeasureSinglePacketMessages`, `make -C dv/tests measure`).
  Doorbells wait at the light slot's issue when a completion has booked a write on their bank, and
  up to four accepted doorbells wait in the issue window while their nodes are already due.
- Each sweeper visit takes a main-slot cycle, so under a full completion load one grant slot in
  every `SWEEP_INTERVAL` cycles goes to the sweeper. Visits owed are made up at one every second
  cycle.
- `NP_INTERVAL` is limited to 4,096 ticks by a write rule, because a sweeper visit sets `np_stale`
  only while the age is below 2^15, and a QP is visited within 7 * 2^12 ticks.
- A destroyed QP's node waiting in a paused class is freed while the class stays paused, within the
  bound that the specification gives. Under a grant in every cycle from other classes, the walk that
  finds it takes the read port only after 30 refused cycles, which can cost one grant in 32 while
  such a walk runs. A walk started by a push alone gets no such share. The bounded proofs in
  `dv/formal/wheel` tie `i_xoff` low, so the walk is covered by the cocotb tests only.
- The cut path issues at most one cut per cycle, and a cut waits for the issue of every older
  completion and doorbell of its QP, which waits for the write of the QP's cut before it. Half
  handled CNPs among completions and doorbells of the same four backlogged QPs therefore still close
  the receive credit in 38, 1 and 1 of 20,000 cycles at (`TB_SHIFT`, `TIMER`) (0, 1), (2, 1) and (0, 4) (`TargetRxShortTimerMixed`, fails; 779 at `TIMER` 1 before
  the one-cycle chain). Beside a transmit side at full rate on 64 QPs, a handled CNP in every cycle
  is refused in 4,344 of 20,000 cycles, 689 grant slots are lost and 248 of 810 grants of the cut
  QPs come up to 17 cycles past their bound (`CutFloodBesideTransmit`, fails; 8,063, 1,609 and 380
  of 801 up to 49 past on the design before), because lane T and the cut path share the RP bank ports.
- A cut behind a completion of its QP that applies a byte firing waits for that completion's RP
  write and is written 27 or 28 cycles after its CNP (`test_firing_completion_between_cuts` in
  `dv/unit/cache` measures it). No port check fails on it, because the finish rules let the
  completion ahead of the cut finish 24 cycles after the cut before it, so a doorbell behind such a
  run still meets its bound (`CutRunFiringCompletionAmong` passes), and no test asserts the 20
  cycles inside the block for this case. A completion or doorbell that would take the
  earlier cut's result in its write cycle but meets a write already booked on its bank issues later,
  and the next cut is then written 21 or 22 cycles after its CNP (`unit/cache_booked`, fails). A
  `BYTE_THRESH` written while completions are in flight can let a completion that a cut passed apply
  a byte firing, which an assertion reports in simulation but nothing prevents.
- While a context is fetched, its NP state waits for a cycle in which receive events leave its NP
  bank alone, and after 8 cycles it closes `o_rx_ready` for one cycle, landing within 24 cycles. A
  flood of CE marks that all ask for CNPs on QPs of one cache way, with misses into that way, meets
  this (`test_np_bank_flood` in `dv/unit/cache`: 15 refused receive cycles in 3,000). With every
  context resident it never happens.
- The DWRR bound is two quanta plus one allowance per class, one quantum wider than plain DWRR,
  because the arbiter grants a class that will have credit after the round rather than idle the
  port while a backlogged class with credit refills its head. The share tests stay within one
  quantum plus one allowance (`ArbBacklogEarn`, `TxDwrrEightfoldPause`).
- A command holds receive events for about 20 cycles, and for its whole context read when its QP is
  not resident.
- A review of the dispatch stage against the documents (rows 60 to 72 of the design review) found
  a fault that remains and has no test yet. A fill queue full of fills of one set whose ways are all
  pinned by parked events of resident QPs can hang when every event MSHR is taken. This was found by
  reading the RTL only.
- Every valid victim is written back, as there is no dirty bit.
- CI meets its half-hour aim. The last `.ci/run` on a fresh clone with an empty HOME took about
  20 minutes on an 8-core machine with `JOBS` at its default (8), while a synthesis ran beside it.
  It printed 18 s for the tools and packages and 1,169 s for `make ci`: 1,060 s in `make test` (231
  jobs passed, 7 known issues failed as listed), 109 s in `make mutants` (16 of 16 killed), and
  241 s for lint, 267 s for elaboration and 50 s for the five proofs beside the tests.
- The coverage CI target does not exist yet. `make formal` runs in CI: the ordering-queue proof is
  bounded at depth 14 and the wheel proof at depth 16 (8 nodes, 4 and 8 slots a level), both with
  every cover reached, and the key-order proof shows the compare tree equal to the 12-bit subtract
  for every pair of keys (an unbounded proof of combinational logic). The wheel proof's progress property cannot fire within depth 16, so progress
  rests on its concurrent assertion in the `dv/unit/wheel` runs, and the ready lists, node pool and
  skids lie outside the proof. Every property of the ordering-queue proof also runs as a concurrent
  assertion in the `sva` variant of `dv/unit/order_queue`.
- Every planted fault of `dv/mutants/mutants.md` (deliberate test bugs, 74 rows) is killed or
  equivalent at its last run. Seven equivalent rows are waived with reasons in `dv/mutants/waived.txt`
  (M028, M045, M069, M080, M121, M151 and M164), against the limit of two. Only M121 was checked by a
  tool (a Yosys `sat` miter of the function in both forms, whose script is not in the repository).
  M040 and M159 left the table because their lines are gone, and M161 to M165 were drawn for the
  changed units. The rows of every unit changed by the one-cycle chain and the passes (21 rows) were
  run again on the final design, and all but the equivalent M164 are killed. The rows of `gv_tc_arb`
  (M054, M055) and `gv_reg_rules` (M080, M083, M084) were not run again after those units last
  changed. CI runs only the units of `dv/mutants/enabled.txt`, because a mutant of the cache or of
  the register file takes 1 to 8 minutes.
- The specification leaves several bounds open that tests would need: when `o_rx_ready` must be high
  again after a fill while events of the missing QP keep arriving, what "every context resident"
  means when `QP_COUNT` exceeds the lines (sweeper visits fetch QPNs that are not resident), that a
  written-back slot holds the context as of the last event before its eviction, how long a sweeper
  visit or a command may take, whether visits in flight at a legal static write use the old or the
  new value, and a grant presentation bound with competing nodes. The store checks of
  `test_cache_cases` assume the written-back slot is current.
- Some units meet the clock alone with little margin: the arbiter by 30 ps on `o_grant_tc`, which
  rests on a `keep` attribute on its second copy of the eligible classes.
- The closed loop passes with little margin (0.467 against the 0.45 bound in the long run). The
  senders' shares differ by 7 points (0.538 and 0.467), against 1 point in the model's own loop
  (0.499 and 0.509).
- The sweep rule needs a store that answers within about `8 * SWEEP_INTERVAL` cycles. With a slower
  store visits run late and `SWEEP_LATE` is set.
- The arbiter's deficits are 20 bits wide and saturate at 2^19 bytes either way, where the
  specification sets no limit. When a grant's allowance is
  many quanta long, the rule that every eligible class earns one quantum per round forces idle grant
  cycles, which the grant-rate target does not allow (0.455 grants per cycle with 65,534-byte
  allowances in an early version of `PerfGrantRateOneSlot`). The specification does not resolve the
  two.
- The pacer's interval may fall short of the exact quotient by up to 2^-10 of it plus one 2^-16 tick
  (the specification allowed 2^-14 before the pacer was made smaller), so a QP can run up to 0.1% fast. The pacing table above stays within
  0.02%.
