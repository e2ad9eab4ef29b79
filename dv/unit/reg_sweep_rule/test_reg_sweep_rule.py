"""gv_reg_sweep_rule: QP_COUNT * SWEEP_INTERVAL <= 3 * 2^(13 + TB_SHIFT), answered three cycles after the start."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

ANSWER_CYCLES = 3
QP_MAX = 1 << 18
INTERVAL_MAX = (1 << 24) - 1
SHIFT_MAX = 10


def rule(qp_count, interval, shift):
    return qp_count * interval <= 3 << (13 + shift)


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_start.value = 0
    for _ in range(2):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


async def check(dut, rng, qp_count, interval, shift):
    """Start one check with operands held until its answer, read the answer at its cycle only,
    and change the operands once it is given."""
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 1
    dut.i_qp_count.value = qp_count
    dut.i_interval.value = interval
    dut.i_tb_shift.value = shift
    for cycle in range(1, ANSWER_CYCLES + 2):
        await FallingEdge(dut.i_clk)
        dut.i_start.value = 0
        if cycle > ANSWER_CYCLES:
            dut.i_qp_count.value = rng.randrange(QP_MAX + 1)
            dut.i_interval.value = rng.randrange(INTERVAL_MAX + 1)
            dut.i_tb_shift.value = rng.randrange(SHIFT_MAX + 1)
        done = int(dut.o_done.value)
        if cycle == ANSWER_CYCLES:
            assert done, f"no answer {ANSWER_CYCLES} cycles after the start"
            expected = rule(qp_count, interval, shift)
            got = bool(int(dut.o_pass.value))
            assert got == expected, f"{qp_count} * {interval} at shift {shift}: pass {got}, expected {expected}"
        else:
            assert not done, f"answer {cycle} cycles after the start"


def edge_cases(rng):
    """Products at the limit, one above and one below it, and operands at their ends."""
    cases = []
    for shift in range(SHIFT_MAX + 1):
        limit = 3 << (13 + shift)
        for _ in range(12):
            interval = rng.randrange(96, 1 << 14)
            qp_count = limit // interval
            cases += [(qp_count, interval, shift), (qp_count + 1, interval, shift)]
            if qp_count > 1:
                cases.append((qp_count - 1, interval, shift))
        for qp_count in (1, 3, 1 << 14, QP_MAX):
            for interval in (96, limit // qp_count, limit // qp_count + 1, INTERVAL_MAX):
                cases.append((qp_count, interval, shift))
        # Exact products of powers of two and three
        for power in range(13 + shift + 2):
            cases.append((1 << min(power, 18), max(96, (3 << (13 + shift)) >> min(power, 18)), shift))
    return cases


@cocotb.test()
async def test_edges(dut):
    rng = random.Random(1)
    await start(dut)
    cases = edge_cases(rng)
    outcomes = set()
    for qp_count, interval, shift in cases:
        if 1 <= qp_count <= QP_MAX and interval <= INTERVAL_MAX:
            await check(dut, rng, qp_count, interval, shift)
            outcomes.add(rule(qp_count, interval, shift))
    assert outcomes == {True, False}


@cocotb.test()
async def test_random(dut):
    rng = random.Random(2)
    await start(dut)
    passed = 0
    for _ in range(600):
        shift = rng.randrange(SHIFT_MAX + 1)
        qp_count = rng.randrange(1, QP_MAX + 1) >> rng.randrange(19)
        interval = rng.randrange(96, INTERVAL_MAX + 1) >> rng.randrange(18)
        await check(dut, rng, max(qp_count, 1), max(interval, 96), shift)
        passed += rule(max(qp_count, 1), max(interval, 96), shift)
    assert 100 < passed < 500


@cocotb.test()
async def test_back_to_back(dut):
    """Checks one after another near the limit, each started two cycles after the last answer."""
    rng = random.Random(3)
    await start(dut)
    for _ in range(50):
        shift = rng.randrange(SHIFT_MAX + 1)
        limit = 3 << (13 + shift)
        interval = rng.randrange(96, 4096)
        qp_count = limit // interval + rng.choice((0, 1))
        await check(dut, rng, min(qp_count, QP_MAX), interval, shift)
