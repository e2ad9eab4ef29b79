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
| Two-level timing wheel, per-class quotas, tombstones | In the top level, tested (`test_tx`, `dv/unit/wheel`) |
| CNP priority, DWRR over eight classes, PFC pause | In the top level, tested (`test_tx`) |
| Background sweeper | In the top level, tested (`PerfIdlePastWrap`, `dv/unit/sweeper`) |
| AXI error handling (fatal, no transaction after the error) and reset in mid-traffic | In the top level, tested (`test_errors`, `test_reset`) |

## Using it

| Command | What it does |
|---|---|
| `make ci` | The CI checks: `lint`, `test`, `elab` and `mutants` (this is the test command `.ci/run` calls) |
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint/verilator.vlt` |
| `make test` | Every unit testbench under `dv/unit` and the top-level suite under `dv/tests`, seed 1, assertions on |
| `make elab` | Yosys (`read_slang`) on both builds: latches, loops, undriven and multiply driven nets |
| `make mutants` | The planted faults of `dv/mutants/mutants.md` for the units in `dv/mutants/enabled.txt` |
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
top-level build is compiled once for all its tests, and the compiler cache lets mutant copies and
folders that share RTL reuse unchanged objects. Tests in `dv/known_issues.txt` run but do not fail
the run. Their list is printed at the end, and a line that names no existing test fails it. A
compile error, a crash, a time-out, a missing results file or a filter that selects no test is a
failure. `make test ONLY="tests/test_hold unit/cache"` runs only the tests whose ids start with
these prefixes.

## Measured results

Figures come from the named targets on seed 1. Test names refer to `dv/tests` unless a unit folder is
given. The `make test` figures are from the final design of this round. `make -C dv/tests measure`
was last run in full before this round's lane changes, so its figures are from that design, except
where a row says that a test was run again on the final design.

| Target | Requirement | Measured | Where |
|---|---|---|---|
| Receive events with resident contexts | never back-pressured, 4 to 4,096 QPs | no refused cycle over 4, 256 and 4,096 QPs with `HOLDOFF * 2^TB_SHIFT >= 32` cycles, also with bursts of CNPs on consecutive QPs that run a cut almost every cycle (2,000 of 2,000 CNPs handled over 4 QPs, 10,016 of 10,016 over 4,096, both run again on the final design) | `PerfRxFourQps`, `PerfRxManyQps` (`make test`), `MeasureRxCutsFourQps`, `MeasureRxCutsManyQps` (`make -C dv/tests measure`) |
| Grants | one per cycle whenever one is eligible | no lost slot over 96 QPs without and under a CNP flood (0.988 and 0.963 grants per cycle offered) and over 1,024 QPs with intervals beyond level 0. Lost slots under a CNP flood over 4 QPs (7 in 3,000 cycles) and with a class paused (39 in 34,000). 0.903 grants per cycle with single-packet messages against 0.95 (373 lost slots in 9,999 cycles), and 0.789 over 4,096 QPs (3,390 lost in 40,000) (fails) | `PerfGrantRate`, `PerfGrantRateLongIntervals`, `PerfGrantRateFourQps`, `TxPauseCascade` (`make test`), `MeasureSinglePacketMessages`, `MeasureGrantRateManyQps` (`make -C dv/tests measure`) |
| CNP to new rate, hit, idle line | at most 20 cycles | 12 cycles from lane F to the RP write, at most 14 from the port | `dv/unit/cache` `test_resident_throughput` (`make test`) |
| CNP to new rate, hit, busy line | at most 20 cycles | 18 cycles from lane F to the RP write, at most 20 from the port, at the worst of 18 offsets between the CNP and a completion of its QP. The ports see at most 12, a lower bound, because they see the rate only through the QP's next event | `dv/unit/cache_latency`, `PerfCnpToRate` (`make test`) |
| Pacing accuracy | within 1% over 2,000 packets, 1% to 100% of line | achieved rate within 0.04% of `rc` at 1%, 10%, 50% and 100% of line, with 64 B and 1 KB packets (table below) | `MeasurePacing*` (`make -C dv/tests measure`), `PerfPacingLine1K`, `PerfPacingLine64`, `PerfPacingTenth` (`make test`) |
| Closed loop, two senders into one port | each within 10% of half the port | sending shares 0.471 and 0.535 of the port over the last 40,000 of 120,000 cycles, 9.5 KB queued on average; 0.473 and 0.510 over the last 16,000 of 48,000 | `LoopTwoSenders` (`make -C dv/tests measure`, and `make test` for the shorter run) |
| State per QP | at most 160 bits | 159 bits (static check in `gv_top`) | `make lint` |
| Standard cells, large build | under 120,000 without macros | 274,704 in the last run (273,060 before this round's lane changes, 347,117 before the redesign), a miss | `make synth` |
| Clock | 600 MHz on ASAP7 | worst slack -1,373 ps, 5,799 violating endpoints at the slow corner after synthesis and pre-placement buffering (a miss); small build -1,389 ps with 4,548 violating endpoints before this round's changes (a miss) | `make synth` |

Pacing accuracy, achieved rate over `rc` for a backlogged QP on the large build, each point over at
least 2,000 packets (`make -C dv/tests measure`):

| `rc` | 64 B packets | 1 KB packets |
|---|---|---|
| 1% (`0x028F6`) | 1.00000 over 2,014 packets | 1.00001 over 2,014 packets (`TPB` / 16) |
| 10% (`0x1999A`) | 1.00002 over 2,065 packets | 1.00001 over 2,012 packets |
| 50% (`0x80000`) | 0.99999 over 2,304 packets | 1.00001 over 2,026 packets |
| 100% (`0xFFFFF`) | 0.99963 over 2,624 packets | 0.99999 over 2,044 packets |

The 1% point with 1 KB packets would need 2.5 million cycles at the build's `TPB`, so it runs with
`TPB` divided by 16, which paces the same `rc` against a faster line.

The closed loop follows the reference documents' case of two senders at the line rate into one
port. The bottleneck marks with RED from 8 KB to every packet at 20 KB, and the feedback delay is
300 cycles plus the queueing delay. The run-time settings are in `dv/tests/test_loop.py`. The same
loop closed around the reference model alone settles at 0.499 and 0.509, and the block follows the
model's trajectory window by window. The shares are measured on the sending side, because the
port's output splits evenly between the senders even when the queue grows without bound.

The Murphi models pass (`make model`, run on the final design with the machine otherwise idle): the
cache model explores 1.4 million states in 55 s, the lanes model (now with the cut's forward of the
main slot's RP word) 0.9 million in 31 s and the order-hold model 17,580 states in under a second. On
a machine loaded by other simulations the lanes model ran past the 300 s limit.

## Known issues

Each line gives the issue and its reason. Tests listed in `dv/known_issues.txt` run in CI without failing it.

- The large build has 274,704 standard cells against the 120,000 target, after two rounds of
  redesign (347,117 before them, 280,814 after the first round, 273,060 after the second) and this
  round's lane changes. Arrays read one entry at a time sit in macros. The largest remaining parts,
  from the earlier per-unit runs, are the miss unit with its ordering queue and write-back buffer,
  the hazard unit, the level-0 slot lists, the two catch-up units, the pacer and the ready lists.
  The target is missed.
- Timing misses 600 MHz after synthesis: a worst slack of -1,373 ps with 5,799 violating endpoints
  at the slow corner (-1,784 ps and 15,980 endpoints before the two rounds of redesign, -1,341 ps
  and 5,526 after them). The worst path runs from the cut queue through the order and hazard
  checks, the bank grant and lane T's issue into the order unit's counts. The hazard unit's checks
  against the inputs are always met since the entry rule and could go, which has not been done. The
  per-unit table is on the Memories and synthesis page. The small build missed the same clock before
  this round (-1,389 ps, 4,548 violating endpoints, 254,235 cells) and was not synthesized again.
  `make pnr` has not been run.
- The grant port loses slots, which the requirement of one grant per cycle whenever a node is
  eligible does not allow (a lost slot is an idle cycle while a node has been eligible for 16 cycles
  or more). Under a CNP flood over 4 QPs 7 of 3,000 cycles are lost (`PerfGrantRateFourQps`), and
  with a class paused 39 of 34,000 (`TxPauseCascade`). In both a completion waits in lane T for a cut
  or a sweeper visit of its own QP.
- With 4,096 resident QPs the grant rate is 0.789 per cycle with 3,390 lost slots in 40,000 cycles,
  and 0.814 with 1,714 lost in 20,000 under a CNP flood (`MeasureGrantRateManyQps`,
  `make -C dv/tests measure`, run on the final design). The completion port is low in 11,931 of the
  40,000 cycles, so lane T's main slot does not keep up with one completion per cycle over this many
  lines. Where its cycles go has not been accounted.
- With single-packet messages over 4,096 QPs the rate is 0.903 per cycle against 0.95, with 373 lost
  slots in 9,999 cycles (`MeasureSinglePacketMessages`, `make -C dv/tests measure`, run on the final
  design). The doorbell port, offered a doorbell in every cycle, refuses one in 4,162 cycles. In the
  accounting made before this round's lane T changes the wheel was given 0.912 nodes per cycle,
  because the light slot's issue waits for a bank that the main slot's completions read or have
  booked for a write. A bank scheduler that put the light slot first gave 0.959 in a trial run, which
  was not taken.
- Lane T runs the updates of one QP one after another. An operation issues only after the previous
  one on its line has made its TX write, 17 cycles after that one issued, because nothing is
  forwarded between lane T operations. The specification's finish times chain accordingly, and
  under a CNP flood or with a sweeper visit of the same QP just ahead a node is granted later than a
  block with forwarding would grant it (`PerfGrantRateFourQps`, `TxPauseCascade`).
- Each sweeper visit takes a main-slot cycle, so under a full completion load one grant slot in every
  `SWEEP_INTERVAL` cycles goes to the sweeper. A visit waits up to four cycles for the completion
  port to close, and at the exact limit of the sweep rule that is enough to end a pass a few cycles
  late and raise `SWEEP_LATE` (`SweepLimitUnderCompletions`), although every visit stays within one
  of its schedule. The pass should be timed by the due time of its last visit, with the allowed wait
  stated in the specification. This has not been done.
- The entry rule can hold the receive head for a cycle. A completion taken in the same cycle as a CE
  mark of its QP waits a cycle in the main skid behind that mark, and a CNP of the QP behind them
  then waits at the receive head, so with a third event the intake fills and `o_rx_ready` is low for
  one cycle with every context resident (`HoldReset`). Completions and doorbells need not wait for CE
  marks, as they do not touch the NP word. Exempting them needs the same change in the hazard unit's
  lane T checks and in the entry assertion, which has not been made.
- A destroyed QP's node that waits behind live nodes of a paused class is discarded only after the
  resume, so a create of the same QPN waits for the resume (`TxDestroyBehindPausedHead`).
- With handled cuts at 20% of receive events, receive events are refused in about 3% of cycles. The
  receive-throughput target holds when `HOLDOFF * 2^TB_SHIFT` is at least 32 cycles.
- A command holds receive events for about 20 cycles.
- Every valid victim is written back, as there is no dirty bit.
- CI misses its ten-minute aim by about three minutes. The last `.ci/run` on a fresh clone with an
  empty HOME took 12 min 55 s on an 8-core machine with `JOBS` at its default (8), while other
  simulations used up to two cores. It printed 13 s for the packages and 762 s for `make ci`: 672 s
  in `make test` (77 CPU minutes), 90 s in `make mutants`, and 53 s for lint and 63 s for
  elaboration beside the tests. The longest jobs are `dv/unit/cache` and `HoldNoneManyQps`.
- The coverage and formal CI targets do not exist yet. The ordering-queue and wheel proofs in
  `dv/formal` are bounded (depth 14 for the ordering queue, 20 to 24 for the wheel) and are run by
  hand.
- Every planted fault of `dv/mutants/mutants.md` was run at the start of this round and is killed or
  equivalent (M016, M028, M045, with reasons in `dv/mutants/waived.txt`). Rows in units changed
  later in the round (the lanes, the miss unit, the cut path, the arbiter) were relocated but not run
  again, apart from the enabled units, which `make mutants` runs in every CI run. CI runs only the units of
  `dv/mutants/enabled.txt`, because a mutant of the cache or of the register file takes 4 to 7
  minutes. The per-unit times are in `dv/mutants/mutants.md`.
- The closed loop passes with little margin (0.471 against the 0.45 bound in the long run). The
  block gives the first sender 2 to 5 points less than the second in most windows, more than the
  model's loop does.
- The sweep rule needs a store that answers within about `8 * SWEEP_INTERVAL` cycles. With a slower
  store a pass runs late and `SWEEP_LATE` is set.
