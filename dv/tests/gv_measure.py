"""Measurement procedures shared by the short regression runs and the long ones."""

import random

from gv_regmap import BUILDS


def tpb_for(build, tb_shift, clock_mhz=600):
    """TPB (Q8.24 ticks per byte) for the build's line rate at a time base."""
    bytes_per_cycle = BUILDS[build]["gbps"] * 1e9 / 8 / (clock_mhz * 1e6)
    return round((1 << 24) / (bytes_per_cycle * (1 << tb_shift)))


def line_bytes_per_cycle(build, clock_mhz=600):
    return BUILDS[build]["gbps"] * 1e9 / 8 / (clock_mhz * 1e6)


async def create_many(test, qpns, tc_of=lambda qpn: 0, read_back=False):
    """Create QPs with two register writes each (QPN and opcode) plus the stamp read."""
    env = test.env
    for qpn in qpns:
        await env.command(1, qpn, tc=tc_of(qpn))
        if read_back:
            await env.read_qp(qpn)


async def rx_throughput(test, qp_count, cycles, seed):
    """Random receive events every cycle over resident QPs; returns the stall count."""
    env = test.env
    # The sweep rule needs a longer tick above 1,024 QPs
    tb_shift = 2 if qp_count <= 1024 else 4
    await test.standard_setup(qp_count=max(qp_count, 16), tb_shift=tb_shift, timer=16)
    await env.configure(HOLDOFF=8, NP_INTERVAL=4 * qp_count + 64)
    await create_many(test, range(qp_count))
    rng = random.Random(seed)
    # Warm every line, then measure
    for qpn in range(qp_count):
        env.send_rx(qpn, ecn=1)
    await env.drain()
    before = env.bench.rx.stalls
    for _ in range(cycles):
        qpn = rng.randrange(qp_count)
        roll = rng.random()
        if roll < 0.6:
            env.send_rx(qpn, ecn=3)
        elif roll < 0.8:
            env.send_rx(qpn, cnp=1)
        else:
            env.send_rx(qpn, ecn=rng.randrange(3))
    await env.drain(limit=cycles * 4)
    await env.check_counters()
    return env.bench.rx.stalls - before


async def pacing_accuracy(test, rate, packet, packets, tb_shift=2):
    """Backlogged QP at a fixed rc; returns the achieved rate over the expected one."""
    env = test.env
    build = env.model.build
    # RATE_MAX goes up before RATE_INIT, so a run after a slower one keeps the rate rules
    await test.standard_setup(qp_count=16, timer=64, tb_shift=tb_shift, RATE_AI=0, RATE_HAI=0,
                              RATE_MIN=1, RATE_MAX=0xFFFFF, RATE_INIT=rate)
    await env.configure(RATE_MAX=rate, TPB=tpb_for(build, tb_shift), SLACK=64, ALLOW_MIN=packet,
                        BYTE_THRESH=0xFFFFFF)
    await env.create(1)
    env.engine.latency = (6, 6)
    env.engine.configure(1, packet=packet)
    env.engine.add_work(env.bench.cycle, 1, packets=packets)
    limit = int(packets * packet / (line_bytes_per_cycle(build) * rate / (1 << 20)) * 1.2) + 5000
    await env.drain(limit=limit)
    grants = env.engine.qp(1).grants

    # The first completion may raise t_next to now - SLACK, which lets the QP catch up for
    # up to SLACK ticks, so we measure from the first grant after that window.
    settle = grants[0][0] + 2 * (env.model.regs["SLACK"] << tb_shift)
    first = next((index for index, (cycle, _) in enumerate(grants) if cycle >= settle), None)
    if first is None or len(grants) - first < 10:
        raise AssertionError(f"only {len(grants)} grants, too few to measure past the catch-up")
    start = grants[first][0]
    span = grants[-1][0] - start
    sent = sum(nbytes for _, nbytes in grants[first:-1])
    achieved = sent / span / line_bytes_per_cycle(build)
    expected = rate / (1 << 20)
    await env.check_counters()
    return achieved / expected, sent // packet
