"""Measurement procedures shared by the short regression runs and the long ones."""

import heapq
import random
from collections import deque

from gv_regmap import BUILDS, NP_INTERVAL_MAX, OP_CREATE


def tpb_for(build, tb_shift, clock_mhz=600):
    """TPB (Q8.24 ticks per byte) for the build's line rate at a time base."""
    bytes_per_cycle = BUILDS[build]["gbps"] * 1e9 / 8 / (clock_mhz * 1e6)
    return round((1 << 24) / (bytes_per_cycle * (1 << tb_shift)))


def line_bytes_per_cycle(build, clock_mhz=600):
    return BUILDS[build]["gbps"] * 1e9 / 8 / (clock_mhz * 1e6)


def rate_for_interval(model, nbytes, cycles):
    """rc that paces grants of nbytes the given number of cycles apart at the configured TPB."""
    regs = model.regs
    return max(1, round(nbytes * regs["TPB"] * (1 << 20) * (1 << regs["TB_SHIFT"]) / ((1 << 24) * cycles)))


async def create_paced(test, qpns, rate_of, tc_of=lambda qpn: 0):
    """Create QPs at their own rates, writing RATE_INIT before each create that needs a new one."""
    env = test.env
    current = env.model.regs["RATE_INIT"]
    creator = Creator(env)
    for qpn in qpns:
        rate = rate_of(qpn)
        if rate != current:
            await env.configure(RATE_INIT=rate)
            current = rate
        await creator.create(qpn, tc_of(qpn))


async def watch_grant_slots(env, cycles, each_cycle=None):
    """Run for some cycles with the grant port accounted; each_cycle(cycle) adds stimulus."""
    slots = GrantSlots(env.bench)
    env.bench.listeners.append(slots)
    for _ in range(cycles):
        if each_cycle is not None:
            each_cycle(env.bench.cycle)
        await env.cycles(1)
    env.bench.listeners.remove(slots)
    return slots


async def drain_paced(env, limit, step=1000):
    """Drain after slowly paced nodes, looking at the model only every step cycles."""
    for _ in range(0, limit, step):
        if not env.model.outstanding():
            break
        await env.cycles(step)
    await env.drain()


def check_grant_slots(env, label, slots):
    """Log the account and fail on any lost grant slot."""
    bench = env.bench
    bench.logger.info(f"{label}: grant rate {slots.rate():.3f} per cycle; {slots.report()}")
    if slots.lost:
        cycle, age, qpn = slots.lost[0]
        bench.fail(f"{label}: {len(slots.lost)} idle grant cycles with a node eligible for "
                   f"{PRESENTATION_BOUND} cycles or more, first at cycle {cycle} (QP {qpn}, {age} cycles)")


class Creator:
    """Creates with two register writes each (QPN and opcode) plus the stamp read. CMD_ARG is
    written only when the class changes, because a create reads nothing else from it."""

    def __init__(self, env):
        self.env = env
        self.tc = None

    async def create(self, qpn, tc):
        env = self.env
        if tc != self.tc:
            await env.apb.write("CMD_ARG", tc & 7)
            self.tc = tc
        await env.apb.write("CMD_QPN", qpn)
        record = await env.apb.write("CMD", OP_CREATE)
        if record["expected_error"]:
            raise AssertionError(f"create of QP {qpn} refused: {record['note']}")
        return await env.finish_command(OP_CREATE)


async def create_many(test, qpns, tc_of=lambda qpn: 0, read_back=False):
    """Create QPs, optionally reading each back."""
    env = test.env
    creator = Creator(env)
    for qpn in qpns:
        await creator.create(qpn, tc_of(qpn))
        if read_back:
            await env.read_qp(qpn)


async def rx_throughput(test, qp_count, cycles, seed):
    """Random receive events every cycle over resident QPs; returns the stall count."""
    env = test.env
    # The sweep rule needs a longer tick above 1,024 QPs
    tb_shift = 2 if qp_count <= 1024 else 4
    await test.standard_setup(qp_count=max(qp_count, 16), tb_shift=tb_shift, timer=16)
    await env.configure(HOLDOFF=8, NP_INTERVAL=min(4 * qp_count + 64, NP_INTERVAL_MAX))
    await create_many(test, range(qp_count))
    rng = random.Random(seed)
    # Warm every line, then measure
    for qpn in range(qp_count):
        env.send_rx(qpn, ecn=1)
    await env.drain()
    before = env.bench.rx.stalls
    for _ in range(cycles):
        qpn = rng.randrange(qp_count)
        roll = rng.random()
        if roll < 0.6:
            env.send_rx(qpn, ecn=3)
        elif roll < 0.8:
            env.send_rx(qpn, cnp=1)
        else:
            env.send_rx(qpn, ecn=rng.randrange(3))
    await env.drain(limit=cycles * 4)
    await env.check_counters()
    return env.bench.rx.stalls - before


async def rx_cut_throughput(test, qp_count, cycles, seed):
    """Receive events every cycle with bursts of CNPs on consecutive QPs, so that cuts of
    different QPs run back to back; returns the stall count and the CNPs handled."""
    env = test.env
    tb_shift = 2 if qp_count <= 1024 else 4
    holdoff = max(1, 32 >> tb_shift)
    await test.standard_setup(qp_count=max(qp_count, 16), tb_shift=tb_shift, timer=16)
    await env.configure(HOLDOFF=holdoff, NP_INTERVAL=min(4 * qp_count + 64, NP_INTERVAL_MAX))
    await create_many(test, range(qp_count))
    rng = random.Random(seed)
    for qpn in range(qp_count):
        env.send_rx(qpn, ecn=1)
    await env.drain()
    before = env.bench.rx.stalls
    handled_before = await env.apb.read("CNP_HANDLED", check=False)

    # A QP sees its next CNP only after the hold-off and one tick more, so every CNP is handled
    burst = min(qp_count, 32)
    spacing = (holdoff + 2) << tb_shift
    gap = max(8, spacing - burst)
    next_cnp = 0
    sent_cnps = 0
    sent = 0
    while sent < cycles:
        for _ in range(burst):
            env.send_rx(next_cnp, cnp=1)
            next_cnp = (next_cnp + 1) % qp_count
            sent_cnps += 1
        for _ in range(gap):
            qpn = rng.randrange(qp_count)
            env.send_rx(qpn, ecn=3 if rng.random() < 0.7 else rng.randrange(3))
        sent += burst + gap
    await env.drain(limit=sent * 4)
    await env.check_counters()
    handled = await env.apb.read("CNP_HANDLED", check=False) - handled_before
    return env.bench.rx.stalls - before, handled, sent_cnps


async def pacing_accuracy(test, rate, packet, packets, tb_shift=2, tpb_divisor=1):
    """Backlogged QP at a fixed rc; returns the achieved rate over the expected one.

    A TPB divisor above one paces against a faster line, so a low rate runs in fewer cycles.
    """
    env = test.env
    build = env.model.build
    tpb = tpb_for(build, tb_shift) // tpb_divisor
    line = (1 << 24) / (tpb << tb_shift)
    # RATE_MAX goes up before RATE_INIT, so a run after a slower one keeps the rate rules
    await test.standard_setup(qp_count=16, timer=64, tb_shift=tb_shift, RATE_AI=0, RATE_HAI=0,
                              RATE_MIN=1, RATE_MAX=0xFFFFF, RATE_INIT=rate)
    await env.configure(RATE_MAX=rate, TPB=tpb, SLACK=64, ALLOW_MIN=packet,
                        BYTE_THRESH=0xFFFFFF)
    await env.create(1)
    env.engine.latency = (6, 6)
    env.engine.configure(1, packet=packet)
    env.engine.add_work(env.bench.cycle, 1, packets=packets)
    limit = int(packets * packet / (line * rate / (1 << 20)) * 1.2) + 5000
    await env.drain(limit=limit)
    grants = env.engine.qp(1).grants

    # The first completion may raise t_next to now - SLACK, which lets the QP catch up for
    # up to SLACK ticks, so we measure from the first grant after that window.
    settle = grants[0][0] + 2 * (env.model.regs["SLACK"] << tb_shift)
    first = next((index for index, (cycle, _) in enumerate(grants) if cycle >= settle), None)
    if first is None or len(grants) - first < 10:
        raise AssertionError(f"only {len(grants)} grants, too few to measure past the catch-up")
    start = grants[first][0]
    span = grants[-1][0] - start
    sent = sum(nbytes for _, nbytes in grants[first:-1])
    achieved = sent / span / line
    expected = rate / (1 << 20)
    await env.check_counters()
    return achieved / expected, sent // packet


WHEEL_PERIOD = 1024


async def one_slot_grants(test, nodes, tb_shift):
    """Give nodes QPs a node each, all due in one level-1 slot of the wheel, and account for the
    grant port while they fall due."""
    env = test.env
    bench = env.bench
    model = env.model
    await test.standard_setup(qp_count=nodes, tb_shift=tb_shift, timer=64, RATE_AI=0, RATE_HAI=0, RATE_MIN=1)

    # With TPB at one cycle per byte at the line rate, a completion's byte count sets how many
    # cycles after its acceptance the QP's next node falls due. The first grants carry up to
    # 65,534 bytes to allow for that.
    await env.configure(TPB=1 << (24 - tb_shift), GRANT_BYTES=0xFFFF, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF,
                        SLACK=0, HOLDOFF=64)
    await create_many(test, sorted(range(nodes), key=lambda qpn: qpn % 8), tc_of=lambda qpn: qpn % 8)
    env.engine.latency = (4, 12)
    for qpn in range(nodes):
        env.engine.configure(qpn, packet=64)

    # Half the QPs due in one cycle, the others spread over the slot
    slot = bench.cycle // WHEEL_PERIOD + nodes * 5 // WHEEL_PERIOD + 4
    base = slot * WHEEL_PERIOD

    def due_of(qpn):
        return base + 200 if qpn % 2 == 0 else base + 64 + (qpn * 7) % 896

    def stretched(cycle):
        fields = env.engine.next_completion(cycle)
        if fields is not None:
            fields["bytes"] = due_of(fields["qpn"]) - cycle
        return fields

    bench.cpl.source = stretched
    for qpn in range(nodes):
        env.engine.add_work(bench.cycle, qpn, packets=1)
    while not env.engine.idle() or any(model.qps[qpn].node is not None for qpn in range(nodes)):
        await env.cycles(50)
    bench.cpl.source = bench._engine_completion
    dues = [int(model.qps[qpn].ctx.t_next * (1 << model.regs["TB_SHIFT"])) for qpn in range(nodes)]
    outside = [(qpn, due) for qpn, due in enumerate(dues) if due // WHEEL_PERIOD != slot]
    bench.logger.info(f"next due cycles from {min(dues)} to {max(dues)}, slot {slot} from cycle {base}, "
                      f"completions done by cycle {bench.cycle}")
    if outside:
        bench.fail(f"test defect: {len(outside)} QPs fall due outside slot {slot}, first {outside[:4]}")
    env.check()

    # A doorbell each. A node due two periods or more ahead waits in level 1. The grants are
    # 64 bytes again, because an allowance many quanta long leaves every class without credit
    # for the DWRR rounds that earn it back.
    await env.configure(GRANT_BYTES=64)
    await env.cycles(100)
    first = bench.cycle
    for qpn in range(nodes):
        env.engine.add_work(bench.cycle, qpn, packets=1)
    while any(model.qps[qpn].node is None for qpn in range(nodes)):
        await env.cycles(50)
    bench.logger.info(f"{nodes} doorbells taken from cycle {first} to about {bench.cycle}, "
                      f"doorbell stalls {bench.db.stalls}")
    if bench.cycle >= base - 2 * WHEEL_PERIOD:
        bench.fail(f"test defect: the doorbells took until cycle {bench.cycle}, too close to slot {slot}")
    env.check()

    await env.cycles(base - bench.cycle - 64)
    granted = len(bench.grants)
    slots = await watch_grant_slots(env, WHEEL_PERIOD + nodes + 1024)
    check_grant_slots(env, f"{nodes} nodes due in one level-1 slot", slots)
    left = [qpn for qpn in range(nodes) if model.qps[qpn].node is not None and not model.qps[qpn].node.granted]
    by_class = {tc: sum(1 for qpn in left if qpn % 8 == tc) for tc in range(8)}
    granted_by_class = {tc: sum(1 for _, grant in bench.grants[granted:] if grant["tc"] == tc)
                        for tc in range(8)}
    bench.logger.info(f"grants in the window by class {granted_by_class}, nodes left by class {by_class}")
    if left:
        bench.fail(f"{len(left)} nodes not granted {slots.cycles} cycles into their slot, first QP {left[0]}")
    if len(bench.grants) - granted < nodes:
        bench.fail(f"only {len(bench.grants) - granted} grants for {nodes} nodes")
    await env.drain(limit=40000)
    for qpn in (0, 1, nodes // 2 + 3, nodes - 1):
        await env.read_qp(qpn)
    await env.check_counters()


# Closed loop of two senders into one RED port, shared by the block's run and the model's run

RECEIVER_OFFSET = 100
LEVEL_PERIOD = 16


def queue_level(bottleneck, cycle):
    return max(0.0, bottleneck.level - (cycle - bottleneck.last) * bottleneck.rate)


class ModelLoop:
    """The loop closed around the reference model alone, with an ideal scheduler.

    A node is granted in the first cycle it is eligible (one grant a cycle), the engine
    answers after a fixed latency, marks and CNPs reach the model one receive event a
    cycle, and a CNP request leaves a few cycles after its mark.
    """

    def __init__(self, build, regs, bottleneck, senders, starts, feedback_delay, packet,
                 grant_latency=4, completion_latency=8, request_latency=4):
        from gv_model import GvModel
        from gv_regmap import ERR_OK, OP_CREATE

        self.model = GvModel(build)
        self.model.regs.update(regs)
        self.bottleneck = bottleneck
        self.senders = senders
        self.starts = dict(zip(senders, starts))
        self.delay = feedback_delay
        self.packet = packet
        self.grant_latency = grant_latency
        self.completion_latency = completion_latency
        self.request_latency = request_latency
        self.cycle = 0
        self.last_grant = -1
        self.receive = deque()
        self.events = []  # (cycle, order, kind, qpn, value)
        self.order = 0
        self.grants = {qpn: [] for qpn in senders}
        self.rates = {qpn: [] for qpn in senders}  # (cycle, rc) after each cut or completion
        self.levels = []  # (cycle, bytes queued at the port)
        for qpn in [*senders, *(qpn + RECEIVER_OFFSET for qpn in senders)]:
            self.model.command_start(0, OP_CREATE, qpn, 0, 0)
            self.model.command_done(0, ERR_OK, self.model.stamp_of(0))

    def _at(self, cycle, kind, qpn, value=0):
        heapq.heappush(self.events, (cycle, self.order, kind, qpn, value))
        self.order += 1

    def _eligible(self, node):
        scale = 1 << self.model.regs["TB_SHIFT"]
        due = node.due * scale
        return max(node.since, -(-due.numerator // due.denominator))

    def run(self, cycles):
        model = self.model
        for qpn, start in self.starts.items():
            self._at(start, "doorbell", qpn)
        end = self.cycle + cycles
        while self.cycle < end:
            cycle = self.cycle
            for qpn in self.bottleneck.due_marks(cycle):
                self.receive.append((qpn + RECEIVER_OFFSET, 0))
            while self.events and self.events[0][0] <= cycle:
                _, _, kind, qpn, value = heapq.heappop(self.events)
                if kind == "cnp":
                    self.receive.append((qpn, 1))
                elif kind == "request":
                    model.cnp_request_out(cycle, qpn)
                    self._at(cycle + self.delay, "cnp", qpn - RECEIVER_OFFSET)
                elif kind == "grant":
                    self._grant(cycle, qpn)
                elif kind == "completion":
                    model.completion(cycle, qpn, 0, model.qps[qpn].incarnation, 0, value, 1)
                    self.rates[qpn].append((cycle, model.qps[qpn].ctx.rc))
                elif kind == "doorbell":
                    model.doorbell(cycle, qpn)
            if self.receive:
                qpn, cnp = self.receive.popleft()
                before = model.qps[qpn].cnp_due
                model.rx_event(cycle, qpn, 3, cnp, 0, self.packet)
                if model.qps[qpn].cnp_due > before:
                    self._at(cycle + self.request_latency, "request", qpn)
                if cnp:
                    self.rates[qpn].append((cycle, model.qps[qpn].ctx.rc))
            if cycle % LEVEL_PERIOD == 0:
                self.levels.append((cycle, queue_level(self.bottleneck, cycle)))
            for qpn in self.senders:
                node = model.qps[qpn].node
                if node is not None and not node.granted and not getattr(node, "queued", False):
                    node.queued = True
                    self._at(max(cycle + 1, self._eligible(node) + self.grant_latency), "grant", qpn)
            self.cycle += 1

    def _grant(self, cycle, qpn):
        model = self.model
        if cycle <= self.last_grant:
            self._at(self.last_grant + 1, "grant", qpn)
            return
        self.last_grant = cycle
        node = model.qps[qpn].node
        model.grant(cycle, cycle, qpn, 0, node.incarnation, 0, node.allow_hi)
        count = max(1, -(-node.allow_hi // self.packet))
        self.bottleneck.send(cycle, qpn, self.packet, count)
        self.grants[qpn].append((cycle, count * self.packet))
        self._at(cycle + self.completion_latency, "completion", qpn, count * self.packet)


# A lone eligible node must be offered within this many cycles
PRESENTATION_BOUND = 16


class GrantSlots:
    """Where the grant port's cycles go, judged from the ports and the model.

    Every cycle is a grant, a CNP request or idle. An idle cycle is split by the age of
    the oldest node the model holds eligible and not granted, with its class and whether
    that class was paused. An idle cycle in which a node of an unpaused class has been
    eligible for the presentation bound or longer is a lost grant slot.
    """

    AGES = (0, 8, 16, 32)

    def __init__(self, bench):
        self.bench = bench
        self.cycles = 0
        self.grant = 0
        self.cnp = 0
        self.idle = 0
        self.idle_by_age = {age: 0 for age in self.AGES}
        self.idle_no_node = 0
        self.idle_paused = 0
        self.idle_classes = {}
        self.cnp_over_eligible = 0
        self.samples = []  # (cycle, oldest age, qpn) of idle cycles past 16
        self.lost = []  # (cycle, age, qpn) of lost grant slots
        self.stalls_before = (bench.cpl.stalls, bench.db.stalls)
        self.reads_before = len(bench.axi_reads)

    def _unpaused_since(self, tc, cycle):
        """Cycle from which class tc has been unpaused, or None while its pause bit is set."""
        since = 0
        value = 0
        for when, xoff in self.bench.xoff_log:
            if when > cycle:
                break
            if value >> tc & 1 and not xoff >> tc & 1:
                since = when
            value = xoff
        return None if value >> tc & 1 else since

    def oldest_eligible(self, cycle):
        """Oldest eligible node of any class and of an unpaused class, each (eligible, QP, class).

        A class that was paused counts its nodes as eligible from its resume at the earliest.
        """
        model = self.bench.model
        scale = 1 << model.regs["TB_SHIFT"]
        free = {}
        best = None
        best_free = None
        for q in model.qps.values():
            node = q.node
            if node is None or node.granted or q.deferred is not None:
                continue
            latest = (node.due + node.due_err) * scale
            eligible = max(node.since, -(-latest.numerator // latest.denominator))
            if eligible > cycle:
                continue
            if best is None or eligible < best[0]:
                best = (eligible, q.qpn, node.tc)
            if node.tc not in free:
                free[node.tc] = self._unpaused_since(node.tc, cycle)
            if free[node.tc] is None:
                continue
            eligible = max(eligible, free[node.tc])
            if best_free is None or eligible < best_free[0]:
                best_free = (eligible, q.qpn, node.tc)
        return best, best_free

    def __call__(self, cycle):
        bench = self.bench
        self.cycles += 1
        if bench.gnt.valid_now:
            self.grant += 1
            return
        if bench.cnp.valid_now:
            self.cnp += 1
            if self.oldest_eligible(cycle)[0] is not None:
                self.cnp_over_eligible += 1
            return
        self.idle += 1
        oldest, oldest_free = self.oldest_eligible(cycle)
        if oldest is None:
            self.idle_no_node += 1
            return
        eligible, qpn, tc = oldest
        age = cycle - eligible
        for limit in self.AGES:
            if age >= limit:
                self.idle_by_age[limit] += 1
        self.idle_classes[tc] = self.idle_classes.get(tc, 0) + 1
        if bench.paused(tc, cycle):
            self.idle_paused += 1
        if age >= 16 and len(self.samples) < 20:
            self.samples.append((cycle, age, qpn))
        if oldest_free is not None and cycle - oldest_free[0] >= PRESENTATION_BOUND:
            self.lost.append((cycle, cycle - oldest_free[0], oldest_free[1]))

    def rate(self):
        return self.grant / max(1, self.cycles)

    def report(self):
        ages = ", ".join(f"eligible {age}+ cycles {count}" for age, count in self.idle_by_age.items())
        return (f"{self.cycles} cycles: {self.grant} with a grant offer, {self.cnp} with a CNP request "
                f"({self.cnp_over_eligible} of them over an eligible node), {self.idle} idle: "
                f"{self.idle_no_node} with no eligible node, {ages}, classes {self.idle_classes}, "
                f"paused {self.idle_paused}, lost slots {len(self.lost)}; completion and doorbell port "
                f"stalls {self.bench.cpl.stalls - self.stalls_before[0]} and "
                f"{self.bench.db.stalls - self.stalls_before[1]}, context reads "
                f"{len(self.bench.axi_reads) - self.reads_before}; first idle cycles past 16 "
                f"(cycle, age, QP): {self.samples}")
