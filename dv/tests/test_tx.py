"""Transmit side: doorbells, grants, completions, pacing, quotas, destroy, PFC and DWRR."""

import pyuvm

from gv_env import GvTest
from gv_measure import check_grant_slots, create_many, create_paced, rate_for_interval, watch_grant_slots
from gv_regmap import ERR_OK, OP_CREATE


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
        rng = env.random(31)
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


@pyuvm.test()
class TxPauseCascade(GvTest):
    """A class paused while its nodes, due 8,000 to 32,000 cycles ahead, move down the wheel and
    fall due. Nothing of it is granted while paused, another class keeps every grant slot, and
    at the resume every waiting node is granted with no lost slot."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=64, timer=64, RATE_AI=0, RATE_HAI=0, RATE_MIN=1)
        await env.configure(GRANT_BYTES=64, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF, SLACK=0)
        rng = env.random(67)
        slow = range(16, 48)
        rates = {qpn: rate_for_interval(env.model, 64, rng.randint(8000, 32000)) for qpn in slow}
        await create_paced(self, [*range(4), *slow], lambda qpn: rates.get(qpn, 0xFFFFF),
                           tc_of=lambda qpn: 2 if qpn in slow else 0)
        env.engine.latency = (4, 12)
        for qpn in [*range(4), *slow]:
            env.engine.configure(qpn, packet=64)
            env.engine.add_work(bench.cycle, qpn, packets=1 << 20)
        await env.cycles(1500)
        waiting = [qpn for qpn in slow if env.model.qps[qpn].node is not None
                   and not env.model.qps[qpn].node.granted]
        if len(waiting) < 24:
            bench.fail(f"only {len(waiting)} slow QPs have a node waiting before the pause")

        def bursts(cycle):
            if rng.random() < 0.02:
                env.engine.add_work(cycle, rng.randrange(4), packets=rng.randint(1, 20))

        bench.set_xoff(1 << 2)
        pause = bench.cycle
        paused = await watch_grant_slots(env, 34000, bursts)
        bench.set_xoff(0)
        resume = bench.cycle
        after = await watch_grant_slots(env, 2000, bursts)
        check_grant_slots(env, "class 0 while class 2 is paused", paused)
        check_grant_slots(env, "after the resume", after)

        # Every slow QP fell due during the pause and is granted at the resume
        late = [g["first_valid"] for c, g in bench.grants if g["tc"] == 2 and pause + 4 <= g["first_valid"] < resume]
        if late:
            bench.fail(f"{len(late)} class 2 grants presented while paused, first at cycle {late[0]}")
        resumed = {g["qpn"] for c, g in bench.grants if g["tc"] == 2 and resume <= c < resume + 200}
        missing = sorted(set(waiting) - resumed)
        if missing:
            bench.fail(f"QPs {missing} were not granted within 200 cycles of the resume")
        for qpn in [*range(4), *slow]:
            env.engine.stop(qpn)
        await env.drain(limit=100000)
        await env.check_counters()


@pyuvm.test()
class TxPauseCnpClassFullQueue(GvTest):
    """CNP_TC paused with a full CNP queue: data classes keep every grant slot, no request leaves,
    and at the resume the held requests go ahead of every data grant."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=128, timer=64, SLACK=256)
        await env.configure(NP_INTERVAL=0, GRANT_BYTES=64, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF)
        cnp_tc = env.model.regs["CNP_TC"]
        data = range(16)
        marked = range(64, 74)
        for qpn in data:
            await env.create(qpn, tc=qpn % 4)
            env.engine.configure(qpn, packet=64)
        for qpn in marked:
            await env.create(qpn)
        env.engine.latency = (8, 8)
        for qpn in data:
            env.engine.add_work(bench.cycle, qpn, packets=1 << 20)
        await env.cycles(600)

        bench.set_xoff(1 << cnp_tc)
        env.model.cnp_ready_low = True
        await env.cycles(8)
        for index in range(100):
            env.send_rx(marked[index % len(marked)], ecn=3)
        slots = await watch_grant_slots(env, 1500)
        check_grant_slots(env, "data classes with CNP_TC paused and the CNP queue full", slots)
        seen = await env.read_counters()
        held = seen["CE_RX"] - seen["CE_SUPP_FULL"]
        if seen["CE_RX"] != 100 or seen["CNP_SENT"] or held not in (64, 65):
            bench.fail(f"paused CNP class: CE_RX {seen['CE_RX']} CE_SUPP_FULL {seen['CE_SUPP_FULL']} "
                       f"CNP_SENT {seen['CNP_SENT']}, expected 100 marks with 64 or 65 held")

        # Resume: the held requests leave before any data grant newly presented
        mark = len(bench.cnp_out)
        resume = bench.cycle
        env.model.cnp_ready_low = False
        bench.set_xoff(0)
        await env.cycles(held + 64)
        out = bench.cnp_out[mark:]
        if len(out) != held:
            bench.fail(f"{len(out)} CNP requests after the resume, {held} were held")
        else:
            first, last = out[0][0], out[-1][0]
            fresh = [g["first_valid"] for c, g in bench.grants if first < g["first_valid"] <= last]
            bench.logger.info(f"held requests from cycle {first - resume} to {last - resume} after the "
                              f"resume, {len(fresh)} data grants newly presented between them")
            if fresh:
                bench.fail(f"{len(fresh)} data grants newly presented while held CNP requests waited, "
                           f"first at cycle {fresh[0]}")
        for qpn in data:
            env.engine.stop(qpn)
        await env.drain(limit=40000)
        await env.check_counters()


@pyuvm.test()
class TxDwrrEightfoldPause(GvTest):
    """Quanta of 512, 4,096 and 1,024 bytes, backlogged at a narrow grant port, with the 4,096 and
    the 512-byte class paused in turn: each window's unpaused classes share by their quanta."""

    async def body(self):
        env = self.env
        bench = env.bench
        quanta = {0: 512, 1: 4096, 2: 1024}
        await self.standard_setup(qp_count=32, timer=64, SLACK=64)
        await env.configure(QUANTUM0=quanta[0], QUANTUM1=quanta[1], QUANTUM2=quanta[2])
        allowance = (env.model.regs["RATE_INIT"] * env.model.regs["GRANT_BYTES"]) >> 20
        for qpn in range(24):
            await env.create(qpn, tc=qpn % 3)
            env.engine.configure(qpn, packet=1024)
            env.engine.add_work(bench.cycle, qpn, packets=1 << 20)
        bench.gnt_ready.set(0.05)
        await env.cycles(1000)
        for pause in (0, 1 << 1, 0, 1 << 0, 0):
            bench.set_xoff(pause)
            start = bench.cycle + 64
            await env.cycles(8064)
            active = [tc for tc in quanta if not pause >> tc & 1]
            sent = {tc: 0 for tc in quanta}
            for qpn in range(24):
                sent[qpn % 3] += sum(nbytes for cycle, nbytes in env.engine.qp(qpn).grants
                                     if start <= cycle < bench.cycle)
            total = sum(sent[tc] for tc in active)
            weight = sum(quanta[tc] for tc in active)
            bench.logger.info(f"pause {pause:#x}: bytes by class {sent}")
            for tc in active:
                share = total * quanta[tc] / weight
                if abs(sent[tc] - share) > quanta[tc] + allowance:
                    bench.fail(f"pause {pause:#x}: class {tc} sent {sent[tc]} bytes, expected "
                               f"{share:.0f} within {quanta[tc] + allowance}")
            if total < 200 * allowance:
                bench.fail(f"pause {pause:#x}: only {total} bytes granted, too few to measure")
        for qpn in range(24):
            env.engine.stop(qpn)
        bench.gnt_ready.set(1.0)
        await env.drain(limit=60000)
        await env.check_counters()


@pyuvm.test()
class TxDestroyPausedFarNode(GvTest):
    """Destroy of a QP whose node waits far ahead in a paused class: the create of the same QPN
    waits for the node to fall due and completes while the class is still paused. Then the same
    with the new incarnation's node ready in the paused class."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=16, timer=64, RATE_AI=0, RATE_HAI=0)
        await env.configure(RATE_MIN=0x100, RATE_INIT=0x400, ALLOW_MIN=1024)
        await env.create(7, tc=3)
        env.engine.configure(7, packet=1024)
        env.engine.add_work(bench.cycle, 7, packets=5)
        while not bench.grants:
            await env.cycles(1)
        await env.cycles(60)
        waiting = env.model.qps[7].node
        assert waiting is not None and not waiting.granted
        due_cycle = int(waiting.due * (1 << env.model.regs["TB_SHIFT"]))

        bench.set_xoff(1 << 3)
        assert await env.destroy(7) == ERR_OK
        env.engine.stop(7)
        err, _ = await env.command(OP_CREATE, 7, tc=3, limit=20000)
        if err != ERR_OK:
            bench.fail(f"create after the destroy ended with {err}")
        created = env.model.command_cycle_last
        if created < due_cycle - 64:
            bench.fail(f"create stamped at cycle {created}, before the old node's due cycle {due_cycle}")
        bench.logger.info(f"old node due at cycle {due_cycle}, create stamped at {created}")

        # The new incarnation's node is due at once and waits in the paused class
        env.engine.add_work(bench.cycle, 7, packets=1)
        await env.cycles(200)
        if env.model.qps[7].node is None:
            bench.fail("no node for the new incarnation")
        assert await env.destroy(7) == ERR_OK
        env.engine.stop(7)
        err, _ = await env.command(OP_CREATE, 7, tc=3, limit=2000)
        if err != ERR_OK:
            bench.fail(f"second create ended with {err}")
        env.engine.add_work(bench.cycle, 7, packets=1)
        await env.cycles(200)
        if any(g["qpn"] == 7 for c, g in bench.grants[1:]):
            bench.fail("QP 7 granted while its class was paused")
        bench.set_xoff(0)
        await env.drain()
        if len(grants_of(env, lambda g: g["qpn"] == 7)) != 2:
            bench.fail("the last incarnation was not granted exactly once after the pause")
        await env.read_qp(7)
        await env.check_counters()


@pyuvm.test()
class TxTombstoneTableFull(GvTest):
    """Seventeen QPs destroyed with their grants out: the first sixteen fill the tombstone table at
    once, the seventeenth waits for the first stray completion, and every create waits for its own."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=32, timer=64)
        qpns = range(17)
        for qpn in qpns:
            await env.create(qpn, tc=qpn % 8)
        env.engine.latency = (5000, 5000)
        for qpn in qpns:
            env.engine.add_work(bench.cycle, qpn, packets=3)
        while len(bench.grants) < len(qpns):
            await env.cycles(1)
        strays = []
        take_completion = env.model.completion

        def note_completion(cycle, qpn, *fields):
            strays.append((cycle, qpn))
            take_completion(cycle, qpn, *fields)

        env.model.completion = note_completion

        stamps = []
        for qpn in qpns:
            env.engine.stop(qpn)
            if await env.destroy(qpn) != ERR_OK:
                bench.fail(f"destroy of QP {qpn} failed")
            stamps.append(env.model.command_cycle_last)
        first_completion = min(c for c, g in bench.grants) + 5000
        early = [qpn for qpn, stamp in zip(qpns, stamps[:16]) if stamp >= first_completion]
        if early:
            bench.fail(f"destroys of QPs {early} waited with the tombstone table not yet full")
        if stamps[16] < first_completion:
            bench.fail(f"the 17th destroy was stamped at cycle {stamps[16]}, before the first stray "
                       f"completion at {first_completion}, with 16 tombstones held")
        bench.logger.info(f"destroy stamps {stamps}, first stray completion due at {first_completion}")

        for qpn in qpns:
            if await env.create(qpn, tc=qpn % 8) != ERR_OK:
                bench.fail(f"create of QP {qpn} failed")
            created = env.model.command_cycle_last
            done = next((c for c, q in strays if q == qpn), None)
            if done is None or created < done:
                bench.fail(f"create of QP {qpn} stamped at {created} before its stray completion ({done})")
        env.model.completion = take_completion
        await env.drain(limit=20000)
        seen = await env.check_counters()
        # The last QP's completion may come before its destroy, which waits for a tombstone; it
        # is then an ordinary completion
        last = qpns[-1]
        last_stray = any(q == last and c > stamps[-1] for c, q in strays)
        expected = len(qpns) - 1 + int(last_stray)
        if seen["CPL_STRAY"] != expected:
            bench.fail(f"CPL_STRAY {seen['CPL_STRAY']}, expected {expected}")


@pyuvm.test()
class TxRandomArbiter(GvTest):
    """Random work, pauses of random classes (CNP_TC among them), small class quotas, CE marks,
    CNPs, back-pressure, and destroys and creates of QPs with nodes or grants out, all against
    the model."""

    async def body(self):
        env = self.env
        bench = env.bench
        model = env.model
        await self.standard_setup(qp_count=64, timer=16, SLACK=32)
        rng = env.random(71)
        quotas = {f"NODE_QUOTA{tc}": rng.randint(3, 8) for tc in range(8)}
        await env.configure(BYTE_THRESH=20000, GRANT_BYTES=2048, NP_INTERVAL=8, HOLDOFF=2, **quotas)
        qpns = rng.sample(range(64), 40)
        classes = {}
        for qpn in qpns:
            classes[qpn] = rng.randrange(8)
            await env.create(qpn, tc=classes[qpn])
            if rng.random() < 0.5:
                await env.modify(qpn, rate=rng.randint(0x10000, 0xFFFFF))
            env.engine.configure(qpn, packet=rng.choice((64, 512, 1024, 2048)))
        bench.gnt_ready.set(0.7, burst=4)
        bench.dbr_ready.set(0.8)
        bench.cnp_ready.set(0.9)
        env.engine.latency = (2, 60)
        destroyed = []
        for step in range(60):
            for qpn in rng.sample([q for q in qpns if q not in destroyed], 8):
                env.engine.add_work(bench.cycle, qpn, packets=rng.randint(1, 8))
            if rng.random() < 0.4:
                bench.set_xoff(sum(1 << tc for tc in range(8) if rng.random() < 0.25))
                bench.logger.info(f"cycle {bench.cycle}: pause mask {bench.xoff:#04x}")
            for _ in range(rng.randint(0, 6)):
                env.send_rx(rng.choice(qpns), ecn=3)
            if rng.random() < 0.3:
                env.send_rx(rng.choice(qpns), cnp=1)
            await env.cycles(rng.randint(20, 300))

            # Destroy a QP whose doorbell outcome is settled, and bring back an earlier one
            if rng.random() < 0.3:
                candidates = [q for q in qpns if q not in destroyed and model.qps[q].deferred is None]
                if candidates:
                    qpn = rng.choice(candidates)
                    node = model.qps[qpn].node
                    bench.logger.info(f"cycle {bench.cycle}: destroy QP {qpn} of class {classes[qpn]}, node "
                                      + ("none" if node is None else
                                         f"granted {node.granted}, due at cycle "
                                         f"{float(node.due * (1 << model.regs['TB_SHIFT'])):.0f}"))
                    env.engine.stop(qpn)
                    if await env.destroy(qpn) != ERR_OK:
                        bench.fail(f"destroy of QP {qpn} failed")
                    destroyed.append(qpn)
            if destroyed and rng.random() < 0.3:
                qpn = destroyed.pop(0)
                classes[qpn] = rng.randrange(8)
                err, _ = await env.command(OP_CREATE, qpn, tc=classes[qpn], limit=40000)
                if err != ERR_OK:
                    bench.fail(f"create of QP {qpn} ended with {err}")
        bench.set_xoff(0)
        for qpn in qpns:
            env.engine.stop(qpn)
        bench.gnt_ready.set(1.0)
        await env.drain(limit=200000)
        for qpn in destroyed:
            await env.command(OP_CREATE, qpn, tc=classes[qpn], limit=40000)
        for qpn in qpns[:12]:
            await env.read_qp(qpn)
        await env.check_counters()


@pyuvm.test()
class TxDestroyBehindPausedHead(GvTest):
    """Three nodes wait in a paused class. Destroying the QPs of the last and of the middle one
    frees their nodes at the arbiter while the class stays paused, so each create of the same QPN
    completes without a resume, and only the first QP is granted after it."""

    wait_limit = 3000

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=16, timer=64)
        for qpn in (1, 2, 3):
            await env.create(qpn, tc=3)
        bench.set_xoff(1 << 3)
        for qpn in (1, 2, 3):
            env.engine.add_work(bench.cycle, qpn, packets=1)
            await env.cycles(20)
        await env.cycles(200)
        waiting = [qpn for qpn in (1, 2, 3) if env.model.qps[qpn].node is not None
                   and not env.model.qps[qpn].node.granted]
        if waiting != [1, 2, 3]:
            bench.fail(f"nodes waiting in the paused class: {waiting}, expected QPs 1, 2 and 3")

        for qpn in (3, 2):
            assert await env.destroy(qpn) == ERR_OK
            env.engine.stop(qpn)
            start = bench.cycle
            await env.start_command(OP_CREATE, qpn, tc=3)
            while True:
                status = await env.apb.read("CMD_STATUS", check=False)
                if not status & 1:
                    break
                if bench.cycle - start > self.wait_limit:
                    bench.fail(f"create of QP {qpn} still waits {bench.cycle - start} cycles after its "
                               f"destroy, with its old node behind others in paused class 3")
            await env.finish_command(OP_CREATE)
            bench.logger.info(f"create of QP {qpn} done {bench.cycle - start} cycles after its destroy")
        if any(g["qpn"] in (1, 2, 3) for c, g in bench.grants):
            bench.fail("a QP of the paused class was granted")
        bench.set_xoff(0)
        await env.drain()
        granted = sorted(g["qpn"] for c, g in bench.grants)
        if granted != [1]:
            bench.fail(f"grants after the resume for QPs {granted}, expected QP 1 only")
        for qpn in (1, 2, 3):
            await env.read_qp(qpn)
        await env.check_counters()


async def create_while_paused(env, qpn, tc, limit):
    """Create qpn and fail if the command is still busy limit cycles after it was written."""
    bench = env.bench
    start = bench.cycle
    await env.start_command(OP_CREATE, qpn, tc=tc)
    while True:
        status = await env.apb.read("CMD_STATUS", check=False)
        if not status & 1:
            break
        if bench.cycle - start > limit:
            bench.fail(f"create of QP {qpn} still waits {bench.cycle - start} cycles after it was written, "
                       f"with class {tc} paused and live nodes in it")
    err, _ = await env.finish_command(OP_CREATE)
    if err != ERR_OK:
        bench.fail(f"create of QP {qpn} ended with {err}")


def waiting_nodes(env, tc):
    """QPs whose live node waits in class tc, in the order their nodes became eligible."""
    nodes = [(q.node.since, q.qpn) for q in env.model.qps.values()
             if q.node is not None and not q.node.granted and q.node.tc == tc]
    return [qpn for _, qpn in sorted(nodes)]


@pyuvm.test()
class TxPausedDestroyMix(GvTest):
    """Dead and live nodes mixed in one paused class: destroys of the head, the tail and the middle,
    destroy, create, destroy, create of one QPN, and resumes in between. Every create finishes with
    the class paused, only live incarnations are granted after each resume, in the order their
    nodes became eligible, and the class's whole node quota can wait again at the end."""

    wait_limit = 3000

    async def body(self):
        env = self.env
        bench = env.bench
        model = env.model
        tc = 3
        quota = 8
        await self.standard_setup(qp_count=32, timer=64)
        await env.configure(**{f"NODE_QUOTA{tc}": quota})
        qpns = list(range(1, quota + 3))
        for qpn in qpns:
            await env.create(qpn, tc=tc)
            env.engine.configure(qpn, packet=512)

        async def doorbells(order):
            for qpn in order:
                env.engine.add_work(bench.cycle, qpn, packets=1)
                await env.cycles(20)
            await env.cycles(60)

        async def kill(qpn):
            if await env.destroy(qpn) != ERR_OK:
                bench.fail(f"destroy of QP {qpn} failed")
            env.engine.stop(qpn)

        async def resume(expected, settle=600, then=()):
            waiting = waiting_nodes(env, tc)
            if waiting != expected:
                bench.fail(f"live nodes waiting in class {tc}: {waiting}, expected {expected}")
            if grants_of(env, lambda g: g["tc"] == tc and g["first_valid"] > paused_at + 4):
                bench.fail(f"class {tc} granted while paused")
            mark = len(bench.grants)
            bench.set_xoff(0)
            await env.cycles(settle)
            granted = [g["qpn"] for _, g in bench.grants[mark:] if g["tc"] == tc]
            bench.logger.info(f"resume at cycle {bench.cycle - settle}: class {tc} granted {granted}")
            if granted[:len(expected)] != expected or set(granted[len(expected):]) - set(then):
                bench.fail(f"after the resume class {tc} granted QPs {granted}, expected {expected} in that order")
            env.check()

        # Two dead nodes at the ends and two in the middle, among three live ones
        bench.set_xoff(1 << tc)
        paused_at = bench.cycle
        await doorbells([2, 1, 4, 3, 6, 5, 7])
        for qpn in (7, 2):
            await kill(qpn)
            await create_while_paused(env, qpn, tc, self.wait_limit)
        await kill(4)
        await kill(6)
        for qpn in (4, 6):
            await create_while_paused(env, qpn, tc, self.wait_limit)

        # Destroy, create, destroy, create of QP 4 at the tail, ending live
        for _ in range(2):
            await doorbells([4])
            await kill(4)
            await create_while_paused(env, 4, tc, self.wait_limit)
        await doorbells([4])

        # A dead node between live ones and one at the tail when the class resumes
        await doorbells([6, 2, 7])
        await kill(6)
        await kill(7)
        await resume([1, 3, 5, 4, 2])
        for qpn in (6, 7):
            await create_while_paused(env, qpn, tc, self.wait_limit)
        await env.drain()

        # Paused again: a dead head still in the list at the resume, then destroy, create,
        # destroy, create of QP 3 behind a live node
        bench.set_xoff(1 << tc)
        paused_at = bench.cycle
        await doorbells([1, 5, 2, 6])
        await kill(1)
        await kill(2)
        await create_while_paused(env, 2, tc, self.wait_limit)
        await resume([5, 6])
        await create_while_paused(env, 1, tc, self.wait_limit)
        await env.drain()
        bench.set_xoff(1 << tc)
        paused_at = bench.cycle
        await doorbells([5, 3])
        for _ in range(2):
            await kill(3)
            await create_while_paused(env, 3, tc, self.wait_limit)
            await doorbells([3])
        await resume([5, 3])
        await env.drain()
        for qpn in qpns:
            await env.read_qp(qpn)
        await env.check_counters()

        # The quota is whole again: quota nodes wait and the next doorbell comes back
        await env.cycles(200)
        bench.set_xoff(1 << tc)
        paused_at = bench.cycle
        returned = model.counters["DB_RETURNED"]
        await doorbells(qpns[:quota])
        if model.counters["DB_RETURNED"] != returned:
            bench.fail(f"doorbells handed back with {quota} QPs on a quota of {quota}")
        await doorbells(qpns[quota:quota + 1])
        await env.cycles(200)
        if model.counters["DB_RETURNED"] == returned:
            bench.fail(f"no doorbell handed back with {quota + 1} QPs on a quota of {quota}")
        # The handed-back doorbell is posted again and may win a node right after the resume
        await resume(qpns[:quota], settle=200, then=qpns[quota:quota + 1])
        await env.drain()
        for qpn in qpns:
            await env.read_qp(qpn)
        await env.check_counters()


@pyuvm.test()
class TxPausedDestroyQuota(GvTest):
    """Six rounds with a paused class holding its whole quota of six nodes. One to four of its QPs,
    at random places in the list, are destroyed and created again while the class stays paused,
    and their new doorbells must get nodes at once, because the dead nodes were freed. At each
    resume the survivors are granted first, then the new nodes, each in the order they became
    eligible."""

    wait_limit = 3000

    async def body(self):
        env = self.env
        bench = env.bench
        model = env.model
        tc = 5
        quota = 6
        rng = env.random(72)
        await self.standard_setup(qp_count=32, timer=64)
        await env.configure(**{f"NODE_QUOTA{tc}": quota})
        qpns = list(range(10, 10 + quota))
        for qpn in qpns:
            await env.create(qpn, tc=tc)
            env.engine.configure(qpn, packet=256)

        async def doorbells(order):
            for qpn in order:
                env.engine.add_work(bench.cycle, qpn, packets=1)
                await env.cycles(rng.randint(12, 30))
            await env.cycles(60)

        for round_index in range(6):
            order = rng.sample(qpns, quota)
            bench.set_xoff(1 << tc)
            paused_at = bench.cycle
            await doorbells(order)
            if waiting_nodes(env, tc) != order:
                bench.fail(f"round {round_index}: nodes waiting {waiting_nodes(env, tc)}, expected {order}")
            count = rng.randint(1, 4)
            places = [0, quota - 1] if round_index < 2 else []
            places = (places + rng.sample(range(quota), quota))[:count]
            victims = [order[place] for place in dict.fromkeys(places)]
            for qpn in victims:
                if await env.destroy(qpn) != ERR_OK:
                    bench.fail(f"destroy of QP {qpn} failed")
                env.engine.stop(qpn)
            for qpn in rng.sample(victims, len(victims)):
                await create_while_paused(env, qpn, tc, self.wait_limit)
            returned = model.counters["DB_RETURNED"]
            again = rng.sample(victims, len(victims))
            await doorbells(again)
            if model.counters["DB_RETURNED"] != returned:
                bench.fail(f"round {round_index}: doorbells of the recreated QPs {again} handed back while "
                           f"the class is paused")
            expected = [qpn for qpn in order if qpn not in victims] + again
            if grants_of(env, lambda g: g["tc"] == tc and g["first_valid"] > paused_at + 4):
                bench.fail(f"class {tc} granted while paused")
            mark = len(bench.grants)
            bench.set_xoff(0)
            await env.cycles(400)
            granted = [g["qpn"] for _, g in bench.grants[mark:] if g["tc"] == tc]
            bench.logger.info(f"round {round_index}: order {order}, destroyed {victims}, doorbells again "
                              f"{again}, granted {granted}")
            if granted != expected:
                bench.fail(f"round {round_index}: class {tc} granted {granted} after the resume, expected {expected}")
            await env.drain()
            env.check()
        for qpn in qpns:
            await env.read_qp(qpn)
        await env.check_counters()


@pyuvm.test()
class TxPausedDestroyBusyPort(GvTest):
    """Classes 2, 4 and 6 paused with four nodes each while class 0 takes a grant in nearly every
    cycle. QPs of the head, a middle node and the tail of each paused class are destroyed and created
    again, and every create must finish with its class still paused. After the resume each paused
    class grants exactly its live nodes in order."""

    wait_limit = 10000

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=64, timer=64, RATE_AI=0, RATE_HAI=0)
        await env.configure(TPB=0, GRANT_BYTES=64, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF)
        rng = env.random(73)
        paused = {tc: [8 * tc + index for index in range(4)] for tc in (2, 4, 6)}
        # Enough class 0 QPs to offer a grant in nearly every cycle
        busy = [qpn for qpn in range(64) if qpn // 8 not in paused][:32]
        await create_many(self, busy)
        for tc, qpns in paused.items():
            await create_many(self, qpns, tc_of=lambda qpn, tc=tc: tc)
        for qpn in busy + [qpn for qpns in paused.values() for qpn in qpns]:
            env.engine.configure(qpn, packet=64)
        env.engine.latency = (2, 6)
        for qpn in busy:
            env.engine.add_work(bench.cycle, qpn, packets=1 << 20)
        mask = sum(1 << tc for tc in paused)
        bench.set_xoff(mask)
        paused_at = bench.cycle
        order = {}
        for tc, qpns in paused.items():
            order[tc] = rng.sample(qpns, len(qpns))
        for step in range(4):
            for tc in paused:
                env.engine.add_work(bench.cycle, order[tc][step], packets=1)
                await env.cycles(rng.randint(8, 20))
        await env.cycles(100)
        for tc in paused:
            if waiting_nodes(env, tc) != order[tc]:
                bench.fail(f"class {tc}: nodes waiting {waiting_nodes(env, tc)}, expected {order[tc]}")

        victims = {tc: [order[tc][0], order[tc][rng.randint(1, 2)], order[tc][3]] for tc in paused}
        for tc in paused:
            for qpn in victims[tc]:
                if await env.destroy(qpn) != ERR_OK:
                    bench.fail(f"destroy of QP {qpn} failed")
                env.engine.stop(qpn)
        granted_before = len(bench.grants)
        creates_from = bench.cycle
        for tc in rng.sample(list(paused), len(paused)):
            for qpn in victims[tc]:
                await create_while_paused(env, qpn, tc, self.wait_limit)
        busy_grants = sum(1 for _, g in bench.grants[granted_before:] if g["tc"] == 0)
        bench.logger.info(f"class 0 took {busy_grants} grants in the {bench.cycle - creates_from} cycles of the "
                          f"nine creates")
        again = {tc: rng.sample(victims[tc][:2], 2) for tc in paused}
        for tc in paused:
            for qpn in again[tc]:
                env.engine.add_work(bench.cycle, qpn, packets=1)
                await env.cycles(20)
        await env.cycles(100)
        if grants_of(env, lambda g: g["tc"] in paused and g["first_valid"] > paused_at + 4):
            bench.fail("a paused class was granted")
        mark = len(bench.grants)
        bench.set_xoff(0)
        await env.cycles(600)
        for tc in paused:
            expected = [qpn for qpn in order[tc] if qpn not in victims[tc]] + again[tc]
            granted = [g["qpn"] for _, g in bench.grants[mark:] if g["tc"] == tc]
            bench.logger.info(f"class {tc}: order {order[tc]}, destroyed {victims[tc]}, granted {granted}")
            if granted != expected:
                bench.fail(f"class {tc} granted {granted} after the resume, expected {expected}")
        for qpn in busy:
            env.engine.stop(qpn)
        await env.drain(limit=40000)
        await env.check_counters()
