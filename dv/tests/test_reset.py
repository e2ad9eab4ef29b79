"""Reset alone, in mid-traffic and mid-scrub, and register access in the first cycles after it."""

import pyuvm
from cocotb.triggers import RisingEdge

from gv_env import SLOT_BYTES, STAMP_OFFSET, GvTest, read_int
from gv_regmap import ERR_INVAL, ERR_OK, IRQ_CMD_DONE, OP_CREATE, OP_READ, OP_SCRUB, STATUS_INIT_BUSY


class FirstCycleAccess:
    """Drives one APB access whose setup phase starts a given number of cycles after i_rst_n rises."""

    def __init__(self, bench, addr, write=0, data=0, delay=0):
        self.bench = bench
        self.addr = addr
        self.write = write
        self.data = data
        self.start = STAMP_OFFSET + delay
        self.state = "setup"
        self.first_cycle = None
        self.result = None

    def drive(self, cycle):
        dut = self.bench.dut
        if self.state == "setup" and cycle >= self.start:
            self.first_cycle = cycle
            dut.i_psel.value = 1
            dut.i_penable.value = 0
            dut.i_paddr.value = self.addr
            dut.i_pwrite.value = self.write
            dut.i_pwdata.value = self.data
            dut.i_pstrb.value = 0xF
            self.state = "access"
        elif self.state == "access":
            dut.i_penable.value = 1
            self.state = "wait"
        elif self.state == "wait" and self.result is not None:
            # The APB host drives PWRITE only for writes, so leave the bus as it expects
            dut.i_psel.value = 0
            dut.i_penable.value = 0
            dut.i_pwrite.value = 0
            dut.i_pwdata.value = 0
            dut.i_paddr.value = 0
            dut.i_pstrb.value = 0
            self.state = "done"

    def sample(self, cycle):
        dut = self.bench.dut
        if self.state == "wait" and read_int(dut.i_penable) and read_int(dut.o_pready):
            self.result = (read_int(dut.o_prdata), read_int(dut.o_pslverr), cycle)


def first_ready_cycle(setup):
    """PREADY cycle of an access set up at count setup: the register file leaves reset at count 0
    and answers one cycle after it, so an earlier setup waits for that."""
    return max(setup + 2, 1)


async def reset_with_access(test, addr, write=0, data=0, delay=0):
    env = test.env
    bench = env.bench
    access = FirstCycleAccess(bench, addr, write, data, delay)
    bench.assert_reset(6)
    while not bench.in_reset:
        await RisingEdge(bench.dut.i_clk)
    bench.drive_hooks.append(access.drive)
    bench.listeners.append(access.sample)
    for _ in range(40):
        await RisingEdge(bench.dut.i_clk)
        if access.state == "done":
            break
    bench.drive_hooks.remove(access.drive)
    bench.listeners.remove(access.sample)
    bench.apb_done.popleft()
    if access.first_cycle != access.start:
        bench.fail(f"access meant for count {access.start} started at count {access.first_cycle}")
    if access.result is None:
        bench.fail(f"access set up at count {access.start} after reset did not complete")
        env.check()
    expected = first_ready_cycle(access.start)
    if access.result[2] != expected:
        bench.fail(f"access set up at count {access.start} completed at {access.result[2]}, expected {expected}")
    return access.result


@pyuvm.test()
class ResetFirstCycleAccess(GvTest):
    """Reads set up in each of the first cycles after reset, and a write in the first, see reset state."""

    async def body(self):
        env = self.env
        for delay in range(3):
            await env.configure(TIMER=100, NP_INTERVAL=9)
            data, error, _ = await reset_with_access(self, env.model.regmap.addr("TIMER"), delay=delay)
            if error or data != 64:
                env.bench.fail(f"read of TIMER set up {delay} cycles after reset gave {data} "
                               f"(PSLVERR {error}), expected 64")
        data, error, _ = await reset_with_access(self, env.model.regmap.addr("STATUS"))
        if error or data != STATUS_INIT_BUSY:
            env.bench.fail(f"first-cycle read of STATUS gave {data:#x} (PSLVERR {error}), "
                           f"expected {STATUS_INIT_BUSY:#x}")
        data, error, _ = await reset_with_access(self, env.model.regmap.addr("NP_INTERVAL"), 1, 77)
        if error:
            env.bench.fail("first-cycle write of NP_INTERVAL gave PSLVERR")
        await env.apb.read("NP_INTERVAL")
        # A command written during initialisation starts once it is over
        env.bench.assert_reset(4)
        while not env.bench.in_reset:
            await RisingEdge(env.bench.dut.i_clk)
        while env.bench.in_reset:
            await RisingEdge(env.bench.dut.i_clk)
        err, _ = await env.command(OP_READ, 0, limit=20000)
        if err != ERR_INVAL:
            env.bench.fail(f"read during initialisation ended with {err}, expected INVAL")
        await env.wait_ready()
        await self.standard_setup(qp_count=16)
        await env.create(1)
        env.check()


@pyuvm.test()
class ResetMidTraffic(GvTest):
    """Reset with receive and transmit traffic in flight, then scrub and run again."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(41)
        for round_index in range(2):
            await self.standard_setup(qp_count=32, timer=16)
            await env.configure(NP_INTERVAL=4, HOLDOFF=2)
            for qpn in range(16):
                await env.create(qpn, tc=qpn % 8)
                env.engine.configure(qpn, packet=512)
            env.engine.latency = (5, 60)
            for _ in range(600):
                env.send_rx(rng.randrange(40), ecn=rng.choice((3, 3, 1)), cnp=int(rng.random() < 0.2))
            for qpn in range(16):
                env.engine.add_work(bench.cycle, qpn, packets=30)
            await env.cycles(300 + 200 * round_index)
            bench.assert_reset(3 + round_index)
            while not bench.in_reset:
                await RisingEdge(bench.dut.i_clk)
            await env.wait_ready()
            for name in ("CTRL", "TIMER", "NP_INTERVAL", "CE_RX", "GRANTS", "CMD_STATUS"):
                await env.apb.read(name)
        await self.standard_setup(qp_count=32, timer=16)
        for qpn in range(8):
            await env.create(qpn)
            env.engine.add_work(bench.cycle, qpn, packets=10)
            env.send_rx(qpn, ecn=3)
        await env.drain(limit=40000)
        await env.check_counters()
        for qpn in range(8):
            await env.read_qp(qpn)


@pyuvm.test()
class ResetMidScrub(GvTest):
    """Reset while a scrub has AXI writes outstanding, then a clean scrub and traffic."""

    async def body(self):
        env = self.env
        bench = env.bench
        bench.store.latency = (5, 40)
        await env.configure(TB_SHIFT=10, QP_COUNT=4096)
        await env.start_command(OP_SCRUB)
        await env.cycles(500)
        bench.assert_reset(2)
        while not bench.in_reset:
            await RisingEdge(bench.dut.i_clk)
        await env.wait_ready()
        await self.standard_setup(qp_count=64)
        assert await env.create(10) == ERR_OK
        env.send_rx(10, ecn=3)
        env.send_rx(10, cnp=1)
        await env.drain()
        await env.check_counters()
        await env.read_qp(10)


@pyuvm.test()
class ResetShortPulses(GvTest):
    """One-cycle resets while idle leave the block in its reset state each time."""

    async def body(self):
        env = self.env
        for _ in range(5):
            await env.configure(NP_INTERVAL=123, CTRL=1)
            env.bench.assert_reset(1)
            while not env.bench.in_reset:
                await RisingEdge(env.bench.dut.i_clk)
            await env.wait_ready()
            await env.apb.read("NP_INTERVAL")
            await env.apb.read("CTRL")
        await self.standard_setup(qp_count=16)
        assert await env.create(1) == ERR_OK


INIT_CYCLES = 8192


@pyuvm.test()
class ResetInitTime(GvTest):
    """INIT_BUSY clears within 8,192 cycles of reset, at power-up and after a reset in operation."""

    async def body(self):
        env = self.env
        bench = env.bench
        for when in ("power-up", "reset in operation"):
            if when != "power-up":
                await env.configure(CTRL=1, NP_INTERVAL=5)
                await env.cycles(20)
                bench.assert_reset(3)
                while not bench.in_reset:
                    await RisingEdge(bench.dut.i_clk)
                bench.init_busy_seen = -1
                await env.wait_ready()

            # A STATUS read completing at cycle c shows the state of cycle c - 1
            last_busy = bench.init_busy_seen
            if last_busy < 0:
                bench.fail(f"STATUS.INIT_BUSY never read as set after {when}")
            elif last_busy > INIT_CYCLES + 1:
                bench.fail(f"STATUS.INIT_BUSY still set at cycle {last_busy} after {when}, "
                           f"limit {INIT_CYCLES}")
            env.check()
        await env.apb.read("CTRL")
        await env.apb.read("NP_INTERVAL")


@pyuvm.test()
class ResetWithFillOutstanding(GvTest):
    """Reset while events wait behind a slow fill, with a receive event offered from the first cycle after it.

    The parked events must never be applied after the reset. The event offered in the first cycle
    must wait through the initialisation, the scrub and the creates, and then be taken once.
    """

    async def body(self):
        env = self.env
        bench = env.bench
        dut = bench.dut
        rng = env.random(42)
        await self.standard_setup(qp_count=64, timer=16)
        await env.configure(NP_INTERVAL=2, HOLDOFF=2)
        slow = 21
        busy = list(range(8))
        for qpn in busy:
            await env.create(qpn, tc=qpn % 8)
            env.engine.configure(qpn, packet=512)

        # The slow QP was never touched since the scrub, so its first event misses and every later
        # one parks behind the fill. It is created only after the reset, where a replay would show.
        bench.store.read_latency = (4, 12)
        bench.store.slot_latency[slow * SLOT_BYTES] = 4000
        for index in range(200):
            qpn = slow if index % 5 == 0 else rng.choice(busy)
            env.send_rx(qpn, ecn=3 if rng.random() < 0.6 else 0, cnp=int(rng.random() < 0.4))
        for qpn in busy:
            env.engine.add_work(bench.cycle, qpn, packets=20)
        await env.cycles(1500)
        fills = [cycle for cycle, addr in bench.axi_reads if addr == slow * SLOT_BYTES]
        parked = [cycle for cycle, item in bench.rx_seen if item["qpn"] == slow]
        self.logger.info(f"fill of QP {slow} read at {fills}, {len(parked)} of its events accepted, "
                         f"reset at {bench.cycle}")
        if len(fills) != 1 or len(parked) < 10:
            bench.fail(f"QP {slow} fill reads {fills} and {len(parked)} events taken, so nothing was parked")
            env.check()

        # Offer a CNP of the slow QP in the first cycle after the reset, and a doorbell
        offered = []
        first_ready = []

        def offer(cycle):
            if bench.in_reset and not offered:
                offered.append(cycle)
                bench.rx.queue.appendleft({"qpn": slow, "ecn": 0, "cnp": 1, "tc": 0, "len": 64, "at": 0})
                bench.db.queue.appendleft({"qpn": slow, "at": 0})
                bench.rx.drive(cycle)
                bench.db.drive(cycle)

        def ready_watch(cycle):
            if not first_ready and (read_int(dut.o_rx_ready) or read_int(dut.o_db_ready)):
                first_ready.append(cycle)

        bench.assert_reset(3)
        while not bench.in_reset:
            await RisingEdge(dut.i_clk)
        bench.store.slot_latency.clear()
        bench.drive_hooks.append(offer)
        bench.listeners.append(ready_watch)
        await env.wait_ready()
        bench.drive_hooks.remove(offer)

        # Scrub and create with the event still offered, then enable
        await env.configure(QP_COUNT=64, TB_SHIFT=2, TIMER=16, HOLDOFF=2, NP_INTERVAL=2)
        if await env.scrub() != ERR_OK:
            bench.fail("scrub after the reset failed")
        for qpn in busy + [slow]:
            await env.create(qpn, tc=qpn % 8)
        await env.configure(CTRL=1)
        enabled = bench.ctrl_changed
        await env.cycles(50)
        if not first_ready or first_ready[0] <= enabled:
            bench.fail(f"an input ready rose at cycle {first_ready[:1]}, CTRL.ENABLE written at {enabled}")
        taken = [cycle for cycle, item in bench.rx_seen if item["qpn"] == slow and item["len"] == 64]
        self.logger.info(f"offered from cycle {offered}, inputs ready from {first_ready[:1]}, enabled at "
                         f"{enabled}, CNP taken at {taken}")
        if offered != [STAMP_OFFSET] or len(taken) != 1 or taken[0] < enabled:
            bench.fail(f"the event offered at cycle {offered} was taken at {taken}, enable at {enabled}")

        # Traffic after the reset, the slow QP included
        for index in range(300):
            qpn = slow if index % 7 == 0 else rng.choice(busy)
            env.send_rx(qpn, ecn=3 if rng.random() < 0.6 else 0, cnp=int(rng.random() < 0.3))
        for qpn in busy:
            env.engine.add_work(bench.cycle, qpn, packets=10)
        await env.drain(limit=40000)
        await env.check_counters()
        for qpn in busy + [slow]:
            await env.read_qp(qpn)
        env.check()


@pyuvm.test()
class ResetDuringCommand(GvTest):
    """Reset while a create waits for a 4,000-cycle fill: the command never finishes after it."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=64, timer=16)
        await env.configure(IRQ_ENABLE=IRQ_CMD_DONE)
        await env.create(3, tc=1)
        bench.store.read_latency = (4, 12)
        bench.store.slot_latency[21 * SLOT_BYTES] = 4000
        await env.start_command(OP_CREATE, 21, tc=2)
        await env.cycles(500)
        status = await env.apb.read("CMD_STATUS", check=False)
        if status & 0x3 != 0x1:
            bench.fail(f"CMD_STATUS {status:#x} 500 cycles into a 4,000-cycle fill, expected BUSY")
        reads = [cycle for cycle, addr in bench.axi_reads if addr == 21 * SLOT_BYTES]
        if len(reads) != 1:
            bench.fail(f"reads of the slot of QP 21 at {reads}, expected one fill outstanding")

        bench.assert_reset(3)
        while not bench.in_reset:
            await RisingEdge(bench.dut.i_clk)
        bench.store.slot_latency.clear()
        await env.wait_ready()
        for _ in range(40):
            status = await env.apb.read("STATUS", check=False)
            command = await env.apb.read("CMD_STATUS", check=False)
            irq = await env.apb.read("IRQ_STATUS", check=False)
            if status & 0xC or command or irq or read_int(bench.dut.o_irq):
                bench.fail(f"after the reset STATUS {status:#x}, CMD_STATUS {command:#x}, IRQ_STATUS {irq:#x}, "
                           f"o_irq {read_int(bench.dut.o_irq)}: the create came back")
                break
            await env.cycles(100)

        await self.standard_setup(qp_count=64, timer=16)
        for qpn in (3, 21):
            err = await env.create(qpn, tc=4)
            if err != ERR_OK:
                bench.fail(f"create of QP {qpn} after the reset ended with {err}")
        env.send_rx(21, ecn=3)
        env.send_rx(3, cnp=1)
        await env.drain()
        await env.check_counters()
        env.check()
