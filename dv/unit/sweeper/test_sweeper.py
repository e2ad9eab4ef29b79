"""gv_sweeper: visit order, spacing from acceptance, enable, and the late pulse."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CFG_LAYOUT = [
    ("enable", 1), ("tb_shift", 4), ("timer", 16), ("timer_recip", 32), ("alpha_gain", 4),
    ("stage_f", 10), ("rate_ai", 20), ("rate_hai", 20), ("rate_min", 20), ("rate_max", 20),
    ("qp_count", 19), ("ctx_base", 40), ("np_interval", 16), ("holdoff", 16),
    ("rate_init", 20), ("alpha_init", 10), ("byte_thresh", 24), ("tpb", 32), ("slack", 16),
    ("grant_bytes", 16), ("allow_min", 16), ("cnp_tc", 3), ("sweep_interval", 24),
    ("quantum", 128), ("node_quota", 104),
]


def pack_cfg(**fields):
    value = 0
    for name, bits in CFG_LAYOUT:
        value = (value << bits) | (fields.get(name, 0) & ((1 << bits) - 1))
    return value


async def run(dut, cycles, ready_chance, rng):
    """Drive i_visit_ready and return (cycle, qpn) of accepted visits and late pulses."""
    visits = []
    late = []
    offered = None
    for cycle in range(cycles):
        await FallingEdge(dut.i_clk)
        if int(dut.o_sweep_late.value):
            late.append(cycle)
        if int(dut.o_visit_valid.value):
            qpn = int(dut.o_visit_qpn.value)
            if offered is not None:
                assert offered == qpn, "visit changed while offered"
            offered = qpn
            ready = rng.random() < ready_chance
            dut.i_visit_ready.value = int(ready)
            if ready:
                visits.append((cycle, qpn))
                offered = None
        else:
            assert offered is None, "visit withdrawn"
            dut.i_visit_ready.value = int(rng.random() < ready_chance)
        await RisingEdge(dut.i_clk)
    return visits, late


async def start(dut, **fields):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_visit_ready.value = 0
    dut.i_cfg.value = pack_cfg(**fields)
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


@cocotb.test()
async def test_order_and_spacing(dut):
    """QPNs in order with wrap, the next visit SWEEP_INTERVAL cycles after acceptance."""
    rng = random.Random(1)
    await start(dut, enable=1, tb_shift=4, qp_count=37, sweep_interval=100)
    visits, late = await run(dut, 9000, 0.3, rng)
    assert len(visits) > 60
    for index, (cycle, qpn) in enumerate(visits):
        assert qpn == index % 37
        if index:
            assert cycle - visits[index - 1][0] >= 100
    assert not late


@cocotb.test()
async def test_enable(dut):
    """No visit while disabled, and a restart at QPN 0."""
    rng = random.Random(2)
    await start(dut, enable=1, tb_shift=4, qp_count=10, sweep_interval=96)
    visits, _ = await run(dut, 500, 1.0, rng)
    assert visits and visits[-1][1] != 9
    dut.i_cfg.value = pack_cfg(enable=0, tb_shift=4, qp_count=10, sweep_interval=96)
    quiet, _ = await run(dut, 400, 1.0, rng)
    assert not quiet
    dut.i_cfg.value = pack_cfg(enable=1, tb_shift=4, qp_count=10, sweep_interval=96)
    again, _ = await run(dut, 300, 1.0, rng)
    assert again[0][1] == 0


@cocotb.test()
async def test_late(dut):
    """A pass over 3 * 2^13 cycles at TB_SHIFT 0 pulses o_sweep_late once per pass."""
    rng = random.Random(3)
    await start(dut, enable=1, tb_shift=0, qp_count=100, sweep_interval=300)
    visits, late = await run(dut, 62000, 1.0, rng)
    passes = sum(1 for _, qpn in visits if qpn == 99)
    assert passes == 2
    limit = 3 << 13
    assert len(late) == 2, late
    # Each pulse comes when the pass has run for the limit
    assert abs(late[0] - limit) < 5
    dut.i_cfg.value = pack_cfg(enable=1, tb_shift=0, qp_count=80, sweep_interval=300)
    visits, late = await run(dut, 50000, 1.0, rng)
    assert not late[1:], late
