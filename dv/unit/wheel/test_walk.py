"""Dead nodes behind the head of a paused class: freed while paused, live order kept."""

import random

import cocotb

from tx_bench import Bench, Qp
from test_wheel import drain

PAUSED = 3
TOMBSTONES = 16


async def tombstone_left(bench, qp):
    bench.dut.i_tomb_query_qpn.value = qp.qpn
    await bench.wait(1)
    return bool(int(bench.dut.o_tomb_hit.value))


async def fill_paused_class(bench, count, spacing=3, start=100, base_qpn=0, tc=PAUSED):
    """Nodes of one QP each, released into the paused class in QPN order."""
    qps = []
    for index in range(count):
        qp = bench.add_qp(Qp(base_qpn + index, tc, 0, allowance=1500, work=1))
        bench.doorbell(qp, due_cycle=start + spacing * index)
        qps.append(qp)
    last_due = start + spacing * count
    assert await bench.wait_until(lambda: bench.cycle > last_due + 60, last_due + 200)
    assert all(qp.tag in bench.outstanding[tc] for qp in qps), "nodes missing from the class"
    return qps


async def destroy_all(bench, victims, gap=2):
    """Destroys wait while the tombstone table is full, as the command does."""
    for qp in victims:
        assert await bench.wait_until(lambda: len(bench.tombstones) < TOMBSTONES, 5000)
        bench.destroy(qp)
        await bench.wait(gap)


async def freed_while_paused(bench, victims, limit):
    """Every victim's node is discarded and its tombstone cleared within limit cycles."""
    start = bench.cycle
    done = await bench.wait_until(lambda: all(not qp.busy for qp in victims), limit)
    bench.check()
    left = [qp.qpn for qp in victims if qp.busy]
    assert done, f"nodes of QPs {left} not freed {bench.cycle - start} cycles after the destroys"
    for qp in victims:
        assert not await tombstone_left(bench, qp), f"tombstone of QP {qp.qpn} left behind"
    assert not any(tc == PAUSED for _, _, tc, _ in bench.grant_log), "paused class granted"
    return bench.cycle - start


def class_order(bench, tc, since=0):
    return [qpn for cycle, qpn, grant_tc, _ in bench.grant_log if grant_tc == tc and cycle >= since]


@cocotb.test()
async def test_walk_dead_mixed(dut):
    """Dead nodes in the head buffer and along the list, the tail among them, mixed with live
    ones: all freed while paused, and the live ones are granted in their order after the
    resume."""
    bench = Bench(dut, tb_shift=3, seed=41)
    await bench.start()
    bench.set_xoff(PAUSED, True)
    qps = await fill_paused_class(bench, 40)
    dead = [1, 2, 3, 5, 6, 7, 12, 13, 25, 38, 39]
    await destroy_all(bench, [qps[index] for index in dead])
    took = await freed_while_paused(bench, [qps[index] for index in dead], 600)
    dut._log.info("%d dead nodes freed within %d cycles of the last destroy", len(dead), took)
    assert bench.discards == len(dead)
    live = [qp.qpn for index, qp in enumerate(qps) if index not in dead]
    resumed = bench.cycle
    bench.set_xoff(PAUSED, False)
    await drain(bench, 5000)
    assert class_order(bench, PAUSED, resumed) == live


@cocotb.test()
async def test_walk_all_dead_but_head(dut):
    """Every node behind a live head is dead, in a class of exactly one buffer and in a long
    list."""
    bench = Bench(dut, tb_shift=3, seed=42)
    await bench.start()
    bench.set_xoff(PAUSED, True)
    qps = await fill_paused_class(bench, 4)
    await destroy_all(bench, qps[1:])
    await freed_while_paused(bench, qps[1:], 200)
    more = await fill_paused_class(bench, 60, start=bench.cycle + 20, base_qpn=100)
    await destroy_all(bench, more)
    await freed_while_paused(bench, more, 1000)
    resumed = bench.cycle
    bench.set_xoff(PAUSED, False)
    await drain(bench, 5000)
    assert class_order(bench, PAUSED, resumed) == [qps[0].qpn]


@cocotb.test()
async def test_walk_destroy_during_walk(dut):
    """Destroys land while the walker is along the list: behind it, at it and ahead of it."""
    bench = Bench(dut, tb_shift=3, seed=43)
    await bench.start()
    bench.set_xoff(PAUSED, True)
    qps = await fill_paused_class(bench, 300, spacing=2)
    # The walker needs two cycles a node, so it is near node 60 after the first wait
    dead = [299]
    await destroy_all(bench, [qps[299]])
    await bench.wait(120)
    for index in (10, 61, 62, 150, 4, 200):
        await destroy_all(bench, [qps[index]], gap=3)
        dead.append(index)
    await bench.wait(200)
    for index in (298, 1, 100):
        await destroy_all(bench, [qps[index]], gap=1)
        dead.append(index)
    took = await freed_while_paused(bench, [qps[index] for index in dead], 2500)
    dut._log.info("freed within %d cycles of the last destroy", took)
    live = [qp.qpn for index, qp in enumerate(qps) if index not in dead]
    resumed = bench.cycle
    bench.set_xoff(PAUSED, False)
    await drain(bench, 10000)
    assert class_order(bench, PAUSED, resumed) == live


@cocotb.test()
async def test_walk_resume_during_walk(dut):
    """A resume in the middle of a walk: the walk stops, nothing dead is granted, the dead nodes
    still leave at the head, and a second pause walks again."""
    bench = Bench(dut, tb_shift=3, seed=44, grant_ready=0.02)
    await bench.start()
    bench.set_xoff(PAUSED, True)
    qps = await fill_paused_class(bench, 200, spacing=2)
    dead = [199, 150, 120]
    await destroy_all(bench, [qps[index] for index in dead])
    await bench.wait(40)
    bench.set_xoff(PAUSED, False)
    resumed = bench.cycle
    # A slow engine keeps most nodes waiting, then the class is paused again
    await bench.wait(300)
    bench.set_xoff(PAUSED, True)
    await bench.wait(5)
    late = [index for index in (180, 181, 160) if qps[index].busy]
    await destroy_all(bench, [qps[index] for index in late])
    dead += late
    await freed_in_time(bench, [qps[index] for index in dead], 1500)
    bench.grant_ready = 1.0
    bench.set_xoff(PAUSED, False)
    await drain(bench, 10000)
    live = [qp.qpn for index, qp in enumerate(qps) if index not in dead]
    assert class_order(bench, PAUSED, resumed) == live


async def freed_in_time(bench, victims, limit):
    start = bench.cycle
    done = await bench.wait_until(lambda: all(not qp.busy for qp in victims), limit)
    bench.check()
    assert done, f"nodes of QPs {[qp.qpn for qp in victims if qp.busy]} not freed"
    for qp in victims:
        assert not await tombstone_left(bench, qp), f"tombstone of QP {qp.qpn} left behind"
    # A grant loaded before the pause may still be taken, the bench checks when it was presented
    return bench.cycle - start


@cocotb.test()
async def test_walk_arrivals(dut):
    """Nodes keep arriving in the paused class during walks, some of them destroyed before they
    arrive, some right after."""
    bench = Bench(dut, tb_shift=3, seed=45)
    await bench.start()
    bench.set_xoff(PAUSED, True)
    rng = random.Random(46)
    qps = []
    start = 100
    for index in range(240):
        qp = bench.add_qp(Qp(index, PAUSED, 0, allowance=1500, work=1))
        bench.doorbell(qp, due_cycle=start + 5 * index)
        qps.append(qp)
    dead = set()
    while bench.cycle < start + 5 * 240 + 40:
        await bench.wait(rng.randint(4, 30))
        # A destroy waits while the tombstone table is full, so the bench keeps within it
        candidates = [index for index, qp in enumerate(qps) if index not in dead and qp.busy]
        if len(bench.tombstones) >= 12:
            continue
        index = rng.choice(candidates)
        bench.destroy(qps[index])
        dead.add(index)
        await bench.wait(1)
    await freed_while_paused(bench, [qps[index] for index in dead], 1500)
    dut._log.info("%d of 240 destroyed while arriving", len(dead))
    live = [qp.qpn for index, qp in enumerate(qps) if index not in dead]
    resumed = bench.cycle
    bench.set_xoff(PAUSED, False)
    await drain(bench, 10000)
    assert class_order(bench, PAUSED, resumed) == live


@cocotb.test()
async def test_walk_beside_traffic(dut):
    """Two paused classes with dead nodes while two other classes keep the refill port busy:
    the walks use the cycles left over, and the other classes keep their grant rate."""
    bench = Bench(dut, tb_shift=3, seed=47, grant_ready=0.9, cpl_latency=3)
    await bench.start()
    bench.set_xoff(PAUSED, True)
    bench.set_xoff(5, True)
    qps = await fill_paused_class(bench, 80)
    others = await fill_paused_class(bench, 80, start=bench.cycle + 10, base_qpn=200, tc=5)
    for qpn in range(1000, 1400):
        bench.doorbell(bench.add_qp(Qp(qpn, qpn % 2, 300, allowance=1500)))
    await bench.wait(1500)
    first = len(bench.grant_cycles)
    started = bench.cycle
    dead = [qps[index] for index in (2, 40, 79)] + [others[index] for index in (1, 50, 78)]
    await destroy_all(bench, dead)
    took = await freed_while_paused(bench, dead, 8000)
    rate = (len(bench.grant_cycles) - first) / (bench.cycle - started)
    dut._log.info("freed within %d cycles beside traffic, grant rate %.3f", took, rate)
    assert not any(tc == 5 for _, _, tc, _ in bench.grant_log)
    assert rate > 0.85, f"grant rate {rate:.3f}"
