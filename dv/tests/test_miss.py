"""More QPs than cache lines (small build): misses, evictions and replay order under traffic."""

import pyuvm

from gv_env import GvTest
from gv_measure import create_many
from gv_regmap import OP_CREATE, OP_DESTROY, OP_MODIFY, OP_READ
from gv_stimulus import port_summary, quiesce


@pyuvm.test()
class MissEvictTraffic(GvTest):
    """1,280 QPs on 1,024 lines with receive and transmit traffic and a slow store."""

    async def body(self):
        env = self.env
        count = 1280
        await self.standard_setup(qp_count=2048, tb_shift=3, timer=8, SLACK=16)
        await env.configure(NP_INTERVAL=6, HOLDOFF=2)
        env.bench.store.latency = (2, 30)
        rng = env.random(61)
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


@pyuvm.test()
class MissCommandsSlowJitter(GvTest):
    """Random traffic and commands over 3,072 QPNs on 1,024 lines, reads taking 100 to 1,500 cycles out of order.

    Commands (read, modify, destroy and create) go to QPs that receive events at the same time, so
    many of them wait for a fill or meet parked events. Per-QP order, loss and duplication show in
    the CNP requests, the counters and the read-backs against the model.
    """

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(62)
        count = 3072
        await self.standard_setup(qp_count=count, tb_shift=4, timer=16, SLACK=32)
        # A long interval keeps few CNP requests between a mark and o_cnp_*, because the model
        # counts a request from its mark while the block queues it only after the fill
        await env.configure(HOLDOFF=4, NP_INTERVAL=1000, BYTE_THRESH=2048)
        valid = set(rng.sample(range(count), 600))
        await create_many(self, sorted(valid), tc_of=lambda qpn: qpn % 8)
        ordered = sorted(valid)
        marked = ordered[:16]
        hot = ordered[16:56]
        cold = ordered[56:]
        for qpn in hot:
            env.engine.configure(qpn, packet=rng.choice((256, 1024)))
        env.engine.latency = (4, 40)
        bench.store.read_latency = (100, 1500)
        bench.rx.gap = 0.3

        commands = {op: 0 for op in (OP_CREATE, OP_MODIFY, OP_DESTROY, OP_READ)}
        read_back = set()
        for _ in range(60):
            destroyed = [qpn for qpn in cold if qpn not in valid]
            target = rng.choice(destroyed if destroyed and rng.random() < 0.4 else cold)
            for _ in range(60):
                roll = rng.random()
                if roll < 0.2:
                    env.send_rx(rng.choice(marked), ecn=3)
                elif roll < 0.35:
                    env.send_rx(target, ecn=3, cnp=int(rng.random() < 0.5))
                elif roll < 0.6:
                    env.send_rx(rng.randrange(count), cnp=1)
                else:
                    env.send_rx(rng.randrange(count), ecn=rng.randrange(4))
            for qpn in rng.sample(hot, 5):
                env.engine.add_work(bench.cycle, qpn, packets=rng.randint(1, 4))
            await env.cycles(rng.randint(20, 200))

            # Hot QPs hold nodes, so they are only read or modified
            roll = rng.random()
            if roll < 0.3:
                qpn = rng.choice(hot + marked)
                await env.command(OP_MODIFY, qpn, tc=rng.randrange(8), set_tc=int(rng.random() < 0.5),
                                  set_rate=1, rate=rng.randint(0x100, 0xFFFFF), limit=20000)
                commands[OP_MODIFY] += 1
            elif roll < 0.6:
                qpn = target if target in valid else rng.randrange(count)
                await env.command(OP_READ, qpn, limit=20000)
                commands[OP_READ] += 1
            elif target in valid:
                await env.command(OP_DESTROY, target, limit=20000)
                valid.discard(target)
                commands[OP_DESTROY] += 1
            else:
                await env.command(OP_CREATE, target, tc=rng.randrange(8), limit=20000)
                valid.add(target)
                commands[OP_CREATE] += 1
            read_back.add(target)
        try:
            await env.drain(limit=60000)
        except AssertionError:
            self.logger.error(port_summary(env))
            raise
        bench.store.read_latency = None
        await quiesce(env)
        seen = await env.check_counters()
        for qpn in sorted(read_back) + marked + rng.sample(hot, 10):
            await env.read_qp(qpn)
        self.logger.info(f"commands {commands}, misses {seen['CACHE_MISSES']} evictions {seen['EVICTIONS']} "
                         f"hits {seen['CACHE_HITS']}, receive stalls {bench.rx.stalls}")
        if seen["CACHE_MISSES"] < 500 or not seen["EVICTIONS"]:
            bench.fail(f"{seen['CACHE_MISSES']} misses and {seen['EVICTIONS']} evictions, too few to test order")
        if min(commands.values()) < 3:
            bench.fail(f"commands per opcode {commands}, expected at least 3 of each")
        env.check()
