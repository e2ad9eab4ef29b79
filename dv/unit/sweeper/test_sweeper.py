"""gv_sweeper: visit order, the visit schedule, enable, passes at the sweep limit and the late pulse."""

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


# Wait past a visit's due time and pass time at TB_SHIFT 0 beyond which o_sweep_late pulses
WAIT_LIMIT = 1 << 12
PASS_LIMIT = 7 << 12


def pack_cfg(**fields):
    value = 0
    for name, bits in CFG_LAYOUT:
        value = (value << bits) | (fields.get(name, 0) & ((1 << bits) - 1))
    return value


async def run(dut, cycles, ready_chance, rng, ready_fn=None):
    """Drive i_visit_ready and return (cycle, qpn) of accepted visits and late pulses.

    ready_fn(cycle, offered_qpn) overrides the random ready when given.
    """
    visits, late, _ = await run_offers(dut, cycles, ready_chance, rng, ready_fn)
    return visits, late


async def run_offers(dut, cycles, ready_chance, rng, ready_fn=None):
    """As run, and also the cycle in which each accepted visit was first offered."""
    visits = []
    late = []
    offers = []
    offered = None
    for cycle in range(cycles):
        await FallingEdge(dut.i_clk)
        if int(dut.o_sweep_late.value):
            late.append(cycle)
        valid = int(dut.o_visit_valid.value)
        qpn = int(dut.o_visit_qpn.value) if valid else None
        if ready_fn is not None:
            ready = ready_fn(cycle, qpn)
        else:
            ready = rng.random() < ready_chance
        dut.i_visit_ready.value = int(ready)
        if valid:
            if offered is not None:
                assert offered[1] == qpn, "visit changed while offered"
            else:
                offered = (cycle, qpn)
            if ready:
                visits.append((cycle, qpn))
                offers.append(offered[0])
                offered = None
        else:
            assert offered is None, "visit withdrawn"
        await RisingEdge(dut.i_clk)
    return visits, late, offers


def check_schedule(visits, offers, interval, first_due):
    """Visit n is offered at max(first_due + n * interval, acceptance of visit n - 1 + 2)."""
    for index, offer in enumerate(offers):
        due = first_due + index * interval
        if index:
            due = max(due, visits[index - 1][0] + 2)
        assert offer == due, f"visit {index} offered at {offer}, expected {due}"


async def start(dut, **fields):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_visit_ready.value = 0
    dut.i_cfg.value = pack_cfg(**fields)
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


@cocotb.test()
async def test_order_and_schedule(dut):
    """QPNs in order with wrap, one visit due every SWEEP_INTERVAL cycles, refused ones made up."""
    rng = random.Random(1)
    interval = 100
    await start(dut, enable=1, tb_shift=4, qp_count=37, sweep_interval=interval)
    visits, late, offers = await run_offers(dut, 9000, 0.3, rng)
    assert len(visits) > 60
    for index, (_, qpn) in enumerate(visits):
        assert qpn == index % 37
    # The first visit is due one interval after the sweep starts, give or take the
    # registered enable
    assert interval <= offers[0] <= interval + 3, offers[0]
    check_schedule(visits, offers, interval, offers[0])
    # Three visits in ten are taken, so the sweep falls behind by less than a few visits
    assert visits[-1][0] - visits[0][0] < (len(visits) + 4) * interval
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
    """A schedule slower than the sweep rule allows pulses o_sweep_late once per pass."""
    rng = random.Random(3)
    interval = 300
    await start(dut, enable=1, tb_shift=0, qp_count=100, sweep_interval=interval)
    visits, late, offers = await run_offers(dut, 62000, 1.0, rng)
    ends = [cycle for cycle, qpn in visits if qpn == 99]
    assert len(ends) == 2, ends
    # 30,000 cycles a pass, more than the 7 * 2^12 a context may go unvisited. The first pass
    # counts from the start of the sweep, the second from the end of the first.
    assert len(late) == 2, late
    assert late[0] == offers[0] - interval + PASS_LIMIT + 2, (late, offers[0])
    assert late[1] == ends[0] + PASS_LIMIT + 2, (late, ends)
    dut.i_cfg.value = pack_cfg(enable=1, tb_shift=0, qp_count=80, sweep_interval=300)
    visits, late = await run(dut, 50000, 1.0, rng)
    assert not late[1:], late


async def limit_passes(dut, tb_shift, qp_count, interval, passes, ready_fn):
    """Passes with QP_COUNT * SWEEP_INTERVAL at the sweep rule's limit."""
    limit = 3 << (13 + tb_shift)
    assert qp_count * interval == limit
    await start(dut, enable=1, tb_shift=tb_shift, qp_count=qp_count, sweep_interval=interval)
    cycles = (passes * qp_count + 2) * interval
    visits, late, offers = await run_offers(dut, cycles, 1.0, None, ready_fn)
    ends = [cycle for cycle, qpn in visits if qpn == qp_count - 1]
    assert len(ends) >= passes, ends
    return limit, visits, late, offers, ends


@cocotb.test()
async def test_limit_prompt(dut):
    """At the limit with every visit taken at once, each pass takes exactly the limit."""
    limit, visits, late, offers, ends = await limit_passes(
        dut, 0, 256, 96, 4, lambda cycle, qpn: True)
    check_schedule(visits, offers, 96, offers[0])
    lengths = [b - a for a, b in zip(ends, ends[1:])]
    assert lengths and all(length == limit for length in lengths), lengths
    # The first pass counts from the start of the sweep
    assert ends[0] - (offers[0] - 96) == limit
    assert not late, late


@cocotb.test()
async def test_limit_refused(dut):
    """At the limit with visits refused at random away from the last QPNs, no pass overruns."""
    rng = random.Random(5)
    qp_count = 256

    def ready(cycle, qpn):
        if qpn is not None and qpn >= qp_count - 4:
            return True
        return rng.random() < 0.4

    limit, visits, late, offers, ends = await limit_passes(dut, 0, qp_count, 96, 4, ready)
    check_schedule(visits, offers, 96, offers[0])
    refused = sum(1 for offer, (cycle, _) in zip(offers, visits) if cycle > offer)
    assert refused > 100, refused
    lengths = [b - a for a, b in zip(ends, ends[1:])]
    assert lengths and all(length == limit for length in lengths), lengths
    assert not late, late


@cocotb.test()
async def test_limit_held(dut):
    """A last QPN held for 300 cycles makes that pass longer and the next one shorter."""
    qp_count = 256
    interval = 96
    held = {"from": None}

    def ready(cycle, qpn):
        # Hold the last QPN of the second pass
        if qpn == qp_count - 1 and cycle > 2 * qp_count * interval - 4 * interval:
            if held["from"] is None:
                held["from"] = cycle
            return cycle >= held["from"] + 300
        return True

    limit, visits, late, offers, ends = await limit_passes(dut, 0, qp_count, interval, 3, ready)
    check_schedule(visits, offers, interval, offers[0])
    lengths = [b - a for a, b in zip(ends, ends[1:])]
    assert lengths[0] == limit + 300, lengths
    assert lengths[1] == limit - 300, lengths
    # Well inside the wait a visit is allowed
    assert not late, late


async def hold_visit(dut, pass_index, qpn, hold):
    """At the sweep limit, take visit qpn of pass pass_index a number of cycles after its first
    offer, given by hold(start, offer) with start the cycle one interval before the first offer.

    Returns the start cycle, the cycle of that offer and the late pulses.
    """
    qp_count = 256
    interval = 96
    target = pass_index * qp_count + qpn
    state = {"taken": 0, "start": None, "from": None, "hold": None}

    def ready(cycle, offered):
        if offered is None:
            return False
        if state["start"] is None:
            state["start"] = cycle - interval
        if state["taken"] == target:
            if state["from"] is None:
                state["from"] = cycle
                state["hold"] = hold(state["start"], cycle)
            if cycle < state["from"] + state["hold"]:
                return False
        state["taken"] += 1
        return True

    await start(dut, enable=1, tb_shift=0, qp_count=qp_count, sweep_interval=interval)
    cycles = (target + 2) * interval + PASS_LIMIT
    visits, late, offers = await run_offers(dut, cycles, 1.0, None, ready)
    assert visits[target][1] == qpn
    assert offers[target] == state["from"]
    assert visits[target][0] == state["from"] + state["hold"]
    # The visits held up behind it are made up every second cycle
    check_schedule(visits, offers, interval, offers[0])
    if state["hold"] > interval:
        assert offers[target + 1] == visits[target][0] + 2
    return state["start"], state["from"], late


@cocotb.test()
async def test_wait_at_limit(dut):
    """A visit of the second pass taken 2^12 cycles after its due time raises nothing."""
    _, _, late = await hold_visit(dut, 1, 100, lambda start, offer: WAIT_LIMIT)
    assert not late, late


@cocotb.test()
async def test_wait_past_limit(dut):
    """One cycle more pulses o_sweep_late once, in the cycle after the limit ran out."""
    _, offer, late = await hold_visit(dut, 1, 100, lambda start, offer: WAIT_LIMIT + 1)
    assert late == [offer + WAIT_LIMIT + 2], (late, offer)


@cocotb.test()
async def test_first_pass_wait(dut):
    """A visit of the first pass may wait longer, because its pass is timed as a whole."""
    _, _, late = await hold_visit(dut, 0, 100, lambda start, offer: 3 * WAIT_LIMIT)
    assert not late, late


@cocotb.test()
async def test_first_pass_at_limit(dut):
    """A first pass that ends 7 * 2^12 cycles after the sweep started raises nothing."""
    _, _, late = await hold_visit(dut, 0, 255, lambda start, offer: start + PASS_LIMIT - offer)
    assert not late, late


@cocotb.test()
async def test_first_pass_past_limit(dut):
    """One cycle more pulses o_sweep_late once."""
    start, _, late = await hold_visit(dut, 0, 255, lambda start, offer: start + PASS_LIMIT + 1 - offer)
    assert late == [start + PASS_LIMIT + 2], (late, start)


@cocotb.test()
async def test_interval_lowered(dut):
    """A SWEEP_INTERVAL lowered below the interval counter makes the next visit due at once."""
    rng = random.Random(7)
    await start(dut, enable=1, tb_shift=0, qp_count=64, sweep_interval=1000)
    visits, _ = await run(dut, 700, 1.0, rng)
    assert not visits
    dut.i_cfg.value = pack_cfg(enable=1, tb_shift=0, qp_count=64, sweep_interval=96)
    visits, late, offers = await run_offers(dut, 3000, 1.0, rng)
    # The new interval reaches the counter through the configuration register
    assert offers and offers[0] <= 3, offers[:2]
    check_schedule(visits, offers, 96, offers[0])
    assert [qpn for _, qpn in visits] == list(range(len(visits)))
    assert not late, late
