"""AXI error responses: fatal state, error capture, interrupt and what still works."""

import pyuvm

from gv_env import SLOT_BYTES, GvTest, read_int
from gv_regmap import ERR_FATAL, IRQ_FATAL, OP_CREATE, OP_READ, OP_SCRUB, STATUS_FATAL
from gv_stimulus import evict, failing_write, slot_reads, watch_ar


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


async def no_axi_after_error(env, offers):
    """From the error cycle on, only an AR or AW offered in that cycle may still complete."""
    bench = env.bench
    error_cycle = bench.axi_errors[0][0]
    at_error = next((offer for offer in offers if offer[0] == error_cycle), None)
    if at_error is None:
        bench.fail(f"no AXI sample at the error cycle {error_cycle}")
        return
    _, ar_valid, ar_addr, aw_valid, aw_addr = at_error
    reads = [(cycle, addr) for cycle, addr in bench.axi_reads if cycle > error_cycle]
    writes = [(cycle, addr) for cycle, addr in bench.axi_writes if cycle > error_cycle]
    bench.logger.info(
        f"error beat at {error_cycle}, AR offered then {ar_addr if ar_valid else None}, "
        f"AW offered then {aw_addr if aw_valid else None}, later AR {reads}, AW {writes}"
    )
    if reads and (not ar_valid or len(reads) > 1 or reads[0][1] != ar_addr):
        bench.fail(f"AR handshakes {reads} after the AXI error at cycle {error_cycle}")
    if writes and (not aw_valid or len(writes) > 1 or writes[0][1] != aw_addr):
        bench.fail(f"AW handshakes {writes} after the AXI error at cycle {error_cycle}")
    previous = at_error
    for offer in offers:
        if offer[0] <= error_cycle:
            continue
        if (offer[1] and not previous[1]) or (offer[3] and not previous[3]):
            bench.fail(f"cycle {offer[0]}: ARVALID or AWVALID rose after the AXI error at cycle {error_cycle}")
            break
        previous = offer


async def misses_on_held_arready(env, qpns):
    """Misses that wait with ARREADY low; returns True once an AR is offered and refused."""
    bench = env.bench
    bench.store.hold_reads(True)
    await env.cycles(2)
    for qpn in qpns:
        env.send_rx(qpn, ecn=3)
    for _ in range(200):
        await env.cycles(1)
        if read_int(bench.dut.o_axi_arvalid) and not read_int(bench.dut.i_axi_arready):
            return True
    return False


@pyuvm.test()
class ErrReadArHeld(GvTest):
    """SLVERR on a fill while later misses wait on a low ARREADY: no AR or AW after it."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=64)
        await env.configure(IRQ_ENABLE=IRQ_FATAL)
        for qpn in range(1, 5):
            await env.create(qpn)
        offers = watch_ar(env)
        failing = 10
        addr = failing * SLOT_BYTES
        bench.store.read_latency = (300, 300)
        bench.store.fail_read.add(addr)
        env.send_rx(failing, ecn=3)
        while not slot_reads(env, failing):
            await env.cycles(1)
        if not await misses_on_held_arready(env, range(11, 17)):
            bench.fail("no AR was offered while ARREADY was held low")
        env.model.fatal = True
        for _ in range(1000):
            if bench.axi_errors:
                break
            await env.cycles(1)
        if not bench.axi_errors:
            bench.fail("the failing read was never answered")
        env.check()
        await env.cycles(20)
        bench.store.hold_reads(False)
        await env.cycles(600)
        await no_axi_after_error(env, offers)
        await check_fatal(env, addr, failing, 0)
        env.check()


@pyuvm.test()
class ErrEvictionWriteBack(GvTest):
    """SLVERR on the write-back of an evicted context while misses wait on a low ARREADY."""

    async def body(self):
        env = self.env
        bench = env.bench
        count = 6 * env.model.figures["lines"] // 4
        await env.configure(QP_COUNT=16, TB_SHIFT=5)
        await self.standard_setup(qp_count=count, tb_shift=5, timer=16, SLACK=32)
        await env.configure(IRQ_ENABLE=IRQ_FATAL)
        victim = 3
        await env.create(victim)
        offers = watch_ar(env)
        failing_write(env, victim, 300)
        bench.store.read_latency = (100, 100)
        env.model.fatal = True
        await evict(env, victim, range(2000, count))
        if not await misses_on_held_arready(env, range(1000, 1006)):
            bench.fail("no AR was offered while ARREADY was held low")
        for _ in range(1000):
            if bench.axi_errors:
                break
            await env.cycles(1)
        if not bench.axi_errors or bench.axi_errors[0][1] != "write":
            bench.fail(f"error beats {bench.axi_errors[:2]}, expected the write-back's BRESP first")
        env.check()
        await env.cycles(20)
        bench.store.hold_reads(False)
        await env.cycles(600)
        await no_axi_after_error(env, offers)
        await check_fatal(env, victim * SLOT_BYTES, victim, 1)
        env.check()


def watch_timing(env):
    """Per cycle: o_irq, a fresh grant or CNP offer, and the three input readies."""
    bench = env.bench
    dut = bench.dut
    trace = []

    def watch(cycle):
        trace.append((cycle, read_int(dut.o_irq), bench.gnt.fresh and bench.gnt.valid_now,
                      bench.cnp.fresh and bench.cnp.valid_now,
                      (read_int(dut.o_rx_ready), read_int(dut.o_cpl_ready), read_int(dut.o_db_ready))))

    bench.listeners.append(watch)
    return trace, watch


def timing_faults(test, trace, error):
    """Breaks of the error rules from the error cycle on: inputs open, interrupt low, new offers."""
    open_inputs = [(cycle, ready) for cycle, _, _, _, ready in trace if cycle >= error + 2 and any(ready)]
    irq_low = [cycle for cycle, irq, _, _, _ in trace if cycle >= error + 3 and not irq]
    offers = [cycle for cycle, _, grant, request, _ in trace if cycle >= error and (grant or request)]
    readies = [(cycle, ready) for cycle, _, _, _, ready in trace if error - 1 <= cycle <= error + 4]
    test.logger.info(f"input readies (receive, completion, doorbell) around the error cycle {error}: "
                     f"{readies}, new offers after it at {offers[:12]} to {offers[-1:]}")
    faults = []
    if open_inputs:
        faults.append(f"input readies (receive, completion, doorbell) high at {open_inputs[:4]}, from the "
                      f"second cycle after the error cycle {error}")
    if irq_low:
        faults.append(f"o_irq low at {irq_low[:4]}, from the third cycle after the error cycle {error}")
    late = [cycle for cycle in offers if cycle >= error + 3]
    if late:
        faults.append(f"grant or CNP request newly presented at {late[:4]}, from the third cycle after the "
                      f"error cycle {error}")
    return faults


def resident_traffic(env, busy, rng):
    """Work for every busy QP and a CE mark or CNP of one of them offered in every cycle."""
    for qpn in busy:
        env.engine.configure(qpn, packet=256)
        env.engine.add_work(env.bench.cycle, qpn, packets=1000)
    env.bench.rx.source = lambda cycle: {"qpn": rng.choice(busy), "ecn": 3, "cnp": int(rng.random() < 0.1),
                                         "tc": 0, "len": 256}


@pyuvm.test()
class ErrTimingFirstLatched(GvTest):
    """Two failing fills 200 cycles apart under traffic: only the first is latched, and the inputs,
    offers and interrupt follow the first error cycle as specified."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(43)
        await self.standard_setup(qp_count=64, timer=16, SLACK=16)
        await env.configure(IRQ_ENABLE=IRQ_FATAL, NP_INTERVAL=4)
        busy = list(range(1, 9))
        for qpn in busy:
            await env.create(qpn, tc=qpn % 8)
        first, second = 10, 11
        bench.store.read_latency = (4, 12)
        bench.store.slot_latency[first * SLOT_BYTES] = 300
        bench.store.slot_latency[second * SLOT_BYTES] = 400
        bench.store.fail_read |= {first * SLOT_BYTES, second * SLOT_BYTES}
        trace, watch = watch_timing(env)
        resident_traffic(env, busy, rng)
        await env.cycles(50)
        env.model.fatal = True
        env.send_rx(first, ecn=3)
        env.send_rx(second, ecn=3, at=bench.cycle + 100)
        for _ in range(2000):
            if len(bench.axi_errors) >= 2:
                break
            await env.cycles(1)
        await env.cycles(800)
        bench.rx.source = None
        bench.listeners.remove(watch)
        if len(bench.axi_errors) < 2:
            bench.fail(f"error beats {bench.axi_errors}, expected two failing fills")
            env.check()
        self.logger.info(f"error beats {bench.axi_errors}, grants {len(bench.grants)}, "
                         f"CNP requests {len(bench.cnp_out)}")
        faults = timing_faults(self, trace, bench.axi_errors[0][0])
        await check_fatal(env, first * SLOT_BYTES, first, 0)
        for fault in faults:
            bench.fail(fault)
        env.check()


@pyuvm.test()
class ErrTimingWriteBack(GvTest):
    """A write-back answers SLVERR 300 cycles after its AW under traffic: inputs, offers and interrupt."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(44)
        count = 6 * env.model.figures["lines"] // 4
        await env.configure(QP_COUNT=16, TB_SHIFT=5)
        await self.standard_setup(qp_count=count, tb_shift=5, timer=16, SLACK=32)
        await env.configure(IRQ_ENABLE=IRQ_FATAL, NP_INTERVAL=4)
        victim = 3
        busy = list(range(8, 16))
        for qpn in [victim] + busy:
            await env.create(qpn, tc=qpn % 8)
        failing_write(env, victim, 300)
        env.model.fatal = True
        written = await evict(env, victim, range(2000, count))
        trace, watch = watch_timing(env)
        resident_traffic(env, busy, rng)
        for _ in range(2000):
            if bench.axi_errors:
                break
            await env.cycles(1)
        await env.cycles(500)
        bench.rx.source = None
        bench.listeners.remove(watch)
        if not bench.axi_errors or bench.axi_errors[0][1] != "write":
            bench.fail(f"error beats {bench.axi_errors[:2]}, expected the write-back's BRESP")
            env.check()
        self.logger.info(f"write-back at {written}, error beats {bench.axi_errors[:2]}")
        faults = timing_faults(self, trace, bench.axi_errors[0][0])
        await check_fatal(env, victim * SLOT_BYTES, victim, 1)
        for fault in faults:
            bench.fail(fault)
        env.check()
