"""Context-cache cases at the ports: tombstones, the tick wrap, victims, commands, readies and CNP latency."""

import copy

import pyuvm

import test_race
from gv_env import SLOT_BYTES, GvTest, read_int
from gv_measure import create_many
from gv_model import CTX_BITS, STATE_INVALID, TICK_MOD, ctx_unpack
from gv_regmap import ERR_OK, OP_CREATE, OP_DESTROY, OP_MODIFY, OP_READ
from gv_stimulus import (
    grant_out,
    push_out,
    quiesce,
    record_completions,
    release_completion,
    same_set,
    slot_reads,
    slot_writes,
    watch_read_returns,
)

NORMAL_LATENCY = (4, 12)


# Store contents against the model


def written_back(env, qpn):
    """True if the last AXI transfer on the slot of qpn is a write."""
    writes = slot_writes(env, qpn)
    reads = slot_reads(env, qpn)
    return bool(writes) and (not reads or writes[-1] > reads[-1])


def store_mismatch(env, qpn):
    """Why the slot of qpn differs from the model's context, or None.

    The slot holds the context as the last event left it, or as a later sweeper visit caught it
    up. The stored t_ref tells how many timer firings such a visit applied.
    """
    model = env.model
    cycle = env.bench.cycle
    base = model.regs["CTX_BASE_LO"] | model.regs["CTX_BASE_HI"] << 32
    value = env.bench.store.slot(base + qpn * SLOT_BYTES)
    if value >> CTX_BITS:
        return f"slot bits above the context are set ({value:#x})"
    seen = ctx_unpack(value)
    q = model.qp(qpn)
    if q.state == STATE_INVALID:
        if not q.created:
            return None if value == 0 else f"never created, slot {value:#x}"
        if seen["state"] != STATE_INVALID or seen["incarnation"] != q.incarnation:
            return f"state {seen['state']} inc {seen['incarnation']}, expected INVALID inc {q.incarnation}"
        return None
    probe = copy.deepcopy(q.ctx)
    timer = model.regs["TIMER"]
    ahead = (seen["t_ref"] - probe.t_ref) % TICK_MOD
    if ahead and ahead % timer == 0 and probe.t_ref + ahead <= model.tick(cycle):
        model.catch_up(probe, probe.t_ref + ahead)
    why = model.compare(seen, q, probe, cycle)
    if why and probe.np_alt is not None:
        probe.np_last, probe.np_stale = probe.np_alt
        why = model.compare(seen, q, probe, cycle)
    return why


def audit_store(env, qpns):
    """Check every written-back slot among qpns; returns how many were checked."""
    checked = 0
    for qpn in qpns:
        if not written_back(env, qpn):
            continue
        checked += 1
        why = store_mismatch(env, qpn)
        if why:
            env.bench.fail(f"slot of QP {qpn} after its write-back at cycle {slot_writes(env, qpn)[-1]}: {why}")
    return checked


class ReadyWatch:
    """Cycles in which o_rx_ready is low while the watch is on."""

    def __init__(self, bench):
        self.bench = bench
        self.active = False
        self.low = []
        bench.listeners.append(self.sample)

    def sample(self, cycle):
        if self.active and not read_int(self.bench.dut.o_rx_ready):
            self.low.append(cycle)


def enable_cycle(bench):
    """First cycle in which CTRL.ENABLE is in force, from which visits fall due."""
    return bench.ctrl_changed + 1


# 1. Destroy of a QP with its grant out, create at once


@pyuvm.test()
class CacheCreateBehindTombstone(GvTest):
    """A destroy of a BUSY QP whose grant is out, then a create of it written at once, and the
    stray completion 1 to 30 cycles after the CMD write of the create. The create must wait for the
    tombstone and end DONE with OK, and each round adds exactly one to CPL_STRAY."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=64, timer=16, SLACK=16)
        qpn = 9
        await env.create(qpn, tc=3)
        strays = 0
        for delay in (10, 10, 1, 3, 30):
            await grant_out(env, qpn, packet=512, packets=1)
            err = await env.destroy(qpn)
            if err != ERR_OK:
                bench.fail(f"destroy of busy QP {qpn} ended with {err}")
            await env.start_command(OP_CREATE, qpn, tc=delay % 8)
            written = bench.cycle
            if not release_completion(env, qpn, written + delay):
                bench.fail(f"no held completion of QP {qpn}")
            env.engine.latency = NORMAL_LATENCY
            err, _ = await env.finish_command(OP_CREATE)
            if err != ERR_OK:
                bench.fail(f"create of QP {qpn} behind its tombstone ended with {err}, expected OK")
            await env.drain()
            strays += 1
            seen = await env.apb.read("CPL_STRAY", check=False)
            if seen != strays:
                bench.fail(f"completion {delay} cycles after the create: CPL_STRAY {seen}, expected {strays}")
            await env.read_qp(qpn)
        env.engine.add_work(bench.cycle, qpn, packets=2)
        await env.drain()
        await env.check_counters()


# 2. A cut, then a CNP one tick past the wrap


class CnpPastWrap(GvTest):
    """A resident QP is cut, then gets its next CNP 2^16 + 1 ticks later at TB_SHIFT 0 with the
    sweeper running. The stored t_ref alone would make the CNP look one tick old, inside the
    hold-off, so only the sweeper's catch-up gets it handled."""

    timer = 1 << 15
    holdoff = 16

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=64, tb_shift=0, timer=self.timer)
        await env.configure(HOLDOFF=self.holdoff)
        qpn = 21
        await env.create(qpn, tc=1)
        await env.cycles(self.holdoff + 8)
        env.send_rx(qpn, cnp=1)
        await env.drain()
        if env.model.counters["CNP_HANDLED"] != 1:
            bench.fail(f"the first CNP of QP {qpn} was not handled, so nothing tests the wrap")
        cut = [cycle for cycle, item in bench.rx_seen if item["qpn"] == qpn and item["cnp"]][-1]
        at = cut + (1 << 16) + 1
        env.send_rx(qpn, cnp=1, at=at)
        while bench.cycle < at + 40:
            await env.cycles(500 if bench.cycle < at - 600 else 1)
        taken = [cycle for cycle, item in bench.rx_seen if item["qpn"] == qpn and item["cnp"]][-1]
        if taken != at:
            bench.fail(f"CNP taken at cycle {taken}, planned at {at}")
        await env.drain()
        ignored = await env.apb.read("CNP_IGN_HOLDOFF", check=False)
        done = await env.apb.read("CNP_HANDLED", check=False)
        visits = await env.apb.read("SWEEP_VISITS", check=False)
        self.logger.info(f"TIMER {self.timer}: CNPs at cycles {cut} and {taken}, CNP_HANDLED {done} "
                         f"CNP_IGN_HOLDOFF {ignored}, {visits} sweeper visits")
        if ignored:
            bench.fail("a CNP 2^16 + 1 ticks after a cut counted as ignored for hold-off")
        await env.check_counters()
        await env.read_qp(qpn)


@pyuvm.test()
class CacheCnpPastWrapLongTimer(CnpPastWrap):
    timer, holdoff = 1 << 15, 16


@pyuvm.test()
class CacheCnpPastWrapShortTimer(CnpPastWrap):
    timer, holdoff = 64, 32


@pyuvm.test()
class CacheTimerRewrite(GvTest):
    """TIMER is written from 2^15 down to 64 once its only QP has been destroyed, with CTRL.ENABLE
    set, and a create and a CNP of that QP follow. The write is legal (no QP valid, no command
    busy), so every later event must run on the new value."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=64, tb_shift=0, timer=1 << 15)
        await env.configure(HOLDOFF=16)
        qpn = 21
        steps = []
        for timer, holdoff in ((1 << 15, 16), (64, 32), (1 << 15, 16), (16, 16)):
            await env.configure(HOLDOFF=0)
            record = await env.apb.write("TIMER", timer)
            self.logger.info(f"TIMER {timer} written, PREADY at cycle {record['cycle']}")
            await env.configure(HOLDOFF=holdoff)
            steps.append(("TIMER", timer, record["cycle"]))
            await env.create(qpn, tc=1)
            steps.append(("create", timer, bench.cycle))
            await env.cycles(holdoff + 8)
            env.send_rx(qpn, cnp=1)
            await env.drain()
            await env.cycles(3 * timer if timer < 1000 else 200)
            await env.read_qp(qpn)
            steps.append(("read", timer, bench.cycle))
            await env.destroy(qpn)
            self.logger.info(f"steps so far: {steps}")
        await env.check_counters()


# 3. Full cache, a miss every cycle


@pyuvm.test()
class CacheVictimLastWords(GvTest):
    """1,280 valid QPs among 2,048 QPNs on the 1,024 lines, eight QPNs to a set, with a receive
    event in every cycle: first in turn over every QPN, then cycling over the eight QPNs of one
    set, so a victim can have had its own event a few cycles before. Reads take 4 to 16 cycles, so
    R beats bunch up back to back. Every slot whose last transfer is a write-back must hold the
    model's context."""

    async def body(self):
        env = self.env
        bench = env.bench
        qp_count = 2048
        valid = 1280
        await self.standard_setup(qp_count=qp_count, tb_shift=3, timer=64, SLACK=32)
        await env.configure(HOLDOFF=0, NP_INTERVAL=0, BYTE_THRESH=2048, TPB=0)
        await create_many(self, range(valid), tc_of=lambda qpn: qpn % 8)
        bench.store.read_latency = (4, 16)
        returns = watch_read_returns(env)
        start = bench.cycle
        misses = await env.apb.read("CACHE_MISSES", check=False)

        # Every QPN in turn, twice, CNPs and CE marks alternating
        for lap in range(2):
            for qpn in range(qp_count):
                env.send_rx(qpn, cnp=int((qpn + lap) % 2 == 0), ecn=3)

        # The eight QPNs of one set, four laps each
        sets = 0
        for first in range(0, 256, 9):
            group = [first] + same_set(env, first, 7)
            if len(group) < 8:
                continue
            sets += 1
            for lap in range(4):
                for index, qpn in enumerate(group):
                    env.send_rx(qpn, cnp=int((index + lap) % 2 == 0), ecn=3)
        events = len(bench.rx.queue)
        while bench.rx.busy():
            await env.cycles(50)
        await env.drain(limit=40000)
        bench.store.read_latency = None
        await quiesce(env)
        seen = await env.check_counters()

        beats = sorted(cycle for cycle, _ in returns if cycle >= start)
        run = best = 1
        for before, after in zip(beats, beats[1:]):
            run = run + 1 if after == before + 1 else 1
            best = max(best, run)
        checked = audit_store(env, range(valid))
        missed = seen["CACHE_MISSES"] - misses
        self.logger.info(f"{events} events, {missed} misses, {len(beats)} R beats, longest back-to-back run {best}, "
                         f"{seen['EVICTIONS']} evictions, {checked} written-back slots checked, {sets} sets cycled, "
                         f"receive stalls {bench.rx.stalls}")
        if best < 4:
            bench.fail(f"R beats never ran back to back for 4 cycles (longest run {best})")
        if missed < events // 2:
            bench.fail(f"only {missed} of {events} events missed")
        if checked < valid - env.model.figures["lines"]:
            bench.fail(f"only {checked} slots were written back last, but at most "
                       f"{env.model.figures['lines']} of {valid} contexts fit in the cache")
        for qpn in range(0, valid, 41):
            await env.read_qp(qpn)
        env.check()


# 4. Command on a missing QP, CE marks around its end


@pyuvm.test()
class CacheCommandOnMissingQp(GvTest):
    """Read, modify, destroy and create of a QP whose context is out of the cache, behind a store
    that answers in 4 to 12 cycles, with a CE mark of that QP offered in every cycle from before
    the CMD write to well after DONE. CNP requests, counters and the read-back against the model."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=1536, tb_shift=3, timer=16, SLACK=32)
        await env.configure(HOLDOFF=0, TPB=0)
        bench.store.read_latency = NORMAL_LATENCY
        victim = 37
        peers = same_set(env, victim, 5)
        for qpn in [victim] + peers:
            await env.create(qpn, tc=qpn % 8)
        around = {"before": 0, "during": 0, "after": 0}
        plan = [OP_READ, OP_MODIFY, OP_DESTROY, OP_CREATE] * 3
        for index, op in enumerate(plan):
            # At least one tick between requests keeps the CNP queue far from full
            await env.configure(NP_INTERVAL=(1, 2, 4)[index % 3])
            await push_out(env, victim, peers)
            arg, rate = 0, 0
            if op == OP_CREATE:
                arg = index % 8
            elif op == OP_MODIFY:
                arg, rate = index % 8 | 1 << 8 | 1 << 9, 0x30000 + 0x1000 * index
            await env.apb.write("CMD_QPN", victim)
            await env.apb.write("CMD_ARG", arg)
            await env.apb.write("CMD_RATE", rate)
            first = bench.cycle + 1
            for cycle in range(first, first + 240):
                env.send_rx(victim, ecn=3, at=cycle)
            reads = len(bench.axi_reads)
            written = (await env.apb.write("CMD", op))["cycle"]
            await env.finish_command(op, limit=20000)
            done = bench.cycle
            stamp = env.model.command_cycle_last
            while bench.rx.busy():
                await env.cycles(10)
            await env.drain()
            fetched = [cycle for cycle, address in bench.axi_reads[reads:]
                       if address == env.model.regs["CTX_BASE_LO"] + victim * SLOT_BYTES]
            marks = [cycle for cycle, item in bench.rx_seen if item["qpn"] == victim and cycle >= first]
            around["before"] += sum(1 for cycle in marks if cycle < written)
            around["during"] += sum(1 for cycle in marks if written <= cycle < done)
            around["after"] += sum(1 for cycle in marks if cycle >= done)
            if not fetched:
                bench.fail(f"command {op}: QP {victim} was not fetched, so it was not missing")
            if not any(cycle < written for cycle in marks) or not any(cycle >= done for cycle in marks):
                bench.fail(f"command {op}: CE marks taken from {marks[:1]} to {marks[-1:]} do not surround "
                           f"the command from {written} to DONE by {done}")
            self.logger.info(f"command {op}: CMD at {written}, stamp {stamp}, DONE seen by {done}, fill read at "
                             f"{fetched[:1]}, marks from {marks[:1]} to {marks[-1:]}")
            if op != OP_DESTROY:
                await env.read_qp(victim)
        await quiesce(env)
        await env.check_counters()
        self.logger.info(f"marks taken before the CMD write, before DONE and after it: {around}")
        env.check()


# 6. A CNP right behind a completion of its QP, 64 resident QPs


class Schedule:
    """Completions of the QP k mod count at cycle k, each followed at k + 1 by a CNP of its QP."""

    def __init__(self, env, count):
        self.env = env
        self.count = count
        self.held = {}
        self.accepted = record_completions(env)
        self.active = False
        self.cnps = 0
        self.slots = 0
        env.engine.after_grant = self.grabbed
        env.bench.cpl.source = self.completion
        env.bench.rx.source = self.cnp

    def grabbed(self, cycle, qpn):
        engine = self.env.engine
        ready, order, fields = engine.completions.pop()
        self.held[qpn] = fields

    def completion(self, cycle):
        if not self.active:
            if self.held:
                return self.held.pop(next(iter(self.held)))
            return None
        qpn = cycle % self.count
        self.slots += 1
        return self.held.pop(qpn, None)

    def cnp(self, cycle):
        if not self.active or not self.accepted or self.accepted[-1][0] != cycle - 1:
            return None
        self.cnps += 1
        return {"qpn": self.accepted[-1][1], "ecn": 0, "cnp": 1, "tc": 0, "len": 64}


@pyuvm.test()
class CacheCnpBehindCompletionEveryQp(GvTest):
    """64 resident QPs at TB_SHIFT 0 with HOLDOFF 32: in every cycle k a completion of QP k mod 64,
    and at k + 1 a CNP of the same QP, for 6,000 cycles. o_rx_ready must stay high."""

    async def body(self):
        env = self.env
        bench = env.bench
        count = 64
        await self.standard_setup(qp_count=count, tb_shift=0, timer=64, SLACK=0)
        await env.configure(HOLDOFF=32, TPB=0)
        await create_many(self, range(count), tc_of=lambda qpn: qpn % 8)
        watch = ReadyWatch(bench)
        schedule = Schedule(env, count)
        for qpn in range(count):
            env.engine.start_endless(bench.cycle, qpn, 256)
        await env.cycles(400)
        schedule.active = True
        watch.active = True
        begin = bench.cycle
        await env.cycles(6000)
        watch.active = False
        schedule.active = False
        bench.rx.source = None
        taken = [cycle for cycle, _ in schedule.accepted if begin <= cycle < begin + 6000]
        for qpn in range(count):
            env.engine.stop(qpn)
        await env.drain(limit=20000)
        await env.check_counters()
        for qpn in range(0, count, 7):
            await env.read_qp(qpn)
        self.logger.info(f"{len(taken)} completions and {schedule.cnps} CNPs in 6,000 cycles, o_rx_ready low in "
                         f"{len(watch.low)} cycles (first {watch.low[:5]})")
        if len(taken) < 5000:
            bench.fail(f"only {len(taken)} completions in 6,000 cycles, the pattern did not run")
        if watch.low:
            bench.fail(f"o_rx_ready low in {len(watch.low)} cycles with every context resident and "
                       f"HOLDOFF * 2^TB_SHIFT = 32, first at cycle {watch.low[0]}")
        env.check()


# 7. CE marks in turn over many resident QPs


@pyuvm.test()
class CacheMarksRoundRobin(GvTest):
    """A CE mark every cycle, in turn over 512 resident QPs, with NP_INTERVAL 500 ticks, i_cnp_ready
    high and the sweeper at its 96-cycle minimum: o_rx_ready stays high, and every request and
    counter matches the model."""

    async def body(self):
        env = self.env
        bench = env.bench
        count = 512
        await self.standard_setup(qp_count=count, tb_shift=2, timer=64, SLACK=0)
        await env.configure(HOLDOFF=8, NP_INTERVAL=500, SWEEP_INTERVAL=96)
        await create_many(self, range(count), tc_of=lambda qpn: qpn % 8)
        for qpn in range(count):
            env.send_rx(qpn, ecn=1)
        await env.drain()
        watch = ReadyWatch(bench)
        watch.active = True
        cycles = 12000
        for index in range(cycles):
            env.send_rx(index % count, ecn=3)
        while bench.rx.busy():
            await env.cycles(100)
        watch.active = False
        await env.drain()
        seen = await env.check_counters()
        for qpn in range(0, count, 37):
            await env.read_qp(qpn)
        self.logger.info(f"{cycles} marks, CNP_SENT {seen['CNP_SENT']}, CE_SUPP_INTERVAL {seen['CE_SUPP_INTERVAL']}, "
                         f"o_rx_ready low in {len(watch.low)} cycles")
        if watch.low:
            bench.fail(f"o_rx_ready low in {len(watch.low)} cycles with every context resident, first at "
                       f"cycle {watch.low[0]}")
        env.check()


# 8. One QP misses, then a CE mark every cycle


@pyuvm.test()
class CacheMarksAfterMiss(GvTest):
    """A QP out of the cache takes a CE mark offered in every cycle, behind a fill of 300 and then of
    1,500 cycles. The specification bounds no time for the port to open again after the fill, so
    the test checks only that o_rx_ready rises while the marks go on, and logs the time from the
    fill's R beat to the rise."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=1536, tb_shift=3, timer=16, SLACK=32)
        await env.configure(HOLDOFF=4, NP_INTERVAL=16)
        victim = 37
        peers = same_set(env, victim, 5)
        for qpn in [victim] + peers:
            await env.create(qpn, tc=qpn % 8)
        returns = watch_read_returns(env)
        watch = ReadyWatch(bench)
        results = []
        for latency in (300, 1500):
            bench.store.read_latency = NORMAL_LATENCY
            await push_out(env, victim, peers)
            bench.store.read_latency = (latency, latency)
            start = bench.cycle + 10
            length = latency + 5000
            for cycle in range(start, start + length):
                env.send_rx(victim, ecn=3, at=cycle)
            watch.low = []
            watch.active = True
            while bench.rx.busy():
                await env.cycles(50)
            watch.active = False
            end = bench.cycle
            bench.store.read_latency = NORMAL_LATENCY
            await env.drain(limit=20000)
            landed = [cycle for cycle, qpn in returns if qpn == victim and cycle >= start]
            if not landed:
                bench.fail(f"fill of {latency} cycles: QP {victim} was never fetched")
                continue
            fill = landed[0]
            low_after = [cycle for cycle in watch.low if cycle >= fill]
            rise = fill
            for cycle in low_after:
                if cycle == rise:
                    rise += 1
            after = [cycle for cycle in watch.low if cycle > rise]
            runs = []
            for cycle in after:
                if runs and cycle == runs[-1][1] + 1:
                    runs[-1][1] = cycle
                else:
                    runs.append([cycle, cycle])
            lengths = sorted(last - first + 1 for first, last in runs)
            self.logger.info(f"fill of {latency} cycles, R beat at {fill}: marks from {start} to {end}, o_rx_ready "
                             f"low in {len(after)} cycles after it first rose, in {len(runs)} runs (first "
                             f"{runs[:3]}, longest {lengths[-3:]})")
            results.append((latency, fill, len(watch.low), rise - fill))
            if rise >= end:
                bench.fail(f"fill of {latency} cycles at {fill}: o_rx_ready did not rise in the {end - fill} "
                           f"cycles of marks after it")
            await env.read_qp(victim)
        await quiesce(env)
        await env.check_counters()
        self.logger.info(f"(fill latency, R beat, low cycles, cycles from the R beat until o_rx_ready high): {results}")
        env.check()


# 5. CNP latency behind a completion, with completions of other QPs every cycle


class ProbeCompletions:
    """Completions of the probe QPs wait until released; the others go out at the engine's latency.

    A released probe completion is offered ahead of the engine's queue.
    """

    def __init__(self, env, probes):
        self.env = env
        self.probes = set(probes)
        self.held = {}
        self.release = {}
        self.offers = []
        self.watching = False
        env.engine.after_grant = self.grabbed
        env.bench.cpl.source = self.next
        env.bench.listeners.append(self.sample)

    def grabbed(self, cycle, qpn):
        if qpn in self.probes:
            _, _, fields = self.env.engine.completions.pop()
            self.held[qpn] = fields

    def next(self, cycle):
        for qpn, when in list(self.release.items()):
            if when <= cycle and qpn in self.held:
                del self.release[qpn]
                return self.held.pop(qpn)
        return self.env.engine.next_completion(cycle)

    def free(self, qpn, cycle):
        self.release[qpn] = cycle

    def sample(self, cycle):
        if not self.watching:
            return
        dut = self.env.bench.dut
        if read_int(dut.i_cpl_valid):
            self.offers.append(cycle)


class CnpBehindBusy(GvTest):
    """CNP to the first grant computed with the cut rate, j = 0 to 24 cycles behind a completion
    of its QP, with completions of 150 other QPs offered in about every cycle.

    We follow CnpToRate in test_perf: each probe runs once without the CNP and once with it, and
    any extra delay of the probe's grant means that the cut was not usable until d plus that delay
    after the CNP, where d is the probe's offset from the CNP. The background QPs are in class 1
    and their grants come back as completions 100 cycles later. Class 1 is paused from 12 cycles
    before the probe's completion until the probe is granted, so the probe never competes for a
    grant slot while the background completions granted before the pause keep coming. A probe
    late by one cycle in all is taken as noise, because the probe's grant moves by a cycle either
    way without any CNP.

    Kinds: cpl, a completion saying no more work, then a doorbell as the probe (at j = 0 the CNP
    goes ahead of the completion, which is then the probe); visit, the same with the completion in
    the cycle in which a sweeper visit of the QP falls due; cpl_db, a doorbell of the busy QP a
    cycle before its completion, which schedules the QP again, and the completion of that grant
    as the probe.
    """

    kind = "cpl"
    target = 20
    noise = 1
    background_latency = 100
    qp_count = 200
    sweep_interval = 96
    offsets = (0, 2, 4, 8, 12, 16)
    cnp_offsets = range(0, 25)

    async def body(self):
        env = self.env
        bench = env.bench
        count = self.qp_count
        await self.standard_setup(qp_count=count, tb_shift=0, timer=4096, RATE_AI=0, RATE_HAI=0,
                                  SWEEP_INTERVAL=self.sweep_interval)
        await env.configure(HOLDOFF=0, TPB=0, SLACK=0, GRANT_BYTES=8192, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF,
                            QUANTUM0=0xFFFF, QUANTUM1=0xFFFF)
        self.enable = enable_cycle(bench)
        self.probes = list(range(0, count, 4))
        background = [qpn for qpn in range(count) if qpn % 4]
        await create_many(self, range(count), tc_of=lambda qpn: 0 if qpn % 4 == 0 else 1)
        self.completions = record_completions(env)
        self.doorbells = test_race.record_doorbells(env)
        self.port = ProbeCompletions(env, self.probes)
        env.engine.latency = (self.background_latency, self.background_latency)
        for qpn in background:
            env.engine.start_endless(bench.cycle, qpn, 64)
        await env.cycles(600)

        results = {}
        table = []
        unstable = 0
        for j in self.cnp_offsets:
            for d in (self.offsets if j or self.kind == "cpl_db" else (0,)):
                # A visit may delay the probe by a different amount in each trial, so with visits the
                # probe runs again without the CNP, and the pair is run again while the two differ
                for _ in range(3):
                    base = await self.trial(j, d, False)
                    handled = env.model.counters["CNP_HANDLED"]
                    seen = await self.trial(j, d, True)
                    if env.model.counters["CNP_HANDLED"] != handled + 1:
                        bench.fail(f"{self.kind} j={j} d={d}: the CNP was not handled")
                    if self.kind != "visit":
                        break
                    again = await self.trial(j, d, False)
                    steady = abs(again["delay"] - base["delay"]) <= 1
                    base["delay"] = min(base["delay"], again["delay"])
                    if steady:
                        break
                    unstable += 1
                if seen["allow"] >= base["allow"]:
                    bench.fail(f"{self.kind} j={j} d={d}: probe allowance {seen['allow']} not cut from {base['allow']}")
                late = seen["stall"] + max(0, seen["delay"] - base["delay"])
                table.append((j, seen["d"], base["delay"], seen["stall"], seen["delay"] - base["delay"],
                              round(min(base["busy"], seen["busy"]), 2)))
                if late > self.noise:
                    results.setdefault(j, []).append(seen["d"] + late)
        self.logger.info(f"{self.kind}: (j, d, probe-to-grant without the CNP, stall, extra delay, completions "
                         f"offered per cycle) {table}")
        if unstable:
            self.logger.info(f"{self.kind}: {unstable} pairs run again for probes without the CNP that differed")
        report = {j: max(values) for j, values in results.items()}
        self.logger.info(f"{self.kind}: CNP to cut rate usable at the ports by j: {report or 'no delay seen'}")
        for j, cycles in report.items():
            if cycles > self.target:
                bench.fail(f"{self.kind} j={j}: the cut rate was not usable until {cycles} cycles after the CNP")
        busy = [row[5] for row in table]
        if min(busy) < 0.9:
            bench.fail(f"completions offered in only {min(busy):.2f} of the cycles around a CNP")

        for qpn in background:
            env.engine.stop(qpn)
        bench.set_xoff(0)
        await env.drain(limit=40000)
        await env.check_counters()
        for qpn in self.probes[:8]:
            await env.read_qp(qpn)

    def visit_due(self, qpn, after):
        """First cycle at or after after in which a visit of qpn falls due."""
        step = self.sweep_interval
        number = qpn + 1
        period = self.qp_count
        due = self.enable + number * step
        if due < after:
            laps = -(-(after - due) // (period * step))
            due += laps * period * step
        return due

    def pick(self):
        """The probe QP and the cycle of its completion."""
        now = self.env.bench.cycle
        if self.kind == "visit":
            qpn = min(self.probes, key=lambda p: self.visit_due(p, now + 120))
            return qpn, self.visit_due(qpn, now + 120)
        # Half a pass away from its visits
        middle = now + self.qp_count * self.sweep_interval // 2
        qpn = min(self.probes, key=lambda p: abs(self.visit_due(p, now) - middle))
        return qpn, None

    async def until(self, cycle):
        while self.env.bench.cycle < cycle:
            await self.env.cycles(1)

    def first_grant(self, qpn, since):
        return next(((c, g) for c, g in self.env.bench.grants if g["qpn"] == qpn and g["first_valid"] >= since),
                    None)

    async def trial(self, j, d, with_cnp):
        env = self.env
        bench = env.bench
        port = self.port
        await env.cycles(130)
        qpn, planned = self.pick()
        await env.command(OP_MODIFY, qpn, set_rate=1, rate=0xFFFFF)

        # The first grant goes out and its completion waits
        before = len(bench.grants)
        packets = 129 if (self.kind != "cpl_db" and j == 0) else 1
        env.engine.configure(qpn, packet=64)
        env.engine.add_work(bench.cycle, qpn, packets=packets)
        while not any(g["qpn"] == qpn for _, g in bench.grants[before:]):
            await env.cycles(1)
        x = planned if planned is not None else bench.cycle + 24
        if x < bench.cycle + 16:
            bench.fail(f"{self.kind}: no room before the planned completion at {x}")
        await self.until(x - 12)
        bench.set_xoff(1 << 1)
        port.offers = []
        port.watching = True

        cnp_at = x + j
        if with_cnp:
            env.send_rx(qpn, cnp=1, at=cnp_at)
        port.free(qpn, x)
        if self.kind == "cpl_db":
            env.engine.add_work(x - 1, qpn, packets=129)
        elif j:
            env.engine.add_work(cnp_at + d, qpn, packets=1)

        # The probe
        if self.kind == "cpl_db":
            while True:
                found = self.first_grant(qpn, x)
                if found is not None:
                    break
                await env.cycles(1)
            offer = max(cnp_at + d, found[0] + 1)
            port.free(qpn, offer)
            await self.until(offer + 1)
            while not [c for c, q in self.completions if q == qpn and c >= offer]:
                await env.cycles(1)
            accept = [c for c, q in self.completions if q == qpn and c >= offer][0]
        elif j:
            offer = cnp_at + d
            await self.until(offer + 1)
            while not [c for c, q in self.doorbells if q == qpn and c >= offer]:
                await env.cycles(1)
            accept = [c for c, q in self.doorbells if q == qpn and c >= offer][0]
        else:
            offer = x
            await self.until(offer + 1)
            while not [c for c, q in self.completions if q == qpn and c >= offer]:
                await env.cycles(1)
            accept = [c for c, q in self.completions if q == qpn and c >= offer][0]
        for _ in range(400):
            found = self.first_grant(qpn, accept)
            if found is not None:
                break
            await env.cycles(1)
        else:
            bench.fail(f"{self.kind} j={j} d={d}: no grant of QP {qpn} within 400 cycles of its probe at {accept}")
            env.check()
        port.watching = False
        window = max(1, accept - (x - 8))
        busy = sum(1 for c in port.offers if x - 8 <= c < accept) / window
        bench.set_xoff(0)

        # Back to idle: every later completion of the QP goes out at once
        env.engine.stop(qpn)
        while env.model.qp(qpn).node is not None:
            port.free(qpn, bench.cycle)
            await env.cycles(1)
        port.release.pop(qpn, None)
        if with_cnp:
            taken = [c for c, item in bench.rx_seen if item["qpn"] == qpn and item["cnp"] and c >= x - 20]
            if taken != [cnp_at]:
                bench.fail(f"{self.kind} j={j} d={d}: CNP taken at {taken}, planned at {cnp_at}")
        return {"stall": accept - offer, "delay": found[1]["first_valid"] - accept, "allow": found[1]["allow"],
                "d": offer - cnp_at, "busy": busy}


@pyuvm.test()
class CacheCnpBehindCompletion(CnpBehindBusy):
    kind = "cpl"


@pyuvm.test()
class CacheCnpBehindCompletionVisit(CnpBehindBusy):
    kind = "visit"
    offsets = (0, 8)


# The probe waits for the grant that the completion schedules, so it is 12 or more cycles behind
# the CNP whatever the offset asked for
@pyuvm.test()
class CacheCnpBehindCompletionDoorbell(CnpBehindBusy):
    kind = "cpl_db"
    offsets = (0, 16)


# 11. One-event lists whose fills land among events of every input and a sweeper visit


@pyuvm.test()
class CacheReplayRaceEveryInput(GvTest):
    """A QP out of the cache gets one CE mark, whose 8-cycle fill is aimed at the cycle in which a
    sweeper visit of the QP falls due, give or take three cycles. Its held completion, a doorbell,
    a CE mark and a CNP arrive from two cycles before to three after the fill's R beat. A new QP
    every 40 visits, 1,536 QPs on the 1,024 lines. Order, counters, contexts and the written-back
    slots against the model, and every QP idle at the end."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(211)
        count = 1536
        interval = 96
        fill = 8
        await self.standard_setup(qp_count=count, tb_shift=3, timer=16, SLACK=32)
        await env.configure(HOLDOFF=0, NP_INTERVAL=8, BYTE_THRESH=2048, TPB=0)
        bench.store.read_latency = NORMAL_LATENCY
        enable = enable_cycle(bench)
        returns = watch_read_returns(env)
        created = set()
        lag = 2
        rounds = []
        for round_index in range(14):
            # A QP whose visit falls due in about 3,500 cycles
            number = (bench.cycle - enable) // interval + 37
            victim = (number - 1) % count
            visit = enable + number * interval
            peers = same_set(env, victim, 5)
            for qpn in [victim] + peers:
                if qpn not in created:
                    await env.create(qpn, tc=qpn % 8)
                    created.add(qpn)
            await grant_out(env, victim, packet=512, packets=1)
            await push_out(env, victim, peers)
            offset = (-3, -2, -1, 0, 1, 2, 3)[round_index % 7]
            beat = visit + offset
            first = beat - fill - lag
            if bench.cycle > first - 20:
                self.logger.info(f"round {round_index}: QP {victim} not out of the cache by cycle {first - 20}")
                test_race.release_all(env)
                await env.drain()
                continue
            slot = env.model.regs["CTX_BASE_LO"] + victim * SLOT_BYTES
            bench.store.slot_latency[slot] = fill
            env.send_rx(victim, ecn=3, at=first)
            shape = {kind: rng.randint(-2, 3) for kind in ("cpl", "db", "ce", "cnp")}
            for kind, step in shape.items():
                test_race.offer(env, kind, victim, beat + step)
            while bench.cycle < beat + 60:
                await env.cycles(1)
            del bench.store.slot_latency[slot]
            test_race.release_all(env)
            await env.drain()
            landed = [cycle for cycle, qpn in returns if qpn == victim and cycle >= first]
            if landed:
                lag += landed[0] - beat
            rounds.append((victim, offset, landed[0] - visit if landed else None, shape))
            await env.read_qp(victim)
            if env.model.qp(victim).node is not None:
                bench.fail(f"QP {victim} still holds a node after the drain")
        bench.store.read_latency = None
        await quiesce(env)
        seen = await env.check_counters()
        checked = audit_store(env, sorted(created))
        for qpn in sorted(created):
            await env.read_qp(qpn)
        aimed = [entry for entry in rounds if entry[2] is not None and abs(entry[2]) <= 4]
        self.logger.info(f"(QP, planned R beat minus visit, seen, event offsets from the R beat) {rounds}; "
                         f"{seen['SWEEP_VISITS']} visits, {checked} written-back slots checked")
        if len(aimed) < 7:
            bench.fail(f"only {len(aimed)} of {len(rounds)} fills landed within 4 cycles of the QP's visit")
        env.check()


# 12. Miss and hit on the victim in one cycle, then the store against the model


@pyuvm.test()
class CacheMissHitVictimStore(test_race.RaceMissHitVictim):
    """RaceMissHitVictim, then both QPs of the race are pushed out of the cache, and every slot
    whose last transfer is a write-back must hold the model's context."""

    async def body(self):
        await super().body()
        env = self.env
        victim = 41
        mates = same_set(env, victim, 5)
        # The set of a QPN is only guessed, so the QPNs of both likely folds are made valid and used
        count = env.model.regs["QP_COUNT"]
        sets = env.model.figures["lines"] // 4
        for target in (victim, mates[0]):
            folds = {target + k * sets for k in range(1, 6) if target + k * sets < count}
            peers = set(same_set(env, target, 5)) | folds
            peers = sorted(peers - {victim, mates[0]})
            for qpn in peers:
                if env.model.qp(qpn).state == STATE_INVALID:
                    await env.create(qpn, tc=qpn % 8)
            if not written_back(env, target):
                await push_out(env, target, peers)
        await env.drain()
        checked = audit_store(env, range(env.model.regs["QP_COUNT"]))
        self.logger.info(f"{checked} written-back slots checked")
        for target in (victim, mates[0]):
            if not written_back(env, target):
                env.bench.fail(f"QP {target} was not written back last, so its slot was not checked")
        env.check()
