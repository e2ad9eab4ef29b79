"""DWRR arbiter: quanta written under traffic, and shares over every backlogged window."""

import random

import pyuvm

from gv_env import XOFF_LATENCY, GvTest
from gv_regmap import TC_COUNT

WINDOW = 2000
WINDOW_STEP = 50
# A node reaches its class's ready list within this many cycles of becoming eligible
LIST_DELAY = 16


class Backlog:
    """Per cycle and class: backlogged (a node eligible for LIST_DELAY cycles and not granted),
    paused, and the bytes granted.

    The model's nodes give the eligibility, so nothing inside the block is looked at.
    """

    def __init__(self, env, classes):
        self.env = env
        self.bench = env.bench
        self.classes = classes  # class -> QPNs
        self.start = None
        self.backlogged = {tc: [] for tc in classes}
        self.paused = {tc: [] for tc in classes}
        self.granted = {tc: [] for tc in classes}
        self.allowance = {tc: 0 for tc in classes}
        self.taken = len(self.bench.grants)
        self.active = True
        self.bench.listeners.append(self.sample)

    def eligible_cycle(self, node):
        cycle = getattr(node, "eligible_cycle", None)
        if cycle is None:
            latest = (node.due + node.due_err) * (1 << self.env.model.regs["TB_SHIFT"])
            cycle = max(node.since, -(-latest.numerator // latest.denominator))
            node.eligible_cycle = cycle
        return cycle

    def sample(self, cycle):
        if not self.active:
            return
        if self.start is None:
            self.start = cycle
        qps = self.env.model.qps
        grants = self.bench.grants
        granted = {tc: 0 for tc in self.classes}
        while self.taken < len(grants):
            _, grant = grants[self.taken]
            self.taken += 1
            if grant["tc"] in granted:
                granted[grant["tc"]] += grant["allow"]
                self.allowance[grant["tc"]] = max(self.allowance[grant["tc"]], grant["allow"])
        for tc, qpns in self.classes.items():
            waiting = False
            for qpn in qpns:
                node = qps[qpn].node
                if node is not None and not node.granted and self.eligible_cycle(node) <= cycle - LIST_DELAY:
                    waiting = True
                    break
            self.backlogged[tc].append(waiting)
            self.paused[tc].append(bool(self.bench.xoff_driven >> tc & 1))
            self.granted[tc].append(granted[tc])

    def check(self, quanta, label, step=WINDOW_STEP):
        """Every window of WINDOW cycles: the classes backlogged and unpaused throughout share by
        their quanta within one quantum plus one allowance each. Returns the worst margin."""
        bench = self.bench
        length = len(next(iter(self.granted.values())))
        sums = {}
        runs = {}
        for tc in self.classes:
            total = [0]
            for value in self.granted[tc]:
                total.append(total[-1] + value)
            sums[tc] = total

            # Cycles since the class was last not backlogged or paused, pause latency included
            run = []
            count = 0
            free = 0
            for index in range(length):
                free = free + 1 if not self.paused[tc][index] else 0
                count = count + 1 if self.backlogged[tc][index] and free > XOFF_LATENCY else 0
                run.append(count)
            runs[tc] = run
        worst = None
        windows = 0
        for first in range(0, length - WINDOW + 1, step):
            last = first + WINDOW - 1
            members = [tc for tc in self.classes if runs[tc][last] >= WINDOW]
            if len(members) < 2:
                continue
            windows += 1
            share = {tc: sums[tc][last + 1] - sums[tc][first] for tc in members}
            slack = {tc: quanta[tc] + self.allowance[tc] for tc in members}
            low = max((share[tc] - slack[tc]) / quanta[tc] for tc in members)
            high = min((share[tc] + slack[tc]) / quanta[tc] for tc in members)
            if worst is None or high - low < worst[0]:
                worst = (high - low, first)
            if low > high:
                rounds = ", ".join(f"class {tc} {share[tc] / quanta[tc]:.1f}" for tc in members)
                bench.fail(f"{label}: window of {WINDOW} cycles from cycle {self.start + first}, bytes in "
                           f"quanta {rounds}, which no common share meets within one quantum plus one "
                           f"allowance per class")
                return worst, windows
        return worst, windows


def endless(env, qpns, packet):
    for qpn in qpns:
        env.engine.start_endless(env.bench.cycle, qpn, packet)


async def stop_and_drain(env, qpns):
    for qpn in qpns:
        env.engine.stop(qpn)
    env.bench.gnt_ready.set(1.0)
    env.bench.set_xoff(0)
    await env.drain(limit=60000)
    await env.check_counters()


@pyuvm.test()
class ArbQuantumWrites(GvTest):
    """64 resident QPs over the eight classes with endless work, and a random QUANTUM[c] written
    every 1 to 60 cycles. Then the quanta stay fixed and the classes share by them."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(130)
        await self.standard_setup(qp_count=64, tb_shift=2, timer=64, TPB=0)
        qpns = list(range(64))
        classes = {tc: [qpn for qpn in qpns if qpn % TC_COUNT == tc] for tc in range(TC_COUNT)}
        for qpn in qpns:
            await env.create(qpn, tc=qpn % TC_COUNT)
        # One packet of exactly the allowance per grant, so no credit comes back at the completion
        endless(env, qpns, (env.model.regs["RATE_INIT"] * env.model.regs["GRANT_BYTES"]) >> 20)
        bench.gnt_ready.set(0.4)

        writes = 0
        for _ in range(400):
            await env.cycles(rng.randint(1, 60))
            tc = rng.randrange(TC_COUNT)
            value = rng.randint(1, 0xFFFF)
            self.logger.info(f"cycle {bench.cycle}: write {writes} QUANTUM{tc} = {value}")
            await env.apb.write(f"QUANTUM{tc}", value, expect_error=False)
            writes += 1
        granted = len(bench.grants)
        self.logger.info(f"{writes} quantum writes, {granted} grants so far")

        # Moderate quanta, still written under traffic, and a narrower grant port, so that every
        # class keeps nodes waiting while the shares are measured
        quanta = {tc: rng.randint(1024, 8192) for tc in range(TC_COUNT)}
        for tc, value in quanta.items():
            await env.apb.write(f"QUANTUM{tc}", value, expect_error=False)
        bench.gnt_ready.set(0.15)
        await env.cycles(500)
        backlog = Backlog(env, classes)
        await env.cycles(6000)
        backlog.active = False
        worst, windows = backlog.check(quanta, "fixed quanta after the writes")
        self.logger.info(f"quanta {quanta}: {windows} windows, narrowest common range {worst}")
        if windows < 10:
            bench.fail(f"only {windows} windows with two or more backlogged classes")
        await stop_and_drain(env, qpns)
        for qpn in qpns[:16]:
            await env.read_qp(qpn)
        env.check()


@pyuvm.test()
class ArbBacklogEarn(GvTest):
    """Eight classes of 30 resident QPs with endless work at a narrow grant port, one class paused
    for 3,000 of every 12,000 cycles in turn: every backlogged window shares by the quanta."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(131)
        allow_min = 1883
        drawn = random.Random(132)
        quanta = {tc: drawn.randint(500, 9000) for tc in range(TC_COUNT)}
        quanta.update({2: 6997, 4: 1877, 7: 7420})
        await self.standard_setup(qp_count=256, tb_shift=2, timer=64, TPB=0)
        await env.configure(GRANT_BYTES=0, ALLOW_MIN=allow_min,
                            **{f"QUANTUM{tc}": quanta[tc] for tc in range(TC_COUNT)})
        qpns = list(range(240))
        classes = {tc: [qpn for qpn in qpns if qpn % TC_COUNT == tc] for tc in range(TC_COUNT)}
        for qpn in qpns:
            await env.create(qpn, tc=qpn % TC_COUNT)
        env.engine.latency = (1, 4)
        endless(env, qpns, allow_min)
        bench.gnt_ready.set(0.5)
        await env.cycles(500)

        backlog = Backlog(env, classes)
        period = 12000
        for turn in range(TC_COUNT):
            for step in range(period // 500):
                offset = step * 500
                bench.set_xoff(1 << turn if 4500 <= offset < 7500 else 0)
                bench.gnt_ready.set(rng.uniform(0.3, 0.7), burst=rng.randint(1, 16))
                await env.cycles(500)
            worst, windows = backlog.check(quanta, f"up to turn {turn}")
            self.logger.info(f"turn {turn} (class {turn} paused) done at cycle {bench.cycle}: "
                             f"{windows} windows, narrowest common range {worst}")
            env.check()
        backlog.active = False
        if windows < 1000:
            bench.fail(f"only {windows} windows with two or more backlogged classes")
        await stop_and_drain(env, qpns)
        env.check()
