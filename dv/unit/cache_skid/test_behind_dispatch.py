"""CNPs right behind a completion or doorbell of their QP that is still queued behind dispatch."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from cache_model import FEV, FEV_CE, FEV_CNP, FEV_CREATE, FEV_READ, Config
from test_cache import order_views, setup
from test_cut_beside_completion import INTAKE, TARGET, take_node, wait_taken


async def learn_banks(tb, qpns, limit=400):
    """Bank of every QP, seen at a hit in the light slot's compare stage."""
    light = tb.dut.u_cache.u_lane_light
    banks = {}
    for _ in range(limit):
        await RisingEdge(tb.dut.i_clk)
        await ReadOnly()
        if (int(light.compare_valid_r.value) and int(light.compare_pass.value)
                and int(light.i_hit.value)):
            qpn = int(light.o_cam_qpn.value)
            if qpn in qpns:
                banks[qpn] = int(light.i_line.value) >> 10
        if len(banks) == len(qpns):
            return banks
    raise AssertionError(f"banks of {sorted(set(qpns) - set(banks))} not seen")


async def cut_latency(tb, cnp):
    cut_path = tb.dut.u_cache.u_cut_path
    for _ in range(200):
        if int(cut_path.o_rp_we.value):
            return tb.cycle - cnp.key[0]
        await RisingEdge(tb.dut.i_clk)
        await ReadOnly()
    raise AssertionError("no cut written for the CNP")


@cocotb.test()
async def test_cut_behind_queued_event(dut):
    """Completions of other QPs on one bank keep the main window busy, a completion of the QP
    under test queues behind them, and its CNP comes a cycle later. The doorbell case queues
    doorbells of other QPs ahead of the QP's doorbell in the light window instead."""
    tb = await setup(dut, Config(byte_thresh=64, holdoff=0), seed=17)
    qpns = list(range(0x21, 0x31))
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    tb.db_queue.extend(qpns)
    banks = await learn_banks(tb, qpns)
    await tb.cycles(100)
    tb.rx_intake = True
    tb.rx_ready_low = 0
    by_bank = {}
    for qpn in qpns:
        by_bank.setdefault(banks[qpn], []).append(qpn)
    group = max(by_bank.values(), key=len)
    assert len(group) >= 3, f"no bank holds three QPs: {by_bank}"
    target, others = group[0], group[1:]
    cache = dut.u_cache

    measured = {"completion": [], "doorbell": []}
    queued = 0
    for round_index in range(16):
        await tb.cycles(60)
        behind = "completion" if round_index % 2 == 0 else "doorbell"
        mark = len(tb.events)
        if behind == "completion":
            for qpn in others:
                tag, node = await take_node(tb, qpn)
                tb.cpl_queue.append((qpn, tag, node["incarnation"], node["tc"], 100, 1))
            tag, node = await take_node(tb, target)
            tb.cpl_queue.append((target, tag, node["incarnation"], node["tc"], 100, 1))
            await wait_taken(tb, "cpl", target, mark)
            views = cache.main_views
        else:
            tb.db_queue.extend(others * 2 + [target])
            await wait_taken(tb, "db", target, mark)
            views = cache.light_issue_views
        # The CNP is taken in the cycle after the event of its QP
        tb.rx_queue.append((FEV_CNP, target))
        cnp = await wait_taken(tb, "cnp", target, mark)
        queued += int(any(qpn == target for qpn, _ in order_views(views)))
        measured[behind].append(await cut_latency(tb, cnp))

    dut._log.info(f"CNP acceptance to the RP write of its cut: {measured}, "
                  f"{queued} of 16 with the older event still queued at the CNP's lookup, "
                  f"receive port low for {tb.rx_ready_low} cycles")
    await tb.drain()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)
    assert queued >= 8, f"only {queued} CNPs met their QP's event still queued"
    worst = max(max(values) for values in measured.values())
    assert worst + INTAKE <= TARGET, f"CNP to new rate takes up to {worst + INTAKE} cycles, target {TARGET}"
    assert tb.rx_ready_low == 0, f"receive port low for {tb.rx_ready_low} cycles"


@cocotb.test()
async def test_receive_behind_queued_doorbell(dut):
    """Receive events of a QP whose doorbells wait behind the main slot's write to its line.

    A completion keeps the QP's line busy in the main slot, so the doorbells behind it wait in
    the light window. With every context resident the receive port must stay ready meanwhile.
    """
    tb = await setup(dut, Config(byte_thresh=20000, holdoff=0), seed=16)
    qpns = list(range(1, 9))
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    for qpn in qpns:
        tb.db_queue.append(qpn)
    await tb.cycles(200)
    tb.rx_intake = True
    tb.rx_ready_low = 0
    cache = dut.u_cache
    met = set()

    # CNPs taken while an older doorbell or completion of their QP is still ahead of its issue
    async def watch():
        lane_f = cache.u_lane_f
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if not int(lane_f.compare_valid_r.value):
                continue
            # compare_r is {valid, replay, ev, line}, with a 12-bit line
            ev = FEV.unpack((int(lane_f.compare_r.value) >> 12) & ((1 << FEV.width) - 1))
            if ev["kind"] != FEV_CNP:
                continue
            qpn, seq = ev["qpn"], ev["seq"]
            for views in (cache.light_issue_views, cache.main_views):
                for view_qpn, view_seq in order_views(views):
                    if view_qpn == qpn and 0 < ((seq - view_seq) & 0xFFF) < 0x800:
                        met.add((qpn, seq))

    watcher = cocotb.start_soon(watch())
    for _ in range(30):
        for _ in range(200):
            if tb.grantable:
                break
            await tb.cycles(1)
        assert tb.grantable, "no node to complete"
        tag = tb.grantable.pop(tb.rng.randrange(len(tb.grantable)))
        node = tb.node_of_tag[tag]
        qpn = node["qpn"]
        tb.granted.add(tag)
        tb.cpl_queue.append((qpn, tag, node["incarnation"], node["tc"], 64, 1))
        await tb.cycles(2)
        tb.db_queue.extend([qpn] * 4)
        await tb.cycles(4)
        others = [other for other in qpns if other != qpn]
        for _ in range(12):
            kind = FEV_CNP if tb.rng.random() < 0.5 else FEV_CE
            tb.rx_queue.append((kind, qpn if tb.rng.random() < 0.6 else tb.rng.choice(others)))
        await tb.cycles(tb.rng.randrange(40, 60))
    await tb.drain()
    watcher.kill()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)
    dut._log.info(f"{len(met)} CNPs met an older doorbell or completion of their QP behind "
                  f"dispatch, receive port low for {tb.rx_ready_low} cycles")
    assert len(met) >= 20, f"only {len(met)} CNPs met an older event of their QP"
    assert tb.rx_ready_low == 0, f"receive port low for {tb.rx_ready_low} cycles"
