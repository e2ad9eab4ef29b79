"""Every gv_ram_1rw macro shape at once, each against its own dictionary."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from unit.ram_shapes import ONE_PORT, check_tiling

# Width and depth of each case, as in tb_ram_1rw_shapes
CASES = [(60, 32), (34, 40), (21, 100), (64, 48), (70, 40), (28, 200), (128, 100), (30, 400),
         (34, 700), (64, 512), (128, 256), (256, 256), (10, 400), (39, 2048), (16, 20), (300, 16)]
WIDTH_MAX = 300
ADDR_MAX_W = 11
CYCLES = 6000


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * width)
    return word


@cocotb.test()
async def test_shapes(dut):
    assert int(dut.CASES.value) == len(CASES)

    # every platform shape is chosen by some case
    chosen = set()
    for index, (width, depth) in enumerate(CASES):
        tiles = check_tiling(dut.g_case[index].u_ram, ONE_PORT, width, depth)
        dut._log.info("%dx%d: %s", width, depth, tiles)
        chosen.add(tiles.split()[-1])
    assert chosen >= set(ONE_PORT), f"shapes never chosen: {set(ONE_PORT) - chosen}"

    memories = [{} for _ in CASES]
    expected = [None] * len(CASES)
    checked = [0] * len(CASES)
    dut.i_en.value = 0
    dut.i_we.value = 0
    dut.i_addr.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))
    await FallingEdge(dut.i_clk)

    for _ in range(CYCLES):
        enables, writes, addresses, data = [], [], [], []
        for index, (width, depth) in enumerate(CASES):
            memory = memories[index]
            enable = random.random() < 0.8
            write = random.random() < 0.5
            # reread written words often, so deep cases are checked too
            if memory and random.random() < 0.5:
                address = random.choice(list(memory))
            else:
                address = random.randrange(depth)
            word = random.getrandbits(width)
            if enable:
                # a read of a word never written has no defined answer
                expected[index] = memory.get(address)
                if write:
                    memory[address] = word
            enables.append(int(enable))
            writes.append(int(write))
            addresses.append(address)
            data.append(word)
        dut.i_en.value = pack(enables, 1)
        dut.i_we.value = pack(writes, 1)
        dut.i_addr.value = pack(addresses, ADDR_MAX_W)
        dut.i_wdata.value = pack(data, WIDTH_MAX)
        await FallingEdge(dut.i_clk)

        # each output holds the word read by its last access
        rdata = int(dut.o_rdata.value)
        for index, (width, _) in enumerate(CASES):
            if expected[index] is not None:
                word = (rdata >> (index * WIDTH_MAX)) & ((1 << width) - 1)
                assert word == expected[index], f"case {index}: {word:#x} != {expected[index]:#x}"
                checked[index] += 1

    for index, count in enumerate(checked):
        assert count > CYCLES // 4, f"case {index} checked only {count} reads"
