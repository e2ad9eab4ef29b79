"""gv_timebase against tick = cycle >> shift, fraction = low bits at the top, seq = cycle mod 2^12."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CYCLE_BITS = 26


def expected_stamp(cycle, shift):
    scaled = (cycle % (1 << CYCLE_BITS)) << 16 >> shift
    return scaled & 0xFFFFFFFF


async def reset(dut, shift):
    dut.i_rst_n.value = 0
    dut.i_tb_shift.value = shift
    for _ in range(2):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


async def check_cycles(dut, cycle, shift, count):
    for _ in range(count):
        await FallingEdge(dut.i_clk)
        assert int(dut.o_stamp.value) == expected_stamp(cycle, shift), f"cycle {cycle}"
        assert int(dut.o_seq.value) == cycle % 4096
        cycle += 1
    return cycle


@cocotb.test()
async def test_every_shift(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    for shift in range(11):
        await reset(dut, shift)
        # the first cycle out of reset is cycle 0
        await check_cycles(dut, 0, shift, 3000)


@cocotb.test()
async def test_counter_wrap(dut):
    """Run past the 2^26 cycle wrap by loading the counter near its end."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    shift = random.randrange(11)
    await reset(dut, shift)
    await FallingEdge(dut.i_clk)
    start = (1 << CYCLE_BITS) - 50
    dut.cycle_r.value = start
    dut.stamp_r.value = expected_stamp(start, shift)
    await RisingEdge(dut.i_clk)
    cycle = start + 1
    cycle = await check_cycles(dut, cycle, shift, 100)
    assert cycle > (1 << CYCLE_BITS)
