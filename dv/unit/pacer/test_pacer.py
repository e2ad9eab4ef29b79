"""gv_pacer against exact fractions: interval tolerance, base rule, allowance, latency."""

import random
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

LATENCY = 7
RATE_ONE = 1 << 20
INTERVAL_MAX = (1 << 31) - 1
TOLERANCE = Fraction(1, 1 << 10)
MASK32 = (1 << 32) - 1


def cfg_value(dut, **fields):
    """Pack the cfg_t fields the pacer reads, the rest zero."""
    handle = dut.i_cfg
    width = len(handle)
    layout = [
        ("enable", 1), ("tb_shift", 4), ("timer", 16), ("timer_recip", 32), ("alpha_gain", 4),
        ("stage_f", 10), ("rate_ai", 20), ("rate_hai", 20), ("rate_min", 20), ("rate_max", 20),
        ("qp_count", 19), ("ctx_base", 40), ("np_interval", 16), ("holdoff", 16),
        ("rate_init", 20), ("alpha_init", 10), ("byte_thresh", 24), ("tpb", 32), ("slack", 16),
        ("grant_bytes", 16), ("allow_min", 16), ("cnp_tc", 3), ("sweep_interval", 24),
        ("quantum", 128), ("node_quota", 104),
    ]
    assert sum(w for _, w in layout) == width
    value = 0
    for name, bits in layout:
        value = (value << bits) | (fields.get(name, 0) & ((1 << bits) - 1))
    return value


def stamp_before(a, b):
    diff = (b - a) & MASK32
    return diff != 0 and not diff >> 31


def expected(op, tpb, slack, grant_bytes, allow_min):
    rate = op["rc"] or 1
    floor_stamp = (op["now"] - (slack << 16)) & MASK32
    base = floor_stamp if stamp_before(op["t_next"], floor_stamp) else op["t_next"]
    exact = Fraction(op["bytes"] * tpb * (1 << 12), rate)
    allowance = max(allow_min, (rate * grant_bytes) >> 20)
    return base, exact, allowance


def interval_ok(got, exact):
    top = min(exact, Fraction(INTERVAL_MAX))
    high = int(top)
    low = int(top * (1 - TOLERANCE)) - 1
    return low <= got <= high


async def start(dut, tpb, slack, grant_bytes, allow_min):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_valid.value = 0
    dut.i_cfg.value = cfg_value(dut, tpb=tpb, slack=slack, grant_bytes=grant_bytes,
                                allow_min=allow_min)
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await RisingEdge(dut.i_clk)


async def run_ops(dut, ops, tpb, slack, grant_bytes, allow_min, gap_chance=0.0):
    """Issue ops, one per cycle with random gaps, and check each result."""
    sent = {}
    results = []
    cycle = 0
    index = 0
    pending = list(ops)
    while pending or sent:
        await FallingEdge(dut.i_clk)
        # results due this cycle
        if int(dut.o_valid.value):
            tag = int(dut.o_tag.value)
            issue_cycle, op = sent.pop(tag)
            assert cycle - issue_cycle == LATENCY, f"latency {cycle - issue_cycle}"
            results.append((op, int(dut.o_t_next.value), int(dut.o_allowance.value)))
        else:
            assert all(c + LATENCY > cycle for c, _ in sent.values()), "missing result"
        if pending and random.random() >= gap_chance:
            op = pending.pop(0)
            tag = index & 0xFFFF
            index += 1
            dut.i_valid.value = 1
            dut.i_rc.value = op["rc"]
            dut.i_t_next.value = op["t_next"]
            dut.i_bytes.value = op["bytes"]
            dut.i_now.value = op["now"]
            dut.i_tag.value = tag
            sent[tag] = (cycle, op)
        else:
            dut.i_valid.value = 0
            dut.i_rc.value = random.getrandbits(20)
            dut.i_bytes.value = random.getrandbits(24)
        await RisingEdge(dut.i_clk)
        cycle += 1
    dut.i_valid.value = 0

    worst = Fraction(0)
    for op, t_next, allowance in results:
        base, exact, allowance_exp = expected(op, tpb, slack, grant_bytes, allow_min)
        got = (t_next - base) & MASK32
        assert interval_ok(got, exact), (
            f"rc {op['rc']} bytes {op['bytes']} tpb {tpb:#x}: interval {got} exact {float(exact)}")
        assert allowance == allowance_exp, f"allowance {allowance} expected {allowance_exp}"
        if 0 < exact < INTERVAL_MAX:
            worst = max(worst, (exact - got - 1) / exact)
    return results, worst


def random_op(rc, nbytes):
    return {"rc": rc, "bytes": nbytes, "t_next": random.getrandbits(32),
            "now": random.getrandbits(32)}


@cocotb.test()
async def test_rate_sweep(dut):
    """Rates 1% to 100% of line in 1% steps, over frame and grant sizes."""
    tpb = 0x0003_0000
    await start(dut, tpb, 0, 4096, 64)
    ops = []
    for percent in range(1, 101):
        rc = min(RATE_ONE - 1, (RATE_ONE * percent + 50) // 100)
        for nbytes in (1, 64, 1024, 1500, 4096, 9000, 65535, 300000, (1 << 24) - 1):
            ops.append(random_op(rc, nbytes))
    results, worst = await run_ops(dut, ops, tpb, 0, 4096, 64)
    assert len(results) == len(ops)
    dut._log.info("%d ops, worst shortfall %.3g of 2^-10", len(results),
                  float(worst * (1 << 10)))


@cocotb.test()
async def test_random_operands(dut):
    """Random rate, bytes, TPB, SLACK and GRANT_BYTES, with gaps between ops."""
    for round_index in range(6):
        tpb = random.choice([random.getrandbits(32), random.getrandbits(random.randint(1, 32)),
                             0x0000_C000, 0x00FF_FFFF])
        slack = random.choice([0, random.getrandbits(12)])
        grant_bytes = random.getrandbits(16)
        allow_min = random.randint(1, 0xFFFF)
        if round_index == 0:
            await start(dut, tpb, slack, grant_bytes, allow_min)
        else:
            dut.i_cfg.value = cfg_value(dut, tpb=tpb, slack=slack, grant_bytes=grant_bytes,
                                        allow_min=allow_min)
            for _ in range(3):
                await RisingEdge(dut.i_clk)
        ops = []
        for _ in range(1500):
            rc = random.choice([random.getrandbits(20), random.randint(1, 1 << random.randint(0, 20)),
                                0, 1, RATE_ONE - 1])
            nbytes = random.choice([random.getrandbits(24), random.randint(0, 9000), 0])
            op = random_op(rc, nbytes)
            if random.random() < 0.3:
                # base near the slack floor
                op["t_next"] = (op["now"] - (slack << 16) + random.randint(-3, 3)) & MASK32
            ops.append(op)
        await run_ops(dut, ops, tpb, slack, grant_bytes, allow_min, gap_chance=0.2)


@cocotb.test()
async def test_remainder_carry(dut):
    """Back-to-back paced completions of one QP: the summed intervals track the exact sum."""
    tpb = 0x0001_0000
    await start(dut, tpb, 0, 4096, 64)
    for percent in (1, 7, 33, 50, 99, 100):
        rc = min(RATE_ONE - 1, (RATE_ONE * percent + 50) // 100)
        t_next = random.getrandbits(32)
        achieved = 0
        exact_total = Fraction(0)
        for _ in range(200):
            op = {"rc": rc, "bytes": 1024, "t_next": t_next, "now": t_next}
            results, _ = await run_ops(dut, [op], tpb, 0, 4096, 64)
            assert len(results) == 1
            new_t_next = results[0][1]
            achieved += (new_t_next - t_next) & MASK32
            exact_total += expected(op, tpb, 0, 4096, 64)[1]
            t_next = new_t_next
        assert exact_total * (1 - TOLERANCE) <= achieved <= exact_total, (
            percent, float(achieved / exact_total))


@cocotb.test()
async def test_every_rate_mantissa(dut):
    """Every 14-bit mantissa of rc, the part the reciprocal reads, with exact bytes and TPB.

    The low bits of rc at zero give the largest shortfall and at all ones the nearest approach
    from below."""
    tpb = 0x0001_0000
    await start(dut, tpb, 0, 4096, 64)
    ops = []
    for mantissa in range(1 << 13):
        for low in (0, 0x3F):
            ops.append(random_op((1 << 19) | (mantissa << 6) | low, 1024))
    results, worst = await run_ops(dut, ops, tpb, 0, 4096, 64)
    assert len(results) == len(ops)
    dut._log.info("%d rates, worst shortfall %.3g of 2^-10", len(results),
                  float(worst * (1 << 10)))
