"""Receive events behind an older doorbell or completion of their QP held in a lane T skid."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from cache_model import FEV, FEV_CE, FEV_CNP, FEV_CREATE, FEV_READ, Config
from test_cache import order_views, setup
from test_cut_beside_completion import INTAKE, TARGET, take_node, wait_taken


async def wait_for_skid(tb, skid, qpn, limit=100):
    for _ in range(limit):
        await RisingEdge(tb.dut.i_clk)
        await ReadOnly()
        if any(entry_qpn == qpn for entry_qpn, _ in order_views(skid)):
            return
    raise AssertionError(f"nothing of QPN {qpn:#x} held in the skid within {limit} cycles")


@cocotb.test()
async def test_cut_behind_held_skid(dut):
    """A completion keeps the line busy, doorbells behind it back up into the light skid, and a
    second completion waits in the main skid behind them. A CNP then arrives."""
    tb = await setup(dut, Config(byte_thresh=64, holdoff=0), seed=17)
    qpn = 0x21
    await tb.command(FEV_CREATE, qpn, tc=1)
    tb.db_queue.append(qpn)
    await tb.cycles(100)
    cache = dut.u_cache
    cut_path = cache.u_cut_path

    measured = {}
    for held in ("doorbell", "completion") * 4:
        await tb.cycles(60)
        tag, node = await take_node(tb, qpn)
        mark = len(tb.events)
        tb.cpl_queue.append((qpn, tag, node["incarnation"], node["tc"], 100, 1))
        await wait_taken(tb, "cpl", qpn, mark)
        await tb.cycles(2)
        tb.db_queue.extend([qpn] * (8 if held == "doorbell" else 12))
        await wait_for_skid(tb, cache.light_skid_views, qpn)
        if held == "completion":
            tag, node = await take_node(tb, qpn)
            tb.cpl_queue.append((qpn, tag, node["incarnation"], node["tc"], 100, 1))
            await wait_for_skid(tb, cache.main_skid_views, qpn)
        mark = len(tb.events)
        tb.rx_queue.append((FEV_CNP, qpn))
        cnp = await wait_taken(tb, "cnp", qpn, mark)
        latency = None
        for _ in range(200):
            if int(cut_path.o_rp_we.value):
                latency = tb.cycle - cnp.key[0]
                break
            await RisingEdge(dut.i_clk)
            await ReadOnly()
        assert latency is not None, f"no cut written for the CNP behind a held {held}"
        measured.setdefault(held, []).append(latency)

    dut._log.info(f"CNP behind a held skid entry, cycles from acceptance to the RP write: {measured}")
    await tb.drain()
    await tb.command(FEV_READ, qpn)
    tb.check([qpn])
    worst = max(max(values) for values in measured.values())
    assert worst + INTAKE <= TARGET, f"CNP to new rate takes up to {worst + INTAKE} cycles, target {TARGET}"


@cocotb.test()
async def test_receive_behind_held_doorbell(dut):
    """Receive events of a QP whose doorbells wait behind the main slot's write to its line.

    A completion keeps the QP's line busy in the main slot, so the doorbells behind it back up in
    the light slot. With every context resident the receive port must stay ready meanwhile.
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

    # CNPs at the intake head with an older doorbell or completion of their QP still ahead of its
    # lane T issue
    async def watch():
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if not int(cache.i_rx_ev_valid.value):
                continue
            head = FEV.unpack(int(cache.i_rx_ev.value))
            if head["kind"] != FEV_CNP:
                continue
            for views in (cache.light_skid_views, cache.main_skid_views, cache.light_issue_views):
                for view_qpn, view_seq in order_views(views):
                    if view_qpn == head["qpn"] and 0 < ((head["seq"] - view_seq) & 0xFFF) < 0x800:
                        met.add((head["qpn"], head["seq"]))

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
    dut._log.info(f"{len(met)} CNPs met an older doorbell of their QP at the intake head, "
                  f"receive port low for {tb.rx_ready_low} cycles")
    assert len(met) >= 20, f"only {len(met)} CNPs met an older doorbell of their QP"
    assert tb.rx_ready_low == 0, f"receive port low for {tb.rx_ready_low} cycles"
