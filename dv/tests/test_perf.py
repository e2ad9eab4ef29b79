"""Targets in short runs: receive and grant throughput, pacing, CNP latency and the tick wrap."""

import random

import pyuvm

from gv_env import GvTest
from gv_measure import GrantSlots, create_many, pacing_accuracy, rx_throughput, tpb_for


@pyuvm.test()
class PerfRxFourQps(GvTest):
    """Receive events every cycle over 4 resident QPs are never held back."""

    async def body(self):
        stalls = await rx_throughput(self, 4, 3000, seed=51)
        if stalls:
            self.env.bench.fail(f"o_rx_ready low for {stalls} cycles with 4 resident QPs")


@pyuvm.test()
class PerfRxManyQps(GvTest):
    """Receive events every cycle over 256 resident QPs are never held back."""

    async def body(self):
        stalls = await rx_throughput(self, 256, 3000, seed=52)
        if stalls:
            self.env.bench.fail(f"o_rx_ready low for {stalls} cycles with 256 resident QPs")


@pyuvm.test()
class PerfGrantRate(GvTest):
    """No idle grant cycle while a node has been eligible for 16 cycles, CNP flood or not."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=128, timer=64, SLACK=256)
        await env.configure(GRANT_BYTES=64, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF, HOLDOFF=64)
        await create_many(self, range(96))
        env.engine.latency = (8, 8)
        for qpn in range(96):
            env.engine.configure(qpn, packet=64)
            env.engine.add_work(bench.cycle, qpn, packets=1000)
        await env.cycles(600)

        # Idle grant port with a node eligible for more than the presentation bound
        gaps = []

        def watch(cycle):
            if bench.gnt.valid_now or bench.cnp.valid_now:
                return
            if env.model.waiting_since(cycle, 16):
                gaps.append(cycle)

        first = len(bench.grants)
        start = bench.cycle
        bench.listeners.append(watch)
        slots = GrantSlots(bench)
        bench.listeners.append(slots)
        # A CNP every cycle, mostly inside the hold-off, must not take grant slots
        rng = random.Random(53)
        for _ in range(2000):
            env.send_rx(rng.randrange(96), cnp=1)
        await env.cycles(2000)
        bench.listeners.remove(watch)
        bench.listeners.remove(slots)
        rate = (len(bench.grants) - first) / (bench.cycle - start)
        bench.logger.info(f"grant rate {rate:.3f} per cycle, completion stalls {bench.cpl.stalls}")
        bench.logger.info(f"grant slots: {slots.report()}")
        if gaps:
            bench.fail(f"{len(gaps)} cycles without a grant offer while a node was eligible for "
                       f"16 cycles, first at cycle {gaps[0]}")
        for qpn in range(96):
            env.engine.stop(qpn)
        await env.drain(limit=40000)
        await env.check_counters()


class PacingCase(GvTest):
    rate = 0xFFFFF
    packet = 1024
    packets = 200

    async def body(self):
        ratio, sent = await pacing_accuracy(self, self.rate, self.packet, self.packets)
        self.env.bench.logger.info(f"pacing {self.rate:#x} {self.packet} B: achieved/expected {ratio:.5f} over {sent} packets")
        if abs(ratio - 1) > 0.01:
            self.env.bench.fail(f"pacing at rc {self.rate:#x} with {self.packet} B: ratio {ratio:.4f}")


@pyuvm.test()
class PerfPacingLine1K(PacingCase):
    rate, packet, packets = 0xFFFFF, 1024, 400


@pyuvm.test()
class PerfPacingLine64(PacingCase):
    rate, packet, packets = 0xFFFFF, 64, 4000


@pyuvm.test()
class PerfPacingTenth(PacingCase):
    rate, packet, packets = 0x1999A, 1024, 100


@pyuvm.test()
class PerfCnpLatency(GvTest):
    """CNPs against a backlogged QP, idle line and busy line: later grants use the cut rate."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=32, timer=64, SLACK=64, RATE_AI=0, RATE_HAI=0)
        await env.configure(HOLDOFF=0, TPB=tpb_for(env.model.build, 2), GRANT_BYTES=8192)
        await env.create(1)
        env.engine.latency = (6, 6)
        env.engine.configure(1, packet=1024)
        env.engine.add_work(env.bench.cycle, 1, packets=100000)
        measured = []
        for busy in (False, True):
            if busy:
                for qpn in range(2, 20):
                    await env.create(qpn)
                    env.engine.configure(qpn, packet=1024)
                    env.engine.add_work(env.bench.cycle, qpn, packets=100000)
            for _ in range(3):
                # Start each trial at the line rate, so the cut shows in the allowance
                await env.modify(1, rate=0xFFFFF)
                await env.cycles(400)
                cnp_cycle = env.bench.cycle
                mark = len(env.bench.grants)
                env.send_rx(1, cnp=1)

                # The waiting node may keep the old allowance, the next one must not
                def grants_after():
                    return [(c, g["allow"]) for c, g in env.bench.grants[mark:] if g["qpn"] == 1]

                for _ in range(3000):
                    if len(grants_after()) >= 2:
                        break
                    await env.cycles(1)
                allow_before = [g["allow"] for c, g in env.bench.grants[:mark] if g["qpn"] == 1][-1]
                after = grants_after()
                changed = [c for c, allow in after if allow < allow_before]
                if not changed:
                    env.bench.fail(f"no grant with the cut allowance in {len(after)} grants after a CNP")
                else:
                    kept = sum(1 for c, _ in after if c < changed[0])
                    measured.append((busy, changed[0] - cnp_cycle, kept))
                    if kept > 1:
                        env.bench.fail(f"{kept} grants kept the old allowance after a CNP")
        env.bench.logger.info(f"CNP to first cut-rate grant (busy, cycles, grants kept): {measured}")
        for qpn in range(1, 20):
            env.engine.stop(qpn)
        await env.drain(limit=40000)
        await env.read_qp(1)
        await env.check_counters()


@pyuvm.test()
class PerfIdlePastWrap(GvTest):
    """A QP idle for more than the 2^16-tick wrap behaves as if time had no wrap."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=64, timer=64, tb_shift=0)
        await env.configure(NP_INTERVAL=100, HOLDOFF=8, SLACK=32)
        await env.create(3)
        await env.create(4)
        env.send_rx(3, ecn=3)
        env.send_rx(3, cnp=1)
        env.engine.add_work(env.bench.cycle, 3, packets=3)
        await env.drain()
        await env.read_qp(3)
        await env.cycles(70000)
        start = env.bench.cycle
        env.send_rx(3, ecn=3)
        env.send_rx(3, cnp=1)
        env.engine.add_work(env.bench.cycle, 3, packets=1)
        env.send_rx(4, ecn=3)
        await env.drain()
        grant_cycle = [c for c, g in env.bench.grants if g["qpn"] == 3][-1]
        if grant_cycle - start > 200:
            env.bench.fail(f"grant {grant_cycle - start} cycles after the doorbell past the wrap")
        await env.read_qp(3)
        await env.read_qp(4)
        await env.check_counters()
        visits = await env.apb.read("SWEEP_VISITS", check=False)
        if visits < 70000 // 96 - 10:
            env.bench.fail(f"only {visits} sweeper visits in 70,000 cycles at SWEEP_INTERVAL 96")
