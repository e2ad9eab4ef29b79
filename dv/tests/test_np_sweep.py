"""Sweeper visits against the NP traffic of their QP, with the visits followed through SWEEP_VISITS."""

import heapq
import itertools

import pyuvm
from cocotb.triggers import RisingEdge

from gv_env import GvTest, read_int
from gv_measure import create_many
from gv_regmap import ERR_OK, OP_CREATE, OP_DESTROY
from gv_stimulus import VisitTracker, same_set, slot_writes

SWEEP_INTERVAL = 96


class ReceiveSchedule:
    """Receive events placed at cycles, each offered from its cycle on, and a background event in
    each remaining cycle while the background is on."""

    def __init__(self, env, background=None):
        self.bench = env.bench
        self.events = []
        self.order = itertools.count()
        self.background = background
        self.background_on = background is not None
        env.bench.rx.source = self.next

    def add(self, cycle, qpn, ecn=0, cnp=0, tag=None):
        item = {"qpn": qpn, "ecn": ecn, "cnp": cnp, "tc": 0, "len": 256, "tag": tag}
        heapq.heappush(self.events, (cycle, next(self.order), item))

    def next(self, cycle):
        if self.events and self.events[0][0] <= cycle:
            return heapq.heappop(self.events)[2]
        if self.background_on:
            return self.background(cycle)
        return None

    def busy(self):
        return bool(self.events) or self.bench.rx.busy()

    def accepted(self, tag):
        return [cycle for cycle, item in self.bench.rx_seen if item.get("tag") == tag]


async def np_setup(test, qp_count, tb_shift, qpns=None, **registers):
    """Configure, scrub, create the QPs in the order given, then enable with the visits tracked."""
    env = test.env
    await env.configure(QP_COUNT=qp_count, TB_SHIFT=tb_shift, SWEEP_INTERVAL=SWEEP_INTERVAL)
    if registers:
        await env.configure(**registers)
    err = await env.scrub()
    if err != ERR_OK:
        raise AssertionError(f"scrub failed with {err}")
    await create_many(test, range(qp_count) if qpns is None else qpns)
    tracker = VisitTracker(env)
    await tracker.poll()
    await env.configure(CTRL=1)
    return tracker


async def finish(test, tracker, schedule, qpns):
    env = test.env
    schedule.background_on = False
    while schedule.busy() or env.model.outstanding():
        await tracker.poll()
    for qpn in qpns:
        await tracker.read_qp(qpn)
    seen = await env.check_counters()
    env.check()
    return seen


def phases(accepted, dues):
    """Offsets of accepted events from the due cycle of their round's visit."""
    found = []
    for cycle in accepted:
        due = min(dues, key=lambda value: abs(value - cycle))
        found.append(cycle - due)
    return found


@pyuvm.test()
class SweepMeetsMarksAndCnps(GvTest):
    """QP 5 of 16 (TB_SHIFT 0, NP_INTERVAL 48, HOLDOFF 0) gets a CE mark and a CNP, then a second
    mark inside the interval and a second CNP, in consecutive cycles from -12 to 12 cycles of a
    visit's due cycle, in either order, while handled CNPs of QPs 1, 9 and 13 fill the remaining
    cycles. Every second mark must be suppressed, and each round ends with a read-back. The first
    event must be accepted or refused at every offset from -8 to 8 in both orders."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(150)
        qp_count = 16
        target = 5
        flooders = [1, 9, 13]
        tracker = await np_setup(self, qp_count, 0, NP_INTERVAL=48, HOLDOFF=0, TIMER=64)
        sweep_pass = qp_count * SWEEP_INTERVAL
        await tracker.run(bench.cycle + 2 * sweep_pass)

        def background(cycle):
            return {"qpn": rng.choice(flooders), "ecn": 0, "cnp": 1, "tc": 0, "len": 256}

        schedule = ReceiveSchedule(env, background)

        # Refused receive cycles can move an event off its cycle, so rounds go on, up to a limit,
        # until every offset in both orders has had its first event accepted or refused there
        wanted = [(offset, order) for offset in range(-12, 13) for order in ("mark", "cnp")]
        rng.shuffle(wanted)
        landed = set()
        refused = set()
        first_pass = len(tracker.windows) // qp_count + 1
        rounds = 0
        while rounds < 90 and (rounds < len(wanted) or not {case for case in wanted if abs(case[0]) <= 8}
                               <= landed | refused):
            left = [case for case in wanted if case not in landed | refused]
            offset, order = rng.choice(left) if left else wanted[rounds % len(wanted)]
            due = tracker.due((first_pass + rounds) * qp_count + target)
            schedule.add(due - 200, target, ecn=3, tag="early")
            kinds = [(3, 0), (0, 1), (3, 0), (0, 1)] if order == "mark" else [(0, 1), (3, 0), (0, 1), (3, 0)]
            tag = f"{order}{rounds}"
            for step, (ecn, cnp) in enumerate(kinds):
                schedule.add(due + offset + step, target, ecn=ecn, cnp=cnp, tag=tag if step == 0 else None)
            await tracker.run(due + 300)
            await tracker.read_qp(target)
            moved = schedule.accepted(tag)[0] - due - offset
            landed.add((offset + moved, order))
            refused.update((offset + step, order) for step in range(moved))
            rounds += 1
        seen = await finish(self, tracker, schedule, range(qp_count))

        missing = sorted(case for case in wanted if abs(case[0]) <= 8 and case not in landed | refused)
        self.logger.info(f"{rounds} rounds, {tracker.found} visits, widest window {tracker.widest}, first events "
                         f"landed at (offset, order) {sorted(landed)}, refused at {sorted(refused - landed)}, "
                         f"CNP_HANDLED {seen['CNP_HANDLED']}, CE_SUPP_INTERVAL {seen['CE_SUPP_INTERVAL']}")
        if missing:
            bench.fail(f"in {rounds} rounds no first event was accepted or refused at these offsets from a visit's "
                       f"due cycle: {missing}")
        if seen["CE_SUPP_INTERVAL"] < rounds:
            bench.fail(f"only {seen['CE_SUPP_INTERVAL']} marks suppressed by interval for {rounds} rounds")
        env.check()


@pyuvm.test()
class SweepStaleReadAndEviction(GvTest):
    """Small build, QP_COUNT 1,088 (TB_SHIFT 3, NP_INTERVAL 0), five valid QPs in each of 13 cache
    sets. Each victim gets a CE mark 150 cycles before its visit, which then sets np_stale. Round by
    round the victim is read a few cycles after the visit, or the other four QPs of its set get CE
    marks 0 to 24 cycles after it, with or without a mark of the victim first, so that misses push
    the victim out. Two passes. Read-backs exact, np_stale included, and write-backs of victims
    within 64 cycles of their visit must occur."""

    async def body(self):
        env = self.env
        bench = env.bench
        qp_count = 1088
        victims = list(range(12, 64, 4))
        sets = {victim: [victim] + same_set(env, victim, 4, limit=qp_count) for victim in victims}
        short = {victim: members for victim, members in sets.items() if len(members) != 5}
        if short:
            raise AssertionError(f"sets without five QPNs below {qp_count}: {short}")
        qpns = sorted(set(itertools.chain(*sets.values())))
        tracker = await np_setup(self, qp_count, 3, qpns, NP_INTERVAL=0, HOLDOFF=0)
        schedule = ReceiveSchedule(env)
        await tracker.run(bench.cycle + 6 * SWEEP_INTERVAL)

        kinds = ("read", "evict", "marked")
        rounds = []
        for sweep in range(2):
            for number, victim in enumerate(victims):
                index = sweep * qp_count + victim
                due = tracker.due(index)
                kind = kinds[(number + sweep) % 3]
                offset = 2 * (number % 13)
                others = [qpn for qpn in sets[victim] if qpn != victim]
                schedule.add(due - 150, victim, ecn=3)
                if kind == "marked":
                    schedule.add(due + offset, victim, ecn=3)
                if kind != "read":
                    for step, qpn in enumerate(others):
                        schedule.add(due + offset + 1 + step, qpn, ecn=3)
                        schedule.add(due + offset + 9 + step, qpn, ecn=3)
                if kind == "read":
                    # The CMD write comes four APB writes after the start
                    await tracker.run(due + offset - 12)
                    stamp = await read_stamped(tracker, victim)
                    rounds.append((kind, victim, due, stamp, None))
                    await tracker.run(due + 100)
                else:
                    await tracker.run(due + 100)
                    writes = slot_writes(env, victim, due - 150)
                    stamp = await read_stamped(tracker, victim)
                    rounds.append((kind, victim, due, stamp, writes[0] if writes else None))
            if sweep == 0:
                await tracker.run(tracker.due(qp_count + victims[0]) - 300)
        seen = await finish(self, tracker, schedule, [])

        near = [(victim, written - due) for kind, victim, due, _, written in rounds
                if written is not None and written - due <= 64]
        reads = [(victim, stamp - due) for kind, victim, due, stamp, _ in rounds if kind == "read"]
        written = [(victim, None if cycle is None else cycle - due) for _, victim, due, _, cycle in rounds]
        self.logger.info(f"{len(rounds)} rounds, write-backs of the victim (QP, cycles after the due cycle) "
                         f"{written}, "
                         f"reads (QP, stamp after the due cycle) {reads}, evictions {seen['EVICTIONS']}, "
                         f"misses {seen['CACHE_MISSES']}, widest window {tracker.widest}")
        if len(near) < 4:
            bench.fail(f"only {len(near)} victims written back within 64 cycles of their visit's due cycle: {near}")
        env.check()


async def read_stamped(tracker, qpn):
    """A tracked read; returns the cycle of its stamp."""
    env = tracker.env
    await tracker.read_qp(qpn)
    stamp = env.model.command_cycle_last
    return stamp


class RefusalWatch:
    """Cycles with o_rx_ready low while switched on and no command runs."""

    def __init__(self, env):
        self.env = env
        self.on = False
        self.low = []
        self.cycles = 0
        env.bench.listeners.append(self.sample)

    def sample(self, cycle):
        if not self.on or self.env.model.command is not None:
            return
        self.cycles += 1
        if not read_int(self.env.bench.dut.o_rx_ready):
            self.low.append(cycle)


@pyuvm.test()
class SweepStaleAcrossWrap(GvTest):
    """TB_SHIFT 0, QP_COUNT 32, NP_INTERVAL 4,096. QPs 1, 5, 9 and 13 get CE marks 1,000 to 9,000
    ticks apart, and now and then one 2^16 to 2^16 + 4,000 ticks after the last, where only the
    sweeper's np_stale makes it ask. Handled CNPs and CE marks of QPs 17, 21, 25 and 29, of the same
    way, fill the remaining cycles. 150,000 cycles, so the tick wraps twice, with read-backs every
    20,000 cycles. o_rx_ready must stay high outside the reads."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(160)
        qp_count = 32
        targets = [1, 5, 9, 13]
        flooders = [17, 21, 25, 29]
        tracker = await np_setup(self, qp_count, 0, NP_INTERVAL=4096, HOLDOFF=0, TIMER=1024)
        await tracker.run(bench.cycle + 400)

        # Half handled CNPs, because a flood of nothing but handled CNPs is refused receive cycles
        # for reasons of its own (SweepUnderCnpFlood)
        def background(cycle):
            cnp = int(rng.random() < 0.5)
            return {"qpn": rng.choice(flooders), "ecn": 3 - 3 * cnp, "cnp": cnp, "tc": 0, "len": 256}

        schedule = ReceiveSchedule(env, background)
        watch = RefusalWatch(env)
        watch.on = True
        end = bench.cycle + 150000
        long_gaps = []
        for qpn in targets:
            cycle = bench.cycle + rng.randrange(100, 3000)
            while cycle < end - 2000:
                schedule.add(cycle, qpn, ecn=3)
                if rng.random() < 0.12:
                    gap = (1 << 16) + rng.randrange(0, 4000)
                    long_gaps.append((qpn, cycle + gap))
                else:
                    gap = rng.randrange(1000, 9000)
                cycle += gap
        while bench.cycle < end:
            await tracker.run(min(end, bench.cycle + 20000))
            for qpn in targets:
                await tracker.read_qp(qpn)
        watch.on = False
        seen = await finish(self, tracker, schedule, range(qp_count))
        requests = {qpn: sum(1 for _, out in bench.cnp_out if out == qpn) for qpn in targets}
        self.logger.info(f"CNP requests {requests}, marks after a gap past the wrap {long_gaps}, "
                         f"o_rx_ready low in {len(watch.low)} of {watch.cycles} cycles outside reads "
                         f"(first {watch.low[:6]}), {tracker.found} visits, CE_SUPP_INTERVAL "
                         f"{seen['CE_SUPP_INTERVAL']}")
        if len([item for item in long_gaps if item[1] < end - 2000]) < 3 or not seen["CE_SUPP_INTERVAL"]:
            bench.fail(f"too few marks past the wrap ({long_gaps}) or none suppressed by interval")
        if watch.low:
            bench.fail(f"o_rx_ready low in {len(watch.low)} cycles outside reads with every context resident, "
                       f"first at {watch.low[:6]}")
        env.check()


@pyuvm.test()
class SweepEndsHoldoff(GvTest):
    """QP 5 of 8 (TB_SHIFT 0, HOLDOFF and TIMER 32, NP_INTERVAL 0) gets a CNP whose hold-off ends
    -6 to 6 cycles from its next visit's due cycle, then two CNPs two cycles apart at -6 to 6 cycles
    from that due cycle, while CE marks of QP 1, of the same way, fill the remaining cycles. The model
    decides each hold-off; read-back every round."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(170)
        qp_count = 8
        target = 5
        tracker = await np_setup(self, qp_count, 0, TIMER=32, HOLDOFF=32, NP_INTERVAL=0)
        sweep_pass = qp_count * SWEEP_INTERVAL
        await tracker.run(bench.cycle + 2 * sweep_pass)

        def background(cycle):
            return {"qpn": 1, "ecn": 3, "cnp": 0, "tc": 0, "len": 256}

        schedule = ReceiveSchedule(env, background)
        cases = [(end, offset) for end in range(-6, 7) for offset in range(-6, 7)]
        rng.shuffle(cases)
        cases = cases[:80]
        first_pass = len(tracker.windows) // qp_count + 1
        for number, (end, offset) in enumerate(cases):
            due = tracker.due((first_pass + number) * qp_count + target)
            schedule.add(due + end - 32, target, cnp=1, tag="cut")
            schedule.add(due + offset, target, cnp=1, tag="probe")
            schedule.add(due + offset + 2, target, cnp=1, tag="inside")
            await tracker.run(due + 200)
            await tracker.read_qp(target)
        seen = await finish(self, tracker, schedule, range(qp_count))
        dues = [tracker.due((first_pass + number) * qp_count + target) for number in range(len(cases))]
        probes = phases(schedule.accepted("probe"), dues)
        self.logger.info(f"{len(cases)} rounds, CNP_HANDLED {seen['CNP_HANDLED']}, CNP_IGN_HOLDOFF "
                         f"{seen['CNP_IGN_HOLDOFF']}, probe offsets {sorted(set(probes))}")
        if seen["CNP_IGN_HOLDOFF"] < len(cases) or seen["CNP_HANDLED"] < len(cases) + len(cases) // 4:
            bench.fail(f"CNP_HANDLED {seen['CNP_HANDLED']} and CNP_IGN_HOLDOFF {seen['CNP_IGN_HOLDOFF']} do not "
                       f"show both outcomes in {len(cases)} rounds")
        env.check()


@pyuvm.test()
class SweepFloodReset(GvTest):
    """The one-way flood of IncastOneWayShift0 for 6,000 cycles, then a reset in its middle. After
    the scrub and the same creates, the flood runs 12,000 cycles more: o_rx_ready never low,
    requests, counters and read-backs exact."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(180)
        heavy = list(range(0, 64, 8))
        light = list(range(4, 64, 8))

        def mark(cycle):
            group = heavy if rng.random() < 0.97 else light
            return {"qpn": rng.choice(group), "ecn": 3, "cnp": 0, "tc": 0, "len": 256}

        registers = dict(TIMER=64, HOLDOFF=0, NP_INTERVAL=0, TPB=200)
        tracker = await np_setup(self, 64, 0, **registers)
        await tracker.run(bench.cycle + 2000)
        bench.rx.source = mark
        await tracker.run(bench.cycle + 6000)
        bench.rx.source = None
        self.logger.info(f"reset at cycle {bench.cycle}, {bench.rx.accepted} receive events so far")
        bench.assert_reset(3)
        while not bench.in_reset:
            await RisingEdge(bench.dut.i_clk)
        await env.wait_ready()

        tracker = await np_setup(self, 64, 0, **registers)
        await tracker.run(bench.cycle + 2000)
        watch = RefusalWatch(env)
        watch.on = True
        schedule = ReceiveSchedule(env, mark)
        await tracker.run(bench.cycle + 12000)
        watch.on = False
        await finish(self, tracker, schedule, light + heavy)
        self.logger.info(f"after the reset o_rx_ready low in {len(watch.low)} of {watch.cycles} cycles "
                         f"(first {watch.low[:6]})")
        if watch.low:
            bench.fail(f"o_rx_ready low in {len(watch.low)} of {watch.cycles} cycles of the flood after a reset, "
                       f"first at {watch.low[:6]}")
        env.check()


@pyuvm.test()
class SweepUnderCnpFlood(GvTest):
    """QP_COUNT 4 (TB_SHIFT 4, HOLDOFF 0, NP_INTERVAL 0, SWEEP_INTERVAL 96), a handled CNP in every
    cycle for one of the four QPs for 12,000 cycles, so every visit meets cuts of its QP. o_rx_ready
    must never be low, and counters and read-backs must match the model."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(190)
        qpns = list(range(4))
        tracker = await np_setup(self, 4, 4, HOLDOFF=0, NP_INTERVAL=0)
        await tracker.run(bench.cycle + 1000)

        def flood(cycle):
            return {"qpn": rng.choice(qpns), "ecn": 0, "cnp": 1, "tc": 0, "len": 256}

        watch = RefusalWatch(env)
        watch.on = True
        schedule = ReceiveSchedule(env, flood)
        await tracker.run(bench.cycle + 12000)
        watch.on = False
        seen = await finish(self, tracker, schedule, qpns)
        self.logger.info(f"o_rx_ready low in {len(watch.low)} of {watch.cycles} cycles (first {watch.low[:8]}), "
                         f"{tracker.found} visits, CNP_HANDLED {seen['CNP_HANDLED']}")
        if watch.low:
            bench.fail(f"o_rx_ready low in {len(watch.low)} of {watch.cycles} cycles of a CNP flood over four "
                       f"resident QPs with sweeper visits, first at {watch.low[:8]}")
        env.check()


@pyuvm.test()
class SweepRandomWithEvictions(GvTest):
    """Small build, QP_COUNT 1,088 (TB_SHIFT 3, NP_INTERVAL 0, HOLDOFF 2), five valid QPs in each of
    16 cache sets, so lines are evicted all the time, reads of 20 to 200 cycles. Random receive
    events over the 80 QPs in about two cycles of three, transmit work for some of them, and a read
    24 cycles after each visit of a valid QP or, when none falls due within 300 cycles, of a random
    QP, for 60,000 cycles. Every read-back exact, np_stale included."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(200)
        qp_count = 1088
        anchors = list(range(0, 64, 4))
        qpns = sorted(set(itertools.chain(*([anchor] + same_set(env, anchor, 4, limit=qp_count)
                                            for anchor in anchors))))
        if len(qpns) != 5 * len(anchors):
            raise AssertionError(f"{len(qpns)} QPNs for {len(anchors)} sets of five")
        tracker = await np_setup(self, qp_count, 3, qpns, NP_INTERVAL=0, HOLDOFF=2)
        env.model.cnp_queue_full = lambda: False
        bench.store.read_latency = (20, 200)
        env.engine.latency = (4, 40)
        for qpn in qpns:
            env.engine.configure(qpn, packet=rng.choice((256, 1024)))

        def receive(cycle):
            if rng.random() < 0.35:
                return None
            roll = rng.random()
            cnp = int(roll < 0.15)
            ecn = 3 if 0.15 <= roll < 0.8 else rng.randrange(3)
            return {"qpn": rng.choice(qpns), "ecn": ecn, "cnp": cnp, "tc": 0, "len": 256}

        await tracker.run(bench.cycle + 4 * SWEEP_INTERVAL)
        schedule = ReceiveSchedule(env, receive)
        end = bench.cycle + 60000
        reads = []
        valid = set(qpns)
        while bench.cycle < end:
            for qpn in rng.sample(qpns, 2):
                env.engine.add_work(bench.cycle, qpn, packets=rng.randint(1, 4))

            # A read right after the next visit of a valid QP if it falls due soon, else of a random QP
            index = tracker.found
            while index % qp_count not in valid:
                index += 1
            visit_read = tracker.due(index) + 24
            if visit_read < bench.cycle + 300:
                await tracker.run(visit_read)
                qpn = index % qp_count
            else:
                await tracker.run(bench.cycle + 300)
                qpn = rng.choice(qpns)
            reads.append((qpn, await tracker.read_qp(qpn)))
        certain = sum(1 for _, (expected, _) in reads if expected is not None)
        stale = sum(1 for _, (expected, _) in reads if expected)
        while not env.engine.idle():
            await tracker.poll()
        seen = await finish(self, tracker, schedule, qpns)
        self.logger.info(f"{len(reads)} reads, {certain} with np_stale certain, {stale} of them set, "
                         f"{tracker.found} visits, "
                         f"widest window {tracker.widest}, misses {seen['CACHE_MISSES']}, evictions "
                         f"{seen['EVICTIONS']}, CE_RX {seen['CE_RX']}, CNP_HANDLED {seen['CNP_HANDLED']}, "
                         f"completions {seen['COMPLETIONS']}")
        if seen["EVICTIONS"] < 1000 or certain < len(reads) // 2 or stale < 10:
            bench.fail(f"{seen['EVICTIONS']} evictions and {certain} of {len(reads)} reads with np_stale certain, "
                       f"{stale} of them set, too few to judge")
        env.check()


@pyuvm.test()
class SweepOneQpEveryCycle(GvTest):
    """QP_COUNT 4 (TB_SHIFT 4, NP_INTERVAL 0, HOLDOFF and TIMER 64), and QP 2 takes a receive event
    in every cycle for 20,000 cycles, CE marks and CNPs that mostly fall in the hold-off. Its visits
    must keep their due times, o_rx_ready must never be low, and requests, counters and read-backs
    must match the model."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(210)
        tracker = await np_setup(self, 4, 4, NP_INTERVAL=0, TIMER=64, HOLDOFF=64)
        await tracker.run(bench.cycle + 1000)

        def receive(cycle):
            cnp = int(rng.random() < 0.3)
            return {"qpn": 2, "ecn": 3 - 3 * cnp, "cnp": cnp, "tc": 0, "len": 256}

        watch = RefusalWatch(env)
        watch.on = True
        schedule = ReceiveSchedule(env, receive)
        start = tracker.found
        await tracker.run(bench.cycle + 20000)
        watch.on = False
        late = [(number, last - tracker.due(number)) for number, (_, last) in enumerate(tracker.windows)
                if number >= start and number % 4 == 2]
        worst = max(late, key=lambda item: item[1])
        seen = await finish(self, tracker, schedule, range(4))
        self.logger.info(f"o_rx_ready low in {len(watch.low)} of {watch.cycles} cycles (first {watch.low[:8]}), "
                         f"{len(late)} visits of QP 2, the latest counted {worst[1]} cycles after its due cycle, "
                         f"CNP_HANDLED {seen['CNP_HANDLED']}, CNP_IGN_HOLDOFF {seen['CNP_IGN_HOLDOFF']}")
        if worst[1] > SWEEP_INTERVAL:
            bench.fail(f"visit {worst[0]} of QP 2 counted {worst[1]} cycles after its due cycle")
        if watch.low:
            bench.fail(f"o_rx_ready low in {len(watch.low)} of {watch.cycles} cycles with one resident QP taking a "
                       f"receive event in every cycle, first at {watch.low[:8]}")
        env.check()


@pyuvm.test()
class SweepVisitThenRecreate(GvTest):
    """QP_COUNT 16 (TB_SHIFT 2, HOLDOFF and TIMER 16, NP_INTERVAL 8). QP 5 is cut long before its
    visit, which finds its hold-off over and its CNP age past the interval. From 0 to 24 cycles after
    the visit's due cycle QP 5 is destroyed and created again, and a CNP, then two CE marks, follow
    the create at once. The CNP falls in the create's hold-off and must be ignored, the first mark
    asks for a CNP and the second must not. CE marks of QPs 1, 9 and 13 fill the remaining cycles."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(220)
        qp_count = 16
        target = 5
        flooders = [1, 9, 13]
        tracker = await np_setup(self, qp_count, 2, NP_INTERVAL=8, TIMER=16, HOLDOFF=16)
        sweep_pass = qp_count * SWEEP_INTERVAL
        await tracker.run(bench.cycle + 2 * sweep_pass)

        def background(cycle):
            return {"qpn": rng.choice(flooders), "ecn": 3, "cnp": 0, "tc": 0, "len": 256}

        schedule = ReceiveSchedule(env, background)
        first_pass = len(tracker.windows) // qp_count + 1
        offsets = list(range(0, 25, 2))
        ignored = 0
        for number, offset in enumerate(offsets):
            due = tracker.due((first_pass + number) * qp_count + target)
            schedule.add(due - 600, target, cnp=1)
            schedule.add(due - 560, target, ecn=3)
            await tracker.run(due + offset)
            before = env.model.counters["CNP_IGN_HOLDOFF"]
            for op in (OP_DESTROY, OP_CREATE):
                err, _ = await env.command(op, target)
                if err != ERR_OK:
                    raise AssertionError(f"command {op} on QP {target} ended with {err}")
            now = bench.cycle
            schedule.add(now, target, cnp=1)
            schedule.add(now, target, ecn=3)
            schedule.add(now, target, ecn=3)
            await tracker.run(now + 100)
            ignored += env.model.counters["CNP_IGN_HOLDOFF"] - before
            await tracker.read_qp(target)
        seen = await finish(self, tracker, schedule, range(qp_count))
        self.logger.info(f"{len(offsets)} rounds, {ignored} CNPs after a create ignored, CNP_HANDLED "
                         f"{seen['CNP_HANDLED']}, CNP_IGN_HOLDOFF {seen['CNP_IGN_HOLDOFF']}")
        if ignored != len(offsets):
            bench.fail(f"the model ignored {ignored} of the {len(offsets)} CNPs right after a create, so the "
                       f"test did not reach the create's hold-off")
        env.check()


@pyuvm.test()
class SweepStaleLineReused(GvTest):
    """Small build, QP_COUNT 1,088 (TB_SHIFT 3, NP_INTERVAL 0), five valid QPs in each of 7 cache
    sets. The other four QPs of a victim's set get a CE mark, then the victim one, so that none has
    np_stale set, and the victim's visit sets it. From 4 cycles after the visit's due cycle the four
    others are read, so that their fills push lines out of the set, and then the victim. No QP may
    show another's np_stale. Two passes."""

    async def body(self):
        env = self.env
        bench = env.bench
        qp_count = 1088
        victims = list(range(12, 64, 8))
        sets = {victim: [victim] + same_set(env, victim, 4, limit=qp_count) for victim in victims}
        qpns = sorted(set(itertools.chain(*sets.values())))
        if len(qpns) != 5 * len(victims):
            raise AssertionError(f"{len(qpns)} QPNs for {len(victims)} sets of five")
        tracker = await np_setup(self, qp_count, 3, qpns, NP_INTERVAL=0, HOLDOFF=0)
        schedule = ReceiveSchedule(env)
        await tracker.run(bench.cycle + 6 * SWEEP_INTERVAL)
        shown = []
        for sweep in range(2):
            for victim in victims:
                due = tracker.due(sweep * qp_count + victim)
                others = [qpn for qpn in sets[victim] if qpn != victim]
                for step, qpn in enumerate(others):
                    schedule.add(due - 300 + 8 * step, qpn, ecn=3)
                schedule.add(due - 150, victim, ecn=3)
                await tracker.run(due + 4)
                for qpn in others + [victim]:
                    expected, _ = await tracker.read_qp(qpn)
                    shown.append((qpn, expected))
            if sweep == 0:
                await tracker.run(tracker.due(qp_count + victims[0]) - 400)
        seen = await finish(self, tracker, schedule, [])
        victim_set = sum(1 for qpn, expected in shown if qpn in sets and expected)
        self.logger.info(f"{len(shown)} reads, victims certain to show np_stale {victim_set}, evictions "
                         f"{seen['EVICTIONS']}, misses {seen['CACHE_MISSES']}, widest window {tracker.widest}")
        if victim_set < len(victims):
            bench.fail(f"only {victim_set} victim reads with np_stale certain to be set")
        env.check()
