"""Order hold at the ports: when it may start, that it ends, and what holds meanwhile."""

import pyuvm
from cocotb.triggers import RisingEdge

from gv_env import SLOT_BYTES, GvTest, read_int
from gv_measure import create_many
from gv_regmap import OP_CREATE, OP_DESTROY, OP_MODIFY, OP_READ
from gv_stimulus import evict, grant_out, port_summary, quiesce, same_set, slot_reads

# Accepting cycles an event must have waited before a hold may start
HOLD_AFTER = 1024
# Cycles after a fill's R beat in which its parked list may still be replaying
REPLAY_MARGIN = 300
# The hold must be gone this long after the reads it waits for have returned. The
# specification gives no bound, so this only separates a late end from none.
END_BOUND = 4096
FAST_READS = (4, 12)
SWEEP_INTERVAL = 96


class PortWatch:
    """Per cycle: acceptances, readies, order holds, and AXI reads with their returns."""

    def __init__(self, env, strict=True):
        self.env = env
        self.strict = strict
        self.bench = env.bench
        self.accepting = 0
        self.events = []  # (cycle, accepting cycles before it, kind, qpn)
        self.holds = []  # [start, end or None]
        self.rx_low = []
        self.reads = []  # [slot qpn, AR cycle, R cycle or None]
        self.issued = {}
        self.base = env.model.regs["CTX_BASE_LO"]
        self.active = True
        self.bench.listeners.append(self.sample)

    def sample(self, cycle):
        if not self.active:
            return
        dut = self.bench.dut
        if read_int(dut.o_axi_arvalid) and read_int(dut.i_axi_arready):
            read = [(read_int(dut.o_axi_araddr) - self.base) // SLOT_BYTES, cycle, None]
            self.reads.append(read)
            self.issued.setdefault(read_int(dut.o_axi_arid), []).append(read)
        if read_int(dut.i_axi_rvalid) and read_int(dut.o_axi_rready):
            pending = self.issued.get(read_int(dut.i_axi_rid))
            if pending:
                pending.pop(0)[2] = cycle

        enabled = self.env.model.regs["CTRL"] & 1 and cycle - self.bench.ctrl_changed > 8
        if not enabled:
            return
        ports = (
            ("rx", dut.i_rx_valid, dut.o_rx_ready, dut.i_rx_qpn),
            ("cpl", dut.i_cpl_valid, dut.o_cpl_ready, dut.i_cpl_qpn),
            ("db", dut.i_db_valid, dut.o_db_ready, dut.i_db_qpn),
        )
        readies = [read_int(ready) for _, _, ready, _ in ports]
        accepted = False
        for kind, valid, ready, qpn in ports:
            if read_int(valid) and read_int(ready):
                self.events.append((cycle, self.accepting, kind, read_int(qpn)))
                accepted = True
        if not readies[0]:
            self.rx_low.append(cycle)
        held = not any(readies)
        if held and (not self.holds or self.holds[-1][1] is not None):
            self.holds.append([cycle, None])
        elif not held and self.holds and self.holds[-1][1] is None:
            self.holds[-1][1] = cycle
        if accepted:
            self.accepting += 1

    def accepting_before(self, cycle):
        for when, count, _, _ in reversed(self.events):
            if when < cycle:
                return count + 1
        return 0

    def last_return(self, qpn, since):
        """Cycle of the last R beat for the slot of qpn after since, or None while one is out."""
        answered = None
        for slot, issued, returned in self.reads:
            if slot != qpn or (returned is not None and returned < since):
                continue
            if returned is None:
                return None
            answered = returned if answered is None else max(answered, returned)
        return answered

    def may_wait(self, event, cycle):
        """True if the event can still be waiting for a read shortly before cycle.

        Its wait is the first read of its slot that returns after its acceptance, which may
        issue late while the miss slots are full. Without strict, any read will do, because
        an event of a resident QP can wait behind a lane that other misses have filled.
        """
        accepted, _, _, qpn = event
        late = cycle - 2 - REPLAY_MARGIN
        if not self.strict:
            return any(returned is None or returned >= max(accepted, late) for _, _, returned in self.reads)
        for slot, _, returned in self.reads:
            if slot == qpn and (returned is None or returned >= accepted):
                return returned is None or returned >= late
        return False

    def check_starts(self):
        """A hold starts only with an event waiting for at least HOLD_AFTER accepting cycles.

        Sweeper visits and commands are events too and are not seen at the ports, so every
        window gets one visit per SWEEP_INTERVAL cycles and two more as an allowance.
        """
        bench = self.bench
        for start, _ in self.holds:
            now = self.accepting_before(start)
            old = [
                event for event in self.events
                if event[0] < start
                and now - event[1] + (start - event[0]) // SWEEP_INTERVAL + 2 >= HOLD_AFTER
                and self.may_wait(event, start)
            ]
            if not old:
                recent = [event for event in self.events if event[0] < start][-3:]
                bench.fail(
                    f"order hold from cycle {start} with no event waiting for {HOLD_AFTER} accepting "
                    f"cycles ({now} accepting cycles so far, last events {recent})"
                )
                return

    def check_ends(self, qpns, extra=0):
        """Every hold ends within END_BOUND of the reads of qpns and of extra."""
        bench = self.bench
        for start, end in self.holds:
            returns = [self.last_return(qpn, 0) for qpn in qpns]
            if any(value is None for value in returns):
                bench.fail(f"read for {qpns} never returned, the hold from {start} cannot be judged")
                return
            limit = max([start, extra] + returns) + END_BOUND
            if end is None or end > limit:
                bench.fail(f"order hold from cycle {start} still set at {end or bench.cycle}, "
                           f"reads returned at {returns}, limit {limit}")
                return

    def summary(self):
        spans = [(start, (end or self.bench.cycle) - start) for start, end in self.holds]
        return f"{len(self.holds)} holds (start, length) {spans[:6]}, {self.accepting} accepting cycles"


async def resident_traffic(test, qpns, cycles, seed, transmit):
    """Receive events every cycle over resident QPs, with CNPs, and grants and completions."""
    env = test.env
    bench = env.bench
    rng = env.random(seed)
    watch = PortWatch(env)
    before = await env.read_counters()
    for _ in range(cycles):
        qpn = rng.choice(qpns)
        roll = rng.random()
        if roll < 0.5:
            env.send_rx(qpn, ecn=3)
        elif roll < 0.7:
            env.send_rx(qpn, cnp=1)
        else:
            env.send_rx(qpn, ecn=rng.randrange(3))
    for qpn in transmit:
        env.engine.configure(qpn, packet=rng.choice((256, 1024)))
        env.engine.add_work(bench.cycle, qpn, packets=cycles // 200)
    await env.drain(limit=cycles * 4)
    watch.active = False
    seen = await env.check_counters()
    for qpn in rng.sample(qpns, min(len(qpns), 24)):
        await env.read_qp(qpn)
    test.logger.info(f"{watch.summary()}, o_rx_ready low in {len(watch.rx_low)} cycles, "
                     f"grants {seen['GRANTS'] - before['GRANTS']}, completions "
                     f"{seen['COMPLETIONS'] - before['COMPLETIONS']}")
    if seen["CACHE_MISSES"] != before["CACHE_MISSES"]:
        bench.fail(f"{seen['CACHE_MISSES'] - before['CACHE_MISSES']} misses, so not every context was resident")
    if watch.rx_low:
        bench.fail(f"o_rx_ready low in {len(watch.rx_low)} cycles with every context resident, "
                   f"first at {watch.rx_low[:4]}")
    if watch.holds:
        bench.fail(f"order hold with every context resident: {watch.summary()}")
    if seen["COMPLETIONS"] == before["COMPLETIONS"] or seen["CNP_HANDLED"] == before["CNP_HANDLED"]:
        bench.fail("no completion or no handled CNP in the traffic")
    env.check()


@pyuvm.test()
class HoldNoneFourQps(GvTest):
    """Receive events every cycle, CNPs and completions over 4 resident QPs: no hold, o_rx_ready high."""

    async def body(self):
        env = self.env
        # QP_COUNT 4, so that sweeper visits find their contexts resident too
        await self.standard_setup(qp_count=4, tb_shift=2, timer=16, SLACK=64)
        await env.configure(HOLDOFF=8, NP_INTERVAL=16)
        qpns = list(range(4))
        await create_many(self, qpns, tc_of=lambda qpn: qpn)
        await resident_traffic(self, qpns, 6000, 81, qpns)


@pyuvm.test()
class HoldNoneManyQps(GvTest):
    """The same over 4,096 resident QPs, as many as the large build has lines."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=4096, tb_shift=4, timer=16, SLACK=64)
        await env.configure(HOLDOFF=2, NP_INTERVAL=64)
        qpns = list(range(4096))
        await create_many(self, qpns, tc_of=lambda qpn: qpn % 8)
        await resident_traffic(self, qpns, 6000, 82, env.random(83).sample(qpns, 48))


async def setup_beyond_lines(test):
    """Half again as many QPs as lines; returns a list of resident QPs and the slow QP."""
    env = test.env
    count = 3 * env.model.figures["lines"] // 2
    await env.configure(QP_COUNT=16, TB_SHIFT=5)
    await test.standard_setup(qp_count=count, tb_shift=5, timer=16, SLACK=32)
    await env.configure(HOLDOFF=1, NP_INTERVAL=4096)
    resident = list(range(64))
    slow = 100
    await create_many(test, resident + [slow], tc_of=lambda qpn: qpn % 4)
    await evict(env, slow, range(2000, count))
    env.bench.store.read_latency = FAST_READS
    return resident, slow


def background(env, resident, cycles, rng, gap_every=0, slow=None, slow_count=6):
    """CE marks and other packets of resident QPs, one a cycle or one every gap_every cycles.

    The slow QP gets a CE mark and a CNP 50 cycles in, then one event every 40 cycles.
    """
    start = env.bench.cycle + 4
    slow_at = {}
    if slow is not None:
        slow_at = {50: (3, 0), 51: (0, 1)}
        for index in range(slow_count):
            slow_at[50 + 40 * (index + 1)] = (3, int(rng.random() < 0.4))
    for index in range(cycles):
        if index in slow_at:
            ecn, cnp = slow_at[index]
            env.send_rx(slow, ecn=ecn, cnp=cnp, at=start + index)
        elif not gap_every or index % gap_every == 0:
            env.send_rx(rng.choice(resident), ecn=3 if rng.random() < 0.5 else rng.randrange(3), at=start + index)


async def finish(test, watch, qpns, limit=60000):
    env = test.env
    try:
        await env.drain(limit=limit)
    except AssertionError:
        test.logger.error(f"{watch.summary()}, {port_summary(env)}")
        raise
    watch.active = False
    env.bench.store.read_latency = None
    env.bench.store.slot_latency.clear()
    await quiesce(env)
    await env.check_counters()
    for qpn in qpns:
        await env.read_qp(qpn)
    test.logger.info(watch.summary())
    watch.check_starts()
    env.check()


async def wait_behind_fill(test, latency, gap_every):
    env = test.env
    bench = env.bench
    rng = env.random(84 + gap_every)
    resident, slow = await setup_beyond_lines(test)
    watch = PortWatch(env)
    bench.store.slot_latency[slow * SLOT_BYTES] = latency
    span = latency * (1 + gap_every) + 4000
    background(env, resident, span, rng, gap_every, slow)
    await finish(test, watch, [slow] + resident[:8], limit=span + 40000)
    watch.check_ends([slow])
    if not slot_reads(env, slow):
        bench.fail(f"QP {slow} never missed")
    env.check()
    return watch


@pyuvm.test()
class HoldStartDense(GvTest):
    """A 9,000-cycle fill under one receive event a cycle: a hold only after 1,024 accepting cycles."""

    async def body(self):
        await wait_behind_fill(self, 9000, 0)


@pyuvm.test()
class HoldStartLight(GvTest):
    """The same with one receive event every 4 cycles, so the wait is counted in accepting cycles."""

    async def body(self):
        await wait_behind_fill(self, 9000, 4)


@pyuvm.test()
class HoldEndsWithoutInput(GvTest):
    """Once a hold is raised no input is offered, and it still ends after the fill returns."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(86)
        resident, slow = await setup_beyond_lines(self)
        watch = PortWatch(env)
        latency = 9000
        bench.store.slot_latency[slow * SLOT_BYTES] = latency
        background(env, resident, latency, rng, 0, slow)
        for _ in range(latency + 2000):
            await env.cycles(1)
            if watch.holds:
                break
        if not watch.holds:
            self.logger.info("no hold was raised, so the test has nothing to release")
            bench.fail(f"no order hold within {latency + 2000} cycles of a {latency}-cycle fill")
            env.check()

        # Nothing new is offered. A receive event already presented stays presented, because
        # the parser side of the handshake must not withdraw a valid.
        bench.rx.queue.clear()
        presented = bench.rx.current
        held_at = bench.cycle
        while watch.holds[-1][1] is None and bench.cycle < held_at + latency + END_BOUND:
            await env.cycles(1)
        self.logger.info(f"queues emptied at {held_at} with {presented} presented, {watch.summary()}")
        watch.check_ends([slow])
        await finish(self, watch, [slow] + resident[:8])


@pyuvm.test()
class HoldHandBackHeld(GvTest):
    """Doorbells handed back while i_dbr_ready is low through a hold: it ends once i_dbr_ready rises."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(87)
        resident, slow = await setup_beyond_lines(self)
        # Class 1 holds one node, so further doorbells of the class are handed back
        await env.configure(NODE_QUOTA1=1)
        busy = 1
        waiting = [qpn for qpn in resident if qpn % 4 == 1 and qpn != busy]
        await grant_out(env, busy, packet=1024, packets=4)
        watch = PortWatch(env)
        latency = 6000
        bench.store.slot_latency[slow * SLOT_BYTES] = latency
        bench.dbr_ready.set(0.0)
        for qpn in waiting:
            env.engine.configure(qpn, packet=512)
            env.engine.add_work(bench.cycle, qpn, packets=2)
        background(env, resident, latency + 3000, rng, 0, slow)
        release = bench.cycle + latency + 1500
        presented = 0
        while bench.cycle < release:
            await env.cycles(1)
            presented += read_int(bench.dut.o_dbr_valid) or 0
        bench.dbr_ready.set(1.0)
        env.engine.latency = FAST_READS
        for index, (_, order, fields) in enumerate(env.engine.completions):
            env.engine.completions[index] = (bench.cycle, order, fields)
        self.logger.info(f"o_dbr_valid high for {presented} cycles with i_dbr_ready low")
        if not presented:
            bench.fail("no doorbell was handed back while i_dbr_ready was low")
        await finish(self, watch, [slow, busy] + waiting)
        self.logger.info(f"fill returned at {watch.last_return(slow, 0)}, i_dbr_ready raised at {release}")
        watch.check_ends([slow], extra=release)
        env.check()


def out_of_range(env, first, count, at, spacing, rng):
    """Completions and doorbells with QPNs at or above QP_COUNT."""
    limit = env.model.regs["QP_COUNT"]
    for index in range(count):
        qpn = limit + rng.randrange(first)
        cycle = at + spacing * index
        env.bench.logger.info(f"{'doorbell' if index % 2 else 'completion'} QP {qpn} from cycle {cycle}")
        if index % 2:
            env.bench.db.queue.append({"qpn": qpn, "at": cycle})
        else:
            env.bench.cpl.queue.append({"qpn": qpn, "tag": rng.randrange(1 << 10), "incarnation": rng.randrange(2),
                                        "tc": rng.randrange(8), "bytes": rng.randrange(4096),
                                        "more": rng.randrange(2), "at": cycle})


@pyuvm.test()
class HoldOutOfRangeTransmit(GvTest):
    """Completions and doorbells with QPN at or above QP_COUNT, without a miss and during a long one."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(88)
        resident, slow = await setup_beyond_lines(self)
        watch = PortWatch(env)

        # Without a slow read
        background(env, resident, 5000, rng)
        out_of_range(env, 200, 60, bench.cycle + 10, 70, rng)
        await env.drain(limit=20000)
        quiet_holds = list(watch.holds)

        # Behind a slow read
        latency = 7000
        bench.store.slot_latency[slow * SLOT_BYTES] = latency
        background(env, resident, latency + 4000, rng, 0, slow, 4)
        out_of_range(env, 200, 100, bench.cycle + 20, 90, rng)
        await finish(self, watch, [slow] + resident[:4])
        watch.check_ends([slow])
        if quiet_holds:
            bench.fail(f"order hold without a slow read: {quiet_holds}")
        env.check()


@pyuvm.test()
class HoldCommandWithEvents(GvTest):
    """Commands of a QP while its CE marks and CNPs arrive every cycle, so some share the command's stamp."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(89)
        await self.standard_setup(qp_count=64, tb_shift=2, timer=16, SLACK=32)
        await env.configure(HOLDOFF=2, NP_INTERVAL=0)
        target = 7
        await env.create(target, tc=2)
        await create_many(self, [8, 9])
        coincide = {}
        plan = [OP_MODIFY, OP_READ, OP_DESTROY, OP_CREATE] * 12
        for step, op in enumerate(plan):
            start = bench.cycle
            for index in range(80):
                qpn = target if index % 4 != 3 else rng.choice((8, 9))
                env.send_rx(qpn, cnp=int(rng.random() < 0.3), ecn=3, at=start + index)
            await env.cycles(10 + step % 7)
            await env.command(op, target, tc=step % 8, set_tc=1, set_rate=1, rate=0x20000 + step)
            at = env.model.command_cycle_last
            for cycle, item in bench.rx_seen:
                if item["qpn"] == target and abs(cycle - at) <= 2:
                    coincide[cycle - at] = coincide.get(cycle - at, 0) + 1
            await env.drain(limit=4000)
        await env.check_counters()
        await env.read_qp(target)
        # The block may keep o_rx_ready low around a command, so the offsets are reported only
        self.logger.info(f"receive events of the QP at offsets from the command stamp: {sorted(coincide.items())}")
        env.check()


async def random_slow(test, latency, seed):
    """Seven valid QPs in each of 40 four-way sets, so they keep evicting each other behind slow reads."""
    env = test.env
    bench = env.bench
    rng = env.random(seed)
    count = 3 * env.model.figures["lines"] // 2
    await env.configure(QP_COUNT=16, TB_SHIFT=5)
    await test.standard_setup(qp_count=count, tb_shift=5, timer=16, SLACK=32)
    await env.configure(HOLDOFF=1, NP_INTERVAL=2000, BYTE_THRESH=4096)
    valid = []
    for base in range(0, 400, 10):
        valid += [base] + same_set(env, base, 6)
    valid = sorted(set(valid))
    await create_many(test, valid, tc_of=lambda qpn: qpn % 8)
    # Only a few QPs get CE marks, so few CNP requests wait behind fills at once
    marked = rng.sample(valid, 12)
    hot = rng.sample(valid, 40)
    for qpn in hot:
        env.engine.configure(qpn, packet=rng.choice((256, 1024)))
    watch = PortWatch(env, strict=False)
    env.engine.latency = (4, 40)
    bench.store.read_latency = latency
    bench.rx.gap = 0.2
    for _ in range(16):
        for _ in range(100):
            roll = rng.random()
            if roll < 0.35:
                env.send_rx(rng.choice(marked), ecn=3)
            elif roll < 0.65:
                env.send_rx(rng.choice(valid), cnp=1)
            elif roll < 0.9:
                env.send_rx(rng.choice(valid), ecn=rng.randrange(3))
            else:
                env.send_rx(rng.randrange(count, count + 64), ecn=3, cnp=int(rng.random() < 0.3))
        for qpn in rng.sample(hot, 6):
            env.engine.add_work(bench.cycle, qpn, packets=rng.randint(1, 3))
        await env.cycles(rng.randint(500, 900))
    await finish(test, watch, hot[:20] + rng.sample(valid, 20), limit=150000)
    watch.check_ends(sorted({slot for slot, _, _ in watch.reads}))
    seen = await env.read_counters()
    test.logger.info(f"misses {seen['CACHE_MISSES']} evictions {seen['EVICTIONS']}")
    if seen["EVICTIONS"] < 100:
        bench.fail(f"only {seen['EVICTIONS']} evictions, too few to test order")
    env.check()


@pyuvm.test()
class HoldRandomSlowInOrder(GvTest):
    """Random receive and transmit traffic with every read taking 6,000 cycles."""

    async def body(self):
        await random_slow(self, (6000, 6000), 90)


@pyuvm.test()
class HoldRandomSlowJitter(GvTest):
    """The same with reads taking 2,000 to 6,000 cycles, out of order across IDs."""

    async def body(self):
        await random_slow(self, (2000, 6000), 91)


@pyuvm.test()
class HoldCommandWaits(GvTest):
    """A read written during an order hold stays busy and enters only once the hold ends."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(92)
        resident, slow = await setup_beyond_lines(self)
        watch = PortWatch(env)
        latency = 9000
        bench.store.slot_latency[slow * SLOT_BYTES] = latency
        background(env, resident, latency + 4000, rng, 0, slow)
        for _ in range(latency + 2000):
            await env.cycles(1)
            if watch.holds:
                break
        if not watch.holds:
            bench.fail(f"no order hold within {latency + 2000} cycles of a {latency}-cycle fill")
            env.check()

        await env.cycles(20)
        target = resident[3]
        await env.start_command(OP_READ, target)
        written = bench.cycle
        held = watch.holds[-1][1] is None
        await env.finish_command(OP_READ, limit=20000)
        stamp = env.model.command_cycle_last
        start, end = watch.holds[-1]
        self.logger.info(f"hold from {start} to {end}, read of QP {target} written at {written}, "
                         f"stamp at {stamp}")
        if not held:
            bench.fail(f"the hold from {start} ended at {end}, before the command was written at {written}")
        elif end is None or stamp < end - 2:
            bench.fail(f"command stamped at cycle {stamp} inside the order hold from {start} to {end}")
        await finish(self, watch, [slow, target] + resident[:8], limit=latency + 40000)
        watch.check_ends([slow])
        env.check()


@pyuvm.test()
class HoldReset(GvTest):
    """Reset in the middle of an order hold: afterwards resident traffic sees no hold and no receive stall."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(93)
        resident, slow = await setup_beyond_lines(self)
        watch = PortWatch(env)
        latency = 9000
        bench.store.slot_latency[slow * SLOT_BYTES] = latency
        background(env, resident, latency, rng, 0, slow)
        for _ in range(latency):
            await env.cycles(1)
            if watch.holds:
                break
        if not watch.holds:
            bench.fail(f"no order hold within {latency} cycles of a {latency}-cycle fill")
            env.check()
        await env.cycles(200)
        watch.active = False
        self.logger.info(f"reset at cycle {bench.cycle}, {watch.summary()}")
        if watch.holds[-1][1] is not None:
            bench.fail(f"the hold ended at {watch.holds[-1][1]}, before the reset")
        bench.store.slot_latency.clear()
        bench.assert_reset(3)
        while not bench.in_reset:
            await RisingEdge(bench.dut.i_clk)
        await env.wait_ready()

        # QP_COUNT 4, so that sweeper visits find their contexts resident too
        await self.standard_setup(qp_count=4, tb_shift=2, timer=16, SLACK=64)
        await env.configure(HOLDOFF=8, NP_INTERVAL=16)
        qpns = list(range(4))
        await create_many(self, qpns, tc_of=lambda qpn: qpn)
        await resident_traffic(self, qpns, 4000, 94, qpns)
