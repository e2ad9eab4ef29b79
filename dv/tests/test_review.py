"""Cases around the dispatch stage: replays into full queues, held completions, fills beside doorbells."""

import pyuvm

from gv_env import SLOT_BYTES, GvTest, read_int
from gv_measure import create_many
from gv_regmap import ERR_OK, OP_CREATE, OP_DESTROY, OP_MODIFY, OP_READ, STATUS_SWEEP_LATE
from gv_stimulus import (
    evict,
    grant_out,
    port_summary,
    quiesce,
    record_completions,
    release_completion,
    same_set,
    slot_reads,
    watch_read_returns,
)
from test_slow import record_doorbells

NORMAL_LATENCY = (4, 12)
FAST_READS = (4, 8)


class Readies:
    """Cycles in which each input ready is low, and acceptances per port, while active."""

    def __init__(self, env):
        self.bench = env.bench
        self.active = True
        self.low = {"rx": [], "cpl": [], "db": []}
        self.cycles = 0
        self.taken = {"rx": [], "cpl": [], "db": []}
        self.bench.listeners.append(self.sample)

    def sample(self, cycle):
        if not self.active:
            return
        dut = self.bench.dut
        self.cycles += 1
        for name, valid, ready in (("rx", dut.i_rx_valid, dut.o_rx_ready),
                                   ("cpl", dut.i_cpl_valid, dut.o_cpl_ready),
                                   ("db", dut.i_db_valid, dut.o_db_ready)):
            if not read_int(ready):
                self.low[name].append(cycle)
            elif read_int(valid):
                self.taken[name].append(cycle)

    def low_in(self, name, first, last):
        return [cycle for cycle in self.low[name] if first <= cycle <= last]


async def setup_beyond(test):
    """Half again as many QPs as lines, HOLDOFF 0; returns QP_COUNT."""
    env = test.env
    count = 3 * env.model.figures["lines"] // 2
    await env.configure(QP_COUNT=16, TB_SHIFT=5)
    await test.standard_setup(qp_count=count, tb_shift=5, timer=16, SLACK=32)
    await env.configure(HOLDOFF=0, NP_INTERVAL=8)
    return count


def send_in_order(env, events):
    """Queue receive events (cycle, qpn, cnp) in time order, because the port queue is FIFO."""
    for cycle, qpn, cnp in sorted(events):
        env.send_rx(qpn, cnp=cnp, ecn=3 if not cnp else 0, at=cycle)


def fresh_missing(env, near, used, count=1):
    """QPNs of near's set that were never touched, so a CE mark of them misses."""
    found = []
    for qpn in same_set(env, near, 64):
        if qpn in used or env.model.qp(qpn).created or slot_reads(env, qpn):
            continue
        found.append(qpn)
        used.add(qpn)
        if len(found) == count:
            break
    return found


async def finish(test, qpns, limit=40000):
    env = test.env
    try:
        await env.drain(limit=limit)
    except AssertionError:
        test.logger.error(port_summary(env))
        raise
    env.bench.store.read_latency = None
    await quiesce(env)
    await env.check_counters()
    for qpn in qpns:
        await env.read_qp(qpn)
    env.check()


# 1. Replay into a full cut queue or a full main window


@pyuvm.test()
class ReviewReplayIntoFullCutQueue(GvTest):
    """Handled CNPs of resident QP A in each of 20 cycles while a CNP of QP Z, evicted just before,
    is parked and replayed. Z's CNP enters at offsets -10 to 14 from the burst's start, and the
    store answers in 4 to 8 cycles, so the replay lands inside the burst."""

    async def body(self):
        env = self.env
        bench = env.bench
        count = await setup_beyond(self)
        a, z = 5, 9
        await create_many(self, [a, z], tc_of=lambda qpn: 2)
        returns = watch_read_returns(env)
        watch = Readies(env)
        inside = []
        closed = 0
        for offset in range(-10, 15, 2):
            bench.store.read_latency = None
            await evict(env, z, range(2000, count))
            await env.read_qp(a)
            await env.cycles(50)
            bench.store.read_latency = FAST_READS
            start = bench.cycle + 10
            events = [(start + k, a, 1) for k in range(20)] + [(start + offset, z, 1)]
            send_in_order(env, events)
            while bench.rx.busy():
                await env.cycles(1)
            await env.drain(limit=5000)
            fills = [cycle for cycle, qpn in returns if qpn == z and cycle >= start + offset - 2]
            end = max(cycle for cycle, item in bench.rx_seen if item["qpn"] == a)
            if fills and start <= fills[0] <= end:
                inside.append(offset)
            closed += len(watch.low_in("rx", start, end + 4))
        await finish(self, [a, z])
        self.logger.info(f"Z's fill inside A's burst at offsets {inside}, o_rx_ready low in {closed} cycles "
                         f"of the bursts")
        if len(inside) < 4:
            bench.fail(f"Z's fill returned inside A's burst only at offsets {inside}, so the case was not reached")
        env.check()


@pyuvm.test()
class ReviewReplayIntoFullCplWindow(GvTest):
    """Lane T: CNPs of resident QPs A to D in consecutive cycles and the completion of each one
    cycle after its CNP, while a completion of QP Z, evicted with its grant out, is parked and
    replayed. Z's completion comes at offsets -4 to 9 from A's CNP."""

    async def body(self):
        env = self.env
        bench = env.bench
        count = await setup_beyond(self)
        busy = [5, 6, 7, 8]
        z = 9
        await create_many(self, busy + [z], tc_of=lambda qpn: qpn % 4)
        returns = watch_read_returns(env)
        accepted = record_completions(env)
        watch = Readies(env)
        missed = []
        closed = 0
        for offset in range(-4, 10):
            bench.store.read_latency = None
            await grant_out(env, z, packet=64, packets=1)
            await evict(env, z, range(2000, count))
            for qpn in busy:
                await grant_out(env, qpn, packet=64, packets=1)
            env.engine.latency = NORMAL_LATENCY
            bench.store.read_latency = FAST_READS
            start = bench.cycle + 10
            send_in_order(env, [(start + index, qpn, 1) for index, qpn in enumerate(busy)])
            for index, qpn in enumerate(busy):
                release_completion(env, qpn, start + index + 1)
            release_completion(env, z, start + offset)
            await env.drain(limit=5000)
            taken = [cycle for cycle, qpn in accepted if qpn == z and cycle >= start + offset]
            fills = [cycle for cycle, qpn in returns if qpn == z and cycle >= start + offset]
            if fills:
                missed.append((offset, taken[0] - start if taken else None, fills[0] - start))
            closed += len(watch.low_in("cpl", start, start + 12))
        await finish(self, busy + [z])
        self.logger.info(f"(offset, Z's completion taken, Z's fill) from A's CNP: {missed}, o_cpl_ready low in "
                         f"{closed} cycles around the CNPs")
        if len(missed) < 4:
            bench.fail(f"Z's completion missed in only {len(missed)} rounds, so the case was not reached")
        env.check()


# 2. Visits behind held completions


class HeldCompletions:
    """Completion source that never leaves i_cpl_valid low: the engine's completions first, and
    otherwise a completion with a QPN at or above QP_COUNT, which is counted in CPL_STRAY and
    dropped."""

    def __init__(self, env):
        self.env = env
        self.strays = 0
        env.bench.cpl.source = self.next

    def next(self, cycle):
        item = self.env.engine.next_completion(cycle)
        if item is not None:
            return item
        self.strays += 1
        qpn = self.env.model.regs["QP_COUNT"] + self.strays % 64
        return {"qpn": qpn, "tag": 0, "incarnation": 0, "tc": 0, "bytes": 64, "more": 0}

    def detach(self):
        bench = self.env.bench
        bench.cpl.source = bench._engine_completion


async def held_completion_window(test, backlogged, cycles, chunk=1000):
    """Completions offered in every cycle for cycles; returns the visits taken, the completions taken
    per chunk and the share of cycles with o_cpl_ready high."""
    env = test.env
    bench = env.bench
    for qpn in backlogged:
        env.engine.start_endless(bench.cycle, qpn, 64)
    await env.cycles(200)
    source = HeldCompletions(env)
    watch = Readies(env)
    visits = await env.apb.read("SWEEP_VISITS", check=False)
    begin = bench.cycle
    while bench.cycle < begin + cycles:
        await env.cycles(100)
    visits = (await env.apb.read("SWEEP_VISITS", check=False) - visits) % (1 << 32)
    watch.active = False
    span = bench.cycle - begin
    per_chunk = [0] * (span // chunk + 1)
    for cycle in watch.taken["cpl"]:
        per_chunk[(cycle - begin) // chunk] += 1
    ready_share = 1 - len(watch.low["cpl"]) / max(1, watch.cycles)
    for qpn in backlogged:
        env.engine.stop(qpn)
    source.detach()
    test.logger.info(f"{span} cycles: {visits} sweeper visits taken, {len(watch.taken['cpl'])} completions taken "
                     f"({source.strays} out of range), o_cpl_ready high in {ready_share:.3f} of the cycles, "
                     f"completions per {chunk} cycles {per_chunk}")
    return span, visits, per_chunk, ready_share


@pyuvm.test()
class ReviewVisitBehindHeldCompletions(GvTest):
    """i_cpl_valid high in every cycle for 20,000 cycles (about 200 sweep intervals), with 48 of 64
    resident QPs backlogged and out-of-range completions in the gaps. Completions must keep being
    taken, every visit due in the window but the last 4,096 cycles' worth must be taken, and
    SWEEP_LATE must stay clear (TB_SHIFT 0, so a visit 4,096 cycles late sets it)."""

    async def body(self):
        env = self.env
        bench = env.bench
        qpns = list(range(64))
        await self.standard_setup(qp_count=64, tb_shift=0, timer=4096, SWEEP_INTERVAL=96)
        await env.configure(TPB=0, SLACK=0, HOLDOFF=8)
        await create_many(self, qpns, tc_of=lambda qpn: qpn % 8)
        env.engine.latency = (30, 30)
        span, visits, per_chunk, share = await held_completion_window(self, qpns[:48], 20000)
        status = await env.apb.read("STATUS", check=False)
        await finish(self, qpns[:8] + qpns[48:52])
        due = span // 96
        least = due - 4096 // 96 - 2
        if min(per_chunk[:-1]) == 0:
            bench.fail(f"no completion taken in some 1,000-cycle stretch: {per_chunk}")
        if visits < least:
            bench.fail(f"{visits} sweeper visits taken in {span} cycles of held completions, expected at least "
                       f"{least} of the {due} due")
        if status & STATUS_SWEEP_LATE:
            bench.fail("STATUS.SWEEP_LATE set while completions were offered in every cycle")
        env.check()


# 3. Fills beside doorbells


@pyuvm.test()
class ReviewFillBesideDoorbell(GvTest):
    """A fill of X's set lands while doorbells come in every cycle from 12 before to 12 after it, for
    QPs of the set and others, and X (BUSY, grant out) gets a doorbell at offset -6 to 9 from the fill
    and its completion with more=0 a cycle later. X's doorbell sets BUSY_DB, so the completion must
    schedule it again: X must get a grant after its completion. Each offset has its own X, because a
    set holds only six QPNs below QP_COUNT and each fill needs one that was never touched."""

    async def body(self):
        env = self.env
        bench = env.bench
        await setup_beyond(self)
        offsets = list(range(-6, 10))
        owners = [100 + 2 * index for index in offsets]
        peers = {x: same_set(env, x, 2) for x in owners}
        others = list(range(40, 48))
        everyone = owners + [qpn for x in owners for qpn in peers[x]] + others
        await create_many(self, everyone, tc_of=lambda qpn: qpn % 4)
        returns = watch_read_returns(env)
        completions = record_completions(env)
        doorbells = record_doorbells(env)
        used = set()
        latency = 200
        table = []
        for offset, x in zip(offsets, owners):
            bench.store.read_latency = None
            await grant_out(env, x, packet=64, packets=1)
            env.engine.latency = NORMAL_LATENCY
            missing = fresh_missing(env, x, used)
            if not missing:
                bench.fail(f"no untouched QPN left in the set of QP {x}")
                env.check()
            bench.store.read_latency = (latency, latency)
            asked = bench.cycle
            env.send_rx(missing[0], ecn=3)
            while not slot_reads(env, missing[0], asked) and bench.cycle < asked + 2000:
                await env.cycles(1)
            if not slot_reads(env, missing[0], asked):
                bench.fail(f"the CE mark of untouched QP {missing[0]} did not miss")
                env.check()
            fill = slot_reads(env, missing[0], asked)[0] + latency
            ring = peers[x] + others
            for index, cycle in enumerate(range(fill - 12, fill + 13)):
                qpn = x if cycle == fill + offset else ring[index % len(ring)]
                env.engine.doorbells.append((cycle, qpn))
            release_completion(env, x, fill + offset + 1)
            await env.drain(limit=6000)
            landed = [cycle for cycle, qpn in returns if qpn == missing[0] and cycle > asked]
            done = [cycle for cycle, qpn in completions if qpn == x and cycle > asked]
            rang = [cycle for cycle, qpn in doorbells if qpn == x and cycle > asked]
            again = [grant["first_valid"] for cycle, grant in bench.grants
                     if grant["qpn"] == x and done and grant["first_valid"] > done[0]]
            table.append((offset, landed[0] - fill if landed else None, rang[0] - fill if rang else None,
                          done[0] - fill if done else None, again[0] - fill if again else None))
            if not done or not rang:
                bench.fail(f"offset {offset}: doorbell of QP {x} at {rang}, completion at {done}")
            elif not again:
                bench.fail(f"offset {offset}: QP {x} got a doorbell at {rang[0]} and its completion at {done[0]} "
                           f"but no grant after it")
            env.check()
        await finish(self, owners[:4] + peers[owners[0]] + others[:2])
        self.logger.info(f"(offset, R beat, X's doorbell, X's completion, X's next grant) from the fill: {table}")
        env.check()


# 4. A command parked with replays


@pyuvm.test()
class ReviewCommandParkedWithReplays(GvTest):
    """Create of a QP that is not resident, with a 300-cycle store, while CE marks of untouched
    QPs and of an evicted valid QP miss around it, so their replays come around the create's own.
    The create must end OK and read back as the model has it, and every mark must be counted."""

    async def body(self):
        env = self.env
        bench = env.bench
        count = await setup_beyond(self)
        valid = [40, 41, 42, 43, 44, 45]
        await create_many(self, valid, tc_of=lambda qpn: 1)
        returns = watch_read_returns(env)
        used = set()
        latency = 300
        table = []
        created = []
        for round_index, lead in enumerate((-16, -8, -4, -2, 0, 2, 4, 8, 16)):
            bench.store.read_latency = None
            marked = valid[round_index % len(valid)]
            await evict(env, marked, range(2000, count))
            target = fresh_missing(env, 3000 + round_index, used)[0]
            misses = fresh_missing(env, target, used, 4) + fresh_missing(env, 1000 + round_index, used, 2)
            bench.store.read_latency = (latency, latency)
            base = bench.cycle + 14 + lead
            send_in_order(env, [(base + 3 * index, qpn, 0) for index, qpn in enumerate(misses + [marked])])
            await env.start_command(OP_CREATE, target, tc=round_index % 8)
            written = bench.cycle
            err, _ = await env.finish_command(OP_CREATE, limit=latency + 4000)
            if err != ERR_OK:
                bench.fail(f"create of QP {target} ended with {err}, expected OK")
            await env.drain(limit=6000)
            bench.store.read_latency = None
            await env.read_qp(target)
            created.append(target)
            own = [cycle - written for cycle, qpn in returns if qpn == target and cycle > written - 20]
            theirs = [cycle - written for cycle, qpn in returns if qpn in misses + [marked] and cycle > written - 40]
            table.append((lead, own[:1], sorted(theirs)))
        await finish(self, valid + created)
        self.logger.info(f"(lead, create's R beat, marks' R beats) from the CMD write: {table}")
        if not any(own and theirs and min(theirs) <= own[0] <= max(theirs) for _, own, theirs in table):
            bench.fail("no create's fill returned among the marks' fills, so the case was not reached")
        env.check()


# 5. CNP latency behind cuts of the same QP


class CnpBehindCuts(GvTest):
    """CNP of QP Z to its cut rate at the ports, behind a run of cuts, at HOLDOFF 0 and TB_SHIFT 0.

    We follow CnpToRate in test_perf. The probe is a doorbell of Z d cycles after Z's CNP. Each probe runs
    without and with the CNP, and any extra delay of its grant or stall at the port means the cut
    was not usable until d plus that delay after the CNP, which must stay within 20 cycles. The
    grant's allowance must show the cut, because the CNP went in first.
    """

    target = 20
    qp_count = 8
    sweep_interval = 3072
    offsets = range(0, 24)

    def background(self, start):
        """The cuts ahead of Z's CNP (six of QP A in consecutive cycles), the cycle of Z's CNP and the
        completions to release as (QP, cycle)."""
        return [(start + k, 0, 1) for k in range(6)], start + 6, []

    async def body(self):
        env = self.env
        bench = env.bench
        z = self.qp_count - 1
        await self.standard_setup(qp_count=self.qp_count, tb_shift=0, timer=4096, RATE_AI=0, RATE_HAI=0,
                                  ALPHA_GAIN=4, SWEEP_INTERVAL=self.sweep_interval)
        await env.configure(HOLDOFF=0, TPB=0, SLACK=0, GRANT_BYTES=8192, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF)
        enable = bench.ctrl_changed + 1
        await create_many(self, range(self.qp_count), tc_of=lambda qpn: 0)
        env.engine.configure(z, packet=64)
        completions = record_completions(env)
        doorbells = record_doorbells(env)

        def visited(first, last):
            number = max(1, -(-(first - 2 - enable) // self.sweep_interval))
            while enable + number * self.sweep_interval <= last + 2:
                if (number - 1) % self.qp_count == z:
                    return True
                number += 1
            return False

        async def trial(d, with_cnp):
            await env.modify(z, rate=0xFFFFF)
            await env.cycles(40)
            begin = bench.cycle
            for qpn, _ in self.background(0)[2]:
                await grant_out(env, qpn, packet=64, packets=1)
            env.engine.latency = NORMAL_LATENCY
            start = bench.cycle + 10
            events, cnp_at, releases = self.background(start)
            for qpn, cycle in releases:
                release_completion(env, qpn, cycle)
            if with_cnp:
                events.append((cnp_at, z, 1))
            send_in_order(env, events)
            offer = cnp_at + d
            env.engine.add_work(offer, z, packets=1)
            await env.drain(limit=4000)
            taken = [cycle for cycle, item in bench.rx_seen if item["qpn"] == z and item["cnp"] and cycle >= start]
            accept = next(cycle for cycle, qpn in doorbells if qpn == z and cycle >= offer)
            grant = next(g for c, g in bench.grants if g["qpn"] == z and g["first_valid"] >= accept)
            for qpn, cycle in releases:
                if (cycle, qpn) not in completions:
                    self.logger.info(f"d={d}: the completion of QP {qpn} was not taken at {cycle}")
            cut = taken[0] if taken else cnp_at
            return {"stall": accept - offer, "delay": grant["first_valid"] - accept, "allow": grant["allow"],
                    "d": offer - cut, "window": (begin, grant["first_valid"])}

        worst = 0
        table = []
        for d in self.offsets:
            for _ in range(3):
                base = await trial(d, False)
                handled = env.model.counters["CNP_HANDLED"]
                cuts = sum(1 for _, _, cnp in self.background(0)[0] if cnp)
                seen = await trial(d, True)
                if not visited(*base["window"]) and not visited(*seen["window"]):
                    break
            if env.model.counters["CNP_HANDLED"] != handled + cuts + 1:
                bench.fail(f"d={d}: {env.model.counters['CNP_HANDLED'] - handled} CNPs handled, expected {cuts + 1}")
            if seen["allow"] >= base["allow"]:
                bench.fail(f"d={d}: probe allowance {seen['allow']} not cut from {base['allow']}")
            late = seen["stall"] + max(0, seen["delay"] - base["delay"])
            table.append((seen["d"], base["delay"], seen["stall"], seen["delay"] - base["delay"]))
            if late:
                worst = max(worst, seen["d"] + late)
        self.logger.info(f"(d from Z's CNP, probe-to-grant without the CNP, stall, extra delay): {table}")
        self.logger.info(f"CNP to cut rate usable at the ports: {worst or 'no delay seen'} cycles")
        if worst > self.target:
            bench.fail(f"the cut rate of QP {z} was not usable until {worst} cycles after its CNP")
        await env.read_qp(z)
        await env.check_counters()


@pyuvm.test()
class ReviewCnpLatencyBehindSameQpCuts(CnpBehindCuts):
    pass


@pyuvm.test()
class ReviewCnpLatencyBehindBankCuts(CnpBehindCuts):
    """Cuts of QPs 0 to 5 in turn in every cycle from 12 cycles before Z's CNP to 12 after it, and
    QP X (6) with its completion (more work 0) two cycles and its CNP one cycle before Z's CNP.
    Which QPs share a bank is not visible at the ports, so six QPs in turn cover every bank of the
    four."""

    offsets = (0, 1, 2, 3, 4, 6, 8, 12, 16, 20)

    def background(self, start):
        x = 6
        cnp_at = start + 12
        events = [(cycle, (cycle - start) % 6, 1) for cycle in range(start, cnp_at + 13)
                  if cycle not in (cnp_at - 1, cnp_at)]
        return events + [(cnp_at - 1, x, 1)], cnp_at, [(x, cnp_at - 2)]


# 6. Visits missing with a slow store


@pyuvm.test()
class ReviewVisitsMissingSlowStore(GvTest):
    """All QPs of the large build at TB_SHIFT 10 and SWEEP_INTERVAL 96, a store that answers reads in
    1,200 cycles (beyond the 8 * SWEEP_INTERVAL the sweep needs), 64 resident QPs backlogged and a
    completion offered in every cycle for 30,000 cycles. We report the share of cycles with
    o_cpl_ready high and the visits taken. The specification sets no bound on either with such a
    store (only SWEEP_LATE after 2^22 cycles), so the test asserts progress: completions are taken
    in every 2,000 cycles, and the model and counters match at the end."""

    async def body(self):
        env = self.env
        bench = env.bench
        # Short of the full QPN space, so that out-of-range completions exist
        count = (1 << env.model.figures["qpn_bits"]) - 1024
        await env.configure(QP_COUNT=16, SWEEP_INTERVAL=96, TB_SHIFT=10)
        await self.standard_setup(qp_count=count, tb_shift=10, timer=4, SWEEP_INTERVAL=96)
        await env.configure(TPB=0, SLACK=0, HOLDOFF=1)
        qpns = list(range(64))
        await create_many(self, qpns, tc_of=lambda qpn: qpn % 8)
        env.engine.latency = (30, 30)
        bench.store.read_latency = (1200, 1200)
        span, visits, per_chunk, share = await held_completion_window(self, qpns, 30000, chunk=2000)
        self.logger.info(f"QP_COUNT {count}: o_cpl_ready high in {share:.3f} of {span} cycles, {visits} visits taken "
                         f"against {span // 96} due")
        await finish(self, qpns[:4], limit=60000)
        if min(per_chunk[:-1]) == 0:
            bench.fail(f"no completion taken in some 2,000-cycle stretch: {per_chunk}")
        env.check()


# 7. A command refused for a while


@pyuvm.test()
class ReviewCommandAfterRefusal(GvTest):
    """CMD written while o_rx_ready is low because the receive lane's share of the ordering queue is
    full. QP 40 is evicted, its slot answers reads in 600 cycles, and CNPs of it come in every cycle for
    1,200 cycles, so they queue behind its miss until the port closes. The command is written 0, 40
    or 200 cycles after the port has been low for 8 cycles, and the CNPs go on past it. Read,
    modify, create and destroy of a resident QP, and read and modify of QP 40, must each end with
    CMD_STATUS.BUSY clear within 2,000 cycles of the write."""

    bound = 2000
    slow_read = 600
    burst = 1200

    async def body(self):
        env = self.env
        bench = env.bench
        count = await setup_beyond(self)
        victim = 40
        qpns = [1, 2, 10, victim]
        await create_many(self, qpns, tc_of=lambda qpn: 1)
        slot = env.model.regs["CTX_BASE_LO"] + victim * SLOT_BYTES
        watch = Readies(env)
        table = []
        steps = [(OP_READ, 10, {}), (OP_MODIFY, 10, {"set_rate": 1, "rate": 0x80000}), (OP_DESTROY, 10, {}),
                 (OP_CREATE, 10, {"tc": 2}), (OP_READ, victim, {}), (OP_MODIFY, victim, {"set_tc": 1, "tc": 5})]
        for lead in (0, 40, 200):
            for op, qpn, fields in steps:
                bench.store.read_latency = None
                await evict(env, victim, range(2000, count))
                bench.store.read_latency = FAST_READS
                bench.store.slot_latency[slot] = self.slow_read
                start = bench.cycle + 4
                send_in_order(env, [(start + k, victim, 1) for k in range(self.burst)])
                # The port can drop for a cycle or two before the share fills, so we wait for a run of 8
                while len(watch.low_in("rx", bench.cycle - 8, bench.cycle - 1)) < 8:
                    if bench.cycle > start + self.slow_read:
                        bench.fail(f"the CNPs of evicted QP {victim} did not close the receive port within "
                                   f"{self.slow_read} cycles, so the case was not reached")
                        env.check()
                    await env.cycles(1)
                closed = bench.cycle - 8
                await env.cycles(lead)
                await env.start_command(op, qpn, **fields)
                written = bench.cycle
                low = len(watch.low_in("rx", written - 12, written))
                err, _ = await env.finish_command(op, limit=self.bound)
                took = bench.cycle - written
                left = len(bench.rx.queue)
                table.append((lead, op, qpn, closed - start, low, took, left))
                if err != ERR_OK:
                    bench.fail(f"command {op} of QP {qpn} ended with {err}")
                if took > self.bound:
                    bench.fail(f"command {op} written at {written} was done only {took} cycles later")
                while bench.rx.busy():
                    await env.cycles(1)
                del bench.store.slot_latency[slot]
                await env.drain(limit=6000)
        await finish(self, qpns)
        self.logger.info(f"(lead, op, QP, port closed from the burst's start, o_rx_ready low in the 12 cycles before "
                         f"the write, cycles to done, CNPs still to come): {table}")
        open_writes = [(lead, op, qpn) for lead, op, qpn, _, low, _, _ in table if not low]
        if open_writes:
            bench.fail(f"the receive port was open in the 12 cycles before the CMD write at (lead, op, QP) "
                       f"{open_writes}, so the case was not reached")
        env.check()
