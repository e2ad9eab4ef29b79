"""Transmit scheduler: wheel timing and order, DWRR, pause, quota, tombstones, throughput."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from tx_bench import TC_COUNT, Bench, Qp


async def drain(bench, limit):
    """Wait until every QP with finite work is done and the wheel is empty."""
    done = await bench.wait_until(
        lambda: all(not qp.busy for qp in bench.qps.values()) and not bench.alloc_requests,
        limit)
    bench.check()
    assert done, f"{bench.outstanding_count()} nodes still waiting"


def shares(bench, start, classes):
    totals = {tc: 0 for tc in classes}
    for cycle, _, tc, allowance in bench.grant_log:
        if cycle >= start and tc in totals:
            totals[tc] += allowance
    whole = sum(totals.values())
    return {tc: totals[tc] / whole for tc in classes}


@cocotb.test()
async def test_light_load_timing(dut):
    """Intervals from a few cycles to beyond level 0: never early, on time, in due order."""
    bench = Bench(dut, tb_shift=4, seed=1)
    await bench.start()
    rng = random.Random(2)
    for qpn in range(48):
        interval = rng.choice([rng.randint(1, 60), rng.randint(100, 1500), rng.randint(2100, 9000)])
        qp = bench.add_qp(Qp(qpn, qpn % TC_COUNT, interval, work=8))
        bench.doorbell(qp, due_cycle=rng.randint(0, 3000))
    await drain(bench, 200000)
    assert sum(qp.grants for qp in bench.qps.values()) == 48 * 8
    late = sorted(bench.late)
    dut._log.info("release to grant: median %d, max %d cycles", late[len(late) // 2], late[-1])
    assert late[-1] <= 40, "a due node waited although the output was free"


@cocotb.test()
async def test_alone_latency(dut):
    """One node at a time: presented within 16 cycles of its due time or of its insertion."""
    bench = Bench(dut, tb_shift=4, seed=27)
    await bench.start()
    qp = bench.add_qp(Qp(1, 3, 0, work=1))
    for offset in (-300, -1, 0, 1, 7, 40, 900, 1030, 2100, 5000, 20000, 3, 2047, 2048):
        qp.grants = 0
        bench.doorbell(qp, due_cycle=bench.cycle + 20 + offset)
        assert await bench.wait_until(lambda: qp.grants == 1 and not qp.busy, 80000)
        await bench.wait(5)
    bench.check()
    dut._log.info("lateness per node: %s", bench.late)
    assert max(bench.late) <= 16


@cocotb.test()
async def test_same_slot_burst(dut):
    """Many nodes due in the same cycle, in the cursor slot and in the next period."""
    bench = Bench(dut, tb_shift=0, seed=3)
    await bench.start()
    for qpn in range(200):
        qp = bench.add_qp(Qp(qpn, qpn % 3, 1500 + (qpn % 2) * 1024, work=4))
        bench.doorbell(qp, due_cycle=900)
    await drain(bench, 100000)
    assert sum(qp.grants for qp in bench.qps.values()) == 800


@cocotb.test()
async def test_throughput_4096(dut):
    """4,096 QPs with intervals beyond level 0 keep one grant per cycle."""
    bench = Bench(dut, tb_shift=4, seed=5, cpl_latency=3)
    await bench.start()
    rng = random.Random(6)
    for qpn in range(4096):
        qp = bench.add_qp(Qp(qpn, qpn % TC_COUNT, rng.randint(3000, 4500)))
        bench.doorbell(qp, due_cycle=rng.randint(0, 4000))
    await bench.wait(16000)
    start = bench.cycle
    first = len(bench.grant_cycles)
    await bench.wait(8000)
    rate = (len(bench.grant_cycles) - first) / (bench.cycle - start)
    bench.check()
    dut._log.info("grant rate %.4f per cycle", rate)
    assert rate >= 0.99, f"grant rate {rate:.3f}"


@cocotb.test()
async def test_dwrr_shares(dut):
    """Backlogged classes share bytes in proportion to their quanta."""
    quantum = [2048, 4096, 8192, 6144, 4096, 4096, 4096, 4096]
    bench = Bench(dut, tb_shift=2, seed=7, quantum=quantum, grant_ready=0.5)
    await bench.start()
    rng = random.Random(8)
    classes = [0, 1, 2, 3]
    for qpn in range(128):
        tc = classes[qpn % 4]
        bench.doorbell(bench.add_qp(Qp(qpn, tc, 0, allowance=rng.choice([1024, 2048, 4096]))))
    await bench.wait(3000)
    start = bench.cycle
    await bench.wait(12000)
    bench.check()
    measured = shares(bench, start, classes)
    whole = sum(quantum[tc] for tc in classes)
    for tc in classes:
        expected = quantum[tc] / whole
        dut._log.info("class %d share %.4f expected %.4f", tc, measured[tc], expected)
        assert abs(measured[tc] - expected) < 0.02, f"class {tc}"


@cocotb.test()
async def test_dwrr_corrections(dut):
    """Completion bytes differ from the allowance: shares follow the bytes sent."""
    quantum = [4096, 12288, 8192, 4096, 4096, 4096, 4096, 4096]
    bench = Bench(dut, tb_shift=2, seed=9, quantum=quantum, grant_ready=0.5)
    await bench.start()
    rng = random.Random(10)
    classes = [0, 1, 2]
    for qpn in range(96):
        tc = classes[qpn % 3]
        qp = Qp(qpn, tc, 0, allowance=4096,
                bytes_fn=lambda qp, r=rng: r.randint(512, 4096 + 1500))
        bench.doorbell(bench.add_qp(qp))
    await bench.wait(3000)
    before = {qpn: qp.bytes for qpn, qp in bench.qps.items()}
    await bench.wait(15000)
    bench.check()
    sent = {tc: 0 for tc in classes}
    for qpn, qp in bench.qps.items():
        sent[qp.tc] += qp.bytes - before[qpn]
    whole = sum(sent.values())
    total_quantum = sum(quantum[tc] for tc in classes)
    for tc in classes:
        expected = quantum[tc] / total_quantum
        dut._log.info("class %d byte share %.4f expected %.4f", tc, sent[tc] / whole, expected)
        assert abs(sent[tc] / whole - expected) < 0.03


@cocotb.test()
async def test_pause_resume(dut):
    """A paused class keeps its nodes, is skipped, and earns no credit while paused."""
    quantum = [4096] * TC_COUNT
    bench = Bench(dut, tb_shift=3, seed=11, quantum=quantum, grant_ready=0.5)
    await bench.start()
    for qpn in range(96):
        bench.doorbell(bench.add_qp(Qp(qpn, qpn % 3, 0, allowance=4096)))
    await bench.wait(2000)
    bench.set_xoff(1, True)
    paused_at = bench.cycle
    await bench.wait(4000)
    waiting = len(bench.outstanding[1])
    assert waiting > 0, "nothing waited in the paused class"
    bench.set_xoff(1, False)
    resumed = bench.cycle
    await bench.wait(6000)
    bench.check()
    # No drop: every class-1 QP was granted again after the pause
    for qp in bench.qps.values():
        if qp.tc == 1:
            assert any(cycle > resumed and qpn == qp.qpn for cycle, qpn, _, _ in
                       bench.grant_log), f"qpn {qp.qpn} lost"
    # No extra credit: right after the resume class 1 gets its normal third
    early = shares(bench, resumed, [0, 1, 2])
    dut._log.info("after resume %s, paused %d cycles", early, resumed - paused_at)
    assert early[1] < 1 / 3 + 0.02


@cocotb.test()
async def test_pause_while_expiring(dut):
    """Slots of a paused class expire while it is paused: order and timing hold on resume."""
    bench = Bench(dut, tb_shift=4, seed=12)
    await bench.start()
    rng = random.Random(13)
    bench.set_xoff(5, True)
    for qpn in range(64):
        qp = bench.add_qp(Qp(qpn, 5 if qpn < 40 else 6, rng.randint(50, 3000), work=3))
        bench.doorbell(qp, due_cycle=rng.randint(10, 3000))
    await bench.wait(5000)
    assert not any(tc == 5 for _, _, tc, _ in bench.grant_log)
    bench.set_xoff(5, False)
    await drain(bench, 100000)


@cocotb.test()
async def test_quota(dut):
    """A class never holds more nodes than its quota; others are unaffected."""
    quota = [4096] * TC_COUNT
    quota[2] = 5
    bench = Bench(dut, tb_shift=3, seed=14, quota=quota)
    await bench.start()
    bench.set_xoff(2, True)
    for qpn in range(12):
        bench.doorbell(bench.add_qp(Qp(qpn, 2, 0, work=1)))
    for qpn in range(12, 40):
        bench.doorbell(bench.add_qp(Qp(qpn, 4, 30, work=5)))
    await bench.wait(2000)
    busy = sum(1 for qp in bench.qps.values() if qp.tc == 2 and qp.busy)
    assert busy == 5, f"{busy} class-2 nodes held"
    assert bench.returned > 0
    bench.set_xoff(2, False)
    await drain(bench, 50000)
    assert all(qp.grants == 1 for qp in bench.qps.values() if qp.tc == 2)


@cocotb.test()
async def test_tombstones(dut):
    """Tombstoned nodes are discarded in a paused class; stray completions clear theirs."""
    bench = Bench(dut, tb_shift=3, seed=15, grant_ready=1.0, cpl_latency=40)
    await bench.start()
    bench.set_xoff(3, True)
    victims = []
    for qpn in range(6):
        qp = bench.add_qp(Qp(qpn, 3, 0, work=2))
        bench.doorbell(qp, due_cycle=100 + qpn)
        victims.append(qp)
    await bench.wait(400)
    assert len(bench.outstanding[3]) == 6
    # The first two in line are destroyed: both leave while the class is paused
    bench.destroy(victims[0])
    await bench.wait(1)
    bench.destroy(victims[1])
    await bench.wait(50)
    bench.check()
    assert bench.discards == 2
    assert not victims[0].busy and not victims[1].busy
    for qp in victims[:2]:
        dut.i_tomb_query_qpn.value = qp.qpn
        await bench.wait(1)
        assert not int(dut.o_tomb_hit.value), "tombstone left behind"
    # Destroy between grant and completion: the stray completion clears it
    stray = bench.add_qp(Qp(50, 0, 0, work=5))
    bench.doorbell(stray)
    assert await bench.wait_until(lambda: stray.grants == 1, 200)
    bench.destroy(stray)
    await bench.wait(2)
    dut.i_tomb_query_qpn.value = 50
    await bench.wait(1)
    assert int(dut.o_tomb_hit.value)
    await bench.wait(60)
    assert not int(dut.o_tomb_hit.value)
    assert not stray.busy
    # Destroyed while still in level 1: checked when it enters its head buffer
    far = bench.add_qp(Qp(61, 3, 0, work=2))
    bench.doorbell(far, due_cycle=bench.cycle + 3000)
    assert await bench.wait_until(lambda: far.tag is not None and far.tag in
                                  bench.outstanding[3], 100)
    await bench.wait(20)
    bench.destroy(far)
    await bench.wait(3200)
    bench.check()
    # Behind the live nodes of the paused class, it is found and freed while the class waits
    assert bench.discards == 3 and not far.busy and far.grants == 0
    bench.set_xoff(3, False)
    await bench.wait(500)
    bench.check()
    assert bench.discards == 3
    assert all(qp.grants == 2 for qp in victims[2:])
    assert victims[0].grants == 0 and victims[1].grants == 0


@cocotb.test()
async def test_cnp_priority(dut):
    """CNP requests go first unless their class is paused; one transfer per cycle."""
    bench = Bench(dut, tb_shift=2, seed=16, cnp_tc=7)
    await bench.start()
    for qpn in range(40):
        bench.doorbell(bench.add_qp(Qp(qpn, qpn % 4, 0)))
    await bench.wait(500)
    bench.cnp_requests.extend(range(1000, 1020))
    await bench.wait(30)
    assert len(bench.cnp_sent) == 20
    first = bench.cnp_sent[0][0]
    # Back to back: no grant between them
    assert bench.cnp_sent[-1][0] - first == 19
    bench.set_xoff(7, True)
    bench.cnp_requests.extend(range(2000, 2010))
    grants_before = len(bench.grant_log)
    await bench.wait(200)
    assert len(bench.cnp_sent) == 20
    assert len(bench.grant_log) - grants_before > 150
    bench.set_xoff(7, False)
    await bench.wait(20)
    assert len(bench.cnp_sent) == 30
    bench.check()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic leaves nothing behind: a fresh run afterwards obeys every rule."""
    bench = Bench(dut, tb_shift=3, seed=28, grant_ready=0.8)
    await bench.start()
    rng = random.Random(29)
    for qpn in range(200):
        bench.doorbell(bench.add_qp(Qp(qpn, qpn % TC_COUNT, rng.randint(0, 3000))),
                       due_cycle=rng.randint(0, 2000))
    await bench.wait(2500)
    bench.check()
    assert bench.grant_log and bench.outstanding_count() > 0
    bench.stopped = True
    await bench.wait(1)
    dut.i_rst_n.value = 0
    await bench.wait(4)

    # Same node tags and slots again, from the first cycle after the reset
    again = Bench(dut, tb_shift=3, seed=30, grant_ready=0.8)
    await again.start(clock=False)
    for qpn in range(200):
        again.doorbell(again.add_qp(Qp(qpn, qpn % TC_COUNT, rng.randint(0, 3000), work=3)),
                       due_cycle=rng.randint(0, 2000))
    await drain(again, 100000)
    assert again.returned > 0, "no allocation was tried in the first cycle"
    assert all(qp.grants == 3 for qp in again.qps.values())


@cocotb.test()
async def test_random_mix(dut):
    """Random intervals, backpressure, pauses and destroys against the rules."""
    bench = Bench(dut, tb_shift=5, seed=17, grant_ready=0.7, cpl_latency=6,
                  quantum=[random.Random(18).randint(1500, 9000) for _ in range(TC_COUNT)])
    await bench.start()
    rng = random.Random(19)
    qps = []
    for qpn in range(300):
        qp = bench.add_qp(Qp(qpn, rng.randrange(TC_COUNT), rng.choice([0, rng.randint(1, 400),
                                                                       rng.randint(2000, 6000)]),
                             allowance=rng.choice([64, 1500, 4096]), work=rng.randint(1, 6)))
        qps.append(qp)
        bench.doorbell(qp, due_cycle=rng.randint(0, 5000))
    for _ in range(40):
        await bench.wait(rng.randint(100, 400))
        tc = rng.randrange(TC_COUNT)
        bench.set_xoff(tc, not (bench.xoff >> tc) & 1)
        victim = rng.choice(qps)
        if victim.busy and not victim.destroyed and len(bench.tombstones) < 8:
            bench.destroy(victim)
    for tc in range(TC_COUNT):
        bench.set_xoff(tc, False)
    await drain(bench, 200000)
    for qp in qps:
        if not qp.destroyed:
            assert qp.grants == qp.work, f"qpn {qp.qpn}: {qp.grants} of {qp.work}"


# Level-0 positions around the 32-slot words, the page ends and the ring wrap
BOUNDARY_SLOTS = (0, 1, 30, 31, 32, 33, 63, 64, 65, 511, 512, 991, 992, 1022, 1023, 1024, 1025,
                  1055, 1056, 2015, 2016, 2046, 2047, 2048, 2049, 4095, 4096)


@cocotb.test()
async def test_word_boundaries(dut):
    """Nodes on word, page and ring boundaries of level 0, alone and all at once."""
    bench = Bench(dut, tb_shift=4, seed=31)
    await bench.start()
    # One node at a time: nothing else in the wheel, so the search crosses empty words. Each
    # node goes to the next cycle whose level-0 slot is the one wanted.
    qp = bench.add_qp(Qp(1, 2, 0, work=1))
    for slot in sorted({slot % 2048 for slot in BOUNDARY_SLOTS}):
        qp.grants = 0
        due = bench.cycle + 40 + (slot - bench.cycle - 40) % 2048
        bench.doorbell(qp, due_cycle=due)
        assert await bench.wait_until(lambda: qp.grants == 1 and not qp.busy, 4000)
    bench.check()
    dut._log.info("alone at boundaries, lateness %s", bench.late)
    assert max(bench.late) <= 16
    # All at once, inserted well ahead so they arrive through level 1
    start = len(bench.late)
    base = (bench.cycle // 2048 + 3) * 2048
    for index, slot in enumerate(BOUNDARY_SLOTS):
        for copy in range(2):
            qpn = 100 + 2 * index + copy
            bench.doorbell(bench.add_qp(Qp(qpn, qpn % TC_COUNT, 0, work=1)), due_cycle=base + slot)
    await drain(bench, 20000)
    dut._log.info("together at boundaries, lateness %s", bench.late[start:])
    assert len(bench.late) - start == 2 * len(BOUNDARY_SLOTS)
    assert max(bench.late[start:]) <= 16


@cocotb.test()
async def test_all_slots_full(dut):
    """Every level-0 slot of both pages holds a node: one grant per cycle, each on time."""
    bench = Bench(dut, tb_shift=4, seed=32, cpl_latency=3)
    await bench.start()
    base = 3 * 2048
    for qpn in range(2048):
        bench.doorbell(bench.add_qp(Qp(qpn, qpn % TC_COUNT, 2048, work=3)), due_cycle=base + qpn)
    await bench.wait(base + 16)
    start = bench.cycle
    first = len(bench.grant_cycles)
    await bench.wait(3 * 2048)
    rate = (len(bench.grant_cycles) - first) / (bench.cycle - start)
    await drain(bench, 20000)
    late = sorted(bench.late)
    dut._log.info("grant rate %.4f, lateness median %d max %d", rate, late[len(late) // 2],
                  late[-1])
    assert all(qp.grants == 3 for qp in bench.qps.values())
    assert rate >= 0.99, f"grant rate {rate:.3f}"
    assert late[-1] <= 16


@cocotb.test()
async def test_insert_during_large_cascade(dut):
    """A level-1 slot of 3,000 nodes cascades while a few fast QPs keep inserting into level 0."""
    bench = Bench(dut, tb_shift=4, seed=33, cpl_latency=3)
    await bench.start()
    rng = random.Random(34)
    base = 4 * 1024
    fast = [bench.add_qp(Qp(4000 + index, 2, 40, work=None)) for index in range(4)]
    for qp in fast:
        bench.doorbell(qp)
    for qpn in range(3000):
        qp = bench.add_qp(Qp(qpn, 1, 0, allowance=64, work=1))
        bench.doorbell(qp, due_cycle=base + rng.randrange(1024))

    # Longest run of cycles in which the main insert port holds an entry it cannot hand over
    longest = 0
    run = 0
    for _ in range(base + 1024):
        await RisingEdge(dut.i_clk)
        blocked = (int(dut.i_ins_valid.value) & 1) and not (int(dut.o_ins_ready.value) & 1)
        run = run + 1 if blocked else 0
        longest = max(longest, run)
    bench.check()
    granted = {qp.qpn: sum(1 for cycle, qpn, _, _ in bench.grant_log
                           if qpn == qp.qpn and base - 1024 <= cycle < base + 1024)
               for qp in fast}
    dut._log.info("longest insert wait %d cycles, fast grants around the cascade %s", longest,
                  granted)
    assert longest <= 8, f"main insert port held for {longest} cycles"
    assert all(count >= 20 for count in granted.values()), granted
    for qp in fast:
        qp.work = qp.grants + 1
    await drain(bench, 20000)


def lost_slots(bench, dues, start, end, threshold=16):
    """Idle grant cycles in [start, end) while a node has been due for threshold cycles or more."""
    granted = {}
    for cycle, qpn, _, _ in bench.grant_log:
        granted.setdefault(qpn, cycle)
    busy = set(bench.grant_cycles)
    waiting = [0] * (end - start + 1)
    for qpn, due in dues.items():
        first = max(due + threshold, start)
        last = min(granted.get(qpn, end), end)
        if first < last:
            waiting[first - start] += 1
            waiting[last - start] -= 1
    lost = 0
    level = 0
    for cycle in range(start, end):
        level += waiting[cycle - start]
        if level > 0 and cycle not in busy:
            lost += 1
    return lost


@cocotb.test()
async def test_every_node_one_level1_slot(dut):
    """Every node of the pool due within one level-1 slot: the cascade keeps the grant port busy
    while they fall due, in order within each class."""
    bench = Bench(dut, tb_shift=4, seed=35, cpl_latency=3)
    await bench.start()
    rng = random.Random(36)
    nodes = bench.nodes
    base = (nodes // 1024 + 3) * 1024
    dues = {}
    for qpn in range(nodes):
        due = base + rng.randrange(1024)
        dues[qpn] = due
        tc = qpn * TC_COUNT // nodes
        bench.doorbell(bench.add_qp(Qp(qpn, tc, 0, allowance=64, work=1)), due_cycle=due)
    assert await bench.wait_until(lambda: bench.outstanding_count() == nodes, base - 1100), \
        "not every node was inserted a period ahead"
    await drain(bench, base + 2 * nodes)
    end = max(cycle for cycle, _, _, _ in bench.grant_log) + 1
    lost = lost_slots(bench, dues, base, end)
    dut._log.info("%d nodes due in cycles %d to %d, granted by cycle %d, %d late moves (%d of them "
                  "handed back to level 0), %d lost grant slots", nodes, base, base + 1023, end,
                  bench.late_moves, bench.replaced, lost)
    assert all(qp.grants == 1 for qp in bench.qps.values())
    assert lost == 0, f"{lost} lost grant slots"


@cocotb.test()
async def test_every_node_one_cycle(dut):
    """Every node of the pool due in the same cycle of one level-1 slot."""
    bench = Bench(dut, tb_shift=4, seed=37, cpl_latency=3)
    await bench.start()
    nodes = bench.nodes
    base = (nodes // 1024 + 3) * 1024 + 517
    dues = {}
    for qpn in range(nodes):
        dues[qpn] = base
        tc = qpn * TC_COUNT // nodes
        bench.doorbell(bench.add_qp(Qp(qpn, tc, 0, allowance=64, work=1)), due_cycle=base)
    assert await bench.wait_until(lambda: bench.outstanding_count() == nodes, base - 1100)
    await drain(bench, base + 2 * nodes)
    end = max(cycle for cycle, _, _, _ in bench.grant_log) + 1
    lost = lost_slots(bench, dues, base, end)
    dut._log.info("granted from cycle %d to %d, %d late moves (%d of them handed back to level 0), "
                  "%d lost grant slots", min(bench.grant_cycles), end, bench.late_moves,
                  bench.replaced, lost)
    assert lost == 0, f"{lost} lost grant slots"


@cocotb.test()
async def test_late_nodes_straight_to_ready(dut):
    """A level-1 slot whose late nodes come while level 0 holds nothing due: the late stage
    releases them straight to the ready lists, and each is granted soon after its move."""
    bench = Bench(dut, tb_shift=4, seed=39, cpl_latency=3)
    await bench.start()
    nodes = 2200
    early = 100
    base = (nodes // 1024 + 3) * 1024
    # The cascades take each half's stack from its top, so the nodes inserted last move first.
    # The 2,100 nodes due at the end of the period fill the lead period, and the 100 due in its
    # second cycle are moved after it, one by one.
    for qpn in range(nodes):
        due = base + 1 if qpn < early else base + 1020
        tc = qpn * TC_COUNT // nodes
        bench.doorbell(bench.add_qp(Qp(qpn, tc, 0, allowance=64, work=1)), due_cycle=due)
    assert await bench.wait_until(lambda: bench.outstanding_count() == nodes, base - 1100), \
        "not every node was inserted a period ahead"
    await drain(bench, base + 2 * nodes)
    late = {qpn: bench.late_log[qpn] for qpn in range(early) if qpn in bench.late_log}
    waits = [granted - effective for effective, granted in late.values()]
    direct = bench.late_moves - bench.replaced
    dut._log.info("%d of %d early nodes moved after their due cycle, %d late moves, %d of them "
                  "handed back to level 0, grants %d to %d cycles after the move", len(late), early,
                  bench.late_moves, bench.replaced, min(waits, default=-1), max(waits, default=-1))
    assert all(qp.grants == 1 for qp in bench.qps.values())
    # The last few of a half's lead-period moves can still be on time, so most, not all, are late
    assert len(late) >= early * 9 // 10, f"only {len(late)} of the {early} early nodes moved late"
    assert direct >= len(late), f"only {direct} late nodes went straight to the ready lists"
    assert max(waits) < 16, f"a late node waited {max(waits)} cycles after its move"
