"""Cuts queued behind cuts of other QPs and of their own QP, seen at the ports."""

import pyuvm

import test_mix
from gv_env import GvTest
from gv_measure import PRESENTATION_BOUND, check_grant_slots, create_many, watch_grant_slots
from gv_model import COMPLETION_FINISH, CUT_FINISH, DOORBELL_FINISH
from gv_stimulus import grant_out, record_completions, release_completion
from test_cache_cases import ReadyWatch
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
