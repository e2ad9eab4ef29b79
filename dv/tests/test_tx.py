"""Transmit side: doorbells, grants, completions, pacing, quotas, destroy, PFC and DWRR."""

import random

import pyuvm

from gv_env import GvTest
from gv_regmap import ERR_OK


async def read_all(env, qpns):
    for qpn in qpns:
        await env.read_qp(qpn)


def grants_of(env, predicate):
    return [(cycle, g) for cycle, g in env.bench.grants if predicate(g)]


@pyuvm.test()
class TxOneQp(GvTest):
    """One QP at a quarter of the line: grants paced at rc, allowances and completions checked."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=64, RATE_AI=0, RATE_HAI=0)
        await env.configure(RATE_INIT=0x40000, GRANT_BYTES=4096, ALLOW_MIN=256)
        await env.create(4, tc=2)
        env.model.presentation_bound = 16
        env.engine.configure(4, packet=256)
        env.engine.add_work(env.bench.cycle, 4, packets=120)
        await env.drain(limit=40000)
        await env.read_qp(4)
        await env.check_counters()
        grants = grants_of(env, lambda g: g["qpn"] == 4)
        assert len(grants) >= 25, len(grants)


@pyuvm.test()
class TxManyQps(GvTest):
    """64 QPs with random work, rates, packet sizes, latencies and back-pressure."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=128, timer=16, SLACK=32)
        await env.configure(BYTE_THRESH=20000, GRANT_BYTES=3000)
        rng = random.Random(31)
        qpns = rng.sample(range(128), 64)
        for qpn in qpns:
            await env.create(qpn, tc=rng.randrange(8))
            if rng.random() < 0.5:
                await env.modify(qpn, rate=rng.randint(0x20000, 0xFFFFF))
            env.engine.configure(qpn, packet=rng.choice((64, 256, 1024, 1500, 2048)))
        env.bench.gnt_ready.set(0.6, burst=5)
        env.bench.dbr_ready.set(0.8)
        env.bench.cpl.gap = 0.1
        env.bench.db.gap = 0.1
        env.engine.latency = (2, 40)
        for step in range(30):
            for qpn in rng.sample(qpns, 12):
                env.engine.add_work(env.bench.cycle, qpn, packets=rng.randint(1, 6))
            if step % 5 == 0:
                env.send_rx(rng.choice(qpns), cnp=1)
            await env.cycles(rng.randint(10, 300))
        await env.drain(limit=100000)
        await read_all(env, qpns[:16])
        await env.check_counters()


@pyuvm.test()
class TxDoorbellOvertakes(GvTest):
    """Work arrives after the grant drained the queue: the doorbell beats the completion."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=64)
        await env.create(6, tc=1)
        env.engine.latency = (30, 40)
        rounds = {"left": 10}

        def more_work(cycle, qpn):
            if qpn == 6 and rounds["left"]:
                rounds["left"] -= 1
                env.engine.add_work(cycle, 6, packets=1)

        env.engine.after_grant = more_work
        env.engine.add_work(env.bench.cycle, 6, packets=1)
        await env.drain(limit=40000)
        env.engine.after_grant = None
        await env.read_qp(6)
        seen = await env.check_counters()
        if seen["DB_MERGED"] < 5 or seen["GRANTS"] != 11:
            env.bench.fail(f"DB_MERGED {seen['DB_MERGED']} GRANTS {seen['GRANTS']}: doorbells lost behind completions")


@pyuvm.test()
class TxZeroBytes(GvTest):
    """A grant that finds no work returns a zero-byte completion and the QP goes idle."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=64)
        await env.create(2)
        env.engine.latency = (3, 3)
        env.engine.add_work(env.bench.cycle, 2, packets=3)
        env.engine.stop(2)
        await env.drain()
        await env.read_qp(2)
        await env.check_counters()
        assert env.engine.qp(2).grants and env.engine.qp(2).grants[0][1] == 0


@pyuvm.test()
class TxQuotaHandBack(GvTest):
    """Six QPs of a paused class with a quota of two: doorbells come back, other classes go on."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=64)
        await env.configure(NODE_QUOTA2=2)
        for qpn in range(6):
            await env.create(qpn, tc=2)
            env.engine.configure(qpn, packet=512)
        await env.create(8, tc=3)
        env.engine.configure(8, packet=512)
        env.bench.set_xoff(1 << 2)
        for qpn in range(6):
            env.engine.add_work(env.bench.cycle, qpn, packets=20)
        env.engine.add_work(env.bench.cycle, 8, packets=200)
        pause_start = env.bench.cycle
        await env.cycles(2000)
        env.bench.set_xoff(0)
        served = [c for c, g in env.bench.grants if g["qpn"] == 8 and c > pause_start + 200]
        if len(served) < 5:
            env.bench.fail(f"class 3 got {len(served)} grants while class 2 was paused at its quota")
        await env.drain(limit=60000)
        seen = await env.check_counters()
        if seen["DB_RETURNED"] == 0:
            env.bench.fail("no doorbell handed back with six QPs on a quota of two")
        for qpn in range(6):
            if env.engine.qp(qpn).pending:
                env.bench.fail(f"QP {qpn} still has work")


@pyuvm.test()
class TxDestroyWhileWaiting(GvTest):
    """Destroy a QP whose node waits far ahead: no grant follows and the create waits for it."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=64)
        await env.configure(RATE_MIN=0x100, RATE_INIT=0x400, ALLOW_MIN=1024)
        await env.create(7, tc=0)
        env.engine.configure(7, packet=1024)
        env.engine.add_work(env.bench.cycle, 7, packets=5)
        while not env.bench.grants:
            await env.cycles(1)
        await env.cycles(60)
        waiting = env.model.qps[7].node
        assert waiting is not None and not waiting.granted
        assert await env.destroy(7) == ERR_OK
        env.engine.stop(7)
        env.engine.add_work(env.bench.cycle, 7, packets=1)
        await env.cycles(50)
        env.engine.stop(7)
        assert await env.create(7, tc=0) == ERR_OK
        stamp = await env.apb.read("CMD_STAMP", check=False)
        due_cycle = int(waiting.due * (1 << env.model.regs["TB_SHIFT"]))
        created = env.model.command_cycle_last
        if created < due_cycle - 64:
            env.bench.fail(f"create stamped at cycle {created} ({stamp:#x}) before the old node's due cycle {due_cycle}")
        await env.drain()
        await env.check_counters()


@pyuvm.test()
class TxDestroyInFlight(GvTest):
    """Destroy between grant and completion: the completion is stray and releases the create."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=64)
        await env.create(9, tc=4)
        env.engine.latency = (600, 600)
        env.engine.add_work(env.bench.cycle, 9, packets=2)
        while not env.bench.grants:
            await env.cycles(1)
        grant_cycle = env.bench.grants[0][0]
        assert await env.destroy(9) == ERR_OK
        assert await env.create(9, tc=4) == ERR_OK
        created = env.model.command_cycle_last
        if created < grant_cycle + 600:
            env.bench.fail(f"create at cycle {created} before the stray completion at {grant_cycle + 600}")
        await env.drain()
        seen = await env.check_counters()
        if seen["CPL_STRAY"] != 1:
            env.bench.fail(f"CPL_STRAY {seen['CPL_STRAY']}, expected 1")


@pyuvm.test()
class TxDestroyCreatePaused(GvTest):
    """Destroy, create, destroy, create with the first node held in a paused class."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=64)
        env.bench.set_xoff(1 << 3)
        await env.create(3, tc=3)
        env.engine.add_work(env.bench.cycle, 3, packets=1)
        await env.cycles(100)
        assert env.model.qps[3].node is not None
        for _ in range(2):
            assert await env.destroy(3) == ERR_OK
            env.engine.stop(3)
            assert await env.create(3, tc=3) == ERR_OK
            env.engine.add_work(env.bench.cycle, 3, packets=1)
            await env.cycles(100)
        assert not grants_of(env, lambda g: g["qpn"] == 3)
        env.bench.set_xoff(0)
        await env.drain()
        if len(grants_of(env, lambda g: g["qpn"] == 3)) != 1:
            env.bench.fail("the last incarnation was not granted exactly once after the pause")
        await env.read_qp(3)
        await env.check_counters()


@pyuvm.test()
class TxPauseWhileDue(GvTest):
    """A class paused while its nodes fall due keeps them; other classes and CNPs go on."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=32, timer=64, SLACK=16)
        await env.configure(NP_INTERVAL=8)
        for qpn in range(16):
            await env.create(qpn, tc=qpn % 4)
            env.engine.configure(qpn, packet=1024)
            env.engine.add_work(env.bench.cycle, qpn, packets=400)
        await env.cycles(500)
        env.bench.set_xoff(1 << 1)
        start = env.bench.cycle
        for index in range(200):
            env.send_rx(index % 16, ecn=3)
        await env.cycles(3000)
        stop = env.bench.cycle
        env.bench.set_xoff(0)
        during = grants_of(env, lambda g: g["first_valid"] > start + 8)
        during = [(c, g) for c, g in during if c < stop]
        if any(g["tc"] == 1 and g["first_valid"] > start + 8 for _, g in during):
            env.bench.fail("class 1 granted while paused")
        if not any(g["tc"] == 0 for _, g in during):
            env.bench.fail("class 0 starved while class 1 was paused")
        await env.drain(limit=100000)
        after = grants_of(env, lambda g: g["tc"] == 1)
        if not [c for c, _ in after if c > stop]:
            env.bench.fail("class 1 not granted after the pause")
        await env.check_counters()

        # Pause of the CNP class holds CNP requests
        env.bench.set_xoff(1 << env.model.regs["CNP_TC"])
        mark = len(env.bench.cnp_out)
        await env.cycles(200)
        for index in range(16):
            env.send_rx(index, ecn=3)
        await env.cycles(400)
        if len(env.bench.cnp_out) != mark:
            env.bench.fail("CNP requests sent while CNP_TC was paused")
        env.bench.set_xoff(0)
        await env.drain()
        await env.check_counters()


@pyuvm.test()
class TxDwrrShares(GvTest):
    """Three backlogged classes share grant bytes by their quanta."""

    async def body(self):
        env = self.env
        quanta = {0: 1024, 1: 2048, 2: 4096}
        await self.standard_setup(qp_count=32, timer=64, SLACK=64)
        await env.configure(QUANTUM0=quanta[0], QUANTUM1=quanta[1], QUANTUM2=quanta[2])
        for qpn in range(24):
            await env.create(qpn, tc=qpn % 3)
            env.engine.configure(qpn, packet=4096)
            env.engine.add_work(env.bench.cycle, qpn, packets=400)
        env.bench.gnt_ready.set(0.05)
        await env.cycles(1000)
        first = len(env.bench.grants)
        await env.cycles(6000)
        window = env.bench.grants[first:]
        granted = {tc: 0 for tc in quanta}
        for _, g in window:
            granted[g["tc"]] += g["allow"]
        total = sum(granted.values())
        for tc, quantum in quanta.items():
            share = total * quantum / sum(quanta.values())
            if abs(granted[tc] - share) > quantum + 4096:
                env.bench.fail(f"class {tc} got {granted[tc]} bytes, expected {share:.0f} +- {quantum + 4096}")
        assert total > 40 * 4096
        for qpn in range(24):
            env.engine.stop(qpn)
        env.bench.gnt_ready.set(1.0)
        await env.drain(limit=60000)
        await env.check_counters()


@pyuvm.test()
class TxCnpNextToCompletion(GvTest):
    """A CNP one cycle before or after a completion of its QP: both take effect in order."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=16, SLACK=16)
        await env.configure(HOLDOFF=0)
        await env.create(1, tc=0)
        env.engine.latency = (12, 12)
        offsets = [-1, 1, 0, -2, 2] * 4

        def cnp_near_completion(cycle, qpn):
            if qpn == 1 and offsets:
                env.send_rx(1, cnp=1, at=cycle + 12 + offsets.pop())

        env.engine.after_grant = cnp_near_completion
        env.engine.configure(1, packet=512)
        env.engine.add_work(env.bench.cycle, 1, packets=60)
        await env.drain(limit=60000)
        env.engine.after_grant = None
        await env.read_qp(1)
        await env.check_counters()
