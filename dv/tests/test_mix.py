"""Receive events, completions and doorbells of the same few resident QPs, in one cycle and next to it."""

from collections import Counter

import pyuvm

from gv_env import GvTest, read_int
from gv_measure import create_many, tpb_for

QPNS = (0, 1, 2, 3)
# Receive patterns around a completion or doorbell, as (offset from its cycle, kind)
MEETINGS = (
    ((0, "ce"), (1, "cnp")),
    ((0, "ce"), (2, "cnp")),
    ((0, "cnp"), (1, "ce")),
    ((-1, "ce"), (0, "cnp")),
    ((-1, "cnp"), (0, "ce"), (1, "cnp")),
    ((0, "ce"), (1, "ce"), (2, "cnp")),
    ((1, "cnp"),),
    ((0, "cnp"),),
)


class MixWatch:
    """Receive ready and what each port took, per cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.active = False
        self.rx_low = []
        self.taken = {}
        bench.listeners.append(self.sample)

    def sample(self, cycle):
        if not self.active:
            return
        dut = self.bench.dut
        ready = read_int(dut.o_rx_ready)
        if not ready:
            self.rx_low.append(cycle)
        entry = {}
        if read_int(dut.i_rx_valid) and ready:
            if read_int(dut.i_rx_cnp):
                kind = "cnp"
            elif read_int(dut.i_rx_ecn) == 3:
                kind = "ce"
            else:
                kind = "other"
            entry["rx"] = (read_int(dut.i_rx_qpn), kind)
        if read_int(dut.i_cpl_valid) and read_int(dut.o_cpl_ready):
            entry["cpl"] = read_int(dut.i_cpl_qpn)
        if read_int(dut.i_db_valid) and read_int(dut.o_db_ready):
            entry["db"] = read_int(dut.i_db_qpn)
        if entry:
            self.taken[cycle] = entry

    def shapes(self):
        """How often a CE mark or CNP met a completion or doorbell of its QP, by offset."""
        counts = Counter()
        for cycle, entry in self.taken.items():
            rx = entry.get("rx")
            if rx is None or rx[1] == "other":
                continue
            qpn, kind = rx
            for offset in (-4, -3, -2, -1, 0, 1):
                if offset < -1 and kind != "cnp":
                    continue
                near = self.taken.get(cycle + offset, {})
                for port in ("cpl", "db"):
                    if near.get(port) == qpn:
                        counts[f"{kind} {port} {offset:+d}"] += 1
            if entry.get("cpl") == qpn and entry.get("db") == qpn:
                counts[f"{kind} cpl db 0"] += 1
            for port in ("cpl", "db"):
                if kind == "ce" and entry.get(port) == qpn:
                    for gap in (1, 2):
                        if self.taken.get(cycle + gap, {}).get("rx") == (qpn, "cnp"):
                            counts[f"ce+{port} then cnp +{gap}"] += 1
            following = self.taken.get(cycle + 1, {}).get("rx")
            if following is not None and following[0] == qpn and following[1] != "other":
                counts[f"{kind} then {following[1]}"] += 1
        return counts


class Mixer:
    """Chooses each cycle's receive event, completion and doorbell together, so that they land
    on the same QPs in the same and adjacent cycles."""

    def __init__(self, env, rng, shape, cycles, qpns=QPNS):
        self.env = env
        self.bench = env.bench
        self.engine = env.engine
        self.rng = rng
        self.shape = shape
        self.end = self.bench.cycle + cycles
        self.cycle = None
        self.choice = {}
        self.qpns = list(qpns)
        self.group = list(qpns)
        self.left = 0
        self.planned = {}
        self.bench.rx.source = lambda cycle: self.plan(cycle)["rx"]
        self.bench.cpl.source = lambda cycle: self.plan(cycle)["cpl"]
        self.bench.db.source = lambda cycle: self.plan(cycle)["db"]

    def detach(self):
        bench = self.bench
        bench.rx.source = None
        bench.cpl.source = bench._engine_completion
        bench.db.source = bench._engine_doorbell

    def running(self):
        return self.bench.cycle < self.end

    def event(self, qpn, kind):
        rng = self.rng
        if kind == "cnp":
            return {"qpn": qpn, "ecn": rng.randrange(4), "cnp": 1, "tc": rng.randrange(8), "len": 64}
        if kind == "ce":
            return {"qpn": qpn, "ecn": 3, "cnp": 0, "tc": rng.randrange(8), "len": 1024}
        return {"qpn": qpn, "ecn": rng.randrange(3), "cnp": 0, "tc": rng.randrange(8), "len": 256}

    def kind(self):
        roll = self.rng.random()
        if roll < self.shape["ce"]:
            return "ce"
        if roll < self.shape["ce"] + self.shape["cnp"]:
            return "cnp"
        return "other"

    def meet(self, cycle, qpn, meetings):
        """Plan a receive pattern of qpn around a completion or doorbell offered at cycle."""
        for offset, kind in meetings[self.rng.randrange(len(meetings))]:
            self.planned.setdefault(cycle + offset, (qpn, kind))

    def plan(self, cycle):
        if cycle == self.cycle:
            return self.choice
        self.cycle = cycle
        bench = self.bench
        engine = self.engine
        rng = self.rng
        shape = self.shape
        live = cycle < self.end

        completion = engine.next_completion(cycle) if bench.cpl.current is None else None
        offered = bench.cpl.current or completion
        if live and completion is not None and rng.random() < shape["meet"]:
            self.meet(cycle, completion["qpn"], shape["meetings"])
        if live:
            upcoming = [fields for ready, _, fields in engine.completions if ready == cycle + 1]
            if upcoming and rng.random() < shape["meet"] / 2:
                self.meet(cycle + 1, upcoming[0]["qpn"], shape["meetings"])

        if self.left == 0:
            self.group = rng.sample(self.qpns, rng.randint(1, shape.get("group", len(self.qpns))))
            self.left = rng.randint(1, shape["burst"])
        self.left -= 1

        rx = None
        if cycle in self.planned:
            qpn, kind = self.planned.pop(cycle)
            rx = self.event(qpn, kind) if live else None
        elif live and rng.random() >= shape["gap"]:
            rx = self.event(rng.choice(self.group), self.kind())

        doorbell = None
        if bench.db.current is None:
            qpn = engine.next_doorbell(cycle)
            if qpn is None and live and rng.random() < shape["doorbell"]:
                if offered is not None and rng.random() < 0.5:
                    qpn = offered["qpn"]
                elif rx is not None and rng.random() < 0.7:
                    qpn = rx["qpn"]
                else:
                    qpn = rng.choice(self.group)
            if qpn is not None:
                doorbell = {"qpn": qpn}
                if live and rng.random() < shape["meet"]:
                    self.meet(cycle, qpn, shape["doorbell_meetings"])
        self.choice = {"rx": rx, "cpl": completion, "db": doorbell}
        return self.choice


def random_shape(rng, build, qp_count=len(QPNS), tb_shift=2, holdoffs=(8, 9, 16)):
    ce = rng.uniform(0.3, 0.6)
    return {
        "ce": ce,
        "cnp": rng.uniform(0.15, 0.95 - ce),
        "meet": rng.uniform(0.5, 0.95),
        "meetings": MEETINGS,
        "doorbell_meetings": MEETINGS,
        "doorbell": rng.uniform(0.02, 0.3),
        "burst": rng.choice((1, 2, 4, 8)),
        "gap": rng.choice((0.0, 0.0, 0.1)),
        "latency": rng.choice(((1, 3), (2, 8), (4, 20))),
        "np_interval": rng.choice((0, 1, 4, 16)),
        "holdoff": rng.choice(holdoffs),
        "tpb": rng.choice((0, 0, tpb_for(build, tb_shift))),
        "busy": rng.randint(1, qp_count),
    }


async def mix_setup(test):
    # QP_COUNT 4, so that every sweeper visit finds its context resident. HOLDOFF of at least 8
    # ticks at TB_SHIFT 2 keeps the 32 cycles the receive throughput target asks for.
    env = test.env
    await test.standard_setup(qp_count=len(QPNS), tb_shift=2, timer=16, SLACK=64, RATE_MIN=0x40000)
    await env.configure(GRANT_BYTES=512, ALLOW_MIN=64, HOLDOFF=8, NP_INTERVAL=16)
    await create_many(test, QPNS, tc_of=lambda qpn: qpn % 3)


async def mix_window(test, watch, rng, shape, cycles, qpns=QPNS):
    """One window of mixed traffic, then a drain, read-backs of every QP and the counters."""
    env = test.env
    bench = env.bench
    await env.configure(NP_INTERVAL=shape["np_interval"], HOLDOFF=shape["holdoff"], TPB=shape["tpb"])
    env.engine.latency = shape["latency"]
    for qpn in qpns:
        env.engine.configure(qpn, packet=rng.choice((64, 256, 512)))
    busy = rng.sample(qpns, shape["busy"])
    for qpn in busy:
        env.engine.add_work(bench.cycle, qpn, packets=1 << 20)
    before = await env.read_counters()
    watch.active = True
    mixer = Mixer(env, rng, shape, cycles, qpns)
    while mixer.running():
        await env.cycles(1)
    for qpn in qpns:
        env.engine.stop(qpn)
    await env.drain(limit=40000)
    watch.active = False
    mixer.detach()
    for qpn in (qpns if len(qpns) <= 8 else rng.sample(qpns, 8)):
        await env.read_qp(qpn)
    seen = await env.check_counters()
    if seen["CACHE_MISSES"] != before["CACHE_MISSES"]:
        bench.fail(f"{seen['CACHE_MISSES'] - before['CACHE_MISSES']} misses, so not every context was resident")
    delta = {name: seen[name] - before[name] for name in ("CE_RX", "CNP_HANDLED", "COMPLETIONS", "DOORBELLS")}
    named = {key: value for key, value in shape.items() if key != "meetings"}
    test.logger.info(f"window of {cycles} cycles, {named}: {delta}")
    if not delta["COMPLETIONS"] or not delta["CNP_HANDLED"]:
        bench.fail(f"no completion or no handled CNP in the window: {delta}")
    env.check()


def check_receive(test, watch, needed):
    """o_rx_ready high throughout, and every shape in needed reached at least its count."""
    bench = test.env.bench
    counts = watch.shapes()
    test.logger.info(f"receive meetings by shape: {sorted(counts.items())}")
    if watch.rx_low:
        starts = [cycle for index, cycle in enumerate(watch.rx_low) if not index or watch.rx_low[index - 1] != cycle - 1]
        for cycle in starts[:4]:
            around = [(at, watch.taken.get(at)) for at in range(cycle - 4, cycle + 1) if at in watch.taken]
            test.logger.info(f"o_rx_ready low at cycle {cycle}, taken before it: {around}")
        bench.fail(f"o_rx_ready low in {len(watch.rx_low)} cycles ({len(starts)} runs) with every context resident, "
                   f"first at {watch.rx_low[:6]}")
    short = {name: counts[name] for name, least in needed.items() if counts[name] < least}
    if short:
        bench.fail(f"shapes reached too seldom for the test to count: {short}, needed {needed}")
    test.env.check()


@pyuvm.test()
class MixReceiveRandom(GvTest):
    """CE marks, CNPs, completions and doorbells of one to four resident QPs in the same and adjacent
    cycles, 16 windows of random shape: o_rx_ready stays high and every event takes effect in order."""

    async def body(self):
        env = self.env
        rng = env.random(101)
        await mix_setup(self)
        watch = MixWatch(env.bench)
        for _ in range(16):
            await mix_window(self, watch, rng, random_shape(rng, env.model.build), 1500)
        needed = {f"{kind} {port} {offset:+d}": 20 for kind in ("ce", "cnp") for port in ("cpl", "db")
                  for offset in (-1, 0, 1)}
        needed.update({"ce cpl db 0": 5, "cnp cpl db 0": 5, "ce+cpl then cnp +1": 20, "cnp then cnp": 20,
                       "ce then cnp": 20, "cnp then ce": 20})
        check_receive(self, watch, needed)


def directed_shape(meetings, tpb, ce):
    return {"ce": ce, "cnp": 0.1, "meet": 1.0, "meetings": meetings, "doorbell_meetings": meetings,
            "doorbell": 0.05, "burst": 4, "gap": 0.0, "latency": (2, 8), "np_interval": 16, "holdoff": 8,
            "tpb": tpb, "busy": len(QPNS)}


@pyuvm.test()
class MixCompletionMarkCnp(GvTest):
    """A completion or doorbell taken in the same cycle as a CE mark of its QP and a CNP of that QP
    one or two cycles later, at every completion and doorbell, with receive events in every cycle:
    o_rx_ready stays high."""

    async def body(self):
        env = self.env
        rng = env.random(102)
        await mix_setup(self)
        watch = MixWatch(env.bench)
        for meeting in (((0, "ce"), (1, "cnp")), ((0, "ce"), (2, "cnp")), ((0, "ce"), (1, "ce"), (2, "cnp"))):
            for tpb in (0, tpb_for(env.model.build, 2)):
                await mix_window(self, watch, rng, directed_shape((meeting,), tpb, 0.2), 1000)
        check_receive(self, watch, {"ce+cpl then cnp +1": 40, "ce+cpl then cnp +2": 20,
                                    "ce+db then cnp +1": 20, "ce+db then cnp +2": 10})


@pyuvm.test()
class MixTransmitThenCnp(GvTest):
    """A CNP of a QP in the cycle of its completion or doorbell, or one or two cycles after it, with
    no CE mark of that QP near: o_rx_ready stays high."""

    async def body(self):
        env = self.env
        rng = env.random(103)
        await mix_setup(self)
        watch = MixWatch(env.bench)
        for meeting in (((0, "cnp"),), ((1, "cnp"),), ((2, "cnp"),)):
            for tpb in (0, tpb_for(env.model.build, 2)):
                await mix_window(self, watch, rng, directed_shape((meeting,), tpb, 0.0), 1000)
        check_receive(self, watch, {"cnp cpl +0": 40, "cnp cpl -1": 40, "cnp db +0": 20, "cnp db -1": 20})


# CNPs up to four cycles behind a completion or doorbell of their QP, alone, in pairs and around a mark
BEHIND = (
    ((1, "cnp"),),
    ((2, "cnp"),),
    ((3, "cnp"),),
    ((4, "cnp"),),
    ((1, "cnp"), (2, "cnp")),
    ((0, "ce"), (3, "cnp")),
    ((-1, "cnp"), (1, "cnp")),
    ((0, "cnp"), (4, "cnp")),
)


@pyuvm.test()
class MixManyQpsCnpBehind(GvTest):
    """64 resident QPs at TB_SHIFT 4 with the hold-off at 2 to 4 ticks, 10 windows of random shape in
    which CNPs come up to four cycles behind a completion or doorbell of their QP: o_rx_ready stays high."""

    async def body(self):
        env = self.env
        rng = env.random(104)
        qpns = list(range(64))
        await self.standard_setup(qp_count=len(qpns), tb_shift=4, timer=16, SLACK=16, RATE_MIN=0x40000)
        await env.configure(GRANT_BYTES=512, ALLOW_MIN=64, HOLDOFF=2, NP_INTERVAL=4)
        await create_many(self, qpns, tc_of=lambda qpn: qpn % 8)
        watch = MixWatch(env.bench)
        for _ in range(10):
            shape = random_shape(rng, env.model.build, len(qpns) // 4, 4, (2, 2, 3, 4))
            shape.update(meetings=BEHIND, doorbell_meetings=BEHIND, group=8, np_interval=rng.choice((0, 1, 4)))
            await mix_window(self, watch, rng, shape, 1500, qpns)
        needed = {f"cnp {port} {offset:+d}": 20 for port in ("cpl", "db") for offset in (-1, -2, -3, -4)}
        needed.update({"cnp then cnp": 20, "ce cpl +0": 10})
        check_receive(self, watch, needed)
