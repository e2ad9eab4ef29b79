"""Closed DCQCN loop on the small build: two senders into one RED-marking port."""

import os

import pyuvm

from gv_engine import RedBottleneck
from gv_env import GvTest
from gv_measure import (LEVEL_PERIOD, RECEIVER_OFFSET, ModelLoop, line_bytes_per_cycle, queue_level,
                        tpb_for)

SENDERS = (1, 2)
FEEDBACK_DELAY = 200
PACKET = 1024
TB_SHIFT = 2

# Loop settings in ticks of 4 cycles. Both senders start at the line rate, as in the reference
# case, so the first cut with alpha near one roughly halves each of them. The CNP interval (800
# cycles) is longer than the 300-cycle feedback delay plus the queueing delay at KMIN (385
# cycles), so a cut mostly shows at the port before the next CNP is asked for. RATE_MIN is 1.5%
# of the line, because at the reset value one 1 KB packet would be paced 200,000 cycles apart
# and a cut to the floor would stall a sender for the rest of the run.
LOOP_REGS = {
    "TIMER": 100,
    "HOLDOFF": 100,
    "NP_INTERVAL": 200,
    "ALPHA_GAIN": 6,
    "ALPHA_INIT": 1023,
    "STAGE_F": 5,
    "RATE_AI": 0x1000,
    "RATE_HAI": 0x1000,
    "BYTE_THRESH": 1 << 20,
    "RATE_MIN": 0x4000,
    "RATE_MAX": 0xFFFFF,
    "SLACK": 32,
    "GRANT_BYTES": 4096,
    "ALLOW_MIN": PACKET,
}
# Marking rises from none at KMIN to every packet at KMAX
RED = {"kmin": 8000, "kmax": 20000, "pmax": 1.0}
RED_SEED = 71


def sent_shares(grants, start, end, port):
    """Each sender's granted bytes over the window as a share of the port."""
    return {qpn: sum(nbytes for cycle, nbytes in grants[qpn] if start <= cycle < end) / (end - start) / port
            for qpn in SENDERS}


def mean_level(levels, start, end):
    inside = [level for cycle, level in levels if start <= cycle < end]
    return sum(inside) / max(1, len(inside))


class LoopBench:
    """Marks go to the receivers as CE, CNP requests come back to the senders after the delay."""

    def __init__(self, env, bottleneck):
        self.env = env
        self.bottleneck = bottleneck
        self.seen_requests = 0
        self.returning = []
        self.levels = []

    def __call__(self, cycle):
        bench = self.env.bench
        if cycle % LEVEL_PERIOD == 0:
            self.levels.append((cycle, queue_level(self.bottleneck, cycle)))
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
    """Each sender settles within 10% of half the port."""

    async def body(self):
        env = self.env
        build = env.model.build
        long_run = os.environ.get("GV_MEASURE", "0") == "1"
        total = 120000 if long_run else 48000
        window = total // 3
        port = line_bytes_per_cycle(build)

        # Block and bottleneck
        static = {name: LOOP_REGS[name] for name in
                  ("TIMER", "ALPHA_GAIN", "STAGE_F", "RATE_AI", "RATE_HAI", "RATE_MIN", "RATE_MAX")}
        await self.standard_setup(qp_count=256, tb_shift=TB_SHIFT, **static)
        dynamic = {name: value for name, value in LOOP_REGS.items() if name not in static}
        await env.configure(TPB=tpb_for(build, TB_SHIFT), **dynamic)
        red_seed = RED_SEED + 1000 * (env.bench.seed - 1)
        bottleneck = RedBottleneck(seed=red_seed, bytes_per_cycle=port, delay=FEEDBACK_DELAY // 2, **RED)
        env.engine.on_send = bottleneck.send
        env.engine.latency = (6, 10)
        for qpn in SENDERS:
            await env.create(qpn)
            await env.create(qpn + RECEIVER_OFFSET)
            env.engine.configure(qpn, packet=PACKET)
        loop = LoopBench(env, bottleneck)
        env.bench.listeners.append(loop)
        start = env.bench.cycle
        for qpn in SENDERS:
            env.engine.add_work(start, qpn, packets=1 << 30)
        await env.cycles(total)

        # The same loop around the reference model alone, for comparison
        regs = dict(LOOP_REGS, QP_COUNT=256, TB_SHIFT=TB_SHIFT, TPB=tpb_for(build, TB_SHIFT), CTRL=1)
        reference = RedBottleneck(seed=red_seed, bytes_per_cycle=port, delay=FEEDBACK_DELAY // 2, **RED)
        model_loop = ModelLoop(build, regs, reference, SENDERS, (0, 0), FEEDBACK_DELAY, PACKET)
        model_loop.run(total)
        block_grants = {qpn: env.engine.qp(qpn).grants for qpn in SENDERS}
        step = total // 12
        for offset in range(0, total, step):
            block = sent_shares(block_grants, start + offset, start + offset + step, port)
            model = sent_shares(model_loop.grants, offset, offset + step, port)
            env.bench.logger.info(
                f"loop cycles {offset}..{offset + step}: block "
                + " ".join(f"{block[qpn]:.3f}" for qpn in SENDERS)
                + f" queue {mean_level(loop.levels, start + offset, start + offset + step):.0f} B, model "
                + " ".join(f"{model[qpn]:.3f}" for qpn in SENDERS)
                + f" queue {mean_level(model_loop.levels, offset, offset + step):.0f} B")

        # Sending rates, because the port's own output splits evenly even when the queue grows
        measured = sent_shares(block_grants, start + total - window, start + total, port)
        expected = sent_shares(model_loop.grants, total - window, total, port)
        level = mean_level(loop.levels, start + total - window, start + total)
        env.bench.logger.info(f"closed loop shares over the last {window} cycles: block {measured} with "
                              f"{level:.0f} B queued on average, model {expected}")
        for qpn in SENDERS:
            if not 0.45 <= measured[qpn] <= 0.55:
                env.bench.fail(f"sender {qpn} settled at {measured[qpn]:.3f} of the port, expected "
                               f"0.45 to 0.55 (the model's loop gives {expected[qpn]:.3f})")
        if level > RED["kmax"]:
            env.bench.fail(f"the port queue averages {level:.0f} B over the last {window} cycles, "
                           f"above the marking range that ends at {RED['kmax']} B")
        env.bench.listeners.remove(loop)
        for qpn in SENDERS:
            env.engine.stop(qpn)
        await env.drain(limit=40000)
        for qpn in SENDERS:
            await env.read_qp(qpn)
        await env.check_counters()
