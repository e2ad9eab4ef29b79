"""gv_ram_1rw against a dictionary; every access returns the word held before it."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge


@cocotb.test()
async def test_random_access(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))
    width = len(dut.i_wdata)
    depth = int(dut.DEPTH.value)
    memory = {}
    expected = None
    checked = 0
    dut.i_en.value = 0
    dut.i_we.value = 0
    await FallingEdge(dut.i_clk)

    for address in range(depth):
        data = random.getrandbits(width)
        dut.i_en.value = 1
        dut.i_we.value = 1
        dut.i_addr.value = address
        dut.i_wdata.value = data
        memory[address] = data
        await FallingEdge(dut.i_clk)

    for _ in range(20 * depth):
        enable = random.random() < 0.7
        write = random.random() < 0.5
        address = random.randrange(depth)
        data = random.getrandbits(width)
        dut.i_en.value = int(enable)
        dut.i_we.value = int(write)
        dut.i_addr.value = address
        dut.i_wdata.value = data
        if enable:
            expected = memory[address]
            if write:
                memory[address] = data
        await FallingEdge(dut.i_clk)
        if expected is not None:
            assert int(dut.o_rdata.value) == expected
            checked += 1
    assert checked > 10 * depth
