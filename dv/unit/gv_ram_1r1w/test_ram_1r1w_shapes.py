"""Every gv_ram_1r1w register-file shape at once, each against its own dictionary."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from unit.ram_shapes import REGISTER_FILE, check_tiling

# Width and depth of each case, as in tb_ram_1r1w_shapes
CASES = [(60, 32), (30, 40), (100, 40), (38, 700), (130, 100), (24, 20), (300, 16)]
WIDTH_MAX = 300
ADDR_MAX_W = 10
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
        tiles = check_tiling(dut.g_case[index].u_ram, REGISTER_FILE, width, depth)
        dut._log.info("%dx%d: %s", width, depth, tiles)
        chosen.add(tiles.split()[-1])
    assert chosen >= set(REGISTER_FILE), f"shapes never chosen: {set(REGISTER_FILE) - chosen}"

    memories = [{} for _ in CASES]
    expected = [None] * len(CASES)
    checked = [0] * len(CASES)
    collisions = [0] * len(CASES)
    dut.i_we.value = 0
    dut.i_re.value = 0
    dut.i_waddr.value = 0
    dut.i_raddr.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))
    await FallingEdge(dut.i_clk)

    for _ in range(CYCLES):
        writes, write_addresses, data, reads, read_addresses = [], [], [], [], []
        for index, (width, depth) in enumerate(CASES):
            memory = memories[index]
            write = random.random() < 0.6
            read = random.random() < 0.6
            write_address = random.randrange(depth)
            # a hot address makes same-cycle collisions common
            if random.random() < 0.2:
                read_address = write_address
            elif memory and random.random() < 0.5:
                read_address = random.choice(list(memory))
            else:
                read_address = random.randrange(depth)
            word = random.getrandbits(width)
            if read:
                # the word before a write in the same cycle, none if never written
                expected[index] = memory.get(read_address)
                collisions[index] += int(write and write_address == read_address
                                         and expected[index] is not None)
            if write:
                memory[write_address] = word
            writes.append(int(write))
            write_addresses.append(write_address)
            data.append(word)
            reads.append(int(read))
            read_addresses.append(read_address)
        dut.i_we.value = pack(writes, 1)
        dut.i_waddr.value = pack(write_addresses, ADDR_MAX_W)
        dut.i_wdata.value = pack(data, WIDTH_MAX)
        dut.i_re.value = pack(reads, 1)
        dut.i_raddr.value = pack(read_addresses, ADDR_MAX_W)
        await FallingEdge(dut.i_clk)

        # each output holds the word of its last read
        rdata = int(dut.o_rdata.value)
        for index, (width, _) in enumerate(CASES):
            if expected[index] is not None:
                word = (rdata >> (index * WIDTH_MAX)) & ((1 << width) - 1)
                assert word == expected[index], f"case {index}: {word:#x} != {expected[index]:#x}"
                checked[index] += 1

    for index in range(len(CASES)):
        assert checked[index] > CYCLES // 4, f"case {index} checked only {checked[index]} reads"
        assert collisions[index] > 100, f"case {index} had only {collisions[index]} collisions"
