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
