"""Unit tests of gv_timer_recip against the reciprocal format of rp_model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from rp_model import timer_recip

BUSY_LIMIT = 24


async def reset(dut, timer):
    Clock(dut.i_clk, 10, unit="ns").start()
    dut.i_rst_n.value = 0
    dut.i_start.value = 0
    dut.i_timer.value = timer
    await ClockCycles(dut.i_clk, 3)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


async def wait_idle(dut):
    for _ in range(BUSY_LIMIT):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if not int(dut.o_busy.value):
            return
    raise AssertionError(f"busy for more than {BUSY_LIMIT} cycles")


async def compute(dut, timer):
    await FallingEdge(dut.i_clk)
    dut.i_timer.value = timer
    dut.i_start.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 0
    await wait_idle(dut)
    got = int(dut.o_recip.value)
    assert got == timer_recip(timer), f"TIMER {timer}: got {got:#x}, want {timer_recip(timer):#x}"
    assert int(dut.o_timer.value) == timer, f"TIMER {timer}: o_timer {int(dut.o_timer.value)}"


@cocotb.test()
async def test_after_reset(dut):
    """The reciprocal of the TIMER present at reset is ready without a start pulse."""
    await reset(dut, 64)
    await ReadOnly()
    assert int(dut.o_busy.value), "no computation after reset"
    await wait_idle(dut)
    assert int(dut.o_recip.value) == timer_recip(64)


@cocotb.test()
async def test_edges_and_sample(dut):
    """Every power of two and its neighbours, then a random sample."""
    await reset(dut, 1)
    await wait_idle(dut)
    timers = {1, 2, 3, 65535, 65534, 32769}
    for power in range(17):
        for delta in (-1, 0, 1):
            value = (1 << power) + delta
            if 1 <= value <= 65535:
                timers.add(value)
    rng = random.Random(7)
    timers.update(rng.randint(1, 65535) for _ in range(3000))
    for timer in sorted(timers):
        await compute(dut, timer)


@cocotb.test()
async def test_restart(dut):
    """A start while busy abandons the running division and computes the new value."""
    await reset(dut, 5)
    await wait_idle(dut)
    await FallingEdge(dut.i_clk)
    dut.i_timer.value = 1000
    dut.i_start.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 0
    await ClockCycles(dut.i_clk, 7)
    await compute(dut, 777)
    assert int(dut.o_recip.value) == timer_recip(777)


@cocotb.test()
async def test_every_timer(dut):
    """Every TIMER from 1 to 65535, each started while the previous result is shown."""
    await reset(dut, 1)
    await wait_idle(dut)
    for timer in range(1, 1 << 16):
        await compute(dut, timer)


@cocotb.test()
async def test_pair_held_while_busy(dut):
    """While a new division runs, the outputs keep the last finished TIMER and its reciprocal."""
    await reset(dut, 300)
    await wait_idle(dut)
    rng = random.Random(11)
    old = 300
    for _ in range(200):
        new = rng.randint(1, 65535)
        await FallingEdge(dut.i_clk)
        dut.i_timer.value = new
        dut.i_start.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_start.value = 0
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if not int(dut.o_busy.value):
                break
            assert int(dut.o_timer.value) == old, f"o_timer moved to {int(dut.o_timer.value)} while busy"
            assert int(dut.o_recip.value) == timer_recip(old), "o_recip moved while busy"
        assert int(dut.o_timer.value) == new
        assert int(dut.o_recip.value) == timer_recip(new)
        old = new
