"""gv_ram_1r1w against a dictionary, with same-cycle read and write collisions."""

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
    collisions = 0
    checked = 0
    dut.i_we.value = 0
    dut.i_re.value = 0
    await FallingEdge(dut.i_clk)

    # fill first so most reads have a defined answer
    for address in range(depth):
        data = random.getrandbits(width)
        dut.i_we.value = 1
        dut.i_waddr.value = address
        dut.i_wdata.value = data
        memory[address] = data
        await FallingEdge(dut.i_clk)
    dut.i_we.value = 0

    for _ in range(20 * depth):
        write = random.random() < 0.6
        read = random.random() < 0.6
        waddr = random.randrange(depth)
        # a hot address makes collisions common
        raddr = waddr if random.random() < 0.2 else random.randrange(depth)
        data = random.getrandbits(width)
        dut.i_we.value = int(write)
        dut.i_waddr.value = waddr
        dut.i_wdata.value = data
        dut.i_re.value = int(read)
        dut.i_raddr.value = raddr
        if read:
            expected = memory[raddr]
            collisions += int(write and waddr == raddr)
        if write:
            memory[waddr] = data
        await FallingEdge(dut.i_clk)

        # the last read's word stays on o_rdata
        if expected is not None:
            assert int(dut.o_rdata.value) == expected
            checked += 1
    assert collisions > depth // 2
    assert checked > 10 * depth
