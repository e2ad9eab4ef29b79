"""Long measurement runs of the targets (make measure), outside the regression suite."""

import random

import pyuvm

from gv_env import GvTest
from gv_measure import create_many, pacing_accuracy, rx_throughput

PACING_POINTS = [
    (0x028F6, 64),  # 1% of the line
    (0x1999A, 1024),  # 10%
    (0x80000, 1024),  # 50%
    (0xFFFFF, 1024),  # line rate, 1 KB frames
    (0xFFFFF, 64),  # line rate, 64 B frames
]


@pyuvm.test()
class MeasurePacing(GvTest):
    """Achieved rate within 1% of rc over 2,000 packets at each point."""

    async def body(self):
        env = self.env
        results = []
        for rate, packet in PACING_POINTS:
            ratio, sent = await pacing_accuracy(self, rate, packet, 2002)
            results.append((rate, packet, ratio, sent))
            env.bench.logger.info(f"pacing rc {rate:#x} {packet} B: achieved/expected {ratio:.5f} over {sent} packets")
            await env.destroy(1)
            await env.configure(CTRL=0)
        for rate, packet, ratio, _ in results:
            if abs(ratio - 1) > 0.01:
                env.bench.fail(f"pacing at rc {rate:#x} with {packet} B: ratio {ratio:.4f}")


@pyuvm.test()
class MeasureRxThroughput(GvTest):
    """Receive events every cycle over 4,096 resident QPs."""

    async def body(self):
        stalls = await rx_throughput(self, 4096, 20000, seed=81)
        self.env.bench.logger.info(f"receive stalls over 4,096 QPs: {stalls}")
        if stalls:
            self.env.bench.fail(f"o_rx_ready low for {stalls} cycles with 4,096 resident QPs")


@pyuvm.test()
class MeasureSinglePacketMessages(GvTest):
    """Single-packet messages over 4,096 QPs: a doorbell and a completion per packet."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=4096, tb_shift=4, timer=64, SLACK=256)
        await env.configure(GRANT_BYTES=64, ALLOW_MIN=64)
        await create_many(self, range(4096))
        env.engine.latency = (8, 16)
        rng = random.Random(83)
        for qpn in range(4096):
            env.engine.configure(qpn, packet=64)
        first = len(env.bench.grants)
        start = env.bench.cycle
        for _ in range(200):
            for qpn in rng.sample(range(4096), 64):
                env.engine.add_work(env.bench.cycle, qpn, packets=1)
            await env.cycles(50)
        rate = (len(env.bench.grants) - first) / (env.bench.cycle - start)
        env.bench.logger.info(f"grant rate with single-packet messages: {rate:.3f} per cycle")
        await env.drain(limit=100000)
        await env.check_counters()
        # 64 messages every 50 cycles is more than the one grant a cycle the port can carry
        if rate < 0.95 * min(1.0, 64 / 50):
            env.bench.fail(f"grant rate {rate:.3f} per cycle is below the offered load")
