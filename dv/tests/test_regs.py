"""Register file: reset values, access types, PSLVERR, write rules and static registers."""

import pyuvm

from gv_env import GvTest, read_int
from gv_regmap import COUNTERS, ERR_OK, OP_SCRUB


@pyuvm.test()
class RegResetValues(GvTest):
    """Every mapped register reads its reset value once initialisation is over."""

    async def body(self):
        env = self.env
        checked = 0
        for reg in env.model.regmap.regs:
            if reg.name in ("STATUS", "IRQ_STATUS"):
                value = await env.apb.read(reg.name, check=False)
                if value != 0:
                    env.bench.fail(f"{reg.name} reads {value:#x} after initialisation, expected 0")
                continue
            expected = reg.reset if reg.access != "WO" else 0
            value = await env.apb.read(reg.name, check=False)
            if value != expected:
                env.bench.fail(f"{reg.name} reads {value:#x} after reset, expected {expected:#x}")
            checked += 1
        assert checked > 70
        if int(env.bench.dut.o_irq.value) != 0:
            env.bench.fail("o_irq high after reset")


@pyuvm.test()
class RegUnmapped(GvTest):
    """Unmapped addresses give PSLVERR on read and write and change nothing."""

    async def body(self):
        env = self.env
        holes = env.model.regmap.unmapped_addresses()
        assert len(holes) > 900
        for addr in holes:
            await env.apb.read(addr)
            record = await env.apb.write(addr, 0xFFFFFFFF)
            assert record["expected_error"]
        for reg in env.model.regmap.regs:
            await env.apb.read(reg.name)


@pyuvm.test()
class RegAccess(GvTest):
    """Read-only writes fail, RW registers keep the written fields, strobes select bytes."""

    async def body(self):
        env = self.env
        rng = env.random(7)
        model = env.model
        for reg in model.regmap.regs:
            if reg.access == "RO":
                before = await env.apb.read(reg.name, check=False)
                record = await env.apb.write(reg.name, ~before & 0xFFFFFFFF)
                assert record["expected_error"]
                after = await env.apb.read(reg.name, check=False)
                if reg.name not in ("STATUS", "CMD_STATUS") and after != before:
                    env.bench.fail(f"write to read-only {reg.name} changed it: {before:#x} -> {after:#x}")
        # Random values on the dynamic and command registers; the model applies the rules
        dynamic = [r for r in model.regmap.regs if r.access == "RW" and r.name != "CTRL"]
        for _ in range(3):
            for reg in dynamic:
                for value in (0xFFFFFFFF, 0, rng.getrandbits(32)):
                    await env.apb.write(reg.name, value)
                    await env.apb.read(reg.name)
        # Byte strobes: only strobed lanes change
        host = env.bench.host
        addr = model.regmap.addr("CMD_RATE")
        await env.apb.write("CMD_RATE", 0x12345)
        for strobe, data in ((0x1, 0xFFFFFFAA), (0x2, 0xFFFFBBFF), (0x4, 0xFF0CFFFF), (0x8, 0x77000000)):
            await host.write(addr, data, strb=strobe)
            record = env.bench.apb_done.popleft()
            if record["error"]:
                env.bench.fail(f"strobed write {strobe:#x} to CMD_RATE gave PSLVERR")
            await env.apb.read("CMD_RATE")
        # Address bits 1:0 are ignored
        for offset in (1, 2, 3):
            await env.bench.host.read(model.regmap.addr("ID") + offset)
            record = env.bench.apb_done.popleft()
            if record["error"] or record["data"] != 0x47564343:
                env.bench.fail(f"ID at offset {offset} read {record['data']:#x}, error {record['error']}")
        # Writing CMD reads back zero and a bad opcode fails
        for op in (0, 6, 7):
            record = await env.apb.write("CMD", op)
            assert record["expected_error"]
        await env.apb.read("CMD")


RULE_CASES = [
    ("TB_SHIFT", 11, True),
    ("TB_SHIFT", 10, False),
    ("TIMER", 0, True),
    ("HOLDOFF", 65, True),
    ("HOLDOFF", 64, False),
    ("TIMER", 63, True),
    ("TIMER", 32769, True),
    ("TIMER", 32768, False),
    ("TIMER", 200, False),
    ("ALPHA_GAIN", 11, True),
    ("ALPHA_GAIN", 10, False),
    ("RATE_MIN", 0, True),
    ("RATE_INIT", 0x80000, False),
    ("RATE_MIN", 0x80001, True),
    ("RATE_MIN", 0x80000, False),
    ("RATE_INIT", 0x7FFFF, True),
    ("RATE_MAX", 0x7FFFF, True),
    ("RATE_MAX", 0x80000, False),
    ("RATE_INIT", 0x80001, True),
    ("RATE_MAX", 0xFFFFF, False),
    ("RATE_MIN", 0x100, False),
    ("NP_INTERVAL", 4097, True),
    ("NP_INTERVAL", 36864, True),
    ("NP_INTERVAL", 0xFFFF, True),
    ("NP_INTERVAL", 4096, False),
    ("BYTE_THRESH", 0, True),
    ("BYTE_THRESH", 1, False),
    ("SLACK", 4096, True),
    ("SLACK", 4095, False),
    ("ALLOW_MIN", 0, True),
    ("ALLOW_MIN", 1, False),
    ("QUANTUM3", 0, True),
    ("QUANTUM3", 1, False),
    ("NODE_QUOTA5", 0x1FFF, True),
    ("NODE_QUOTA5", 0, False),
    ("QP_COUNT", 0, True),
    # The reset QP_COUNT breaks the sweep rule, so it is lowered first
    ("SWEEP_INTERVAL", 200, True),
    ("QP_COUNT", 1024, False),
    ("SWEEP_INTERVAL", 95, True),
    ("SWEEP_INTERVAL", 384, False),
    ("TB_SHIFT", 4, False),
    ("QP_COUNT", 1025, True),
    ("TB_SHIFT", 3, True),
    ("SWEEP_INTERVAL", 96, False),
    ("TB_SHIFT", 0, True),
    ("TB_SHIFT", 2, False),
]


@pyuvm.test()
class RegRules(GvTest):
    """Each write rule rejects a breaking value and accepts its edge value."""

    async def body(self):
        env = self.env
        for name, value, fails in RULE_CASES:
            record = await env.apb.write(name, value, expect_error=fails)
            await env.apb.read(name)
        top = 1 << env.model.figures["qpn_bits"]
        await env.apb.write("TB_SHIFT", 10)
        await env.apb.write("QP_COUNT", top + 1, expect_error=True)
        await env.apb.write("QP_COUNT", top, expect_error=(top * 96 > 3 << 23))
        await env.apb.read("QP_COUNT")


STATIC_VALUES = {
    "TB_SHIFT": 3,
    "TIMER": 32,
    "ALPHA_GAIN": 5,
    "STAGE_F": 3,
    "RATE_AI": 0x800,
    "RATE_HAI": 0x2000,
    "RATE_MIN": 0x200,
    "RATE_MAX": 0xFFFFF,
    "QP_COUNT": 32,
    "CTX_BASE_LO": 0x1000,
    "CTX_BASE_HI": 0,
}


@pyuvm.test()
class RegStatic(GvTest):
    """Static registers fail while a QP is valid or a command is busy, and work otherwise."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=64)
        for name, value in STATIC_VALUES.items():
            await env.apb.write(name, value, expect_error=False)
            await env.apb.read(name)
        await env.configure(QP_COUNT=64, TB_SHIFT=2, TIMER=8, CTX_BASE_LO=0)
        assert await env.create(5) == ERR_OK
        status = await env.apb.read("STATUS", check=False)
        if not status & 0x8:
            env.bench.fail(f"STATUS.QP_VALID_ANY clear with a valid QP ({status:#x})")
        for name, value in STATIC_VALUES.items():
            await env.apb.write(name, value, expect_error=True)
            await env.apb.read(name)
        # Dynamic registers stay writable
        await env.apb.write("NP_INTERVAL", 7, expect_error=False)
        await env.apb.write("HOLDOFF", 3, expect_error=False)
        assert await env.destroy(5) == ERR_OK
        status = await env.apb.read("STATUS", check=False)
        if status & 0x8:
            env.bench.fail(f"STATUS.QP_VALID_ANY set with no valid QP ({status:#x})")
        await env.apb.write("STAGE_F", 9, expect_error=False)

        # A long scrub keeps the command busy while a static write arrives
        await env.configure(CTRL=0, TB_SHIFT=10, QP_COUNT=4096, SWEEP_INTERVAL=96)
        record = await env.apb.write("CMD", OP_SCRUB)
        assert not record["expected_error"]
        await env.apb.write("ALPHA_GAIN", 2, expect_error=True)
        await env.apb.write("CMD", OP_SCRUB, expect_error=True)
        status = await env.apb.read("STATUS", check=False)
        if not status & 0x4:
            env.bench.fail(f"STATUS.CMD_BUSY clear during a scrub ({status:#x})")
        await env.finish_command(OP_SCRUB, limit=100000)
        await env.apb.write("ALPHA_GAIN", 2, expect_error=False)
        # Commands and sweeper visits are events too, so only the cache counters may move
        counters = await env.read_counters()
        for name in COUNTERS:
            if name not in ("CACHE_HITS", "CACHE_MISSES", "EVICTIONS", "SWEEP_VISITS") and counters[name]:
                env.bench.fail(f"{name} is {counters[name]} with no traffic")


@pyuvm.test()
class RegEnableToggle(GvTest):
    """CTRL.ENABLE toggled under a receive event every cycle: o_rx_ready follows within 2 cycles both ways."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(8)
        await self.standard_setup(qp_count=16, tb_shift=3, timer=16)
        await env.configure(HOLDOFF=4, NP_INTERVAL=6)
        qpns = list(range(8))
        for qpn in qpns:
            await env.create(qpn)
        for qpn in qpns:
            env.send_rx(qpn, ecn=1)
        await env.drain()

        # Cycles count from the PREADY cycle of the write, so the readies must have followed by the
        # second cycle after it. The bench fails any input ready seen high from then on after a 0.
        bench.enable_lag = 1
        late = []
        enabled = []

        def watch(cycle):
            if enabled and cycle - bench.ctrl_changed > 1 and not read_int(bench.dut.o_rx_ready):
                late.append(cycle)

        bench.listeners.append(watch)
        bench.rx.source = lambda cycle: {"qpn": rng.choice(qpns), "ecn": rng.choice((0, 1, 3)),
                                         "cnp": int(rng.random() < 0.2), "tc": 0, "len": 256}
        for _ in range(20):
            await env.cycles(rng.randint(20, 120))
            enabled.clear()
            await env.configure(CTRL=0)
            await env.cycles(rng.randint(5, 60))
            await env.configure(CTRL=1)
            enabled.append(bench.ctrl_changed)
        await env.cycles(50)
        bench.rx.source = None
        await env.drain()
        bench.listeners.remove(watch)
        await env.check_counters()
        for qpn in qpns:
            await env.read_qp(qpn)
        self.logger.info(f"receive events taken {bench.rx.accepted}, stalls {bench.rx.stalls}")
        if late:
            bench.fail(f"o_rx_ready low more than 2 cycles after CTRL.ENABLE was set, at cycles {late[:6]}")


# Registers whose write is held for the sweep rule once its other checks pass
SWEEP_RULE_REGISTERS = ("TB_SHIFT", "QP_COUNT", "SWEEP_INTERVAL")


@pyuvm.test()
class RegWaitStates(GvTest):
    """One wait state for every access, four for a write of TB_SHIFT, QP_COUNT or SWEEP_INTERVAL that
    passes its other checks, whether or not the sweep rule then holds."""

    async def body(self):
        env = self.env
        bench = env.bench
        dut = bench.dut
        rng = env.random(10)
        transfers = []
        waiting = []

        def watch(cycle):
            if not (read_int(dut.i_psel) and read_int(dut.i_penable)):
                return
            waiting.append(cycle)
            if read_int(dut.o_pready):
                transfers.append((read_int(dut.i_paddr) & 0xFFC, read_int(dut.i_pwrite), len(waiting) - 1))
                waiting.clear()

        bench.listeners.append(watch)
        checked = []

        def expect_waits(what, record, wanted):
            addr, write, waits = transfers[-1]
            checked.append(wanted)
            if waits != wanted:
                bench.fail(f"{what}: {waits} wait states, expected {wanted} ({record['note'] if write else 'read'})")

        async def write(name, value):
            record = await env.apb.write(name, value)
            wanted = 1
            if name in SWEEP_RULE_REGISTERS:
                note = record["note"]
                rules = note.removeprefix("rule ").split(",") if note.startswith("rule ") else []
                if note == "ok" or rules == ["SWEEP_RATE"]:
                    wanted = 4
            expect_waits(f"write {name}={value:#x}", record, wanted)

        async def read(target):
            await env.apb.read(target, check=False)
            expect_waits(f"read {target}", {}, 1)

        for reg in env.model.regmap.regs:
            await read(reg.name)
        for addr in rng.sample(env.model.regmap.unmapped_addresses(), 8):
            await read(addr)
            record = await env.apb.write(addr, 0)
            expect_waits(f"write {addr:#05x}", record, 1)

        # Passing, failing only the sweep rule, failing their own range
        for name, value in (("QP_COUNT", 64), ("TB_SHIFT", 2), ("SWEEP_INTERVAL", 200), ("SWEEP_INTERVAL", 96),
                            ("QP_COUNT", 1 << 14), ("TB_SHIFT", 0), ("SWEEP_INTERVAL", 1 << 20),
                            ("TB_SHIFT", 11), ("QP_COUNT", 0), ("SWEEP_INTERVAL", 95), ("TB_SHIFT", 3)):
            await write(name, value)
        for name in ("TIMER", "NP_INTERVAL", "RATE_INIT", "IRQ_ENABLE", "ID", "CMD_QPN"):
            await write(name, rng.getrandbits(16))

        # Static and refused while a QP is valid, while SWEEP_INTERVAL stays writable
        await self.standard_setup(qp_count=64)
        await env.create(5)
        for name, value in (("TB_SHIFT", 2), ("QP_COUNT", 32), ("SWEEP_INTERVAL", 120), ("SWEEP_INTERVAL", 1 << 20)):
            await write(name, value)
        bench.listeners.remove(watch)
        self.logger.info(f"{len(checked)} accesses checked, {checked.count(4)} with four wait states")
        if checked.count(4) < 6:
            bench.fail(f"only {checked.count(4)} accesses expected four wait states")
