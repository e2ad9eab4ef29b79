"""Cuts beside visits, completions and doorbells of their QP: soft writes, dropped writes, takes."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from cache_model import FEV_CE, FEV_CNP, FEV_CREATE, FEV_READ, Config
from test_cache import qpn_in_set, setup

# CNP acceptance to its new rate on a hit
TARGET = 20

# Main slot stage in which a cut may issue and take the next cycle's RP write from the write
# port, and the RP write stage
MAIN_FORWARD = 9
MAIN_RP_WRITE = 10

TEV_CPL, TEV_SWEEP = 0, 1
TEV_W = 105


class Watch:
    """Cycle-by-cycle record of cut issues and writes, main and light issues and RP writes."""

    def __init__(self, tb):
        self.tb = tb
        self.cut_issues = []
        self.cut_writes = []
        self.main_issues = []
        self.main_drops = []
        self.main_writes = []
        self.light_takes = []
        self.contested = {"main": 0, "light": 0}
        self.bank_contested = 0
        self.light_issues = []
        cocotb.start_soon(self.run())

    async def run(self):
        cache = self.tb.dut.u_cache
        cut_path = cache.u_cut_path
        lane_t = cache.u_main.u_lane_t
        light = cache.u_lane_light
        while True:
            await RisingEdge(self.tb.dut.i_clk)
            await ReadOnly()
            cycle = self.tb.cycle
            if int(cut_path.pop.value) and not int(cut_path.head_cmd.value):
                self.cut_issues.append((cycle, int(cut_path.head_line.value)))
            if int(cut_path.cut_done.value):
                self.cut_writes.append((cycle, int(cut_path.o_rp_wline.value)))
            # A take issued while an older entry of the window was ready as well
            for slot, window, issued in (("main", lane_t.u_window, lane_t.issue),
                                         ("light", light.u_window, light.db_issue)):
                take = int(window.ready.value) & int(window.i_first.value)
                others = int(window.clear.value) & ~int(window.i_first.value)
                if int(issued.value) and take and others & (take - 1):
                    self.contested[slot] += 1
            # A doorbell's take granted while the main slot asked for the same bank
            if int(light.db_issue.value) and int(light.take_any.value) and \
                    int(lane_t.pick_valid.value) and \
                    int(lane_t.pick_line.value) >> 10 == int(light.pick_line.value) >> 10:
                self.bank_contested += 1
            if int(lane_t.issue.value):
                ev = int(lane_t.issue_ev.value)
                kind = ev >> (TEV_W - 2)
                self.main_issues.append({
                    "cycle": cycle, "line": int(lane_t.issue_line.value), "kind": kind,
                    "drop": int(lane_t.issue_drop.value), "take": int(lane_t.issue_take.value),
                    "soft": int(lane_t.issue_soft.value)})
            if int(lane_t.rp_valid.value):
                line = int(lane_t.o_rp_wline.value)
                if int(lane_t.o_rp_we.value):
                    self.main_writes.append((cycle, line))
                else:
                    self.main_drops.append((cycle, line))
            if int(light.db_take_r.value):
                self.light_takes.append(cycle)
            if int(light.db_issue.value):
                self.light_issues.append((cycle, int(light.pick_line.value)))

    def cut_writes_of(self, line, after):
        return [cycle for cycle, written in self.cut_writes if written == line and cycle > after]

    def passes(self):
        """Cuts issued while a main slot operation of their line that booked its RP write was in
        a stage the cut would have had to wait for without soft writes (1 to 8 and 10)."""
        count = 0
        for cycle, line in self.cut_issues:
            for issue in self.main_issues:
                stage = cycle - issue["cycle"]
                if issue["line"] == line and not issue["drop"] and \
                        1 <= stage <= MAIN_RP_WRITE and stage != MAIN_FORWARD:
                    count += 1
        return count


async def line_of(tb, qpn):
    """Line of a resident QP, from a doorbell's issue in the light slot."""
    light = tb.dut.u_cache.u_lane_light
    tb.db_queue.append(qpn)
    for _ in range(200):
        await RisingEdge(tb.dut.i_clk)
        await ReadOnly()
        if int(light.db_issue.value) and int(light.pick_ev.value) >> (TEV_W - 20) & 0x3FFFF == qpn:
            return int(light.pick_line.value)
    raise AssertionError(f"no doorbell of QPN {qpn:#x} issued")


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


async def quiet(tb, cycles=40):
    """Let the lanes drain the round before the next one."""
    await tb.cycles(cycles)


async def cut_pair(tb, watch, qpn, line, gap, middle, nbytes=100):
    """CNP 1 with a completion or doorbell of its QP in the same cycle, then CNP 2 gap cycles
    later. Returns the events and the cycle CNP 2's cut was written, or None when the ports did
    not take the events in the planned cycles."""
    mark = len(tb.events)
    if middle == "cpl":
        tag, node = await take_node(tb, qpn)
        tb.cpl_queue.append((qpn, tag, node["incarnation"], node["tc"], nbytes, 1))
    else:
        tb.db_queue.append(qpn)
    tb.rx_queue.append((FEV_CNP, qpn))
    first = await wait_taken(tb, "cnp", qpn, mark)
    await tb.cycles(gap - 1)
    tb.rx_queue.append((FEV_CNP, qpn))
    for _ in range(100):
        await RisingEdge(tb.dut.i_clk)
        await ReadOnly()
        cnps = [ev for ev in tb.events[mark:] if ev.kind == "cnp" and ev.qpn == qpn]
        if len(cnps) == 2 and len(watch.cut_writes_of(line, first.key[0])) >= 2:
            break
    cnps = [ev for ev in tb.events[mark:] if ev.kind == "cnp" and ev.qpn == qpn]
    others = [ev for ev in tb.events[mark:] if ev.kind == middle and ev.qpn == qpn]
    assert len(cnps) == 2 and len(others) == 1, "round lost an event"
    second = cnps[1]
    writes = watch.cut_writes_of(line, first.key[0])
    assert len(writes) >= 2, "second cut never written"
    planned = (others[0].key[0] == first.key[0]) and (second.key[0] - first.key[0] == gap)
    await quiet(tb)
    return (first, others[0], second, writes[1]) if planned else None


@cocotb.test()
async def test_visit_beside_cuts(dut):
    """Visits of a QP beside its cuts at every offset from -10 to 20 cycles, alone, behind a
    completion of the QP that holds the visit while cuts pass it, and beside two CNPs one cycle
    apart. Visits drop their RP writes, and the READ after every round and the final contexts
    must match the model, so no cut is lost and no age wraps."""
    tb = await setup(dut, Config(tb_shift=0, timer=4, holdoff=0, byte_thresh=1 << 20,
                                 rate_min=0x10, stage_f=2, rate_ai=0x2000), seed=31)
    watch = Watch(tb)
    qpn = qpn_in_set(70, 1)
    await tb.command(FEV_CREATE, qpn, tc=1)
    line = await line_of(tb, qpn)
    await quiet(tb)
    for offset in range(-10, 21):
        for shape in ("alone", "behind_completion", "two_cuts"):
            plan = [(0, "sweep"), (offset, "cnp")]
            if shape == "two_cuts":
                plan.append((offset + 1, "cnp"))
            if shape == "behind_completion":
                tag, node = await take_node(tb, qpn)
                plan.append((-1, ("cpl", tag, node)))
            first = min(step for step, _ in plan)
            for step in range(first, max(step for step, _ in plan) + 1):
                for when, what in plan:
                    if when != step:
                        continue
                    if what == "sweep":
                        tb.sweep_queue.append(qpn)
                    elif what == "cnp":
                        tb.rx_queue.append((FEV_CNP, qpn))
                    else:
                        _, tag, node = what
                        tb.cpl_queue.append((qpn, tag, node["incarnation"], node["tc"], 200, 1))
                await tb.cycles(1)
            await quiet(tb, 60)
            await tb.command(FEV_READ, qpn)
    await tb.drain()
    await tb.command(FEV_READ, qpn)
    tb.check([qpn])

    visits = [issue for issue in watch.main_issues if issue["kind"] == TEV_SWEEP]
    skipped = sum(issue["drop"] for issue in visits)
    takes = sum(issue["take"] for issue in visits)
    dut._log.info(f"{len(visits)} visits: {skipped} skipped RP for a cut that passed them, "
                  f"{len(watch.main_drops) - skipped} RP writes dropped after the issue, {takes} "
                  f"took a cut's result, {watch.passes()} cuts passed a soft write")
    assert skipped >= 10, f"test defect: only {skipped} visits skipped RP at issue"
    assert len(watch.main_drops) > skipped, "test defect: no write dropped after its issue"
    assert takes >= 1, "test defect: no visit took a cut's result"
    assert watch.passes() >= 10, f"test defect: only {watch.passes()} cuts passed a soft write"


@cocotb.test()
async def test_soft_completion_between_cuts(dut):
    """A completion taken in the cycle of CNP 1 of its QP and CNP 2 one or two cycles later.

    The completion waits for cut 1, issues in its write cycle and takes its result, so it is soft
    from its issue, and cut 2 issues in the next cycle. Cut 2 must be written no later than 20
    cycles after lane F takes CNP 2, and the contexts must match the model."""
    tb = await setup(dut, Config(holdoff=0, byte_thresh=1 << 20, rate_min=0x10), seed=32)
    watch = Watch(tb)
    qpn = qpn_in_set(71, 2)
    await tb.command(FEV_CREATE, qpn, tc=1)
    line = await line_of(tb, qpn)
    await quiet(tb)
    latencies = {1: [], 2: []}
    for gap in (1, 2) * 12:
        result = await cut_pair(tb, watch, qpn, line, gap, "cpl")
        if result is None:
            continue
        first, cpl, second, written = result
        latencies[gap].append(written - second.key[0])
        issue = [issue for issue in watch.main_issues if issue["line"] == line and
                 issue["kind"] == TEV_CPL and issue["cycle"] > cpl.key[0]][0]
        assert issue["take"] and issue["soft"], f"completion issue {issue} took no result"
    await tb.drain()
    await tb.command(FEV_READ, qpn)
    tb.check([qpn])
    dut._log.info(f"cut 2 written after CNP 2 by CNP spacing: {latencies}, "
                  f"{len(watch.main_drops)} completion writes dropped")
    assert all(len(values) >= 5 for values in latencies.values()), \
        f"test defect: too few rounds as planned {latencies}"
    late = {gap: [value for value in values if value > TARGET] for gap, values in latencies.items()}
    assert not any(late.values()), f"cut 2 later than {TARGET} cycles: {latencies}"
    assert watch.main_drops, "test defect: no completion dropped its RP write"


@cocotb.test()
async def test_firing_completion_between_cuts(dut):
    """As above with BYTE_THRESH 64 and 100 bytes, so the completion applies a byte firing. It is
    not soft, cut 2 waits for its RP write (issuing at the completion's stage 9 at the earliest),
    and the contexts must match the model."""
    tb = await setup(dut, Config(holdoff=0, byte_thresh=64, rate_min=0x10), seed=33)
    watch = Watch(tb)
    qpn = qpn_in_set(72, 3)
    await tb.command(FEV_CREATE, qpn, tc=1)
    line = await line_of(tb, qpn)
    await quiet(tb)
    latencies = {1: [], 2: []}
    for gap in (1, 2) * 6:
        result = await cut_pair(tb, watch, qpn, line, gap, "cpl", nbytes=100)
        if result is None:
            continue
        first, cpl, second, written = result
        latencies[gap].append(written - second.key[0])
        issue = [issue for issue in watch.main_issues if issue["line"] == line and
                 issue["kind"] == TEV_CPL and issue["cycle"] > cpl.key[0]][0]
        cut = [cycle for cycle, cut_line in watch.cut_issues if cut_line == line and
               cycle > first.key[0]][1]
        assert not issue["soft"], f"firing completion {issue} issued soft"
        assert cut >= issue["cycle"] + MAIN_FORWARD, \
            f"cut 2 issued at {cut}, completion issued at {issue['cycle']}"
        assert (issue["cycle"] + MAIN_RP_WRITE, line) in watch.main_writes, \
            "firing completion dropped its RP write"
    await tb.drain()
    await tb.command(FEV_READ, qpn)
    tb.check([qpn])
    dut._log.info(f"cut 2 written after CNP 2 by CNP spacing: {latencies}")
    assert all(len(values) >= 3 for values in latencies.values()), \
        f"test defect: too few rounds as planned {latencies}"


@cocotb.test()
async def test_doorbell_between_cuts(dut):
    """A doorbell taken in the cycle of CNP 1 of its QP and CNP 2 one cycle later. The doorbell
    issues in cut 1's write cycle and takes rc from its result, and cut 2 must be written no
    later than 20 cycles after lane F takes CNP 2."""
    tb = await setup(dut, Config(holdoff=0, byte_thresh=1 << 20, rate_min=0x10), seed=34)
    watch = Watch(tb)
    qpn = qpn_in_set(73, 1)
    await tb.command(FEV_CREATE, qpn, tc=1)
    line = await line_of(tb, qpn)
    await quiet(tb)
    latencies = []
    for _ in range(12):
        takes = len(watch.light_takes)
        result = await cut_pair(tb, watch, qpn, line, 1, "db")
        # Doorbells of a BUSY QP merge, so every node is completed before the next round
        await tb.drain()
        if result is None:
            continue
        first, db, second, written = result
        latencies.append(written - second.key[0])
        assert len(watch.light_takes) > takes, "doorbell took no result"
    await tb.command(FEV_READ, qpn)
    tb.check([qpn])
    dut._log.info(f"cut 2 written after CNP 2: {latencies}")
    assert len(latencies) >= 5, f"test defect: only {len(latencies)} rounds as planned"
    assert max(latencies) <= TARGET, f"cut 2 later than {TARGET} cycles: {latencies}"


@cocotb.test()
async def test_random_cut_mix(dut):
    """CNPs at HOLDOFF 0, CE marks, doorbells, completions around BYTE_THRESH and visits of four
    QPs, with a short timer so that every catch-up counts. Every context is read back and
    compared with the model, and every pass, drop and take must have happened."""
    tb = await setup(dut, Config(tb_shift=0, timer=8, holdoff=0, byte_thresh=3000,
                                 rate_min=0x10, stage_f=2, rate_ai=0x2000, np_interval=4),
                     seed=35)
    watch = Watch(tb)
    qpns = [qpn_in_set(80 + index, index + 1) for index in range(4)]
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    tb.db_queue.extend(qpns)
    await tb.cycles(60)
    for step in range(6000):
        roll = tb.rng.random()
        if roll < 0.3 and len(tb.rx_queue) < 3:
            kind = FEV_CNP if tb.rng.random() < 0.6 else FEV_CE
            tb.rx_queue.append((kind, tb.rng.choice(qpns)))
        if tb.rng.random() < 0.15 and len(tb.sweep_queue) < 2:
            tb.sweep_queue.append(tb.rng.choice(qpns))
        if tb.rng.random() < 0.08:
            tb.db_queue.append(tb.rng.choice(qpns))
        if tb.grantable and tb.rng.random() < 0.4 and len(tb.cpl_queue) < 2:
            tag = tb.grantable.pop(tb.rng.randrange(len(tb.grantable)))
            node = tb.node_of_tag[tag]
            tb.granted.add(tag)
            nbytes = tb.rng.choice([64, 200, 1500, 2999, 3000, 4000])
            tb.cpl_queue.append((node["qpn"], tag, node["incarnation"], node["tc"], nbytes,
                                 int(tb.rng.random() < 0.8)))
        if step % 1500 == 1000:
            tb.cmd_queue.append((FEV_READ, tb.rng.choice(qpns), {}))
        await RisingEdge(dut.i_clk)
    await tb.drain()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)

    cpl_takes = sum(1 for issue in watch.main_issues if issue["take"])
    visits_skipped = sum(1 for issue in watch.main_issues if issue["drop"])
    dut._log.info(f"{tb.counts['cnp_handled']} cuts, {watch.passes()} passed a soft write, "
                  f"{visits_skipped} visits skipped RP, {len(watch.main_drops)} RP writes dropped, {cpl_takes} main slot "
                  f"and {len(watch.light_takes)} doorbell takes")
    assert watch.passes() >= 20, "test defect: too few cuts passed a soft write"
    assert visits_skipped >= 5, "test defect: too few visits skipped RP"
    assert len(watch.main_drops) > visits_skipped, "test defect: no write dropped after its issue"
    assert cpl_takes >= 5 and len(watch.light_takes) >= 5, "test defect: too few takes"


async def other_qpn(tb, line, same_bank, first_set=90):
    """Another resident QP on the bank (way) of line or on another one."""
    for set_index in range(first_set, first_set + 16):
        qpn = qpn_in_set(set_index, 3)
        await tb.command(FEV_CREATE, qpn, tc=2)
        other = await line_of(tb, qpn)
        if (other >> 10 == line >> 10) == same_bank:
            return qpn
    raise AssertionError("test defect: no QP found for the bank of the cut's line")


async def busy_round(tb, watch, qpn, line, middle, other, third, lead):
    """CNP 1 of qpn with a completion or doorbell of qpn in the same cycle, CNP 2 a cycle later,
    and work of other QPs that becomes ready about when cut 1 writes: a visit of other lead
    cycles ahead, and a second visit (main slot) or a doorbell (light slot) of other two cycles
    ahead, which waits for the first visit's TX write. With a doorbell, a third QP gets the
    two visits, so that the main slot has work as well. Returns CNP 2 and the cycle its cut was
    written, or None when the ports did not take the events as planned."""
    mark = len(tb.events)
    tb.sweep_queue.append(other)
    if middle == "db":
        tb.sweep_queue.append(third)
    await tb.cycles(lead - 2)
    if middle == "cpl":
        tag, node = await take_node(tb, qpn)
        tb.sweep_queue.append(other)
    else:
        tb.db_queue.append(other)
        tb.sweep_queue.append(third)
    await tb.cycles(2)
    if middle == "cpl":
        tb.cpl_queue.append((qpn, tag, node["incarnation"], node["tc"], 100, 1))
    else:
        tb.db_queue.append(qpn)
    tb.rx_queue.append((FEV_CNP, qpn))
    await tb.cycles(1)
    tb.rx_queue.append((FEV_CNP, qpn))
    for _ in range(100):
        await RisingEdge(tb.dut.i_clk)
        await ReadOnly()
        cnps = [ev for ev in tb.events[mark:] if ev.kind == "cnp" and ev.qpn == qpn]
        if len(cnps) == 2 and len(watch.cut_writes_of(line, cnps[0].key[0])) >= 2:
            break
    cnps = [ev for ev in tb.events[mark:] if ev.kind == "cnp" and ev.qpn == qpn]
    mine = [ev for ev in tb.events[mark:] if ev.kind == middle and ev.qpn == qpn]
    assert len(cnps) == 2 and len(mine) == 1, "round lost an event"
    writes = watch.cut_writes_of(line, cnps[0].key[0])
    assert len(writes) >= 2, "second cut never written"
    planned = mine[0].key[0] == cnps[0].key[0] and cnps[1].key[0] - cnps[0].key[0] == 1
    # Doorbells of a BUSY QP merge, so their nodes are completed before the next round
    if middle == "db":
        await tb.drain()
    else:
        await quiet(tb, 60)
    return (cnps[1], writes[1]) if planned else None


async def busy_slot_rounds(dut, middle, seed, leads, same_bank=True, contested=3):
    tb = await setup(dut, Config(holdoff=0, byte_thresh=1 << 20, rate_min=0x10), seed=seed)
    watch = Watch(tb)
    qpn = qpn_in_set(74, 1)
    await tb.command(FEV_CREATE, qpn, tc=1)
    line = await line_of(tb, qpn)
    other = await other_qpn(tb, line, same_bank)
    third = await other_qpn(tb, line, True, 110) if middle == "db" else None
    await quiet(tb)
    latencies = []
    for lead in leads * 4:
        result = await busy_round(tb, watch, qpn, line, middle, other, third, lead)
        if result is not None:
            second, written = result
            latencies.append(written - second.key[0])
    await tb.drain()
    await tb.command(FEV_READ, qpn)
    await tb.command(FEV_READ, other)
    qpns = [qpn, other]
    if third is not None:
        await tb.command(FEV_READ, third)
        qpns.append(third)
    tb.check(qpns)
    slot = "main" if middle == "cpl" else "light"
    dut._log.info(f"cut 2 written after CNP 2: {latencies}; takes ahead of an older ready "
                  f"entry: {watch.contested}, doorbell takes beside a main slot request on "
                  f"their bank: {watch.bank_contested}")
    assert len(latencies) >= 2 * len(leads), f"test defect: only {len(latencies)} rounds as planned"
    assert watch.contested[slot] >= contested, \
        f"test defect: the {slot} slot had other ready work in only {watch.contested[slot]} take cycles"
    if middle == "db":
        assert watch.bank_contested >= contested, \
            f"test defect: only {watch.bank_contested} doorbell takes met a main slot request"
    assert max(latencies) <= TARGET, f"cut 2 later than {TARGET} cycles: {latencies}"


@cocotb.test()
async def test_soft_completion_busy_main_slot(dut):
    """A soft completion between two CNPs of its QP one cycle apart, while a visit of another QP
    on another bank, older than the completion, becomes ready in the completion's take cycle.
    The completion must go first, so cut 2 is written no later than 20 cycles after its CNP."""
    await busy_slot_rounds(dut, "cpl", seed=36, leads=list(range(5, 12)), same_bank=False)


@cocotb.test()
async def test_doorbell_busy_light_slot(dut):
    """A doorbell between two CNPs of its QP one cycle apart, while an older doorbell of another
    QP on the same bank becomes ready in the take cycle and visits of a third QP on that bank
    keep the main slot busy. The doorbell must go first in the light slot and at the bank
    scheduler, so cut 2 is written no later than 20 cycles after its CNP."""
    await busy_slot_rounds(dut, "db", seed=37, leads=[7, 8, 9, 11])


@cocotb.test()
async def test_completion_meets_booked_write(dut):
    """A round of test_soft_completion_busy_main_slot with both QPs on one bank and the first
    visit nine cycles ahead of the completion. The second visit issues a cycle before the take
    and books its RP write (main slot stage 10) for the cycle in which cut 2 would write, and
    the completion's own RP write refuses the cycle after, so cut 2 waits two more cycles. Cut
    2 must still be written no later than 20 cycles after its CNP."""
    await busy_slot_rounds(dut, "cpl", seed=38, leads=[9], contested=0)


@cocotb.test()
async def test_doorbell_meets_booked_write(dut):
    """Rounds of test_doorbell_busy_light_slot in which the third QP's visits book a write that
    the doorbell or cut 2 meets. With the doorbell six cycles behind the first visit, a visit
    issued fifteen cycles before the take books its TX write (stage 17) for the cycle of the
    doorbell's own TX write (stage 2), so the doorbell misses its take cycle. With ten cycles, a
    visit issued a cycle before the take books its RP write for the cycle in which cut 2 would
    write. Cut 2 must still be written no later than 20 cycles after its CNP."""
    await busy_slot_rounds(dut, "db", seed=39, leads=[6, 10], contested=0)
