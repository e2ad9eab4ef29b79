"""gv_reg_counters: every read returns the strobes taken up to the cycle before its setup cycle."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

COUNTERS = 22
SOURCES = 4
READ_GAP = 3
MASK = (1 << 32) - 1


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.totals = [0] * COUNTERS
        self.cycle = 0
        self.last_read = -READ_GAP
        self.pending = None
        self.reads = 0
        self.turn = 0
        self.picked = None

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_read.value = 0
        dut.i_read_index.value = 0
        for source in range(SOURCES):
            dut.i_cnt_ev[source].value = 0
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.totals = [0] * COUNTERS
        self.turn = 0

    async def step(self, strobe_chance, read_chance, index=None):
        """One cycle: check the read asked for in the last cycle, then drive strobes and a read."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        if self.pending is not None:
            asked, expected = self.pending
            value = int(dut.o_read_value.value)
            assert value == expected, f"cycle {self.cycle}: counter {asked} read {value}, expected {expected}"
            self.reads += 1
            self.pending = None

        # A read counts the strobes of every earlier cycle
        read = self.cycle - self.last_read >= READ_GAP and self.rng.random() < read_chance
        if read:
            asked = self.rng.randrange(COUNTERS) if index is None else index
            self.pending = (asked, self.totals[asked] & MASK)
            self.last_read = self.cycle
            dut.i_read_index.value = asked
        else:
            dut.i_read_index.value = self.rng.randrange(32)
        dut.i_read.value = int(read)

        # The engine's own pick in a cycle without a read
        self.picked = asked if read else self.turn
        if not read:
            self.turn = (self.turn + 1) % COUNTERS

        for source in range(SOURCES):
            vector = 0
            for counter in range(COUNTERS):
                if self.rng.random() < strobe_chance:
                    vector |= 1 << (COUNTERS - 1 - counter)
                    self.totals[counter] += 1
            dut.i_cnt_ev[source].value = vector
        self.cycle += 1

    async def quiet(self, cycles):
        for _ in range(cycles):
            await self.step(0.0, 0.0)


async def read_all(bench):
    for counter in range(COUNTERS):
        await bench.step(0.0, 1.0, counter)
        await bench.quiet(2)
    await bench.quiet(1)


@cocotb.test()
async def test_reset_values(dut):
    """Reads from the first cycle after reset return zero, before the engine has visited anything."""
    bench = Bench(dut, random.Random(1))
    await bench.reset()
    await read_all(bench)
    assert bench.reads == COUNTERS


@cocotb.test()
async def test_random_traffic(dut):
    """Random strobes on every source and reads as often as APB allows."""
    bench = Bench(dut, random.Random(2))
    await bench.reset()
    for chance in (0.05, 0.5, 0.95):
        for _ in range(3000):
            await bench.step(chance, 0.5)
    await bench.quiet(40)
    await read_all(bench)
    assert bench.reads > 2000


@cocotb.test()
async def test_full_load(dut):
    """Every strobe in every cycle with a read every third cycle, the longest gap between visits."""
    bench = Bench(dut, random.Random(3))
    await bench.reset()
    for _ in range(4000):
        await bench.step(1.0, 1.0)
    await read_all(bench)
    assert min(bench.totals) >= 4000 * SOURCES


@cocotb.test()
async def test_read_after_visit(dut):
    """A read of the counter that the engine picked in the cycle before, which takes the previous sum."""
    bench = Bench(dut, random.Random(4))
    await bench.reset()
    for _ in range(200):
        await bench.step(0.5, 0.0)
    again = 0
    for _ in range(300):
        await bench.step(0.5, 0.0)
        await bench.step(0.5, 1.0, bench.picked)
        again += 1
        await bench.quiet(2)
        for _ in range(bench.rng.randrange(COUNTERS)):
            await bench.step(0.5, 0.0)
    await read_all(bench)
    assert again == 300 and bench.reads >= 300 + COUNTERS
