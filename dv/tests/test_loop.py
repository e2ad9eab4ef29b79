"""Closed DCQCN loop on the small build: two senders into one RED-marking port."""

import os

import pyuvm

from gv_engine import RedBottleneck
from gv_env import GvTest
from gv_measure import line_bytes_per_cycle, tpb_for

# Receivers sit on QPN sender + RECEIVER_OFFSET, so the block plays both ends.
RECEIVER_OFFSET = 100
SENDERS = (1, 2)
FEEDBACK_DELAY = 200


class LoopBench:
    """Marks go to the receivers as CE, CNP requests come back to the senders after the delay."""

    def __init__(self, env, bottleneck):
        self.env = env
        self.bottleneck = bottleneck
        self.seen_requests = 0
        self.returning = []

    def __call__(self, cycle):
        bench = self.env.bench
        for qpn in self.bottleneck.due_marks(cycle):
            self.env.send_rx(qpn + RECEIVER_OFFSET, ecn=3)
        while self.seen_requests < len(bench.cnp_out):
            _, qpn = bench.cnp_out[self.seen_requests]
            self.seen_requests += 1
            self.returning.append((cycle + FEEDBACK_DELAY, qpn - RECEIVER_OFFSET))
        while self.returning and self.returning[0][0] <= cycle:
            self.env.send_rx(self.returning.pop(0)[1], cnp=1)


@pyuvm.test()
class LoopTwoSenders(GvTest):
    """The two senders share the port fairly and keep it mostly busy."""

    async def body(self):
        env = self.env
        build = env.model.build
        long_run = os.environ.get("GV_MEASURE", "0") == "1"
        total = 120000 if long_run else 50000
        window = total // 3
        # The suppression interval and hold-off are well above the feedback delay. With a CNP
        # every 12 ticks both senders were cut to RATE_MIN before the first cut could be seen.
        await self.standard_setup(qp_count=256, tb_shift=2, timer=40, STAGE_F=5,
                                  RATE_AI=0x2000, RATE_HAI=0x8000, ALPHA_GAIN=4)
        await env.configure(TPB=tpb_for(build, 2), NP_INTERVAL=50, HOLDOFF=40, SLACK=32,
                            BYTE_THRESH=32768, GRANT_BYTES=4096, ALLOW_MIN=1024, ALPHA_INIT=64)
        port = line_bytes_per_cycle(build)
        bottleneck = RedBottleneck(seed=71, bytes_per_cycle=port, kmin=8000, kmax=40000,
                                   pmax=0.2, delay=FEEDBACK_DELAY // 2)
        env.engine.on_send = bottleneck.send
        env.engine.latency = (6, 10)
        for qpn in SENDERS:
            await env.create(qpn)
            await env.create(qpn + RECEIVER_OFFSET)
            env.engine.configure(qpn, packet=1024)
        loop = LoopBench(env, bottleneck)
        env.bench.listeners.append(loop)
        start = env.bench.cycle
        env.engine.add_work(start, SENDERS[0], packets=1 << 30)
        await env.cycles(total // 6)
        env.engine.add_work(env.bench.cycle, SENDERS[1], packets=1 << 30)
        await env.cycles(total - total // 6)
        end = env.bench.cycle
        shares = {}
        for qpn in SENDERS:
            delivered = sum(size for leave, size in bottleneck.delivered.get(qpn, []) if end - window <= leave < end)
            shares[qpn] = delivered / window / port
        env.bench.logger.info(f"closed loop shares of the port over the last {window} cycles: {shares}")
        # The same loop run on the reference model alone, with grants at their due cycles,
        # gives shares of 0.40 and 0.40
        first, second = (shares[qpn] for qpn in SENDERS)
        if abs(first - second) > 0.1 or first + second < 0.7:
            env.bench.fail(f"senders settled at {first:.3f} and {second:.3f} of the port, expected "
                           f"within 0.1 of each other and together at least 0.7")
        env.bench.listeners.remove(loop)
        for qpn in SENDERS:
            env.engine.stop(qpn)
        await env.drain(limit=40000)
        for qpn in SENDERS:
            await env.read_qp(qpn)
        await env.check_counters()
