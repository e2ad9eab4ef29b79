"""Cuts queued behind cuts of other QPs and of their own QP, seen at the ports."""

import copy
from collections import Counter

import pyuvm

import test_mix
from gv_env import GvTest, read_int
from gv_measure import PRESENTATION_BOUND, check_grant_slots, create_many, tpb_for, watch_grant_slots
from gv_model import COMPLETION_FINISH, CUT_FINISH, DOORBELL_FINISH
from gv_stimulus import grant_out, record_completions, release_completion, slot_reads
from test_cache_cases import ReadyWatch, enable_cycle
from test_review import send_in_order
from test_targets import record_cuts, record_doorbells

NORMAL_LATENCY = (4, 12)


class ProbeAfter:
    """Offers a probe one cycle after a given receive event is accepted.

    The probe is the held completion of a QP or a doorbell of a QP. We take the acceptance cycle from
    the port, so a refused receive event moves the probe with it rather than breaking the pattern.
    """

    def __init__(self, env):
        self.env = env
        self.armed = None
        self.fired = None
        env.bench.listeners.append(self.sample)

    def arm(self, count, qpn, kind, probe_qpn):
        """Fire after the count-th receive event from now, which must be a CNP of qpn."""
        self.armed = (len(self.env.bench.rx_seen) + count, qpn, kind, probe_qpn)
        self.fired = None

    def sample(self, cycle):
        if self.armed is None:
            return
        seen = self.env.bench.rx_seen
        total, qpn, kind, probe_qpn = self.armed
        if len(seen) < total:
            return
        taken, item = seen[total - 1]
        if taken != cycle:
            return
        self.armed = None
        if item["qpn"] != qpn or not item["cnp"]:
            self.env.bench.fail(f"cycle {cycle}: receive event {item} taken where a CNP of QP {qpn} was planned")
            return
        if kind == "completion":
            if not release_completion(self.env, probe_qpn, cycle + 1):
                self.env.bench.fail(f"cycle {cycle}: no held completion of QP {probe_qpn}")
        else:
            self.env.engine.add_work(cycle + 1, probe_qpn, packets=1)
        self.fired = cycle


# 1. A CNP behind cuts of another QP


@pyuvm.test()
class CutBehindOtherQpCuts(GvTest):
    """QPs 9 and 10 resident at HOLDOFF 0, TB_SHIFT 4, a zero TPB and no slack. In cycles c to c+n-1 a CNP
    of QP 10, at c+n a CNP of QP 9 whose grant is out, and at c+n+1 QP 9's completion with more work.
    QP 9's cut finishes by c+n+20, its completion by c+n+44, so its next grant is presented by c+n+60.

    A second trial per n takes a doorbell of idle QP 10 one cycle after its last CNP instead. Its grant
    is due 8 cycles after the last cut finishes and must carry the allowance of all n cuts."""

    depth = 16
    busy, other = 9, 10
    qp_count = 16
    # A pass of 393,216 cycles, so neither QP is visited by the sweeper during the test
    sweep_interval = 24576

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=self.qp_count, tb_shift=4, timer=4096, RATE_AI=0, RATE_HAI=0,
                                  SWEEP_INTERVAL=self.sweep_interval)
        await env.configure(HOLDOFF=0, TPB=0, SLACK=0, GRANT_BYTES=8192, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF)
        await create_many(self, [self.busy, self.other], tc_of=lambda qpn: 0)
        self.completions = record_completions(env)
        self.doorbells = record_doorbells(env)
        self.cuts = record_cuts(env)
        self.probe = ProbeAfter(env)

        table = []
        late = {}
        for n in range(self.depth + 1):
            for kind in ("completion", "doorbell") if n else ("completion",):
                row = await self.trial(n, kind)
                table.append(row)
                if row["over"] > 0:
                    late[(kind, n)] = row["over"]
        self.logger.info("(n, probe, CNP of the probed QP, probe taken, grant, bound) in cycles from the first CNP, "
                         "and cycles past the bound: "
                         + ", ".join(f"({row['n']}, {row['kind']}, {row['cnp']}, {row['taken']}, {row['grant']}, "
                                     f"{row['bound']}, {row['over']:+d})" for row in table))
        for kind, label in (("completion", f"QP {self.busy} completion"), ("doorbell", f"QP {self.other} doorbell")):
            latency = {row["n"]: row["grant"] - row["cnp"] for row in table if row["kind"] == kind}
            figures = {row["n"]: row["over"] for row in table if row["kind"] == kind}
            self.logger.info(f"{label} probe, cycles from the last CNP of its QP to the grant by n: {latency}")
            self.logger.info(f"{label} probe, grant past its bound by n: {figures}")
        await env.check_counters()
        if late:
            worst = max(late.items(), key=lambda item: item[1])
            bench.fail(f"{len(late)} of {len(table)} probes granted past their bound, worst {worst[1]} cycles "
                       f"({worst[0][0]} probe, n = {worst[0][1]}), all {late}")
        env.check()

    async def trial(self, n, kind):
        env = self.env
        bench = env.bench
        engine = env.engine
        busy, other = self.busy, self.other
        await env.modify(busy, rate=0xFFFFF)
        await env.modify(other, rate=0xFFFFF)
        if kind == "completion":
            # 128 packets fill the first allowance, so the completion reports more work
            await grant_out(env, busy, packet=64, packets=129)
        engine.latency = NORMAL_LATENCY
        engine.configure(other, packet=64)
        await env.cycles(20)

        start = bench.cycle + 10
        events = [(start + k, other, 1) for k in range(n)]
        if kind == "completion":
            events.append((start + n, busy, 1))
            self.probe.arm(n + 1, busy, kind, busy)
            probed = busy
        else:
            self.probe.arm(n, other, kind, other)
            probed = other
        handled = env.model.counters["CNP_HANDLED"]
        send_in_order(env, events)
        while self.probe.armed is not None and bench.cycle < start + 400:
            await env.cycles(1)
        if self.probe.fired is None:
            bench.fail(f"n = {n}, {kind}: the receive events were not all taken within 400 cycles")
            env.check()
        cnp = self.probe.fired
        records = self.completions if kind == "completion" else self.doorbells
        taken = None
        grant = None
        for _ in range(600):
            if taken is None:
                taken = next((cycle for cycle, qpn in records if qpn == probed and cycle > cnp), None)
            if taken is not None:
                grant = next((g for c, g in bench.grants if g["qpn"] == probed and g["first_valid"] > taken), None)
                if grant is not None:
                    break
            await env.cycles(1)
        if grant is None:
            bench.fail(f"n = {n}, {kind}: no grant of QP {probed} within 600 cycles (probe taken at {taken})")
            env.check()
        await env.drain(limit=4000)
        if env.model.counters["CNP_HANDLED"] != handled + len(events):
            bench.fail(f"n = {n}, {kind}: {env.model.counters['CNP_HANDLED'] - handled} CNPs handled, "
                       f"expected {len(events)}")
        await env.read_qp(busy)
        await env.read_qp(other)

        # The probe's finish follows the later of its acceptance and its QP's last cut finish
        cut_done = max(cycle for cycle in self.cuts[probed] if cycle <= cnp) + CUT_FINISH
        length = COMPLETION_FINISH if kind == "completion" else DOORBELL_FINISH
        bound = max(taken, cut_done) + length + PRESENTATION_BOUND
        return {"n": n, "kind": kind, "cnp": cnp - start, "taken": taken - start,
                "grant": grant["first_valid"] - start, "bound": bound - start,
                "over": grant["first_valid"] - bound}


# 2. A flood of handled CNPs over four QPs


@pyuvm.test()
class CutFloodFourQps(GvTest):
    """Four resident QPs of four classes with endless work, each completion 1 to 3 cycles after its grant
    with the allowance's bytes. A receive event in every cycle for one of them, half CNPs and half CE
    marks, at HOLDOFF 0 and NP_INTERVAL 0, so each QP is cut about every 8 cycles. For 12,000 cycles
    no grant slot may be lost and o_rx_ready must stay high."""

    cycles = 12000

    async def body(self):
        env = self.env
        bench = env.bench
        engine = env.engine
        qpns = list(range(4))
        # Sweeper visits finish at no fixed time, so we keep them out of the window
        await self.standard_setup(qp_count=4, tb_shift=4, timer=64, SWEEP_INTERVAL=98304)
        await env.configure(HOLDOFF=0, NP_INTERVAL=0, TPB=0, SLACK=0, GRANT_BYTES=1000, ALLOW_MIN=64)
        await create_many(self, qpns, tc_of=lambda qpn: qpn)
        engine.latency = (1, 3)
        for qpn in qpns:
            # One-byte packets, so every completion carries exactly the allowance
            engine.start_endless(bench.cycle, qpn, 1)
        await env.cycles(200)

        rng = env.random(261)

        def flood(cycle):
            cnp = rng.random() < 0.5
            return {"qpn": rng.choice(qpns), "ecn": 0 if cnp else 3, "cnp": int(cnp), "tc": 0, "len": 64}

        watch = ReadyWatch(bench)
        before = await env.read_counters()
        bench.rx.source = flood
        watch.active = True
        slots = await watch_grant_slots(env, self.cycles)
        watch.active = False
        bench.rx.source = None
        for qpn in qpns:
            engine.stop(qpn)
        await env.drain(limit=40000)
        for qpn in qpns:
            await env.read_qp(qpn)
        seen = await env.check_counters()
        handled = seen["CNP_HANDLED"] - before["CNP_HANDLED"]
        self.logger.info(f"{handled} CNPs handled, o_rx_ready low in {len(watch.low)} of {self.cycles} cycles "
                         f"(first {watch.low[:4]}), grant rate {slots.rate():.3f}, {len(slots.lost)} lost grant slots")
        if handled < 1000:
            bench.fail(f"test defect: only {handled} CNPs handled in {self.cycles} cycles")
        check_grant_slots(env, "4 QPs under a flood of handled CNPs", slots)
        if watch.low:
            bench.fail(f"o_rx_ready low in {len(watch.low)} of {self.cycles} cycles with every context resident, "
                       f"first at cycle {watch.low[0]}")
        env.check()


# 3. CNPs right behind completions of their QP


class CnpAfterCompletion:
    """Receive source: a CNP of the QP whose completion was taken in the cycle before."""

    def __init__(self, env):
        self.accepted = record_completions(env)
        self.active = False
        self.sent = 0
        env.bench.rx.source = self.next

    def next(self, cycle):
        last = self.accepted[-1] if self.active and self.accepted else None
        if last is None or last[0] != cycle - 1:
            return None
        self.sent += 1
        return {"qpn": last[1], "ecn": 0, "cnp": 1, "tc": 0, "len": 64}


@pyuvm.test()
class CutBehindCompletionEveryQp(GvTest):
    """64 resident QPs with endless work at a zero TPB and 100-byte grants, every completion one cycle
    after its grant and a CNP of the same QP one cycle after the completion, at HOLDOFF 2 and TB_SHIFT 4.
    Each QP comes round about every 64 cycles, so every CNP is handled. o_rx_ready must stay high for
    6,000 cycles."""

    cycles = 6000

    async def body(self):
        count = 64
        env = self.env
        bench = env.bench
        engine = env.engine
        await self.standard_setup(qp_count=count, tb_shift=4, timer=64)
        await env.configure(HOLDOFF=2, TPB=0, SLACK=0, GRANT_BYTES=100, ALLOW_MIN=100)
        await create_many(self, range(count), tc_of=lambda qpn: qpn % 8)
        engine.latency = (1, 1)
        for qpn in range(count):
            engine.start_endless(bench.cycle, qpn, 100)
        source = CnpAfterCompletion(env)
        await env.cycles(400)

        watch = ReadyWatch(bench)
        before = await env.read_counters()
        begin = bench.cycle
        source.active = True
        watch.active = True
        await env.cycles(self.cycles)
        watch.active = False
        source.active = False
        taken = sum(1 for cycle, _ in source.accepted if begin <= cycle < begin + self.cycles)
        for qpn in range(count):
            engine.stop(qpn)
        await env.drain(limit=20000)
        bench.rx.source = None
        for qpn in range(0, count, 9):
            await env.read_qp(qpn)
        seen = await env.check_counters()
        handled = seen["CNP_HANDLED"] - before["CNP_HANDLED"]
        ignored = seen["CNP_IGN_HOLDOFF"] - before["CNP_IGN_HOLDOFF"]
        self.logger.info(f"{taken} completions and {source.sent} CNPs offered in {self.cycles} cycles, {handled} "
                         f"handled and {ignored} in the hold-off, o_rx_ready low in {len(watch.low)} cycles "
                         f"(first {watch.low[:5]})")
        if handled < self.cycles // 4:
            bench.fail(f"test defect: only {handled} CNPs handled, the pattern did not run")
        if watch.low:
            bench.fail(f"o_rx_ready low in {len(watch.low)} of {self.cycles} cycles with every context resident, "
                       f"first at cycle {watch.low[0]}")
        env.check()


# 4. Receive throughput at HOLDOFF 0


class RxHoldoffZero(GvTest):
    """Random receive events in every cycle over resident backlogged QPs at HOLDOFF 0, 20% CNPs, 50% CE
    marks and the rest neither, in ten windows of 2,000 cycles with NP_INTERVAL stepping through 0 to 8.
    Completions come back 1 to 3 cycles after their grants, and around half of them the receive
    events are a pattern of the completion's own QP. o_rx_ready must never be low."""

    qp_count = 4
    backlog = 4
    windows = 10
    window = 2000
    group = 4
    burst = 1

    async def body(self):
        env = self.env
        count = self.qp_count
        qpns = list(range(count))
        await self.standard_setup(qp_count=count, tb_shift=4, timer=64)
        await env.configure(HOLDOFF=0, GRANT_BYTES=512, ALLOW_MIN=64)
        await create_many(self, sorted(qpns, key=lambda qpn: qpn % 8), tc_of=lambda qpn: qpn % 8)
        rng = env.random(271 + count)
        watch = test_mix.MixWatch(env.bench)
        report = []
        for index in range(self.windows):
            shape = {"ce": 0.5, "cnp": 0.2, "meet": 0.5, "meetings": test_mix.MEETINGS,
                     "doorbell_meetings": test_mix.MEETINGS, "doorbell": 0.3, "burst": self.burst,
                     "gap": 0.0, "group": self.group, "latency": (1, 3), "np_interval": index % 9,
                     "holdoff": 0, "tpb": 200, "busy": self.backlog}
            low = len(watch.rx_low)
            await test_mix.mix_window(self, watch, rng, shape, self.window, qpns)
            report.append((shape["np_interval"], len(watch.rx_low) - low))
        self.logger.info(f"{count} QPs: o_rx_ready low in {len(watch.rx_low)} of {self.windows * self.window} "
                         f"cycles (first {watch.rx_low[:4]}), by window (NP_INTERVAL, cycles low): {report}")
        test_mix.check_receive(self, watch, {"cnp cpl -1": 20, "cnp cpl +0": 20, "ce cpl +0": 20})


@pyuvm.test()
class TargetRxHoldoffZero(RxHoldoffZero):
    pass


# Spread evenly over 4,096 QPs, the receive events rarely come back to a QP soon enough to load its
# cuts, so they stay on one or two random QPs for up to 200 cycles at a time
@pyuvm.test()
class TargetRxHoldoffZero4096Qps(RxHoldoffZero):
    qp_count = 4096
    backlog = 1024
    windows = 5
    group = 2
    burst = 200


# 5. Handled CNPs of one QP whose stamps lie TIMER or more ticks apart

# A grant is not checked when a sweeper visit of its QP fell due in this many cycles before the finish
# of the event that scheduled its node, because no finish of a visit is specified
VISIT_MARGIN = 64


class NpWriters:
    """Acceptance cycles of the receive events that wrote the NP array, which are the handled CNPs and
    the CE marks that asked for a CNP."""

    def __init__(self, env):
        model = env.model
        self.cycles = set()
        original = model.rx_event

        def rx_event(cycle, *rest):
            before = (model.counters["CNP_HANDLED"], model.cnp_pushed, model.cnp_open)
            original(cycle, *rest)
            if (model.counters["CNP_HANDLED"], model.cnp_pushed, model.cnp_open) != before:
                self.cycles.add(cycle)

        model.rx_event = rx_event

    def np_condition(self, cycle):
        """At least 31 writers in the 32 cycles that end five cycles before the given one, the condition
        under which the interface lets a waiting NP update close o_rx_ready."""
        return sum(1 for at in range(cycle - 36, cycle - 4) if at in self.cycles) >= 31


def visits_of(bench, enable, qpn, first, last):
    """Due cycles of the sweeper visits of qpn from first to last."""
    regs = bench.model.regs
    interval = regs["SWEEP_INTERVAL"]
    period = interval * regs["QP_COUNT"]
    due = enable + (qpn + 1) * interval
    if due < first:
        due += -(-(first - due) // period) * period
    found = []
    while due <= last:
        found.append(due)
        due += period
    return found


async def clear_of_visits(env, enable, qpn, span):
    """Wait until no visit of qpn falls due within the next span cycles or has just fallen due."""
    bench = env.bench
    due = visits_of(bench, enable, qpn, bench.cycle - 40, bench.cycle + span)
    if due:
        await env.cycles(due[-1] + 40 - bench.cycle)


@pyuvm.test()
class CutRunTwoCyclesApart(GvTest):
    """QP 10 alone at TB_SHIFT 0, TIMER 1, HOLDOFF 0, zero TPB and GRANT_BYTES 60,000. In trial n, CNPs of
    QP 10 in n cycles two apart, so that their stamps lie two firings apart, and a doorbell of QP 10 with
    1,000 bytes one cycle after the last is taken. Every cut is done within 20 cycles of its CNP, so the
    doorbell finishes at most 28 cycles after the last CNP, and its grant is presented at most 16 cycles
    after that. n runs from 1 to 16, and a modify sets QP 10 back to the line rate before each trial."""

    qpn = 10
    depth = 16

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=64, tb_shift=0, timer=1, SWEEP_INTERVAL=384, RATE_MIN=0x100)
        self.enable = enable_cycle(bench)
        await env.configure(HOLDOFF=0, TPB=0, NP_INTERVAL=0, RATE_INIT=0xFFFFF, GRANT_BYTES=60000, ALLOW_MIN=64)
        await create_many(self, [self.qpn], tc_of=lambda qpn: 0)
        env.engine.configure(self.qpn, packet=1000)
        self.doorbells = record_doorbells(env)
        self.probe = ProbeAfter(env)
        self.watch = ReadyWatch(bench)

        rows = [await self.trial(n) for n in range(1, self.depth + 1)]
        self.logger.info("(n, last CNP, doorbell taken, latest finish, grant) in cycles from the first CNP: "
                         + ", ".join(f"({row['n']}, {row['last']}, {row['taken']}, {row['finish']}, {row['grant']})"
                                     for row in rows))
        after = {row["n"]: row["grant"] - row["finish"] for row in rows}
        self.logger.info(f"cycles from the doorbell's latest finish to its grant by n, against {PRESENTATION_BOUND}: "
                         f"{after}")
        self.logger.info(f"o_rx_ready low in {len(self.watch.low)} cycles of the trials (first {self.watch.low[:4]})")
        await env.check_counters()
        late = {n: cycles - PRESENTATION_BOUND for n, cycles in after.items() if cycles > PRESENTATION_BOUND}
        if late:
            bench.fail(f"{len(late)} of {self.depth} doorbells granted past their bound, by n and cycles past it: "
                       f"{late}")
        if self.watch.low:
            bench.fail(f"o_rx_ready low in {len(self.watch.low)} cycles with the context resident, first at "
                       f"cycle {self.watch.low[0]}")
        env.check()

    async def trial(self, n):
        env = self.env
        bench = env.bench
        qpn = self.qpn
        await env.modify(qpn, rate=0xFFFFF)
        await clear_of_visits(env, self.enable, qpn, 2 * n + 300)

        start = bench.cycle + 10
        handled = env.model.counters["CNP_HANDLED"]
        send_in_order(env, [(start + 2 * k, qpn, 1) for k in range(n)])
        self.probe.arm(n, qpn, "doorbell", qpn)
        self.watch.active = True
        while self.probe.armed is not None and bench.cycle < start + 400:
            await env.cycles(1)
        if self.probe.fired is None:
            bench.fail(f"n = {n}: the CNPs were not all taken within 400 cycles")
            env.check()
        last = self.probe.fired
        taken = None
        grant = None
        for _ in range(600):
            if taken is None:
                taken = next((cycle for cycle, number in self.doorbells if number == qpn and cycle > last), None)
            if taken is not None:
                grant = next((g for _, g in bench.grants if g["qpn"] == qpn and g["first_valid"] > taken), None)
                if grant is not None:
                    break
            await env.cycles(1)
        self.watch.active = False
        if grant is None:
            bench.fail(f"n = {n}: no grant of QP {qpn} within 600 cycles (doorbell taken at {taken})")
            env.check()
        await env.drain(limit=4000)
        if env.model.counters["CNP_HANDLED"] != handled + n:
            bench.fail(f"n = {n}: {env.model.counters['CNP_HANDLED'] - handled} CNPs handled, expected {n}")
        await env.read_qp(qpn)

        finish = max(taken, last + CUT_FINISH) + DOORBELL_FINISH
        return {"n": n, "last": last - start, "taken": taken - start, "finish": finish - start,
                "grant": grant["first_valid"] - start}


# 6. Receive events over four resident QPs with a short TIMER

CNP_MEETINGS = tuple(tuple((offset, "cnp") for offset, _ in meeting) for meeting in test_mix.MEETINGS)


class RxShortTimer(GvTest):
    """Four resident QPs at HOLDOFF 0, SWEEP_INTERVAL 384 and TPB 200, and a receive event in every cycle for
    a random one of them, half CNPs and half CE marks, so that every CNP is handled. For each (TB_SHIFT,
    TIMER) pair, ten windows of 2,000 cycles with NP_INTERVAL stepping through 0 to 8, each followed by
    read-backs of the four QPs and the counters. o_rx_ready must never be low. Refused cycles that
    follow 31 NP array writes in 32 cycles are counted apart, to tell a refusal for the NP array
    from one for the cut queue."""

    settings = ((2, 1), (2, 2), (3, 2), (4, 4), (0, 1), (0, 2), (0, 4))
    cnp = 0.5
    # The mixed traffic of test_mix instead: backlogged QPs, doorbells, and receive patterns of a QP
    # around its completions and doorbells
    mixed = False
    meetings = test_mix.MEETINGS
    windows = 10
    window = 2000
    seed = 291

    async def body(self):
        env = self.env
        bench = env.bench
        qpns = [0, 1, 2, 3]
        rng = env.random(self.seed)
        watch = test_mix.MixWatch(bench)
        writers = NpWriters(env)
        report = []
        for index, (tb_shift, timer) in enumerate(self.settings):
            if index:
                for qpn in qpns:
                    await env.destroy(qpn)
                await env.configure(TB_SHIFT=tb_shift, TIMER=timer)
                await env.wait_ready()
            else:
                await self.standard_setup(qp_count=len(qpns), tb_shift=tb_shift, timer=timer, SWEEP_INTERVAL=384)
                await env.configure(HOLDOFF=0, TPB=200, GRANT_BYTES=512, ALLOW_MIN=64)
            await create_many(self, qpns, tc_of=lambda qpn: qpn)
            low = len(watch.rx_low)
            handled = env.model.counters["CNP_HANDLED"]
            for window in range(self.windows):
                if self.mixed:
                    shape = {"ce": 1 - self.cnp, "cnp": self.cnp, "meet": 0.5, "meetings": self.meetings,
                             "doorbell_meetings": self.meetings, "doorbell": 0.3, "burst": 1, "gap": 0.0,
                             "group": len(qpns), "latency": (1, 3), "np_interval": window % 9, "holdoff": 0,
                             "tpb": 200, "busy": len(qpns)}
                    await test_mix.mix_window(self, watch, rng, shape, self.window, qpns)
                else:
                    await self.receive_window(watch, rng, window % 9, qpns)
            refused = watch.rx_low[low:]
            report.append({"TB_SHIFT": tb_shift, "TIMER": timer, "low": len(refused),
                           "np": sum(1 for cycle in refused if writers.np_condition(cycle)),
                           "handled": env.model.counters["CNP_HANDLED"] - handled, "first": refused[:3]})
        cycles = self.windows * self.window
        self.logger.info(f"(TB_SHIFT, TIMER, cycles with o_rx_ready low of {cycles}, of them after 31 NP writes in "
                         f"32 cycles, CNPs handled, first low cycles): "
                         + ", ".join(f"({row['TB_SHIFT']}, {row['TIMER']}, {row['low']}, {row['np']}, "
                                     f"{row['handled']}, {row['first']})" for row in report))
        refused = [(row["TB_SHIFT"], row["TIMER"], row["low"]) for row in report if row["low"]]
        if refused:
            bench.fail(f"o_rx_ready low with every context resident, as (TB_SHIFT, TIMER, cycles of {cycles}): "
                       f"{refused}")
        env.check()

    async def receive_window(self, watch, rng, np_interval, qpns):
        env = self.env
        bench = env.bench
        await env.configure(NP_INTERVAL=np_interval)

        def source(cycle):
            cnp = rng.random() < self.cnp
            return {"qpn": rng.choice(qpns), "ecn": 0 if cnp else 3, "cnp": int(cnp), "tc": 0, "len": 64}

        before = env.model.counters["CNP_HANDLED"]
        watch.active = True
        bench.rx.source = source
        await env.cycles(self.window)
        bench.rx.source = None
        await env.drain(limit=40000)
        watch.active = False
        for qpn in qpns:
            await env.read_qp(qpn)
        await env.check_counters()
        if env.model.counters["CNP_HANDLED"] == before:
            bench.fail(f"test defect: no CNP handled in a window at NP_INTERVAL {np_interval}")


@pyuvm.test()
class TargetRxShortTimer(RxShortTimer):
    pass


@pyuvm.test()
class TargetRxShortTimerAllCnps(RxShortTimer):
    """As TargetRxShortTimer, with every receive event a CNP."""

    cnp = 1.0
    seed = 292


@pyuvm.test()
class TargetRxShortTimerMixed(RxShortTimer):
    """As TargetRxShortTimer over the mixed traffic of test_mix, with all four QPs backlogged, completions 1
    to 3 cycles after their grants and receive patterns of a QP around half its completions and
    doorbells, so that a completion or doorbell of a QP often comes between two of its cuts."""

    mixed = True
    seed = 293


# 7. Chains of one QP's cuts under the recovery registers


class CutCoverage:
    """What the model found at each handled cut. A cut counts as queued when the QP's previous cut was
    handled at most 20 cycles earlier, so that cut may still be in flight. For queued cuts we count
    the timer firings since the previous cut, the recovery phase that the catch-up reached, a target
    rate at RATE_MAX and a previous cut clamped to RATE_MIN, and for every cut a clamped rate."""

    def __init__(self, env):
        model = env.model
        self.counts = Counter()
        self.firings = Counter()
        self.last = {}
        original = model._cnp

        def cnp(cycle, qpn):
            q = model.qp(qpn)
            ctx = copy.deepcopy(q.ctx)
            handled = model.counters["CNP_HANDLED"]
            original(cycle, qpn)
            if ctx is None or model.counters["CNP_HANDLED"] == handled:
                return
            regs = model.regs
            tick = model.tick(cycle)
            firings = (tick - ctx.t_ref) // regs["TIMER"]
            model.catch_up(ctx, tick)
            self.counts["cuts"] += 1
            clamped = q.ctx.rc == regs["RATE_MIN"]
            if clamped:
                self.counts["rate min"] += 1
            previous, previous_clamped = self.last.get(qpn, (None, False))
            self.last[qpn] = (cycle, clamped)
            if previous is None or cycle - previous > CUT_FINISH:
                return
            self.counts["queued"] += 1
            if previous_clamped:
                self.counts["behind a clamped cut"] += 1
            self.firings[firings] += 1
            past = (ctx.t_stage > regs["STAGE_F"]) + (ctx.b_stage > regs["STAGE_F"])
            if past:
                self.counts[("additive", "hyper")[past - 1]] += 1
            if ctx.rt == regs["RATE_MAX"]:
                self.counts["rate max"] += 1

        model._cnp = cnp


class GrantBounds:
    """Each grant of the watched QP against the eligibility of its node in the model, which is the later
    of the node's due time and the finish of the event that scheduled it. A grant whose event may come
    behind a sweeper visit of its QP is set apart, because no finish of a visit is specified."""

    def __init__(self, env, enable):
        self.env = env
        self.enable = enable
        self.qpn = None
        self.label = None
        self.rows = []
        self.skipped = []
        env.bench.listeners.append(self.sample)

    def sample(self, cycle):
        env = self.env
        bench = env.bench
        if self.qpn is None or not bench.grants or bench.grants[-1][0] != cycle:
            return
        grant = bench.grants[-1][1]
        if grant["qpn"] != self.qpn:
            return
        node = env.model.qps[self.qpn].node
        if node is None or not node.granted or node.tag != grant["tag"]:
            bench.fail(f"cycle {cycle}: grant of QP {self.qpn} without a granted node in the model")
            return
        scale = 1 << env.model.regs["TB_SHIFT"]
        due = (node.due + node.due_err) * scale
        eligible = max(node.since, -(-due.numerator // due.denominator))
        row = (self.qpn, grant["first_valid"], eligible, grant["first_valid"] - eligible, self.label)
        if visits_of(bench, self.enable, self.qpn, node.since - VISIT_MARGIN, node.since):
            self.skipped.append(row)
        else:
            self.rows.append(row)


class CutChain(GvTest):
    """Chains of handled CNPs of one QP at a time among four resident QPs of class 0. Each CNP's stamp lies
    0 to 10 firings after the one before it, and CNPs of the other three QPs fill some of the cycles
    between. A doorbell of the QP follows one cycle after its last CNP. In some trials the QP's grant
    is out when the chain starts and its completion, with or without more work, comes between two
    cuts. Every grant of the QP must be presented within 16 cycles of its node's eligibility, taken
    from Scheduling and pacing with every cut done 20 cycles after its CNP, and its allowance and due
    time must follow the model. The four QPs are read back after every trial, and o_rx_ready must stay
    high. A subclass sets the time base, the recovery registers and the coverage it must reach."""

    tb_shift = 0
    timer = 1
    holdoff = 0
    static = {}
    dynamic = {}
    # TPB is the line rate's divided by this, or zero
    pace = 0
    sweep_interval = 6144
    trials = 40
    seed = 281
    needs = {}
    firings = ()

    async def body(self):
        env = self.env
        bench = env.bench
        self.qpns = [0, 1, 2, 3]
        await self.standard_setup(qp_count=len(self.qpns), tb_shift=self.tb_shift, timer=self.timer,
                                  SWEEP_INTERVAL=self.sweep_interval, **self.static)
        self.enable = enable_cycle(bench)
        tpb = tpb_for(env.model.build, self.tb_shift) // self.pace if self.pace else 0
        await env.configure(HOLDOFF=self.holdoff, TPB=tpb, SLACK=0, GRANT_BYTES=4096, ALLOW_MIN=64, **self.dynamic)
        await create_many(self, self.qpns, tc_of=lambda qpn: 0)
        for qpn in self.qpns:
            # One packet per grant, as the allowance never exceeds GRANT_BYTES
            env.engine.configure(qpn, packet=4096)
        self.rng = env.random(self.seed)
        self.coverage = CutCoverage(env)
        self.bounds = GrantBounds(env, self.enable)
        self.completions = record_completions(env)
        self.watch = ReadyWatch(bench)
        self.writers = NpWriters(env)
        self.features = Counter()
        stalls = (bench.db.stalls, bench.cpl.stalls)
        for index in range(self.trials):
            await self.trial(index)
        await env.check_counters()
        stalls = (bench.db.stalls - stalls[0], bench.cpl.stalls - stalls[1])

        coverage = self.coverage
        rows = self.bounds.rows
        late = [row for row in rows if row[3] > PRESENTATION_BOUND]
        worst = max((row[3] for row in rows), default=None)
        self.logger.info(f"{self.trials} trials, {dict(self.features)}, cuts {dict(coverage.counts)}, queued cuts by "
                         f"firings since the previous cut {dict(sorted(coverage.firings.items()))}")
        self.logger.info(f"{len(rows)} grants checked ({len(self.bounds.skipped)} behind a possible visit set apart), "
                         f"latest {worst} cycles after eligibility against {PRESENTATION_BOUND}, {len(late)} late "
                         f"(first {late[:4]} as (QP, presented, eligible, cycles, trial))")
        self.logger.info(f"doorbells waited {stalls[0]} cycles and completions {stalls[1]} at their ports")
        if late:
            self.logger.info(f"trials with a late grant: {sorted({row[4] for row in late})}")
        low = self.watch.low
        self.logger.info(f"o_rx_ready low in {len(low)} cycles of the chains (first {low[:4]}), "
                         f"{sum(1 for cycle in low if self.writers.np_condition(cycle))} of them after 31 NP writes "
                         f"in 32 cycles")

        short = {name: self.features[name] + coverage.counts[name] for name, least in self.needs.items()
                 if self.features[name] + coverage.counts[name] < least}
        missing = [firings for firings in self.firings if not coverage.firings[firings]]
        if short or missing or len(rows) < self.trials // 2:
            bench.fail(f"test defect: coverage short of {self.needs} ({short}), queued cuts missing at firings "
                       f"{missing}, or only {len(rows)} grants checked")
        if late:
            bench.fail(f"{len(late)} of {len(rows)} grants of the chain QP presented more than {PRESENTATION_BOUND} "
                       f"cycles after eligibility, worst {worst - PRESENTATION_BOUND} cycles past, first {late[:4]}")
        if low:
            bench.fail(f"o_rx_ready low in {len(low)} cycles with every context resident, first at cycle {low[0]}")
        env.check()

    def chain(self, start):
        """Cycles of the chain's CNPs, each a random 0 to 10 firings after the one before."""
        rng = self.rng
        shift = self.tb_shift
        timer = self.timer
        weights = (4, 4, 3, 2, 2, 1, 1, 1, 1, 1, 1)
        cycles = [start]
        for _ in range(rng.randint(1, 16) - 1):
            previous = cycles[-1]
            tick = previous >> shift
            options = []
            for firings in range(len(weights)):
                earliest = max(previous + 1, (tick + firings * timer) << shift)
                latest = ((tick + (firings + 1) * timer) << shift) - 1
                if earliest <= latest:
                    options.append((firings, earliest, latest))
            _, earliest, latest = rng.choices(options, weights=[weights[option[0]] for option in options])[0]
            cycles.append(earliest if rng.random() < 0.6 else rng.randint(earliest, min(latest, earliest + 48)))
        return cycles

    async def trial(self, index):
        env = self.env
        bench = env.bench
        rng = self.rng
        regs = env.model.regs
        qpn = self.qpns[index % len(self.qpns)]
        others = [other for other in self.qpns if other != qpn]
        self.bounds.qpn = qpn
        self.bounds.label = index
        if rng.random() < 0.6:
            rate = rng.choice((regs["RATE_MAX"], rng.randint(regs["RATE_MIN"], regs["RATE_MAX"])))
            await env.modify(qpn, rate=rate)
        held = rng.random() < 0.4
        if held:
            await grant_out(env, qpn, packet=4096, packets=rng.choice((1, 2)))
        env.engine.latency = (2, 24)

        start = await self.start_cycle()
        cuts = self.chain(start)
        events = [(cycle, qpn, 1) for cycle in cuts]
        share = rng.choice((0.0, 0.3, 0.8))
        for earlier, later in zip([start - 8] + cuts, cuts + [cuts[-1] + 4]):
            for cycle in range(earlier + 1, min(later, earlier + 25)):
                if rng.random() < share:
                    events.append((cycle, rng.choice(others), 1))
        if held:
            release_completion(env, qpn, rng.choice(cuts) + rng.choice((0, 1)))
        env.engine.add_work(cuts[-1] + 1, qpn, packets=1)
        first = len(bench.rx_seen)
        send_in_order(env, events)
        self.watch.active = True
        while bench.rx.busy():
            await env.cycles(1)
        await env.cycles(40)
        self.watch.active = False
        await env.drain(limit=8000)
        for other in self.qpns:
            await env.read_qp(other)

        taken = [cycle for cycle, item in bench.rx_seen[first:] if item["qpn"] == qpn]
        self.features["chain CNPs"] += len(taken)
        if any(taken[0] < cycle < taken[-1] for cycle, number in self.completions if number == qpn):
            self.features["completion between"] += 1
        if visits_of(bench, self.enable, qpn, taken[0] + 1, taken[-1] - 1):
            self.features["visit between"] += 1
        wrap = 1 << (16 + self.tb_shift)
        if taken[0] // wrap != taken[-1] // wrap:
            self.features["tick wrap between"] += 1

    async def start_cycle(self):
        """Cycle of the chain's first CNP."""
        return self.env.bench.cycle + 12


@pyuvm.test()
class CutChainTimerOneTick(CutChain):
    """TB_SHIFT 0 and TIMER 1, so a CNP k cycles after the one before lies k firings after it. STAGE_F 1 and
    a large additive step take the target rate to RATE_MAX between cuts, at ALPHA_GAIN 4."""

    static = {"STAGE_F": 1, "ALPHA_GAIN": 4, "RATE_AI": 0x20000, "RATE_HAI": 0x40000, "RATE_MIN": 0x100}
    dynamic = {"BYTE_THRESH": 8192}
    needs = {"queued": 150, "additive": 20, "rate max": 20, "completion between": 4}
    firings = range(1, 11)


@pyuvm.test()
class CutChainTimerTwoTicks(CutChain):
    """TB_SHIFT 0, TIMER 2 and HOLDOFF 2, so a CNP one cycle after a cut is ignored. ALPHA_GAIN 0 leaves
    alpha at 1023 after a cut and at zero one firing later. STAGE_F 0, a byte firing from every
    completion, RATE_MAX below the line, paced grants and a visit of each QP every 384 cycles."""

    timer = 2
    holdoff = 2
    static = {"STAGE_F": 0, "ALPHA_GAIN": 0, "RATE_AI": 0x10000, "RATE_HAI": 0x30000, "RATE_MIN": 0x10000,
              "RATE_INIT": 0xC0000, "RATE_MAX": 0xC0000}
    dynamic = {"BYTE_THRESH": 4096}
    pace = 8
    sweep_interval = 96
    seed = 282
    needs = {"queued": 100, "rate max": 20, "completion between": 4, "visit between": 1}
    firings = range(1, 10)


@pyuvm.test()
class CutChainRateMin(CutChain):
    """TB_SHIFT 1, TIMER 3 and HOLDOFF 1, so a CNP in the tick of the last cut is ignored and one a tick
    or two later chains on it. ALPHA_GAIN 10 keeps alpha high over many firings, and RATE_MIN 0x60000
    clamps most cuts."""

    tb_shift = 1
    timer = 3
    holdoff = 1
    static = {"STAGE_F": 2, "ALPHA_GAIN": 10, "RATE_AI": 0x1000, "RATE_HAI": 0x4000, "RATE_MIN": 0x60000}
    seed = 283
    needs = {"queued": 100, "rate min": 50, "behind a clamped cut": 50, "additive": 5}
    firings = range(0, 4)


@pyuvm.test()
class CutChainLongTick(CutChain):
    """TB_SHIFT 4 and TIMER 1 at HOLDOFF 0. CNPs within one 16-cycle tick chain, and CNPs a few cycles
    apart on either side of a tick boundary lie one firing apart. STAGE_F 0, ALPHA_GAIN 7, paced grants
    and a visit of each QP every 384 cycles."""

    tb_shift = 4
    static = {"STAGE_F": 0, "ALPHA_GAIN": 7, "RATE_AI": 0x8000, "RATE_HAI": 0x20000, "RATE_MIN": 0x10000}
    dynamic = {"BYTE_THRESH": 4096}
    pace = 4
    sweep_interval = 96
    seed = 284
    needs = {"queued": 150, "additive": 10, "completion between": 4, "visit between": 3}
    firings = range(0, 2)


@pyuvm.test()
class CutChainHoldoff(CutChain):
    """TB_SHIFT 2, TIMER 4 and HOLDOFF 4, so a CNP less than a firing after the last cut is ignored and the
    handled ones lie whole firings apart, at ALPHA_GAIN 2 and STAGE_F 0."""

    tb_shift = 2
    timer = 4
    holdoff = 4
    static = {"STAGE_F": 0, "ALPHA_GAIN": 2, "RATE_AI": 0x4000, "RATE_HAI": 0x10000, "RATE_MIN": 0x100}
    seed = 285
    needs = {"queued": 20, "additive": 10}
    firings = (1,)


@pyuvm.test()
class CutChainTickWrap(CutChain):
    """TB_SHIFT 0, TIMER 3 and HOLDOFF 0, with every chain started 4 to 64 cycles before the 16-bit tick
    wraps, so that the firings between two of its cuts are counted across the wrap. 2^16 is no
    multiple of TIMER, so the firing boundaries move from one wrap to the next."""

    timer = 3
    static = {"STAGE_F": 1, "ALPHA_GAIN": 3, "RATE_AI": 0x8000, "RATE_HAI": 0x20000, "RATE_MIN": 0x100}
    trials = 8
    seed = 286
    needs = {"queued": 20, "tick wrap between": 4}
    firings = range(0, 6)

    async def start_cycle(self):
        env = self.env
        wrap = 1 << (16 + self.tb_shift)
        start = (env.bench.cycle + 80) // wrap * wrap + wrap - self.rng.randint(4, 64)
        await env.cycles(start - 12 - env.bench.cycle)
        return start


@pyuvm.test()
class CutChainCompletionAfter(CutChain):
    """TB_SHIFT 0, TIMER 1 and HOLDOFF 0 as in CutChainTimerOneTick. The QP's grant is out, and 15 CNPs of
    the QP come with fixed gaps of 1 to 9 cycles or two cycles apart. In a third of the trials the
    completion, with more work, is offered d cycles after the last CNP, d from 0 to 31. In another
    third it is offered with the fifth CNP, and the completion of the grant that follows it is
    offered d cycles after the last CNP or one cycle after that grant, whichever is later. In the
    last third the completion says no more work and comes with CNP d mod 15, and a doorbell follows
    one cycle after the last CNP. Each grant is due 8 or 24 cycles after the later of its doorbell's
    or completion's acceptance and the latest finish of the QP's events before it, plus 16."""

    static = CutChainTimerOneTick.static
    dynamic = CutChainTimerOneTick.dynamic
    patterns = ((4, 2, 1, 1, 3, 5, 3, 1, 3, 9, 9, 2, 3, 2), (2,) * 14)
    offsets = range(32)
    modes = ("after", "middle", "before")
    trials = len(modes) * len(patterns) * len(offsets)
    seed = 287
    needs = {"queued": 900, "completion between": 100}

    def chain(self, start):
        gaps = self.patterns[self.index // len(self.offsets) % len(self.patterns)]
        cycles = [start]
        for gap in gaps:
            cycles.append(cycles[-1] + gap)
        return cycles

    async def trial(self, index):
        env = self.env
        bench = env.bench
        self.index = index
        qpn = self.qpns[index % len(self.qpns)]
        offset = self.offsets[index % len(self.offsets)]
        mode = self.modes[index // (len(self.patterns) * len(self.offsets))]
        self.bounds.qpn = qpn
        self.bounds.label = (mode, index // len(self.offsets) % len(self.patterns), offset)
        await env.modify(qpn, rate=env.model.regs["RATE_MAX"])
        await grant_out(env, qpn, packet=4096, packets={"after": 2, "middle": 3, "before": 1}[mode])

        cuts = self.chain(bench.cycle + 12)
        grants = len(bench.grants)
        if mode == "middle":
            release_completion(env, qpn, cuts[4])
        else:
            env.engine.latency = (2, 24)
        if mode == "after":
            release_completion(env, qpn, cuts[-1] + offset)
        if mode == "before":
            release_completion(env, qpn, cuts[offset % len(cuts)])
            env.engine.add_work(cuts[-1] + 1, qpn, packets=1)
        first = len(bench.rx_seen)
        send_in_order(env, [(cycle, qpn, 1) for cycle in cuts])
        self.watch.active = True
        while mode == "middle":
            granted = [cycle for cycle, grant in bench.grants[grants:] if grant["qpn"] == qpn]
            if granted and bench.cycle + 1 >= max(granted[0] + 1, cuts[-1] + offset):
                env.engine.latency = (2, 24)
                release_completion(env, qpn, bench.cycle + 1)
                break
            if bench.cycle > cuts[-1] + 400:
                bench.fail(f"trial {index}: no grant of QP {qpn} within 400 cycles of its last CNP")
                env.check()
            await env.cycles(1)
        while bench.rx.busy():
            await env.cycles(1)
        await env.cycles(40)
        self.watch.active = False
        await env.drain(limit=8000)
        await env.read_qp(qpn)

        taken = [cycle for cycle, item in bench.rx_seen[first:] if item["qpn"] == qpn]
        if any(taken[0] < cycle < taken[-1] for cycle, number in self.completions if number == qpn):
            self.features["completion between"] += 1


# 8. Runs of one QP's handled CNPs against the finish rules


@pyuvm.test()
class CutBurstOneQp(GvTest):
    """QP 10 of 64 at TB_SHIFT 4, TIMER 64, HOLDOFF 0, zero TPB and GRANT_BYTES 60,000. In trial n, CNPs of
    QP 10 in n consecutive cycles and a doorbell with 1,000 bytes one cycle after the last. Every cut is
    done within 20 cycles of its CNP, so the doorbell finishes at most 27 cycles after the last CNP and
    its grant is presented at most 16 cycles after that. n runs from 1 to 24, and a modify sets QP 10
    back to the line rate before each trial."""

    qpn = 10
    depth = 24

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=64, tb_shift=4, timer=64, SWEEP_INTERVAL=6144, RATE_MIN=0x100)
        self.enable = enable_cycle(bench)
        await env.configure(HOLDOFF=0, TPB=0, NP_INTERVAL=0, RATE_INIT=0xFFFFF, GRANT_BYTES=60000, ALLOW_MIN=64)
        await create_many(self, [self.qpn], tc_of=lambda qpn: 0)
        env.engine.configure(self.qpn, packet=1000)
        self.doorbells = record_doorbells(env)
        self.probe = ProbeAfter(env)
        self.watch = ReadyWatch(bench)

        rows = [await self.trial(n) for n in range(1, self.depth + 1)]
        self.logger.info("(n, last CNP, doorbell taken, latest finish, grant) in cycles from the first CNP: "
                         + ", ".join(f"({row['n']}, {row['last']}, {row['taken']}, {row['finish']}, {row['grant']})"
                                     for row in rows))
        over = {row["n"]: row["grant"] - row["finish"] - PRESENTATION_BOUND for row in rows}
        self.logger.info(f"grant against its bound by n, in cycles (positive is late): {over}")
        self.logger.info(f"o_rx_ready low in {len(self.watch.low)} cycles of the trials (first {self.watch.low[:4]})")
        await env.check_counters()

        spread = [row["n"] for row in rows if row["last"] != row["n"] - 1]
        if spread:
            bench.fail(f"test defect: the CNPs were not taken in consecutive cycles at n = {spread}")
        missed = [row["n"] for row in rows if row["misses"]]
        if missed:
            bench.fail(f"test defect: QP {self.qpn} was read from memory during the trials at n = {missed}")
        late = {n: cycles for n, cycles in over.items() if cycles > 0}
        if late:
            bench.fail(f"{len(late)} of {self.depth} doorbells granted past their bound, by n and cycles past it: "
                       f"{late}")
        env.check()

    async def trial(self, n):
        env = self.env
        bench = env.bench
        qpn = self.qpn
        await env.modify(qpn, rate=0xFFFFF)
        await clear_of_visits(env, self.enable, qpn, n + 300)

        start = bench.cycle + 10
        handled = env.model.counters["CNP_HANDLED"]
        seen = len(bench.rx_seen)
        send_in_order(env, [(start + k, qpn, 1) for k in range(n)])
        self.probe.arm(n, qpn, "doorbell", qpn)
        self.watch.active = True
        while self.probe.armed is not None and bench.cycle < start + 400:
            await env.cycles(1)
        if self.probe.fired is None:
            bench.fail(f"n = {n}: the CNPs were not all taken within 400 cycles")
            env.check()
        last = self.probe.fired
        taken = None
        grant = None
        for _ in range(600):
            if taken is None:
                taken = next((cycle for cycle, number in self.doorbells if number == qpn and cycle > last), None)
            if taken is not None:
                grant = next((g for _, g in bench.grants if g["qpn"] == qpn and g["first_valid"] > taken), None)
                if grant is not None:
                    break
            await env.cycles(1)
        self.watch.active = False
        if grant is None:
            bench.fail(f"n = {n}: no grant of QP {qpn} within 600 cycles (doorbell taken at {taken})")
            env.check()
        misses = slot_reads(env, qpn, start)
        await env.drain(limit=4000)
        if env.model.counters["CNP_HANDLED"] != handled + n:
            bench.fail(f"n = {n}: {env.model.counters['CNP_HANDLED'] - handled} CNPs handled, expected {n}")
        await env.read_qp(qpn)

        first = next(cycle for cycle, item in bench.rx_seen[seen:] if item["qpn"] == qpn)
        finish = max(taken, last + CUT_FINISH) + DOORBELL_FINISH
        return {"n": n, "last": last - first, "taken": taken - first, "finish": finish - first,
                "grant": grant["first_valid"] - first, "misses": misses}


@pyuvm.test()
class CutRunCompletionAmong(GvTest):
    """QP 10 of 64 at TB_SHIFT 0, TIMER 1, HOLDOFF 0, zero TPB and GRANT_BYTES 60,000, with its grant out
    for its last 1,000 bytes. 15 CNPs of QP 10 come two cycles apart, or with the gaps 4, 2, 1, 1, 3, 5,
    3, 1, 3, 9, 9, 2, 3 and 2, and the completion (no more work) is offered with CNP k, k from 0 to 14.
    A doorbell with 1,000 bytes follows one cycle after the last CNP. Every cut is done within 20 cycles
    of its CNP, the completion within 24 cycles and the doorbell within 8 cycles of the later of their
    acceptance and the finish of the QP's events ahead of them. The doorbell's grant must be presented
    within 16 cycles of that finish."""

    qpn = 10
    patterns = ((2,) * 14, (4, 2, 1, 1, 3, 5, 3, 1, 3, 9, 9, 2, 3, 2))
    byte_thresh = 0x100000

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=64, tb_shift=0, timer=1, SWEEP_INTERVAL=384, RATE_MIN=0x100)
        self.enable = enable_cycle(bench)
        await env.configure(HOLDOFF=0, TPB=0, NP_INTERVAL=0, RATE_INIT=0xFFFFF, GRANT_BYTES=60000, ALLOW_MIN=64,
                            BYTE_THRESH=self.byte_thresh)
        await create_many(self, [self.qpn], tc_of=lambda qpn: 0)
        self.completions = record_completions(env)
        self.doorbells = record_doorbells(env)
        self.bounds = GrantBounds(env, self.enable)
        self.watch = ReadyWatch(bench)

        rows = []
        for pattern, gaps in enumerate(self.patterns):
            for k in range(len(gaps) + 1):
                rows.append(await self.trial(pattern, gaps, k))
        for pattern, gaps in enumerate(self.patterns):
            chosen = [row for row in rows if row["pattern"] == pattern]
            self.logger.info(f"gaps {gaps}: (k, completion taken, doorbell taken, eligible, grant) in cycles from the "
                             f"first CNP: " + ", ".join(f"({row['k']}, {row['completion']}, {row['doorbell']}, "
                                                        f"{row['eligible']}, {row['grant']})" for row in chosen))
            self.logger.info(f"gaps {gaps}: grant against its bound by k, in cycles (positive is late): "
                             f"{ {row['k']: row['over'] for row in chosen} }")
        self.logger.info(f"o_rx_ready low in {len(self.watch.low)} cycles of the trials (first {self.watch.low[:4]})")
        await env.check_counters()

        defects = [(row["pattern"], row["k"]) for row in rows if row["misses"] or row["skipped"]]
        if defects:
            bench.fail(f"test defect: a miss or a sweeper visit of QP {self.qpn} in the trials (pattern, k) {defects}")
        late = {(row["pattern"], row["k"]): row["over"] for row in rows if row["over"] > 0}
        if late:
            bench.fail(f"{len(late)} of {len(rows)} doorbells granted past their bound, by (pattern, k) and cycles "
                       f"past it: {late}")
        env.check()

    async def trial(self, pattern, gaps, k):
        env = self.env
        bench = env.bench
        qpn = self.qpn
        await env.modify(qpn, rate=0xFFFFF)
        await clear_of_visits(env, self.enable, qpn, 600)
        await grant_out(env, qpn, packet=1000, packets=1)

        start = bench.cycle + 12
        cycles = [start]
        for gap in gaps:
            cycles.append(cycles[-1] + gap)
        if not release_completion(env, qpn, cycles[k]):
            bench.fail(f"no held completion of QP {qpn}")
            env.check()
        env.engine.latency = NORMAL_LATENCY
        env.engine.add_work(cycles[-1] + 1, qpn, packets=1)
        handled = env.model.counters["CNP_HANDLED"]
        seen = len(bench.rx_seen)
        completions = len(self.completions)
        doorbells = len(self.doorbells)
        rows = len(self.bounds.rows)
        skipped = len(self.bounds.skipped)
        self.bounds.qpn = qpn
        self.bounds.label = (pattern, k)
        send_in_order(env, [(cycle, qpn, 1) for cycle in cycles])
        self.watch.active = True
        while bench.rx.busy() or len(self.bounds.rows) + len(self.bounds.skipped) == rows + skipped:
            if bench.cycle > cycles[-1] + 600:
                bench.fail(f"gaps {gaps}, k = {k}: no grant of QP {qpn} within 600 cycles of its last CNP")
                env.check()
            await env.cycles(1)
        self.watch.active = False
        self.bounds.qpn = None
        misses = slot_reads(env, qpn, start)
        await env.drain(limit=4000)
        if env.model.counters["CNP_HANDLED"] != handled + len(cycles):
            bench.fail(f"gaps {gaps}, k = {k}: {env.model.counters['CNP_HANDLED'] - handled} CNPs handled, "
                       f"expected {len(cycles)}")
        await env.read_qp(qpn)

        first = next(cycle for cycle, item in bench.rx_seen[seen:] if item["qpn"] == qpn)
        completion = next(cycle for cycle, number in self.completions[completions:] if number == qpn)
        doorbell = next(cycle for cycle, number in self.doorbells[doorbells:] if number == qpn)
        checked = (self.bounds.rows[rows:] + self.bounds.skipped[skipped:])[0]
        return {"pattern": pattern, "k": k, "completion": completion - first, "doorbell": doorbell - first,
                "eligible": checked[2] - first, "grant": checked[1] - first, "over": checked[3] - PRESENTATION_BOUND,
                "misses": misses, "skipped": len(self.bounds.skipped) > skipped}



@pyuvm.test()
class CutRunFiringCompletionAmong(CutRunCompletionAmong):
    """CutRunCompletionAmong with BYTE_THRESH at 1,000, so that the completion's 1,000 bytes apply a
    byte firing between two cuts of QP 10. The bounds are the same."""

    byte_thresh = 1000

@pyuvm.test()
class RxAllCnpsFourQps(RxShortTimer):
    """As TargetRxShortTimerAllCnps, every receive event a CNP, at (TB_SHIFT, TIMER) (0, 1), (0, 2) and
    (1, 4)."""

    settings = ((0, 1), (0, 2), (1, 4))
    cnp = 1.0
    seed = 294


# 9. A flood of handled CNPs beside a loaded transmit side


@pyuvm.test()
class CutFloodBesideTransmit(GvTest):
    """64 resident QPs of eight classes, all backlogged at a zero TPB with one-byte packets, each completion
    1 or 2 cycles after its grant, and a doorbell offered in every cycle, half of them for QPs 60 to 63 and
    the rest for any QP. A CNP of one of QPs 60 to 63 comes in every cycle at HOLDOFF 0 and TB_SHIFT 4,
    so every CNP is handled and the cut path and the transmit lane work on the same QPs at full rate.
    For 20,000 cycles o_rx_ready must stay high, no grant slot may be lost, and every grant of QPs 60 to 63
    must be presented within 16 cycles of its node's eligibility, which takes each cut as done 20 cycles
    after its CNP."""

    cycles = 20000
    qp_count = 64
    hot = (60, 61, 62, 63)

    async def body(self):
        env = self.env
        bench = env.bench
        engine = env.engine
        qpns = list(range(self.qp_count))
        hot = list(self.hot)
        # A pass takes 393,216 cycles and visits QP 0 first, so QPs 60 to 63 see no visit in the window
        await self.standard_setup(qp_count=self.qp_count, tb_shift=4, timer=64, SWEEP_INTERVAL=6144)
        enable = enable_cycle(bench)
        await env.configure(HOLDOFF=0, NP_INTERVAL=0, TPB=0, SLACK=0, GRANT_BYTES=1000, ALLOW_MIN=64)
        await create_many(self, sorted(qpns, key=lambda qpn: qpn % 8), tc_of=lambda qpn: qpn % 8)
        engine.latency = (1, 2)
        for qpn in qpns:
            engine.start_endless(bench.cycle, qpn, 1)
        completions = record_completions(env)
        doorbells = record_doorbells(env)
        rng = env.random(301)

        def doorbell(cycle):
            qpn = engine.next_doorbell(cycle)
            if qpn is None:
                qpn = rng.choice(hot) if rng.random() < 0.5 else rng.choice(qpns)
            return {"qpn": qpn}

        def flood(cycle):
            return {"qpn": rng.choice(hot), "ecn": 0, "cnp": 1, "tc": 0, "len": 64}

        bench.db.source = doorbell
        await env.cycles(400)

        bounds = []
        for qpn in hot:
            bound = GrantBounds(env, enable)
            bound.qpn = qpn
            bounds.append(bound)
        low = {"o_cpl_ready": [], "o_db_ready": []}

        def transmit_readies(cycle):
            for name in low:
                if not read_int(getattr(bench.dut, name)):
                    low[name].append(cycle)

        watch = ReadyWatch(bench)
        before = await env.read_counters()
        begin = bench.cycle
        bench.rx.source = flood
        bench.listeners.append(transmit_readies)
        watch.active = True
        slots = await watch_grant_slots(env, self.cycles)
        watch.active = False
        bench.listeners.remove(transmit_readies)
        bench.rx.source = None
        for bound in bounds:
            bound.qpn = None
        end = bench.cycle
        taken = sum(1 for cycle, _ in completions if begin <= cycle < end)
        rung = sum(1 for cycle, _ in doorbells if begin <= cycle < end)

        for qpn in qpns:
            engine.stop(qpn)
        bench.db.source = bench._engine_doorbell
        await env.drain(limit=40000)
        for qpn in hot + [0, 17, 42]:
            await env.read_qp(qpn)
        seen = await env.check_counters()
        handled = seen["CNP_HANDLED"] - before["CNP_HANDLED"]
        misses = seen["CACHE_MISSES"] - before["CACHE_MISSES"]

        rows = [row for bound in bounds for row in bound.rows]
        skipped = sum(len(bound.skipped) for bound in bounds)
        late = sorted(row[:4] for row in rows if row[3] > PRESENTATION_BOUND)
        worst = max((row[3] for row in rows), default=None)
        self.logger.info(f"{handled} CNPs handled, {taken} completions and {rung} doorbells taken in {self.cycles} "
                         f"cycles, o_rx_ready low in {len(watch.low)} (first {watch.low[:4]}), o_cpl_ready low in "
                         f"{len(low['o_cpl_ready'])}, o_db_ready low in {len(low['o_db_ready'])}")
        self.logger.info(f"{len(rows)} grants of QPs {hot} checked ({skipped} behind a possible visit set apart), "
                         f"latest {worst} cycles after eligibility against {PRESENTATION_BOUND}, {len(late)} late "
                         f"(first {late[:4]} as (QP, presented, eligible, cycles))")
        check_grant_slots(env, "64 QPs at full transmit rate under a flood of handled CNPs", slots)

        if handled < 1000 or misses or len(rows) < 100:
            bench.fail(f"test defect: {handled} CNPs handled, {misses} misses and {len(rows)} grants checked, so the "
                       f"flood did not run as planned")
        if watch.low:
            bench.fail(f"o_rx_ready low in {len(watch.low)} of {self.cycles} cycles with every context resident, "
                       f"first at cycle {watch.low[0]}")
        if late:
            bench.fail(f"{len(late)} of {len(rows)} grants of QPs {hot} presented more than {PRESENTATION_BOUND} "
                       f"cycles after eligibility, worst {worst - PRESENTATION_BOUND} cycles past, first {late[:4]}")
        env.check()

