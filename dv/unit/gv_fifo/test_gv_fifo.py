"""gv_fifo against a deque, with random push and pop pressure."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from unit.ram_shapes import FLOP_LIMIT_BITS, MACRO_MIN_DEPTH, REGISTER_FILE, check_tiling


async def reset(dut):
    dut.i_rst_n.value = 0
    dut.i_push.value = 0
    dut.i_pop.value = 0
    dut.i_wdata.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


async def run_traffic(dut, model, cycles, push_chance, pop_chance):
    """Drive random pushes and pops for some cycles, checking against model."""
    width = len(dut.i_wdata)
    depth = int(dut.DEPTH.value)
    pushes = 0
    pops = 0
    saw_full = False
    for _ in range(cycles):
        await FallingEdge(dut.i_clk)

        # outputs against the model
        assert int(dut.o_count.value) == len(model)
        assert bool(dut.o_empty.value) == (len(model) == 0)
        assert bool(dut.o_full.value) == (len(model) == depth)
        if model:
            assert int(dut.o_rdata.value) == model[0]
        saw_full |= len(model) == depth

        # next cycle's requests, never against the flags
        push = len(model) < depth and random.random() < push_chance
        pop = len(model) > 0 and random.random() < pop_chance
        data = random.getrandbits(width)
        dut.i_push.value = int(push)
        dut.i_pop.value = int(pop)
        dut.i_wdata.value = data
        if pop:
            model.popleft()
            pops += 1
        if push:
            model.append(data)
            pushes += 1
    await FallingEdge(dut.i_clk)
    dut.i_push.value = 0
    dut.i_pop.value = 0
    return pushes, pops, saw_full


@cocotb.test()
async def test_random_pressure(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))
    await reset(dut)
    depth = int(dut.DEPTH.value)
    model = deque()
    total_pops = 0
    full_seen = False
    # fill-biased, drain-biased, then balanced streaming
    for push_chance, pop_chance in ((0.9, 0.3), (0.3, 0.9), (1.0, 1.0), (0.6, 0.6)):
        _, pops, saw_full = await run_traffic(dut, model, 8 * depth + 200, push_chance, pop_chance)
        total_pops += pops
        full_seen |= saw_full
    assert full_seen, "the FIFO never filled"
    assert total_pops > 4 * depth


@cocotb.test()
async def test_streaming_rate(dut):
    """One push and one pop every cycle keep the count steady."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))
    await reset(dut)
    width = len(dut.i_wdata)
    expected = deque()
    await FallingEdge(dut.i_clk)
    for value in range(3):
        dut.i_push.value = 1
        dut.i_wdata.value = value
        expected.append(value)
        await FallingEdge(dut.i_clk)
    for step in range(200):
        assert int(dut.o_count.value) == 3
        assert int(dut.o_rdata.value) == expected[0]
        data = random.getrandbits(width)
        dut.i_push.value = 1
        dut.i_pop.value = 1
        dut.i_wdata.value = data
        expected.popleft()
        expected.append(data)
        await FallingEdge(dut.i_clk)
    dut.i_push.value = 0
    dut.i_pop.value = 0


@cocotb.test()
async def test_reset_under_traffic(dut):
    """A reset in the middle of traffic empties the FIFO."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))
    await reset(dut)
    await run_traffic(dut, deque(), 100, 0.8, 0.4)
    dut.i_push.value = 1
    dut.i_rst_n.value = 0
    await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    dut.i_push.value = 0
    dut.i_rst_n.value = 1
    await FallingEdge(dut.i_clk)
    assert int(dut.o_count.value) == 0
    assert dut.o_empty.value == 1
    await run_traffic(dut, deque(), 300, 0.5, 0.5)


@cocotb.test()
async def test_storage_form(dut):
    """Deep or large FIFOs keep their entries in the RAM wrapper, on macros when enabled."""
    width = len(dut.i_wdata)
    depth = int(dut.DEPTH.value)
    if depth < MACRO_MIN_DEPTH and width * depth <= FLOP_LIMIT_BITS:
        assert hasattr(dut, "g_flop")
        return
    assert hasattr(dut, "g_ram")
    ram = dut.g_ram.u_ram
    if os.environ.get("GV_MACROS") == "1":
        dut._log.info("%dx%d: %s", width, depth, check_tiling(ram, REGISTER_FILE, width, depth))
    else:
        assert hasattr(ram, "g_flop")
