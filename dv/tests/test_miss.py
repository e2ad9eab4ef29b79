"""More QPs than cache lines (small build): misses, evictions and replay order under traffic."""

import random

import pyuvm

from gv_env import GvTest
from gv_measure import create_many


@pyuvm.test()
class MissEvictTraffic(GvTest):
    """1,280 QPs on 1,024 lines with receive and transmit traffic and a slow store."""

    async def body(self):
        env = self.env
        count = 1280
        await self.standard_setup(qp_count=2048, tb_shift=3, timer=8, SLACK=16)
        await env.configure(NP_INTERVAL=6, HOLDOFF=2)
        env.bench.store.latency = (2, 30)
        rng = random.Random(61)
        await create_many(self, range(count), tc_of=lambda qpn: qpn % 8)
        hot = rng.sample(range(count), 200)
        for qpn in hot:
            env.engine.configure(qpn, packet=rng.choice((256, 1024)))
        env.engine.latency = (4, 30)
        # Marks wait behind misses, and the model counts a request from acceptance, so a CE
        # burst every cycle would leave the CNP queue's fill level to timing
        env.bench.rx.gap = 0.5
        for step in range(40):
            for _ in range(60):
                qpn = rng.randrange(count) if rng.random() < 0.5 else rng.choice(hot)
                roll = rng.random()
                if roll < 0.6:
                    env.send_rx(qpn, ecn=3)
                elif roll < 0.8:
                    env.send_rx(qpn, cnp=1)
                else:
                    env.send_rx(qpn, ecn=0)
            for qpn in rng.sample(hot, 10):
                env.engine.add_work(env.bench.cycle, qpn, packets=rng.randint(1, 4))
            await env.cycles(rng.randint(20, 120))
        await env.drain(limit=200000)
        seen = await env.check_counters()
        if not seen["CACHE_MISSES"] or not seen["EVICTIONS"]:
            env.bench.fail(f"no misses ({seen['CACHE_MISSES']}) or evictions ({seen['EVICTIONS']}) with 1,280 QPs")
        for qpn in rng.sample(range(count), 48):
            await env.read_qp(qpn)
