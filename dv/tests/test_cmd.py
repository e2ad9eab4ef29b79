"""Commands: scrub, create, modify, read and destroy, their errors, and ordering by CMD_STAMP."""

import pyuvm

from gv_env import SLOT_BYTES, GvTest
from gv_regmap import (
    ERR_ARG,
    ERR_EXISTS,
    ERR_INVAL,
    ERR_OK,
    ERR_RANGE,
    ERR_STATE,
    IRQ_CMD_DONE,
    OP_CREATE,
    OP_DESTROY,
    OP_MODIFY,
    OP_READ,
    OP_SCRUB,
    TOMBSTONES,
)
from gv_stimulus import grant_out, release_completion


def expect(env, what, seen, wanted):
    if seen != wanted:
        env.bench.fail(f"{what}: error code {seen}, expected {wanted}")


@pyuvm.test()
class CmdScrub(GvTest):
    """Scrub zeroes exactly slots 0 to QP_COUNT - 1 at CTX_BASE and refuses when not allowed."""

    async def body(self):
        env = self.env
        store = env.bench.store
        base = 0x40000
        count = 96
        await env.configure(QP_COUNT=count, TB_SHIFT=2, CTX_BASE_LO=base)
        rng = env.random(3)
        for slot in range(-2, count + 2):
            store.write(base + slot * SLOT_BYTES, rng.randbytes(SLOT_BYTES))
        guard_low = store.read(base - SLOT_BYTES, SLOT_BYTES)
        guard_high = store.read(base + count * SLOT_BYTES, SLOT_BYTES)
        expect(env, "scrub", await env.scrub(), ERR_OK)
        for slot in range(count):
            if store.slot(base + slot * SLOT_BYTES):
                env.bench.fail(f"slot {slot} not zero after scrub")
                break
        if store.read(base - SLOT_BYTES, SLOT_BYTES) != guard_low:
            env.bench.fail("scrub wrote below CTX_BASE")
        if store.read(base + count * SLOT_BYTES, SLOT_BYTES) != guard_high:
            env.bench.fail("scrub wrote past slot QP_COUNT - 1")
        writes = {addr for _, addr in env.bench.axi_writes}
        if len(writes) != count:
            env.bench.fail(f"scrub wrote {len(writes)} distinct slots, expected {count}")

        # Refused while enabled or while a QP is valid
        await env.configure(CTRL=1)
        expect(env, "scrub while enabled", await env.scrub(), ERR_STATE)
        await env.configure(CTRL=0)
        expect(env, "create", await env.create(3), ERR_OK)
        expect(env, "scrub with a valid QP", await env.scrub(), ERR_STATE)
        expect(env, "destroy", await env.destroy(3), ERR_OK)
        expect(env, "scrub", await env.scrub(), ERR_OK)


@pyuvm.test()
class CmdLifecycle(GvTest):
    """Create, read, modify and destroy with every error code and incarnation toggling."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=64)
        await env.configure(CTRL=0)
        await env.configure(RATE_INIT=0x40000, ALPHA_INIT=700, RATE_MAX=0xF0000, CTRL=1)
        for qpn, tc in ((0, 0), (1, 3), (63, 7), (17, 5)):
            expect(env, f"create {qpn}", await env.create(qpn, tc=tc), ERR_OK)
        expect(env, "create existing", await env.create(1), ERR_EXISTS)
        expect(env, "create out of range", (await env.command(1, 64))[0], ERR_RANGE)
        expect(env, "read out of range", (await env.command(OP_READ, 100))[0], ERR_RANGE)
        expect(env, "read never created", (await env.read_qp(5))[0], ERR_INVAL)

        # Modify: rate in range, rate out of range, class change, invalid QP
        expect(env, "modify rate", await env.modify(1, rate=0x30000), ERR_OK)
        expect(env, "modify class", await env.modify(1, tc=6), ERR_OK)
        expect(env, "modify both", await env.modify(17, tc=2, rate=0x100), ERR_OK)
        expect(env, "modify low rate", await env.modify(0, rate=0xFF), ERR_ARG)
        expect(env, "modify high rate", await env.modify(0, rate=0xF0001), ERR_ARG)
        expect(env, "modify invalid", await env.modify(9, rate=0x30000), ERR_INVAL)

        # Recovery runs while we wait, and each read is caught up to its stamp
        await env.cycles(300)
        for qpn in (0, 1, 63, 17):
            await env.read_qp(qpn)

        # Destroy, read the stored context, create again with the other incarnation
        expect(env, "destroy", await env.destroy(63), ERR_OK)
        expect(env, "destroy again", await env.destroy(63), ERR_INVAL)
        expect(env, "read destroyed", (await env.read_qp(63))[0], ERR_INVAL)
        for _ in range(3):
            expect(env, "create again", await env.create(63, tc=4), ERR_OK)
            expect(env, "destroy again", await env.destroy(63), ERR_OK)
        expect(env, "create again", await env.create(63, tc=4), ERR_OK)
        await env.read_qp(63)

        # Command-done interrupt
        await env.apb.write("IRQ_STATUS", 0x7)
        await env.apb.write("IRQ_ENABLE", IRQ_CMD_DONE)
        await env.read_qp(0)
        irq_status = await env.apb.read("IRQ_STATUS", check=False)
        if not irq_status & IRQ_CMD_DONE:
            env.bench.fail(f"IRQ_STATUS.CMD_DONE not set after a command ({irq_status:#x})")
        if int(env.bench.dut.o_irq.value) != 1:
            env.bench.fail("o_irq low with CMD_DONE pending and enabled")
        await env.apb.write("IRQ_STATUS", IRQ_CMD_DONE)
        await env.cycles(2)
        if int(env.bench.dut.o_irq.value) != 0:
            env.bench.fail("o_irq high after IRQ_STATUS was cleared")
        irq_status = await env.apb.read("IRQ_STATUS", check=False)
        if irq_status & IRQ_CMD_DONE:
            env.bench.fail("IRQ_STATUS.CMD_DONE not cleared by writing one")


@pyuvm.test()
class CmdBusy(GvTest):
    """A second command while one is busy gives PSLVERR and DONE clears at the next start."""

    async def body(self):
        env = self.env
        await env.configure(TB_SHIFT=10, QP_COUNT=8192)
        await env.start_command(OP_SCRUB)
        status = await env.apb.read("CMD_STATUS", check=False)
        if status & 0x3 != 0x1:
            env.bench.fail(f"CMD_STATUS {status:#x} during a scrub, expected BUSY without DONE")
        await env.apb.write("CMD", OP_READ, expect_error=True)
        err, _ = await env.finish_command(OP_SCRUB, limit=100000)
        expect(env, "scrub", err, ERR_OK)
        await env.start_command(OP_SCRUB)
        status = await env.apb.read("CMD_STATUS", check=False)
        if status & 0x3 != 0x1:
            env.bench.fail(f"CMD_STATUS {status:#x} right after a new start, expected BUSY without DONE")
        await env.finish_command(OP_SCRUB, limit=100000)


@pyuvm.test()
class CmdOrderByStamp(GvTest):
    """Receive events meeting reads and modifies of their QP are ordered by CMD_STAMP."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=8)
        await env.configure(NP_INTERVAL=2, HOLDOFF=0)
        for qpn in range(4):
            await env.create(qpn)
        rng = env.random(11)
        for round_index in range(12):
            qpn = round_index % 4
            for _ in range(rng.randint(5, 30)):
                ecn, cnp = rng.choice(((3, 0), (3, 0), (0, 1), (1, 0)))
                env.send_rx(qpn, ecn=ecn, cnp=cnp)
            if round_index % 3 == 2:
                await env.modify(qpn, rate=rng.randint(0x1000, 0xFFFFF))
            else:
                await env.read_qp(qpn)
        await env.drain()
        for qpn in range(4):
            await env.read_qp(qpn)
        await env.check_counters()


@pyuvm.test()
class CmdTombstoneTableFull(GvTest):
    """A destroy with all 16 tombstones taken waits until a stray completion frees one."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=64, timer=16, SLACK=16)
        qpns = list(range(3, 3 + TOMBSTONES + 1))
        for qpn in qpns:
            await env.create(qpn, tc=qpn % 8)
        for qpn in qpns:
            await grant_out(env, qpn, packet=256, packets=2)

        # Every grant is out with its completion held, so each destroy takes a tombstone
        for qpn in qpns[:TOMBSTONES]:
            expect(env, f"destroy {qpn}", await env.destroy(qpn), ERR_OK)
        last = qpns[-1]
        await env.start_command(OP_DESTROY, last)
        started = bench.cycle
        while bench.cycle < started + 1000:
            status = await env.apb.read("CMD_STATUS", check=False)
            if status & 0x3 != 0x1:
                bench.fail(f"cycle {bench.cycle}: CMD_STATUS {status:#x} with the tombstone table full, "
                           f"expected BUSY")
                break
        freed = qpns[5]
        release_completion(env, freed, bench.cycle)
        err, _ = await env.finish_command(OP_DESTROY)
        expect(env, f"destroy {last}", err, ERR_OK)
        self.logger.info(f"destroy of QP {last} written at {started}, released by the completion of QP {freed}, "
                         f"done by {bench.cycle}")

        # The stray completions free the rest, and each create waits for its own
        env.engine.latency = (4, 12)
        for index, (_, order, fields) in enumerate(env.engine.completions):
            env.engine.completions[index] = (bench.cycle + 3 * index, order, fields)
        for qpn in qpns:
            expect(env, f"create {qpn}", await env.create(qpn, tc=(qpn + 1) % 8), ERR_OK)
        await env.drain()
        for qpn in qpns:
            env.engine.add_work(bench.cycle, qpn, packets=2)
        await env.drain()
        await env.check_counters()
        for qpn in qpns:
            await env.read_qp(qpn)


@pyuvm.test()
class CmdScrubInvalidatesCache(GvTest):
    """A scrub after traffic leaves every slot zero and drops the cached lines, dirty ones included.

    Each QP is created, used and destroyed before the scrub, so its cached line holds incarnation 1
    and fields that differ from zero. A line that survived the scrub would give the next create
    incarnation 0, or would be written back over the zeroed slot.
    """

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(12)
        count = 64
        qpns = list(range(0, count, 3))
        await self.standard_setup(qp_count=count, timer=16, SLACK=16)
        await env.configure(NP_INTERVAL=2, HOLDOFF=0)
        for round_index in range(2):
            for qpn in qpns:
                await env.create(qpn, tc=qpn % 8)
                env.engine.configure(qpn, packet=512)
            for _ in range(300):
                env.send_rx(rng.choice(qpns), ecn=3, cnp=int(rng.random() < 0.3))
            for qpn in qpns:
                env.engine.add_work(bench.cycle, qpn, packets=3)
            await env.drain(limit=40000)
            await env.check_counters()
            for qpn in qpns:
                await env.read_qp(qpn)
                expect(env, f"destroy {qpn}", await env.destroy(qpn), ERR_OK)

            # Receive events and doorbells stay offered through the scrub and may not be taken
            await env.configure(CTRL=0)
            await env.cycles(8)
            taken = bench.rx.accepted, bench.db.accepted
            for qpn in qpns[:6]:
                env.send_rx(qpn, ecn=3)
                bench.db.queue.append({"qpn": qpn, "at": 0})
            expect(env, "scrub", await env.scrub(), ERR_OK)
            await env.cycles(2000)
            if (bench.rx.accepted, bench.db.accepted) != taken:
                bench.fail("a receive event or doorbell was taken while CTRL.ENABLE was clear")
            dirty = [slot for slot in range(count) if bench.store.slot(slot * SLOT_BYTES)]
            if dirty:
                bench.fail(f"slots {dirty[:8]} are not zero 2,000 cycles after the scrub")
            await env.configure(CTRL=1)
            await env.drain()
        await env.check_counters()
        for qpn in qpns:
            await env.read_qp(qpn)


@pyuvm.test()
class CmdKeepsRegisters(GvTest):
    """CMD_STAMP survives commands that end before the pipeline, CMD_DATA survives every command but a
    read, and a modify refused for its rate leaves the class alone too."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=64)
        for qpn in (4, 9):
            await env.create(qpn, tc=2)
        await env.cycles(200)
        await env.read_qp(4)
        stamp = await env.apb.read("CMD_STAMP", check=False)
        data = [await env.apb.read(f"CMD_DATA{index}", check=False) for index in range(5)]

        # RANGE and a refused scrub end before the pipeline
        for op, qpn, wanted in ((OP_READ, 64, ERR_RANGE), (OP_DESTROY, 100, ERR_RANGE), (OP_SCRUB, 0, ERR_STATE)):
            err, _ = await env.command(op, qpn)
            expect(env, f"command {op} QP {qpn}", err, wanted)
            seen = await env.apb.read("CMD_STAMP", check=False)
            if seen != stamp:
                bench.fail(f"CMD_STAMP {seen:#010x} after command {op} ended with {err}, expected {stamp:#010x}")

        # Commands other than a read leave CMD_DATA as the last read left it
        await env.cycles(100)
        await env.command(OP_MODIFY, 9, tc=5, set_tc=1, set_rate=1, rate=0x30000)
        await env.command(OP_CREATE, 12, tc=3)
        await env.command(OP_DESTROY, 12)
        await env.command(OP_MODIFY, 9, tc=6, set_tc=1, set_rate=1, rate=0x10)
        seen = [await env.apb.read(f"CMD_DATA{index}", check=False) for index in range(5)]
        if seen != data:
            bench.fail(f"CMD_DATA changed by commands other than a read: {[hex(w) for w in seen]}, "
                       f"expected {[hex(w) for w in data]}")

        # The refused modify above asked for class 6 with a rate below RATE_MIN
        await env.read_qp(9)
        await env.check_counters()
