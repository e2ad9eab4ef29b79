"""CNPs at every offset from a completion of the same QP: cut latency and resulting contexts."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from cache_model import FEV_CNP, FEV_CREATE, FEV_READ, Config
from test_cache import setup

# CNP acceptance to the new rate, and the cycles the receive intake adds in front of lane F
# (none, since lane F takes an event in the cycle the port accepts it)
TARGET = 20
INTAKE = 0

# CNP acceptance minus completion acceptance, in cycles
OFFSETS = range(-3, 15)
COVERED = range(-2, 13)


async def wait_taken(tb, kind, qpn, mark, limit=200):
    for _ in range(limit):
        await RisingEdge(tb.dut.i_clk)
        await ReadOnly()
        for ev in tb.events[mark:]:
            if ev.kind == kind and ev.qpn == qpn:
                return ev
    raise AssertionError(f"no {kind} of QPN {qpn:#x} taken in {limit} cycles")


async def take_node(tb, qpn, limit=400):
    for _ in range(limit):
        tags = [tag for tag in tb.grantable if tb.node_of_tag[tag]["qpn"] == qpn]
        if tags:
            tb.grantable.remove(tags[0])
            tb.granted.add(tags[0])
            return tags[0], tb.node_of_tag[tags[0]]
        await tb.cycles(1)
    raise AssertionError(f"QPN {qpn:#x} got no node in {limit} cycles")


@cocotb.test()
async def test_cut_beside_completion(dut):
    """Every completion fires a byte stage, so a cut that misses it ends on another rate."""
    tb = await setup(dut, Config(byte_thresh=64, holdoff=0), seed=12)
    qpn = 0x21
    await tb.command(FEV_CREATE, qpn, tc=1)
    tb.db_queue.append(qpn)
    await tb.cycles(100)
    cut_path = dut.u_cache.u_cut_path

    measured = {}
    for offset in OFFSETS:
        await tb.cycles(40)
        tag, node = await take_node(tb, qpn)
        completion = (qpn, tag, node["incarnation"], node["tc"], 100, 1)
        mark = len(tb.events)

        # The later event is queued once the earlier one has been taken
        if offset > 0:
            tb.cpl_queue.append(completion)
            await wait_taken(tb, "cpl", qpn, mark)
            await tb.cycles(offset - 1)
            tb.rx_queue.append((FEV_CNP, qpn))
        else:
            tb.rx_queue.append((FEV_CNP, qpn))
            if offset < 0:
                await wait_taken(tb, "cnp", qpn, mark)
                await tb.cycles(-offset - 1)
            tb.cpl_queue.append(completion)

        cnp = await wait_taken(tb, "cnp", qpn, mark)
        latency = None
        for _ in range(100):
            if int(cut_path.o_rp_we.value):
                latency = tb.cycle - cnp.key[0]
                break
            await RisingEdge(dut.i_clk)
            await ReadOnly()
        assert latency is not None, f"no cut written for the CNP at offset {offset}"
        cpl = await wait_taken(tb, "cpl", qpn, mark)
        measured[cnp.key[0] - cpl.key[0]] = latency

    dut._log.info("CNP minus completion acceptance: cycles from lane F to the RP write")
    for offset in sorted(measured):
        dut._log.info(f"  {offset:3d}: {measured[offset]}")
    missing = [offset for offset in COVERED if offset not in measured]
    assert not missing, f"offsets never reached: {missing}"
    worst = max(measured.values())
    assert worst + INTAKE <= TARGET, f"CNP to new rate takes up to {worst + INTAKE} cycles, target {TARGET}"

    await tb.drain()
    await tb.command(FEV_READ, qpn)
    tb.check([qpn])
