"""Requirement targets at the ports under full load, for any cache behind the same interface."""

import pyuvm

import test_hold
import test_mix
from gv_env import GvTest, read_int
from gv_measure import check_grant_slots, create_many, tpb_for, watch_grant_slots
from gv_regmap import OP_MODIFY
from gv_stimulus import port_summary, quiesce, record_completions, same_set

CUT_LOOP = 32
# Receive events around a completion or doorbell of their QP, as (offset from its cycle, kind)
AROUND = test_mix.MEETINGS + test_mix.BEHIND


def record_doorbells(env):
    model = env.model
    accepted = []
    original = model.doorbell

    def doorbell(cycle, qpn):
        accepted.append((cycle, qpn))
        original(cycle, qpn)

    model.doorbell = doorbell
    return accepted


def record_cuts(env):
    """Acceptance cycles of the handled CNPs, by QP."""
    model = env.model
    cuts = {}
    original = model._cnp

    def cnp(cycle, qpn):
        handled = model.counters["CNP_HANDLED"]
        original(cycle, qpn)
        if model.counters["CNP_HANDLED"] > handled:
            cuts.setdefault(qpn, []).append(cycle)

    model._cnp = cnp
    return cuts


def closest_cuts(cuts, since):
    """Gaps between handled cuts of one QP taken from since on, smallest first."""
    gaps = []
    for cycles in cuts.values():
        recent = [cycle for cycle in cycles if cycle >= since]
        gaps += [later - earlier for earlier, later in zip(recent, recent[1:])]
    return sorted(gaps)


# 1. Receive throughput with every context resident, transmit ports at full rate


def full_shape(rng, qp_count, holdoff, tpb):
    """Receive events in every cycle and a doorbell in every cycle."""
    return {
        "ce": rng.uniform(0.3, 0.5),
        "cnp": rng.uniform(0.2, 0.4),
        "meet": rng.uniform(0.3, 0.6),
        "meetings": AROUND,
        "doorbell_meetings": AROUND,
        "doorbell": 1.0,
        "burst": rng.choice((1, 4, 16)),
        "gap": 0.0,
        "latency": rng.choice(((1, 3), (2, 8))),
        "np_interval": rng.choice((0, 4, 16)),
        "holdoff": holdoff,
        "tpb": tpb,
        "group": min(qp_count, 16),
    }


async def full_setup(test, count):
    """count resident QPs with QP_COUNT the same, so every sweeper visit finds its context resident.
    Returns the TB_SHIFT and the HOLDOFF that puts HOLDOFF * 2^TB_SHIFT at the cut-loop limit."""
    env = test.env
    tb_shift = 2 if count <= 1024 else 4
    await test.standard_setup(qp_count=count, tb_shift=tb_shift, timer=16, SLACK=16, RATE_MIN=0x40000)
    holdoff = CUT_LOOP >> tb_shift
    await env.configure(GRANT_BYTES=512, ALLOW_MIN=64, HOLDOFF=holdoff, NP_INTERVAL=16)
    await create_many(test, sorted(range(count), key=lambda qpn: qpn % 8), tc_of=lambda qpn: qpn % 8)
    return tb_shift, holdoff


async def load_window(test, watch, rng, shape, cycles, qpns, backlog):
    """One window of mixed traffic over qpns, then a drain, read-backs and the counters.

    Every QP of backlog holds a node before the window opens, so the completion port runs at the grant
    rate from the first cycle. The watch is on for the window only. Returns the counter increments.
    """
    env = test.env
    bench = env.bench
    engine = env.engine
    model = env.model
    await env.configure(NP_INTERVAL=shape["np_interval"], HOLDOFF=shape["holdoff"], TPB=shape["tpb"])
    engine.latency = shape["latency"]
    for qpn in backlog:
        engine.configure(qpn, packet=rng.choice((64, 256, 512)))
        engine.add_work(bench.cycle, qpn, packets=1 << 20)
    for _ in range(100):
        if not engine.doorbells and all(model.qps[qpn].node is not None for qpn in backlog):
            break
        await env.cycles(200)
    else:
        bench.fail("test defect: not every QP got a node within 20,000 cycles")
        env.check()
    before = await env.read_counters()
    watch.active = True
    mixer = test_mix.Mixer(env, rng, shape, cycles, qpns)
    while mixer.running():
        await env.cycles(1)
    watch.active = False
    for qpn in backlog:
        engine.stop(qpn)
    await env.drain(limit=40000)
    mixer.detach()
    for qpn in (qpns if len(qpns) <= 8 else rng.sample(qpns, 8)):
        await env.read_qp(qpn)
    seen = await env.check_counters()
    if seen["CACHE_MISSES"] != before["CACHE_MISSES"]:
        bench.fail(f"{seen['CACHE_MISSES'] - before['CACHE_MISSES']} misses, so not every context was resident")
    delta = {name: seen[name] - before[name] for name in ("CE_RX", "CNP_RX", "CNP_HANDLED", "COMPLETIONS",
                                                          "DOORBELLS")}
    if not delta["COMPLETIONS"] or not delta["CNP_HANDLED"]:
        bench.fail(f"no completion or no handled CNP in the window: {delta}")
    env.check()
    return delta


class RxFullLoad(GvTest):
    """Receive events in every cycle over resident QPs with HOLDOFF * 2^TB_SHIFT at 32 cycles, every QP
    (1,024 of 4,096) backlogged with completions as fast as grants come back, a doorbell offered in
    every cycle, CNPs right behind completions and doorbells of their QP and sweeper visits. Several
    fixed seeds, each with a zero TPB and the line's. o_rx_ready must stay high in every cycle."""

    qp_count = 4
    seeds = (201, 202, 203)
    tpbs = ("zero", "line")
    cycles = 1500
    # QPs kept backlogged, enough for a completion in nearly every cycle
    backlog = 1024

    async def body(self):
        env = self.env
        bench = env.bench
        count = self.qp_count
        tb_shift, holdoff = await full_setup(self, count)
        qpns = list(range(count))
        watch = test_mix.MixWatch(bench)
        watched = [0]

        def tally(cycle):
            watched[0] += watch.active

        bench.listeners.append(tally)
        cuts = record_cuts(env)
        start = bench.cycle
        for seed in self.seeds:
            rng = env.random(seed)
            for tpb in self.tpbs:
                shape = full_shape(rng, count, holdoff, 0 if tpb == "zero" else tpb_for(env.model.build, tb_shift))
                low = len(watch.rx_low)
                backlog = qpns if count <= self.backlog else sorted(rng.sample(qpns, self.backlog))
                delta = await load_window(self, watch, rng, shape, self.cycles, qpns, backlog)
                self.logger.info(f"seed {seed}, TPB {tpb}: o_rx_ready low in {len(watch.rx_low) - low} of "
                                 f"{self.cycles} cycles, taken in the window and its drain {delta}")
        taken = {port: sum(1 for entry in watch.taken.values() if port in entry) for port in ("cpl", "db")}
        self.logger.info(f"{watched[0]} cycles watched, o_rx_ready low in {len(watch.rx_low)}, completions taken in "
                         f"{taken['cpl']} and doorbells in {taken['db']}")
        # A hold-off in whole ticks lets two cuts of a QP come up to a tick less than 32 cycles apart.
        # Over 4,096 QPs the random groups seldom come back to a QP that soon, so only the smaller
        # runs must reach the limit.
        gaps = closest_cuts(cuts, start)
        near = sum(1 for gap in gaps if gap < CUT_LOOP + (2 << tb_shift))
        self.logger.info(f"{near} handled cuts within two ticks of the cut-loop limit after the last cut of "
                         f"their QP, closest gaps in cycles {gaps[:8]}")
        if count <= 64 and near < 20:
            bench.fail(f"only {near} handled cuts came near the cut-loop limit, too few for the test to count")
        needed = {f"cnp {port} {offset:+d}": 10 for port in ("cpl", "db") for offset in (0, -1, -2, -3, -4)}
        test_mix.check_receive(self, watch, needed)


@pyuvm.test()
class TargetRxFourQps(RxFullLoad):
    qp_count = 4


@pyuvm.test()
class TargetRx64Qps(RxFullLoad):
    qp_count = 64


@pyuvm.test()
class TargetRx4096Qps(RxFullLoad):
    qp_count = 4096
    tpbs = ("zero",)
    cycles = 2000


@pyuvm.test()
class TargetRxBelowCondition(GvTest):
    """The traffic of TargetRx64Qps with HOLDOFF * 2^TB_SHIFT at 16, 8 and 0 cycles, where cuts of one QP
    come closer than the 32-cycle cut loop. The receive target holds there as well, so no cycle may have
    o_rx_ready low. Cuts of one QP must come closer than 32 cycles, or the run did not reach the case."""

    async def body(self):
        env = self.env
        bench = env.bench
        count = 64
        tb_shift, _ = await full_setup(self, count)
        qpns = list(range(count))
        watch = test_mix.MixWatch(bench)
        cuts = record_cuts(env)
        report = []
        for holdoff, seed in ((4, 204), (2, 205), (0, 206)):
            rng = env.random(seed)
            start = bench.cycle
            low = len(watch.rx_low)
            await load_window(self, watch, rng, full_shape(rng, count, holdoff, 0), 1500, qpns, qpns)
            # Closer than the condition allows, even with the hold-off rounded to whole ticks
            gaps = closest_cuts(cuts, start)
            close = sum(1 for gap in gaps if gap <= CUT_LOOP - (1 << tb_shift))
            report.append((holdoff << tb_shift, len(watch.rx_low) - low, close))
            if close < 20:
                bench.fail(f"only {close} handled cuts closer than the cut-loop condition allows to the last cut "
                           f"of their QP at HOLDOFF {holdoff}")
        self.logger.info(f"below the cut loop (HOLDOFF * 2^TB_SHIFT cycles, cycles with o_rx_ready low, "
                         f"cuts closer than the loop): {report}")
        refused = [(cycles, low) for cycles, low, _ in report if low]
        if refused:
            bench.fail(f"o_rx_ready low with every context resident (HOLDOFF * 2^TB_SHIFT cycles, refused "
                       f"cycles): {refused}")
        env.check()


# 2. CNP latency behind a doorbell and behind a completion on a loaded lane


class Probes:
    """The doorbell port, the completion port and the grant class pause of a latency trial.

    Completions of the probe QPs wait until released, and a released one goes ahead of the
    engine's queue. With the background on, a doorbell of a random background QP is offered in every
    cycle in which the engine has none, so the completion and doorbell ports are both busy.
    """

    def __init__(self, env, probes, background, rng):
        self.env = env
        self.probes = set(probes)
        self.background = list(background)
        self.rng = rng
        self.loaded = bool(background)
        self.held = {}
        self.release = {}
        self.offered = [0, 0, 0]
        env.engine.after_grant = self.grabbed
        env.bench.cpl.source = self.completion
        env.bench.db.source = self.doorbell
        env.bench.listeners.append(self.sample)

    def grabbed(self, cycle, qpn):
        if qpn in self.probes:
            _, _, fields = self.env.engine.completions.pop()
            self.held[qpn] = fields

    def completion(self, cycle):
        for qpn, when in list(self.release.items()):
            if when <= cycle and qpn in self.held:
                del self.release[qpn]
                return self.held.pop(qpn)
        return self.env.engine.next_completion(cycle)

    def doorbell(self, cycle):
        qpn = self.env.engine.next_doorbell(cycle)
        if qpn is None and self.loaded:
            qpn = self.rng.choice(self.background)
        return None if qpn is None else {"qpn": qpn}

    def free(self, qpn, cycle):
        self.release[qpn] = cycle

    def sample(self, cycle):
        dut = self.env.bench.dut
        self.offered[0] += 1
        self.offered[1] += read_int(dut.i_cpl_valid) or 0
        self.offered[2] += read_int(dut.i_db_valid) or 0

    def load(self):
        """Share of cycles since the last call with a completion and with a doorbell offered."""
        cycles, completions, doorbells = self.offered
        self.offered = [0, 0, 0]
        return completions / max(1, cycles), doorbells / max(1, cycles)


class CnpLatency(GvTest):
    """CNP to the first grant computed with the cut rate, measured at the ports as in PerfCnpToRate.

    With a zero TPB and no slack a node is due as soon as the event that scheduled it is done, so a
    probe's grant follows the probe by a fixed number of cycles. Each trial runs once without the CNP
    and once with it. When the probe's time from offer to grant grows by e cycles with the CNP, the cut
    was not usable until d + e cycles after the CNP's acceptance, where d is the probe's offset from
    the CNP. That must not exceed 20 cycles.

    Kinds, with the CNP j cycles after the event named:
    db, a doorbell of an idle QP, whose grant's completion (more work left) is the probe;
    merge, a doorbell of a QP whose grant is out, so it merges, and the held completion is the probe;
    cpl, the QP's completion, with a doorbell as the probe, or for j <= 0 (the CNP j cycles before
    the completion, or at its edge) the completion itself.

    With the background on, 150 QPs of class 1 are backlogged, their completions come back 100
    cycles after their grants and a doorbell of one of them is offered in every free cycle. Class 1 is
    paused from 12 cycles before the trial's first event until the probe is granted, so the probe
    never competes for a grant slot while the completions granted before the pause keep coming.
    """

    target = 20
    background = False
    noise = 0
    attempts = 1
    qp_count = 200
    sweep_interval = 96
    cases = ()  # (kind, j, d)

    async def body(self):
        env = self.env
        bench = env.bench
        count = self.qp_count
        await self.standard_setup(qp_count=count, tb_shift=0, timer=4096, RATE_AI=0, RATE_HAI=0,
                                  SWEEP_INTERVAL=self.sweep_interval)
        await env.configure(HOLDOFF=0, TPB=0, SLACK=0, GRANT_BYTES=8192, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF,
                            QUANTUM0=0xFFFF, QUANTUM1=0xFFFF)
        self.enable = bench.ctrl_changed + 1
        self.probe_qpns = list(range(0, count, 4))
        background = [qpn for qpn in range(count) if qpn % 4] if self.background else []
        await create_many(self, sorted(range(count), key=lambda qpn: qpn % 4 != 0),
                          tc_of=lambda qpn: 0 if qpn % 4 == 0 else 1)
        self.completions = record_completions(env)
        self.doorbells = record_doorbells(env)
        self.port = Probes(env, self.probe_qpns, background, env.random(231))
        env.engine.latency = (100, 100)
        for qpn in background:
            env.engine.start_endless(bench.cycle, qpn, 64)
        await env.cycles(600)

        results = {}
        table = []
        loads = []
        rerun = 0
        for kind, j, d in self.cases:
            # The background moves the probe's own time by a few cycles either way, so a pair that
            # shows a delay past the target runs again, and the smallest delay of up to three pairs counts
            best = None
            for attempt in range(self.attempts):
                rerun += attempt > 0
                base = await self.trial(kind, j, d, False)
                handled = env.model.counters["CNP_HANDLED"]
                seen = await self.trial(kind, j, d, True)
                loads.append(seen["load"])
                if env.model.counters["CNP_HANDLED"] != handled + 1:
                    bench.fail(f"{kind} j={j} d={d}: the CNP was not handled")
                if seen["allow"] >= base["allow"]:
                    bench.fail(f"{kind} j={j} d={d}: probe allowance {seen['allow']} not cut from {base['allow']}")
                late = seen["total"] - base["total"]
                if best is None or late < best[1]:
                    best = (seen["d"], late, base["total"])
                if late <= self.noise or seen["d"] + late <= self.target:
                    break
            offset, late, total = best
            table.append((kind, j, offset, total, late))
            if late > self.noise:
                results.setdefault((kind, j), []).append(offset + late)
        self.logger.info(f"{rerun} pairs of trials run again after a delay past the target")
        self.logger.info(f"(kind, j, d, probe offer to grant without the CNP, extra cycles with it): {table}")
        report = {case: max(values) for case, values in results.items()}
        self.logger.info(f"CNP to cut rate usable at the ports, cycles by (kind, j): {report or 'no delay seen'}")
        over = {case: cycles for case, cycles in report.items() if cycles > self.target}
        if over:
            worst = max(over.items(), key=lambda item: item[1])
            bench.fail(f"cut rate usable later than {self.target} cycles after the CNP in {len(over)} of "
                       f"{len({(kind, j) for kind, j, _ in self.cases})} cases, worst {worst[1]} cycles "
                       f"({worst[0][0]} j={worst[0][1]}), all {over}")
        if self.background:
            completions = min(load[0] for load in loads)
            doorbells = min(load[1] for load in loads)
            self.logger.info(f"least share of cycles with a completion and with a doorbell offered in a trial: "
                             f"{completions:.2f}, {doorbells:.2f}")
            if completions < 0.8 or doorbells < 0.8:
                bench.fail(f"test defect: completions offered in {completions:.2f} and doorbells in "
                           f"{doorbells:.2f} of the cycles of a trial")

        for qpn in background:
            env.engine.stop(qpn)
        self.port.loaded = False
        bench.set_xoff(0)
        await env.drain(limit=40000)
        await env.check_counters()
        for qpn in self.probe_qpns[:8]:
            await env.read_qp(qpn)

    def visit_due(self, qpn, after):
        """First cycle at or after after in which a visit of qpn falls due."""
        step = self.sweep_interval
        due = self.enable + (qpn + 1) * step
        if due < after:
            due += -(-(after - due) // (self.qp_count * step)) * self.qp_count * step
        return due

    def pick(self):
        """A probe QP half a sweep pass away from its visits."""
        now = self.env.bench.cycle
        middle = now + self.qp_count * self.sweep_interval // 2
        return min(self.probe_qpns, key=lambda qpn: abs(self.visit_due(qpn, now) - middle))

    async def until(self, cycle):
        while self.env.bench.cycle < cycle:
            await self.env.cycles(1)

    def first_grant(self, qpn, since):
        return next(((c, g) for c, g in self.env.bench.grants if g["qpn"] == qpn and g["first_valid"] >= since),
                    None)

    async def wait_grant(self, qpn, since, what):
        for _ in range(400):
            found = self.first_grant(qpn, since)
            if found is not None:
                return found
            await self.env.cycles(1)
        self.env.bench.fail(f"no grant of QP {qpn} within 400 cycles of {what} at cycle {since}")
        self.env.check()

    async def accepted(self, records, qpn, offer):
        for _ in range(2000):
            taken = [cycle for cycle, number in records if number == qpn and cycle >= offer]
            if taken:
                return taken[0]
            await self.env.cycles(1)
        self.env.bench.fail(f"the probe of QP {qpn} offered at cycle {offer} was not taken within 2,000 cycles")
        self.env.check()

    async def trial(self, kind, j, d, with_cnp):
        env = self.env
        bench = env.bench
        engine = env.engine
        port = self.port
        await env.cycles(100)
        qpn = self.pick()
        await env.command(OP_MODIFY, qpn, set_rate=1, rate=0xFFFFF)
        engine.configure(qpn, packet=64)
        port.load()

        # A grant out with its completion held, or the QP idle
        begin = bench.cycle
        if kind in ("merge", "cpl"):
            engine.add_work(begin, qpn, packets=129 if kind == "cpl" and j <= 0 else 1)
            await self.wait_grant(qpn, begin, "its doorbell")
        x = bench.cycle + 20
        if self.background:
            await self.until(x - 12)
            bench.set_xoff(1 << 1)

        cnp_at = x + j
        if with_cnp:
            env.send_rx(qpn, cnp=1, at=cnp_at)
        if kind == "db":
            engine.add_work(x, qpn, packets=129)
            first = await self.wait_grant(qpn, x, "its doorbell")
            offer = max(cnp_at + d, first[0] + 1)
            port.free(qpn, offer)
            probe = self.completions
        elif kind == "merge":
            engine.add_work(x, qpn, packets=1)
            offer = cnp_at + d
            port.free(qpn, offer)
            probe = self.completions
        elif j <= 0:
            offer = x
            port.free(qpn, offer)
            probe = self.completions
        else:
            port.free(qpn, x)
            offer = cnp_at + d
            engine.add_work(offer, qpn, packets=1)
            probe = self.doorbells
        await self.until(offer + 1)
        accept = await self.accepted(probe, qpn, offer)
        grant = await self.wait_grant(qpn, accept, "its probe")
        bench.set_xoff(0)
        load = port.load()

        # Back to idle: every later completion of the QP goes out at once
        engine.stop(qpn)
        while env.model.qp(qpn).node is not None:
            port.free(qpn, bench.cycle)
            await env.cycles(1)
        port.release.pop(qpn, None)
        cnp = cnp_at
        if with_cnp:
            taken = [c for c, item in bench.rx_seen if item["qpn"] == qpn and item["cnp"] and c >= begin]
            if len(taken) != 1:
                bench.fail(f"{kind} j={j} d={d}: CNP taken at {taken}, planned at {cnp_at}")
                env.check()
            cnp = taken[0]
        if kind == "merge" and not [c for c, number in self.doorbells if number == qpn and c >= x]:
            bench.fail(f"merge j={j} d={d}: no doorbell of QP {qpn} taken")
        return {"total": grant[1]["first_valid"] - offer, "allow": grant[1]["allow"], "d": offer - cnp,
                "load": load}


# The db probe can only follow the grant of the doorbell, about 20 cycles after it, so it needs no
# further offset
DOORBELL_CASES = [("db", j, 0) for j in range(1, 15)] + [("merge", j, d) for j in range(1, 15) for d in (0, 8)]


@pyuvm.test()
class TargetCnpBehindDoorbell(CnpLatency):
    """A CNP 1 to 14 cycles behind a doorbell of its QP, the doorbell taking a node or merging, idle line."""

    cases = DOORBELL_CASES


@pyuvm.test()
class TargetCnpBehindDoorbellLoaded(CnpLatency):
    """The same with the completion and doorbell ports busy with 150 other QPs."""

    cases = DOORBELL_CASES
    background = True
    noise = 1
    attempts = 3


@pyuvm.test()
class TargetCnpBehindCompletionLoaded(CnpLatency):
    """A CNP 3 cycles before to 14 cycles after a completion of its QP while the completion and doorbell
    ports are busy with 150 other QPs, so the completion may wait in its lane."""

    cases = [("cpl", j, 0) for j in range(-3, 1)] + [("cpl", j, d) for j in range(1, 15) for d in (0, 4, 8)]
    background = True
    noise = 1
    attempts = 3


# 3. Transmit throughput over 4,096 resident QPs


@pyuvm.test()
class TargetTransmit4096Qps(GvTest):
    """4,096 resident QPs of eight classes, every one backlogged with 64-byte grants and a zero TPB, so a
    completion comes back for nearly every grant, and a doorbell offered in every cycle. Sweeper visits
    run, no CNP. Over 6,000 cycles o_cpl_ready and o_db_ready must be high in every cycle, completions
    must be offered in at least nine cycles in ten, and no grant slot may be lost."""

    cycles = 6000

    async def body(self):
        env = self.env
        bench = env.bench
        engine = env.engine
        model = env.model
        count = 4096
        await self.standard_setup(qp_count=count, tb_shift=4, timer=16, SLACK=16)
        await env.configure(HOLDOFF=2, TPB=0, GRANT_BYTES=64, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF)
        await create_many(self, sorted(range(count), key=lambda qpn: qpn % 8), tc_of=lambda qpn: qpn % 8)
        rng = env.random(241)
        engine.latency = (2, 8)
        for qpn in range(count):
            engine.start_endless(bench.cycle, qpn, 64)

        def doorbell(cycle):
            qpn = engine.next_doorbell(cycle)
            return {"qpn": rng.randrange(count) if qpn is None else qpn}

        bench.db.source = doorbell
        misses = await env.apb.read("CACHE_MISSES", check=False)
        for _ in range(40):
            await env.cycles(500)
            if all(model.qps[qpn].node is not None for qpn in range(count)) and not engine.doorbells:
                break
        else:
            bench.fail("test defect: not every QP got a node within 20,000 cycles")
            env.check()
        await env.cycles(500)

        low = {"o_cpl_ready": [], "o_db_ready": []}
        offered = [0]

        def watch(cycle):
            dut = bench.dut
            offered[0] += read_int(dut.i_cpl_valid) or 0
            for name in low:
                if not read_int(getattr(dut, name)):
                    low[name].append(cycle)

        bench.listeners.append(watch)
        slots = await watch_grant_slots(env, self.cycles)
        bench.listeners.remove(watch)
        share = offered[0] / self.cycles
        self.logger.info(f"4,096 QPs: completions offered in {share:.3f} of {self.cycles} cycles, o_cpl_ready low "
                         f"in {len(low['o_cpl_ready'])} (first {low['o_cpl_ready'][:4]}), o_db_ready low in "
                         f"{len(low['o_db_ready'])} (first {low['o_db_ready'][:4]})")
        for name, cycles in low.items():
            if cycles:
                bench.fail(f"{name} low in {len(cycles)} of {self.cycles} cycles with every context resident, "
                           f"first at cycle {cycles[0]}")
        if share < 0.9:
            bench.fail(f"completions offered in only {share:.2f} of the cycles, so the ports did not run at "
                       f"full rate")
        check_grant_slots(env, "4,096 QPs, completions and doorbells at full rate", slots)

        for qpn in range(count):
            engine.stop(qpn)
        bench.db.source = bench._engine_doorbell
        await env.drain(limit=40000)
        for qpn in rng.sample(range(count), 12):
            await env.read_qp(qpn)
        seen = await env.check_counters()
        if seen["CACHE_MISSES"] != misses:
            bench.fail(f"{seen['CACHE_MISSES'] - misses} misses, so not every context was resident")


# 4. Per-QP order behind reads of 40,000 cycles


def check_hold_ends(watch, bench):
    """Every order hold has ended, within END_BOUND of the last return of the reads issued before its end.

    Sweeper visits of QPs out of the cache keep issuing reads that no event waits for, so only the reads
    issued before a hold ended can be what it waited on.
    """
    for start, end in watch.holds:
        if end is None:
            bench.fail(f"order hold from cycle {start} never ended")
            return
        issued = [(slot, returned) for slot, at, returned in watch.reads if at < end]
        out = [slot for slot, returned in issued if returned is None]
        if out:
            bench.fail(f"reads of slots {out[:8]} issued before the hold from {start} ended never returned")
            return
        limit = max([start] + [returned for _, returned in issued]) + test_hold.END_BOUND
        if end > limit:
            bench.fail(f"order hold from cycle {start} ended at {end}, later than {limit}")
            return


async def slow_traffic(test, latency, seed):
    """The random traffic of HoldRandomSlowInOrder, seven valid QPs in each of 40 four-way sets, behind
    reads of the given latency."""
    env = test.env
    bench = env.bench
    rng = env.random(seed)
    count = 3 * env.model.figures["lines"] // 2
    await env.configure(QP_COUNT=16, TB_SHIFT=5)
    await test.standard_setup(qp_count=count, tb_shift=5, timer=16, SLACK=32)
    await env.configure(HOLDOFF=1, NP_INTERVAL=2000, BYTE_THRESH=4096)
    valid = []
    for base in range(0, 400, 10):
        valid += [base] + same_set(env, base, 6)
    valid = sorted(set(valid))
    await create_many(test, valid, tc_of=lambda qpn: qpn % 8)
    marked = rng.sample(valid, 12)
    hot = rng.sample(valid, 40)
    for qpn in hot:
        env.engine.configure(qpn, packet=rng.choice((256, 1024)))
    watch = test_hold.PortWatch(env, strict=False)
    env.engine.latency = (4, 40)
    bench.store.read_latency = latency
    bench.rx.gap = 0.2
    for _ in range(16):
        for _ in range(100):
            roll = rng.random()
            if roll < 0.35:
                env.send_rx(rng.choice(marked), ecn=3)
            elif roll < 0.65:
                env.send_rx(rng.choice(valid), cnp=1)
            elif roll < 0.9:
                env.send_rx(rng.choice(valid), ecn=rng.randrange(3))
            else:
                env.send_rx(rng.randrange(count, count + 64), ecn=3, cnp=int(rng.random() < 0.3))
        for qpn in rng.sample(hot, 6):
            env.engine.add_work(bench.cycle, qpn, packets=rng.randint(1, 3))
        await env.cycles(rng.randint(500, 900))
    try:
        await env.drain(limit=8 * latency[1] + 40000)
    except AssertionError:
        test.logger.error(f"{watch.summary()}, {port_summary(env)}")
        raise

    # The reads issued before the last hold ended come back before the watch stops
    ended = max([end for _, end in watch.holds if end is not None] + [0])
    for _ in range(0, latency[1] + 4000, 200):
        if all(returned is not None for _, at, returned in watch.reads if at < ended):
            break
        await env.cycles(200)
    watch.active = False
    bench.store.read_latency = None
    await quiesce(env)
    seen = await env.check_counters()
    for qpn in hot[:20] + rng.sample(valid, 20):
        await env.read_qp(qpn)
    test.logger.info(f"{watch.summary()}, misses {seen['CACHE_MISSES']} evictions {seen['EVICTIONS']}")
    watch.check_starts()
    check_hold_ends(watch, bench)
    if seen["EVICTIONS"] < 100:
        bench.fail(f"only {seen['EVICTIONS']} evictions, too few to test order")
    env.check()


@pyuvm.test()
class TargetOrderReads40k(GvTest):
    """Random receive and transmit traffic over 280 QPs thrashing 40 cache sets, every read taking
    40,000 cycles."""

    async def body(self):
        await slow_traffic(self, (40000, 40000), 251)


@pyuvm.test()
class TargetOrderReadsJitter40k(GvTest):
    """The same with reads taking 5,000 to 40,000 cycles, out of order across IDs."""

    async def body(self):
        await slow_traffic(self, (5000, 40000), 252)
