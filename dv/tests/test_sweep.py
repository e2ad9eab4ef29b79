"""Sweeper: its NP write racing a CE mark, and passes at the limit of the sweep rule."""

import cocotb
import pyuvm

from gv_env import GvTest, read_int
from gv_measure import create_many, tpb_for
from gv_regmap import ERR_OK

STATUS_SWEEP_LATE = 1 << 5
IRQ_SWEEP_LATE = 1 << 2


async def poll_visits(env, samples, stop):
    """Read SWEEP_VISITS back to back and keep (cycle, count) for every change."""
    last = None
    while not stop():
        count = await env.apb.read("SWEEP_VISITS", check=False)
        if count != last:
            samples.append((env.bench.cycle, count))
            last = count


@pyuvm.test()
class SweepRaceCeMark(GvTest):
    """Pairs of CE marks on the only QP at random phases against its sweeper visits."""

    async def body(self):
        env = self.env
        interval = 96
        np_interval = 48
        await self.standard_setup(qp_count=1, tb_shift=0, timer=64)
        await env.configure(NP_INTERVAL=np_interval, SWEEP_INTERVAL=interval)
        await env.create(0)
        await env.cycles(200)

        # Each pair's first mark asks for a CNP and its second, 1 to 10 cycles later, must not.
        # Random gaps keep the pairs from locking onto the visits.
        rng = env.random(41)
        pairs = 8 * interval
        first = env.bench.cycle + 50
        for index in range(pairs):
            env.send_rx(0, ecn=3, at=first)
            env.send_rx(0, ecn=3, at=first + 1 + index % 10)
            first += rng.randint(np_interval + 12, 2 * interval)
        samples = []
        done = []
        task = cocotb.start_soon(poll_visits(env, samples, lambda: bool(done)))
        while env.bench.rx.busy():
            await env.cycles(1)
        done.append(True)
        await task
        await env.drain()
        seen = await env.check_counters()
        await env.read_qp(0)

        if seen["CNP_SENT"] < pairs:
            env.bench.fail(f"CNP_SENT {seen['CNP_SENT']} below the {pairs} pairs")

        # A visit falls due every interval from the cycle after the CTRL write. We place the marks
        # against those due times and not against SWEEP_VISITS, because a mark accepted at or just
        # after a due edge can hold its visit back a few cycles, which moves the count with the marks.
        enable = env.bench.ctrl_changed + 1
        accepted = [cycle for cycle, item in env.bench.rx_seen if item["ecn"] == 3][-2 * pairs::2]
        phases = set()
        for first in accepted:
            offset = (first - enable) % interval
            phases.add(offset if offset <= interval // 2 else offset - interval)
        missing = [offset for offset in range(-8, 9) if offset not in phases]
        if missing:
            env.bench.fail(f"first marks never landed at phases {missing} around a visit's due time")

        # Every visit shows in the counter before the next one falls due
        late = [((cycle - enable) // interval - count, cycle, count) for cycle, count in samples[1:]]
        early = [item for item in late if item[0] < 0]
        behind = [item for item in late if item[0] > 0]
        self.logger.info(f"{len(late)} visit samples, first-mark phases {len(phases)} of {interval}")
        if early:
            env.bench.fail(f"cycle {early[0][1]}: SWEEP_VISITS {early[0][2]} counts a visit before its due time")
        if behind:
            env.bench.fail(f"cycle {behind[0][1]}: SWEEP_VISITS {behind[0][2]} is {behind[0][0]} visits behind "
                           f"one every {interval} cycles from cycle {enable}")
        env.check()


async def sweep_at_limit(test, latency, length):
    """Small build, 256 QPs, QP_COUNT * SWEEP_INTERVAL at the limit.

    The scrub leaves the cache empty, so every visit of the first pass misses.

    Returns the visit samples, the cycle the sweep started, the pass limit in cycles and the
    cycle at which SWEEP_LATE was first seen.
    """
    env = test.env
    qp_count = 256
    tb_shift = 0
    interval = 96
    limit = 3 << (13 + tb_shift)
    if qp_count * interval != limit:
        raise AssertionError("configuration is not at the sweep limit")
    await env.configure(QP_COUNT=qp_count, SWEEP_INTERVAL=interval, TB_SHIFT=tb_shift,
                        HOLDOFF=4, TIMER=16, IRQ_ENABLE=IRQ_SWEEP_LATE)
    err = await env.scrub()
    if err != ERR_OK:
        raise AssertionError(f"scrub failed with {err}")
    env.bench.store.read_latency = (latency, latency)
    await env.configure(CTRL=1)
    started = env.bench.ctrl_changed
    created = list(range(5, qp_count, 32))
    for qpn in created:
        await env.create(qpn, tc=qpn % 8)

    samples = []
    late_at = []
    end = started + int(limit * length)
    while env.bench.cycle < end:
        count = await env.apb.read("SWEEP_VISITS", check=False)
        status = await env.apb.read("STATUS", check=False)
        samples.append((env.bench.cycle, count))
        if status & STATUS_SWEEP_LATE and not late_at:
            late_at.append(env.bench.cycle)
        await env.cycles(400)
    for qpn in created[:4]:
        await env.read_qp(qpn)
    test.logger.info(f"visits {samples[-1]}, SWEEP_LATE first seen at {late_at}, sweep from {started}")
    return samples, started, limit, late_at


@pyuvm.test()
class SweepLimitFastStore(GvTest):
    """At the limit with 600 cycles of memory latency: no visit falls behind, no SWEEP_LATE."""

    async def body(self):
        env = self.env
        samples, started, limit, late_at = await sweep_at_limit(self, 600, 1.15)
        status = await env.apb.read("STATUS", check=False)
        irq = await env.apb.read("IRQ_STATUS", check=False)
        irq_line = read_int(env.bench.dut.o_irq)
        interval = env.model.regs["SWEEP_INTERVAL"]

        # Eight fetch slots in flight, the counter lag and the polling gap
        allowance = 16
        behind = [(cycle, count, (cycle - started) // interval - count) for cycle, count in samples]
        worst = max(behind, key=lambda item: item[2])
        self.logger.info(f"{(samples[-1][0] - started) / max(1, samples[-1][1]):.2f} cycles a visit, "
                         f"worst {worst[2]} visits behind at cycle {worst[0]}")
        problems = []
        if worst[2] > allowance:
            problems.append(f"cycle {worst[0]}: {worst[1]} visits, {worst[2]} behind one every {interval} cycles")
        if samples[-1][1] < env.model.regs["QP_COUNT"]:
            problems.append(f"only {samples[-1][1]} visits in {samples[-1][0] - started} cycles")
        if late_at or status & STATUS_SWEEP_LATE or irq & IRQ_SWEEP_LATE:
            problems.append(f"SWEEP_LATE raised (first seen at {late_at}, STATUS {status:#x}, IRQ {irq:#x})")
        if irq_line:
            problems.append("o_irq high")
        if problems:
            env.bench.fail("; ".join(problems))
        env.check()


@pyuvm.test()
class SweepLimitSlowStore(GvTest):
    """At the limit with 1,000 cycles of memory latency the pass runs late and SWEEP_LATE is set."""

    async def body(self):
        env = self.env
        samples, started, limit, late_at = await sweep_at_limit(self, 1000, 1.4)
        qp_count = env.model.regs["QP_COUNT"]
        # Eight slots at 1,000 cycles give at most one visit per 125 cycles
        behind = [(cycle, count) for cycle, count in samples if cycle - started >= limit and count < qp_count]
        if not behind:
            env.bench.fail(f"the first pass ended within {limit} cycles, so the store was not slow enough")
        if late_at and late_at[0] < started + limit:
            env.bench.fail(f"SWEEP_LATE at cycle {late_at[0]}, before the pass limit ran out at {started + limit}")
        status = await env.apb.read("STATUS", check=False)
        irq = await env.apb.read("IRQ_STATUS", check=False)
        if not status & STATUS_SWEEP_LATE or not irq & IRQ_SWEEP_LATE:
            env.bench.fail(f"pass past its limit, but STATUS {status:#x} IRQ_STATUS {irq:#x} lack SWEEP_LATE")
        elif read_int(env.bench.dut.o_irq) != 1:
            env.bench.fail("o_irq low with SWEEP_LATE pending and enabled")
        env.check()


@pyuvm.test()
class SweepLimitUnderCompletions(GvTest):
    """At the sweep limit with every QP backlogged, so a completion is offered in nearly every
    cycle: the visits keep their schedule and SWEEP_LATE stays clear over two passes."""

    async def body(self):
        env = self.env
        bench = env.bench
        qp_count = 256
        interval = 96
        limit = 3 << 13
        if qp_count * interval != limit:
            raise AssertionError("configuration is not at the sweep limit")
        await self.standard_setup(qp_count=qp_count, tb_shift=0, timer=1024, IRQ_ENABLE=IRQ_SWEEP_LATE)
        await env.configure(TPB=tpb_for(env.model.build, 0), GRANT_BYTES=64, ALLOW_MIN=64, SLACK=1024,
                            BYTE_THRESH=0xFFFFFF)
        started = bench.ctrl_changed
        await create_many(self, range(qp_count), tc_of=lambda qpn: qpn % 8)
        env.engine.latency = (4, 8)
        for qpn in range(qp_count):
            env.engine.configure(qpn, packet=64)
            env.engine.add_work(bench.cycle, qpn, packets=1 << 20)
        await env.cycles(2000)

        # Completions offered, taken or held, in the measured window
        offered = bench.cpl.accepted + bench.cpl.stalls
        begin = bench.cycle
        samples = []
        late_at = []
        while bench.cycle < begin + 2 * limit:
            count = await env.apb.read("SWEEP_VISITS", check=False)
            status = await env.apb.read("STATUS", check=False)
            samples.append((bench.cycle, count))
            if status & STATUS_SWEEP_LATE and not late_at:
                late_at.append(bench.cycle)
            await env.cycles(400)
        load = (bench.cpl.accepted + bench.cpl.stalls - offered) / (bench.cycle - begin)
        for qpn in range(qp_count):
            env.engine.stop(qpn)

        # Eight fetch slots in flight, the counter lag and the polling gap
        allowance = 16
        behind = [(cycle, count, (cycle - started) // interval - count) for cycle, count in samples]
        worst = max(behind, key=lambda item: item[2])
        self.logger.info(f"completions offered in {load:.2f} of cycles; worst {worst[2]} visits behind "
                         f"one every {interval} cycles at cycle {worst[0]}; SWEEP_LATE first seen at {late_at}")
        if load < 0.9:
            bench.fail(f"completions offered in only {load:.2f} of cycles, not a full completion load")
        if worst[2] > allowance:
            bench.fail(f"cycle {worst[0]}: {worst[1]} visits, {worst[2]} behind one every {interval} cycles "
                       f"under a full completion load")
        irq = await env.apb.read("IRQ_STATUS", check=False)
        if late_at or irq & IRQ_SWEEP_LATE:
            bench.fail(f"SWEEP_LATE raised under a full completion load (first seen at {late_at}, IRQ {irq:#x})")
        await env.drain(limit=40000)
        await env.check_counters()


# Cycles between a visit and SWEEP_VISITS counting it, and the read-back time
COUNT_LAG = 4


def late_bound(regs):
    """Cycles a visit after the first pass may wait past its due time without SWEEP_LATE."""
    return 1 << (12 + regs["TB_SHIFT"])


def pass_bound(regs):
    """Cycles after the enable within which the last QPN of the first pass must be taken."""
    return 7 << (12 + regs["TB_SHIFT"])


class VisitClock:
    """SWEEP_VISITS read back against one visit due every SWEEP_INTERVAL cycles, and the first
    cycle of o_irq, which only SWEEP_LATE drives here."""

    def __init__(self, env, enable):
        self.env = env
        self.bench = env.bench
        self.enable = enable
        self.interval = env.model.regs["SWEEP_INTERVAL"]
        self.samples = []
        self.irq_at = None
        self.bench.listeners.append(self.watch_irq)

    def watch_irq(self, cycle):
        if self.irq_at is None and read_int(self.bench.dut.o_irq):
            self.irq_at = cycle

    def due(self, index):
        # The first visit falls due one interval after the enable
        return self.enable + (index + 1) * self.interval

    async def run(self, until, step=None, gap=0):
        """Poll until the cycle, gap cycles apart; step(cycle) may change the stimulus."""
        while self.bench.cycle < until:
            count = await self.env.apb.read("SWEEP_VISITS", check=False)
            self.samples.append((self.bench.cycle, count))
            if step is not None:
                step(self.bench.cycle)
            if gap:
                await self.env.cycles(gap)

    def most(self, before, first=0):
        """Upper bound on how late any visit from index first on was taken, by the cycle."""
        worst = 0
        previous = None
        for cycle, count in self.samples:
            if cycle > before:
                break
            # Nothing is known of the visits counted before the first sample
            low = count if previous is None else min(previous, count)
            worst = max(worst, cycle - self.due(max(low, first)))
            previous = count
        return worst

    def stalled(self, before):
        """How far SWEEP_VISITS was surely behind the due times by the cycle."""
        worst = 0
        for cycle, count in self.samples:
            if cycle > before:
                break
            worst = max(worst, cycle - COUNT_LAG - self.due(count))
        return worst

    def counted(self, count):
        """First sample cycle at which SWEEP_VISITS reached count, or None."""
        return next((cycle for cycle, seen in self.samples if seen >= count), None)

    def summary(self, first=0):
        end = self.samples[-1][0] if self.samples else self.enable
        visits = self.samples[-1][1] if self.samples else 0
        return (f"{len(self.samples)} samples to cycle {end}, {visits} visits, visits from {first} on at "
                f"most {self.most(end, first)} cycles late, o_irq from {self.irq_at}")


async def sweep_only_setup(test, qp_count, tb_shift, interval=96):
    """Small build with no QP created, so every visit fetches its slot while the lines last. Returns
    the cycle in which the enable takes effect."""
    env = test.env
    if qp_count * interval > 3 << (13 + tb_shift):
        raise AssertionError("configuration breaks the sweep rule")
    await env.configure(QP_COUNT=qp_count, SWEEP_INTERVAL=interval, TB_SHIFT=tb_shift,
                        HOLDOFF=4, TIMER=16, IRQ_ENABLE=IRQ_SWEEP_LATE)
    err = await env.scrub()
    if err != ERR_OK:
        raise AssertionError(f"scrub failed with {err}")
    await env.configure(CTRL=1)
    return env.bench.ctrl_changed + 1


async def sweep_late_flags(env):
    status = await env.apb.read("STATUS", check=False)
    irq = await env.apb.read("IRQ_STATUS", check=False)
    return bool(status & STATUS_SWEEP_LATE), bool(irq & IRQ_SWEEP_LATE)


# Slop of the due times and of the polling in the checks below
SLOP = 64
# Eight fetch slots take visits ahead of held reads, and the first visit left without a slot falls
# due up to an interval later, so the longest wait can lie nine intervals below the hold
SLOTS_AHEAD = 9 * 96


async def held_reads(test, qp_count, tb_shift, start, hold, gap):
    """i_axi_arready held low for hold cycles from cycle start, then a store that answers at once.
    Returns the clock, the hold's first and last cycle and the flags after it."""
    env = test.env
    bench = env.bench
    enable = await sweep_only_setup(test, qp_count, tb_shift)
    clock = VisitClock(env, enable)
    start += enable
    marks = {}

    def step(cycle):
        if "held" not in marks and cycle >= start:
            bench.store.hold_reads(True)
            marks["held"] = cycle
        if "held" in marks and "released" not in marks and cycle >= marks["held"] + hold:
            bench.store.hold_reads(False)
            marks["released"] = cycle

    await clock.run(start + hold + 4000, step, gap)
    late = await sweep_late_flags(env)
    reads = [cycle for cycle, _ in bench.axi_reads if marks["held"] <= cycle]
    stalled = clock.stalled(marks["released"])
    test.logger.info(f"reads held from {marks['held']} to {marks['released']}, {len(reads)} reads after the "
                     f"hold began, SWEEP_VISITS up to {stalled} cycles behind, enable at {enable}, "
                     f"{clock.summary()}, STATUS and IRQ_STATUS SWEEP_LATE {late}")
    if stalled < hold - SLOTS_AHEAD - SLOP:
        bench.fail(f"SWEEP_VISITS fell only {stalled} cycles behind during a hold of {hold}, so the held "
                   f"reads did not hold the visits")
    return clock, marks, late


# 1,280 QPs on 1,024 lines, so the visits keep missing after the first pass. The rule needs
# TB_SHIFT 3 at this count, which gives a bound of 32,768 cycles.
THRASH_QPS = 1280
THRASH_SHIFT = 3


@pyuvm.test()
class SweepLateHeldReads(GvTest):
    """Reads held in the second pass for 2,000 cycles more than the bound of 2^(12 + TB_SHIFT), after
    which the visits catch up: SWEEP_LATE is raised, and not before a visit can be past the bound."""

    async def body(self):
        env = self.env
        bound = 1 << (12 + THRASH_SHIFT)
        start = (THRASH_QPS + 1) * 96 + 3000
        clock, marks, late = await held_reads(self, THRASH_QPS, THRASH_SHIFT, start, bound + 2000, 128)
        if clock.irq_at is not None and clock.most(clock.irq_at, THRASH_QPS) < bound - SLOP:
            env.bench.fail(f"SWEEP_LATE at cycle {clock.irq_at} while no visit after the first pass can "
                           f"have waited more than {clock.most(clock.irq_at, THRASH_QPS)} cycles, bound {bound}")
        if clock.irq_at is None or not late[1]:
            env.bench.fail(f"reads held {bound + 2000} cycles in the second pass, past the bound of {bound}, "
                           f"but SWEEP_LATE was not raised (o_irq from {clock.irq_at}, flags {late})")
        elif clock.irq_at > marks["released"] + 2000:
            env.bench.fail(f"SWEEP_LATE only at cycle {clock.irq_at}, reads released at {marks['released']}")
        env.check()


@pyuvm.test()
class SweepLateHeldBelowBound(GvTest):
    """The same with reads held for 2,000 cycles less than the bound: SWEEP_LATE stays clear."""

    async def body(self):
        env = self.env
        bound = 1 << (12 + THRASH_SHIFT)
        start = (THRASH_QPS + 1) * 96 + 3000
        clock, marks, late = await held_reads(self, THRASH_QPS, THRASH_SHIFT, start, bound - 2000, 128)
        end = clock.samples[-1][0]
        most = clock.most(end, THRASH_QPS)
        if most >= bound - SLOP:
            env.bench.fail(f"a visit may have waited {most} cycles, so the hold does not stay below the bound")
        if clock.irq_at is not None or any(late):
            env.bench.fail(f"SWEEP_LATE raised with every visit after the first pass at most {most} cycles "
                           f"late, bound {bound} (o_irq from {clock.irq_at}, flags {late})")
        env.check()


@pyuvm.test()
class SweepLateFirstPassHeld(GvTest):
    """At the sweep limit (256 QPs, SWEEP_INTERVAL 96, TB_SHIFT 0) reads held in the first pass for
    6,000 cycles, more than the per-visit bound of 4,096. The first pass is timed as a whole and ends
    well within 7 * 2^12 cycles, so SWEEP_LATE stays clear."""

    async def body(self):
        env = self.env
        bench = env.bench
        qp_count = 256
        clock, marks, late = await held_reads(self, qp_count, 0, 3000, 6000, 0)
        await clock.run(clock.due(qp_count) + 4000, gap=64)
        late = await sweep_late_flags(env)
        regs = env.model.regs
        passed = clock.counted(qp_count)
        end = clock.samples[-1][0]
        self.logger.info(f"first pass counted by {passed}, limit {clock.enable + pass_bound(regs)}, "
                         f"{clock.summary()}, flags {late}")
        if clock.most(end) < late_bound(regs) + 1000:
            bench.fail(f"the visits of the first pass waited at most {clock.most(end)} cycles, not past the bound")
        if passed is None or passed > clock.enable + pass_bound(regs) - SLOP:
            bench.fail(f"the first pass was counted by {passed}, not clearly within its limit")
        if clock.irq_at is not None or any(late):
            bench.fail(f"SWEEP_LATE raised for a first pass that ended in time (o_irq from {clock.irq_at}, "
                       f"flags {late})")
        env.check()


@pyuvm.test()
class SweepLateSlowStore(GvTest):
    """At the sweep limit every read takes 1,500 cycles, so eight fetch slots give one visit per 188
    cycles and the first pass takes about 48,000. SWEEP_LATE is raised between 7 * 2^12 cycles after
    the enable and the count of the pass's last visit."""

    async def body(self):
        env = self.env
        bench = env.bench
        qp_count = 256
        latency = 1500
        enable = await sweep_only_setup(self, qp_count, 0)
        limit = enable + pass_bound(env.model.regs)
        bench.store.read_latency = (latency, latency)
        clock = VisitClock(env, enable)
        while clock.counted(qp_count) is None and bench.cycle < enable + 80000:
            await clock.run(bench.cycle + 500, gap=16)
        late = await sweep_late_flags(env)
        passed = clock.counted(qp_count)
        self.logger.info(f"first pass counted by {passed}, limit {limit}, {clock.summary()}, flags {late}")
        if passed is None or passed < limit + 4 * latency:
            bench.fail(f"the first pass was counted by {passed}, so the store was not slow enough")
        elif clock.irq_at is None or not late[1]:
            bench.fail(f"the first pass ended at {passed}, past its limit at {limit}, but SWEEP_LATE was "
                       f"not raised (o_irq from {clock.irq_at}, flags {late})")
        elif not limit - SLOP <= clock.irq_at <= passed + 200:
            bench.fail(f"SWEEP_LATE at cycle {clock.irq_at}, outside the limit at {limit} to the end of the "
                       f"pass at {passed}")
        env.check()


@pyuvm.test()
class SweepLateClearUnderLoad(GvTest):
    """At the sweep limit, half the QPs backlogged with 64-byte grants and taking CNPs and some CE
    marks, and the other half never created, so their visits of the first pass fetch from a store that
    answers in 300 to 500 cycles: over two passes no visit nears the bound and SWEEP_LATE stays clear."""

    async def body(self):
        env = self.env
        bench = env.bench
        qp_count = 256
        # RATE_MIN at half the line keeps the cut QPs asking for more than one grant a cycle. The
        # QPs are created before the enable, so that the clock sees the sweep from its first visit.
        await env.configure(QP_COUNT=qp_count, SWEEP_INTERVAL=96, TB_SHIFT=0, HOLDOFF=4, TIMER=1024,
                            RATE_MIN=0x80000, IRQ_ENABLE=IRQ_SWEEP_LATE)
        await env.configure(TPB=tpb_for(env.model.build, 0), GRANT_BYTES=64, ALLOW_MIN=64, SLACK=1024,
                            BYTE_THRESH=0xFFFFFF, HOLDOFF=64, NP_INTERVAL=4096)
        if await env.scrub() != ERR_OK:
            raise AssertionError("scrub failed")
        busy = list(range(0, qp_count, 2))
        await create_many(self, busy, tc_of=lambda qpn: qpn % 8)
        bench.store.read_latency = (300, 500)
        await env.configure(CTRL=1)
        enable = bench.ctrl_changed + 1
        env.engine.latency = (4, 8)
        for qpn in busy:
            env.engine.configure(qpn, packet=64)
            env.engine.add_work(bench.cycle, qpn, packets=1 << 20)
        rng = env.random(111)
        bound = late_bound(env.model.regs)
        limit = qp_count * env.model.regs["SWEEP_INTERVAL"]
        clock = VisitClock(env, enable)
        offered = bench.cpl.accepted + bench.cpl.stalls
        begin = bench.cycle

        def receive(cycle):
            while len(bench.rx.queue) < 4:
                roll = rng.random()
                env.send_rx(rng.choice(busy), cnp=int(roll < 0.3), ecn=3 if roll > 0.9 else rng.randrange(3))

        await clock.run(enable + 2 * limit + 2000, receive)
        load = (bench.cpl.accepted + bench.cpl.stalls - offered) / (bench.cycle - begin)
        bench.rx.queue.clear()
        for qpn in busy:
            env.engine.stop(qpn)
        late = await sweep_late_flags(env)
        end = clock.samples[-1][0]
        self.logger.info(f"completions offered in {load:.2f} of cycles, bound {bound}, {clock.summary()}, flags {late}")
        if load < 0.9:
            bench.fail(f"completions offered in only {load:.2f} of cycles, not a full completion load")
        if clock.most(end) >= bound // 2:
            bench.fail(f"a visit may have waited {clock.most(end)} cycles under the load, bound {bound}")
        if clock.irq_at is not None or any(late):
            bench.fail(f"SWEEP_LATE raised under the load (o_irq from {clock.irq_at}, flags {late}), "
                       f"visits at most {clock.most(end)} cycles late")
        await env.drain(limit=40000)
        await env.check_counters()
