"""AXI error responses: fatal state, error capture, interrupt and what still works."""

import pyuvm

from gv_env import SLOT_BYTES, GvTest, read_int
from gv_regmap import ERR_FATAL, IRQ_FATAL, OP_CREATE, OP_READ, OP_SCRUB, STATUS_FATAL


async def check_fatal(env, addr, qpn, write):
    bench = env.bench
    await env.cycles(50)
    status = await env.apb.read("STATUS", check=False)
    irq = await env.apb.read("IRQ_STATUS", check=False)
    low = await env.apb.read("ERR_ADDR_LO", check=False)
    high = await env.apb.read("ERR_ADDR_HI", check=False)
    info = await env.apb.read("ERR_INFO", check=False)
    if not status & STATUS_FATAL or not irq & IRQ_FATAL:
        bench.fail(f"STATUS {status:#x} IRQ_STATUS {irq:#x} without FATAL after an AXI error")
    if (high << 32 | low) != addr:
        bench.fail(f"ERR_ADDR {high:#x}_{low:08x}, expected {addr:#x}")
    expected_info = qpn | (write << 24) | (2 << 25)
    if info != expected_info:
        bench.fail(f"ERR_INFO {info:#x}, expected {expected_info:#x} (QPN {qpn}, write {write}, SLVERR)")
    if read_int(bench.dut.o_irq) != 1:
        bench.fail("o_irq low with FATAL pending and enabled")
    # No event is taken any more and every command ends with FATAL
    rx_before = bench.rx.accepted
    db_before = bench.db.accepted
    env.send_rx(1, ecn=3)
    env.engine.doorbells.append((0, 1))
    await env.cycles(100)
    if bench.rx.accepted != rx_before:
        bench.fail("receive event accepted after a fatal error")
    if bench.db.accepted != db_before:
        bench.fail("doorbell accepted after a fatal error")
    err, _ = await env.command(OP_READ, 1)
    if err != ERR_FATAL:
        bench.fail(f"command after a fatal error ended with {err}")
    bench.rx.clear()
    bench.db.clear()
    env.engine.doorbells.clear()


@pyuvm.test()
class ErrFillResponse(GvTest):
    """SLVERR on the fill of a create is fatal and is captured."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=64)
        await env.configure(IRQ_ENABLE=IRQ_FATAL)
        await env.create(2)
        addr = 5 * SLOT_BYTES
        env.bench.store.fail_read.add(addr)
        env.model.fatal = True
        err, _ = await env.command(OP_CREATE, 5)
        if err != ERR_FATAL:
            env.bench.fail(f"create with a failing fill ended with {err}, expected FATAL")
        await check_fatal(env, addr, 5, 0)


@pyuvm.test()
class ErrWriteResponse(GvTest):
    """SLVERR on a scrub write is fatal and is captured."""

    async def body(self):
        env = self.env
        await env.configure(QP_COUNT=64, TB_SHIFT=2, IRQ_ENABLE=IRQ_FATAL)
        addr = 0x100000 + 9 * SLOT_BYTES
        await env.configure(CTX_BASE_LO=0x100000)
        env.bench.store.fail_write.add(addr)
        env.model.fatal = True
        err, _ = await env.command(OP_SCRUB, limit=20000)
        if err != ERR_FATAL:
            env.bench.fail(f"scrub with a failing write ended with {err}, expected FATAL")
        await check_fatal(env, addr, 9, 1)
