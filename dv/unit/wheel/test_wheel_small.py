"""Small wheel (32 slots a level, 256 nodes): horizon, parking and cascade load."""

import random

import cocotb

from tx_bench import TC_COUNT, Bench, Qp
from test_wheel import drain


@cocotb.test()
async def test_beyond_horizon(dut):
    """Due times up to 30 horizons ahead park in the last level-1 slot and leave on time."""
    bench = Bench(dut, nodes=256, tb_shift=10, seed=21)
    await bench.start()
    rng = random.Random(22)
    for qpn in range(40):
        interval = rng.choice([rng.randint(1100, 4000), rng.randint(4000, 30000), rng.randint(1, 900)])
        qp = bench.add_qp(Qp(qpn, qpn % TC_COUNT, interval, work=3))
        bench.doorbell(qp, due_cycle=rng.randint(0, 20000))
    await drain(bench, 150000)
    late = sorted(bench.late)
    dut._log.info("release to grant: median %d, max %d cycles", late[len(late) // 2], late[-1])
    assert late[-1] <= 40


@cocotb.test()
async def test_stamp_wrap(dut):
    """TB_SHIFT 0: the stamp wraps every 65,536 cycles and due times cross the wrap."""
    bench = Bench(dut, nodes=256, tb_shift=0, seed=23)
    await bench.start()
    rng = random.Random(24)
    for qpn in range(30):
        qp = bench.add_qp(Qp(qpn, qpn % 4, rng.randint(2000, 20000), work=6))
        bench.doorbell(qp, due_cycle=rng.randint(0, 30000))
    await drain(bench, 200000)
    assert bench.cycle > 70000


@cocotb.test()
async def test_cascade_load(dut):
    """All 256 nodes cycle through level 1 at one grant per cycle."""
    bench = Bench(dut, nodes=256, tb_shift=4, seed=25, cpl_latency=2)
    await bench.start()
    rng = random.Random(26)
    for qpn in range(256):
        bench.doorbell(bench.add_qp(Qp(qpn, qpn % TC_COUNT, rng.randint(150, 220))))
    await bench.wait(3000)
    start = bench.cycle
    first = len(bench.grant_cycles)
    await bench.wait(5000)
    rate = (len(bench.grant_cycles) - first) / (bench.cycle - start)
    bench.check()
    dut._log.info("grant rate %.4f per cycle", rate)
    assert rate >= 0.99
