"""CE incast over QPs spread across twice as many QPNs as cache lines, with transmit work and commands."""

import pyuvm

from gv_env import GvTest, read_int
from gv_measure import create_many
from gv_regmap import ERR_OK, OP_READ
from gv_stimulus import VisitTracker, port_summary, quiesce

INCAST_QPS = 48
READS = (50, 300)
# An NP update made by a fill or a sweeper visit reaches the NP array within this many cycles
NP_POST_BOUND = 48
# Longest time a transmit input may stay closed, or a completion or doorbell wait, under the
# incast: one fill at the slowest read, the posted update behind it and some pipeline margin
PORT_LIMIT = READS[1] + NP_POST_BOUND + 64
COMMAND_LIMIT = 2 * PORT_LIMIT


class ReadyWatch:
    """Closed transmit inputs and the wait of every offered completion and doorbell."""

    def __init__(self, env):
        self.bench = env.bench
        self.cycles = 0
        self.low = {"cpl": 0, "db": 0, "rx": 0}
        self.run = {"cpl": 0, "db": 0}
        self.longest = {"cpl": (0, None), "db": (0, None)}
        self.wait = {"cpl": 0, "db": 0}
        self.worst = {"cpl": (0, None), "db": (0, None)}
        self.accepted = {"cpl": 0, "db": 0}
        self.limit = None
        self.active = True
        self.bench.listeners.append(self.sample)

    def sample(self, cycle):
        if not self.active:
            return
        dut = self.bench.dut
        self.cycles += 1
        rx_ready = read_int(dut.o_rx_ready)
        self.low["rx"] += not rx_ready
        for name, valid, ready in (("cpl", dut.i_cpl_valid, dut.o_cpl_ready),
                                   ("db", dut.i_db_valid, dut.o_db_ready)):
            is_ready = read_int(ready)
            self.low[name] += not is_ready

            # A cycle with all three inputs closed may belong to an order hold, so it neither
            # counts nor ends a closed run
            if is_ready:
                self.run[name] = 0
            elif rx_ready or read_int(dut.o_cpl_ready) or read_int(dut.o_db_ready):
                self.run[name] += 1
                if self.run[name] > self.longest[name][0]:
                    self.longest[name] = (self.run[name], cycle)

            if read_int(valid):
                if is_ready:
                    self.accepted[name] += 1
                    self.wait[name] = 0
                else:
                    self.wait[name] += 1
                    if self.wait[name] > self.worst[name][0]:
                        self.worst[name] = (self.wait[name], cycle - self.wait[name] + 1)

            # Stop at the first breach, because a closed port only lets the backlog grow
            if self.limit is not None and self.run[name] > self.limit:
                self.bench.fail(f"cycle {cycle}: {'o_cpl_ready' if name == 'cpl' else 'o_db_ready'} low for "
                                f"{self.run[name]} cycles outside possible order holds, limit {self.limit}; "
                                f"{self.summary()}")
                self.limit = None
            elif self.limit is not None and self.wait[name] > self.limit:
                self.bench.fail(f"cycle {cycle}: {'completion' if name == 'cpl' else 'doorbell'} offered for "
                                f"{self.wait[name]} cycles, limit {self.limit}; {self.summary()}")
                self.limit = None

    def summary(self):
        return (f"over {self.cycles} cycles: o_cpl_ready low in {self.low['cpl']}, o_db_ready in "
                f"{self.low['db']}, o_rx_ready in {self.low['rx']}; longest closed run (end) "
                f"completion {self.longest['cpl']}, doorbell {self.longest['db']}; longest wait of an "
                f"offer completion {self.worst['cpl']}, doorbell {self.worst['db']}; accepted "
                f"{self.accepted['cpl']} completions and {self.accepted['db']} doorbells")


async def setup_incast(test, **extra):
    """Twice as many QPNs as cache lines, 48 of them valid at random places."""
    env = test.env
    lines = env.model.figures["lines"]
    tb_shift = 4 if env.bench.build == "small" else 5

    # QP_COUNT is lowered first so that every write keeps the sweep rule
    await env.configure(QP_COUNT=16, TB_SHIFT=tb_shift)
    await env.configure(QP_COUNT=2 * lines, SWEEP_INTERVAL=96, NP_INTERVAL=0, TPB=50, HOLDOFF=8)
    if extra:
        await env.configure(**extra)
    err = await env.scrub()
    if err != ERR_OK:
        raise AssertionError(f"scrub failed with {err}")
    await env.configure(CTRL=1)
    rng = env.random(120)
    qpns = sorted(rng.sample(range(2 * lines), INCAST_QPS))
    await create_many(test, qpns, tc_of=lambda qpn: qpn % 8)

    # The block's CNP queue takes at most one request a cycle and, with i_cnp_ready high and
    # no pause, gives one a cycle, so it never fills. The model's own level also counts marks
    # still waiting behind fills, and it would call the outcome open.
    env.model.cnp_queue_full = lambda: False
    return qpns


def start_incast(env, qpns, rng):
    """A CE mark for one of the QPs offered in every cycle until the returned switch is cleared."""
    switch = {"on": True}

    def mark(cycle):
        if not switch["on"]:
            return None
        return {"qpn": rng.choice(qpns), "ecn": 3, "cnp": 0, "tc": rng.randrange(8), "len": 1024}

    env.bench.rx.source = mark
    return switch


async def transmit_work(env, qpns, rng, cycles, every=100, count=3, each_period=None):
    """Work for count of the QPs every so many cycles; each_period(index) runs after each."""
    bench = env.bench
    start = bench.cycle
    for index in range(cycles // every):
        for qpn in rng.sample(qpns, count):
            env.engine.add_work(bench.cycle, qpn, packets=rng.randint(1, 6))
        if each_period is not None:
            await each_period(index)
        while bench.cycle < start + (index + 1) * every:
            await env.cycles(1)


async def finish(test, switch, qpns, limit=80000):
    env = test.env
    bench = env.bench
    switch["on"] = False
    try:
        await env.drain(limit=limit)
    except AssertionError:
        test.logger.error(port_summary(env))
        raise
    bench.store.read_latency = None
    await quiesce(env)
    seen = await env.check_counters()
    for qpn in qpns:
        await env.read_qp(qpn)
    test.logger.info(f"CE_RX {seen['CE_RX']} CNP_SENT {seen['CNP_SENT']} suppressed by interval "
                     f"{seen['CE_SUPP_INTERVAL']}, full {seen['CE_SUPP_FULL']}, invalid {seen['CE_SUPP_INVALID']}; "
                     f"misses {seen['CACHE_MISSES']} evictions {seen['EVICTIONS']} completions "
                     f"{seen['COMPLETIONS']} grants {seen['GRANTS']}")
    if seen["CNP_SENT"] + seen["CE_SUPP_INVALID"] != seen["CE_RX"]:
        bench.fail(f"CE_RX {seen['CE_RX']} but CNP_SENT {seen['CNP_SENT']} and CE_SUPP_INVALID "
                   f"{seen['CE_SUPP_INVALID']} with NP_INTERVAL 0 and a queue that never fills")
    env.check()
    return seen


@pyuvm.test()
class IncastPortsOpen(GvTest):
    """A CE mark every cycle over 48 QPs, with work for three of them every 100 cycles and a read
    command every 2,000: completions, doorbells and commands keep moving."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(121)
        qpns = await setup_incast(self)
        for qpn in qpns:
            env.engine.configure(qpn, packet=1024)
        bench.store.read_latency = READS
        watch = ReadyWatch(env)
        watch.limit = PORT_LIMIT
        switch = start_incast(env, qpns, rng)
        commands = []

        async def read_command(index):
            if index % 20 != 10:
                return
            self.logger.info(f"cycle {bench.cycle}: {watch.summary()}, {len(bench.axi_reads)} AXI reads")
            qpn = rng.choice(qpns)
            await env.start_command(OP_READ, qpn)
            written = bench.cycle
            await env.finish_command(OP_READ, limit=20000)
            commands.append((bench.cycle - written, written, qpn))
            if bench.cycle - written > COMMAND_LIMIT:
                bench.fail(f"a read of QP {qpn} written at cycle {written} took {bench.cycle - written} cycles, "
                           f"limit {COMMAND_LIMIT}")
                env.check()

        await transmit_work(env, qpns, rng, 20000, each_period=read_command)
        watch.active = False
        self.logger.info(watch.summary())
        slowest = max(commands) if commands else None
        self.logger.info(f"{len(commands)} read commands, slowest (cycles, written at, QP) {slowest}")

        await finish(self, switch, qpns)
        # Grants only leave in cycles without a CNP request, which goes first, so under a request
        # in nearly every cycle a few hundred completions are all there is
        if watch.accepted["cpl"] < 50 or len(commands) < 5:
            bench.fail(f"{watch.accepted['cpl']} completions and {len(commands)} commands, too few to judge")
        env.check()


async def incast_with_transmit(test, seed, cycles, reads, stretches=False):
    """The incast with doorbells and completions of the 48 QPs, for its per-QP checks alone."""
    env = test.env
    bench = env.bench
    rng = env.random(seed)
    quotas = {f"NODE_QUOTA{tc}": 2 for tc in range(8)} if stretches else {}
    qpns = await setup_incast(test, **quotas)

    # Two nodes a class and doorbells that wait behind reads of up to 2,500 cycles, while other
    # QPs of the class are granted and completed, so whether a doorbell gets a node is timing
    env.model.doorbell_outcome_open = stretches
    for qpn in qpns:
        env.engine.configure(qpn, packet=rng.choice((256, 1024)))
    env.engine.latency = (4, 40)
    bench.store.read_latency = reads
    switch = start_incast(env, qpns, rng)

    async def each_period(index):
        if index % 100 == 0:
            test.logger.info(f"cycle {bench.cycle}: {len(bench.axi_reads)} AXI reads, {len(bench.axi_writes)} "
                             f"writes, {bench.axi_responses} responses, {len(bench.grants)} grants")

        # i_dbr_ready low for 3,000 cycles out of every 4,000
        if stretches:
            bench.dbr_ready.set(0.0 if bench.cycle % 4000 < 3000 else 1.0)

    await transmit_work(env, qpns, rng, cycles, every=50, count=3, each_period=each_period)
    bench.dbr_ready.set(1.0)
    seen = await finish(test, switch, qpns, limit=150000)
    if stretches and not seen["DB_RETURNED"]:
        bench.fail("no doorbell was handed back, so i_dbr_ready never mattered")
    env.check()


@pyuvm.test()
class HoldLeaveRecent(GvTest):
    """30,000 cycles of the incast with doorbells and completions, reads in 50 to 300 cycles."""

    async def body(self):
        await incast_with_transmit(self, 122, 30000, READS)


@pyuvm.test()
class HoldLeaveRecentSlowReads(GvTest):
    """The same with reads in 900 to 2,500 cycles and i_dbr_ready low in stretches of 3,000."""

    async def body(self):
        await incast_with_transmit(self, 123, 30000, (900, 2500), stretches=True)



# One way of the cache under a CE flood: QPs 0 to 63 created in order put QPs 0, 4, ..., 60 in one
# way, and nearly every mark goes to half of them
WAY_HEAVY = list(range(0, 64, 8))
WAY_LIGHT = list(range(4, 64, 8))
FLOOD_CYCLES = 20000


class ReceiveWatch:
    """Cycles with o_rx_ready low while switched on."""

    def __init__(self, bench):
        self.bench = bench
        self.on = False
        self.cycles = 0
        self.low = []
        bench.listeners.append(self.sample)

    def sample(self, cycle):
        if not self.on:
            return
        self.cycles += 1
        if not read_int(self.bench.dut.o_rx_ready):
            self.low.append(cycle)


async def one_way_flood(test, tb_shift, seed, light_tail=True):
    """Every cycle a CE mark, 97% on QPs 0, 8, ..., 56 and the rest on 4, 12, ..., 60, from 2,000
    cycles after the enable. With light_tail the light QPs get no marks for the last pass and a
    half, so that each must show a visit's np_stale in its read-back. Returns the watch."""
    env = test.env
    bench = env.bench
    rng = env.random(seed)
    await env.configure(QP_COUNT=64, TB_SHIFT=tb_shift, SWEEP_INTERVAL=96, TIMER=64, HOLDOFF=0,
                        NP_INTERVAL=0, TPB=200)
    err = await env.scrub()
    if err != ERR_OK:
        raise AssertionError(f"scrub failed with {err}")
    await create_many(test, range(64))
    tracker = VisitTracker(env)
    await tracker.poll()
    await env.configure(CTRL=1)
    enable = bench.ctrl_changed + 1
    await tracker.run(enable + 2000)

    # Marks
    misses = await env.apb.read("CACHE_MISSES", check=False)
    sweep_pass = 64 * 96
    tail = sweep_pass * 3 // 2 if light_tail else 0
    start = bench.cycle
    watch = ReceiveWatch(bench)
    watch.on = True

    def mark(cycle):
        if cycle >= start + FLOOD_CYCLES + tail:
            return None
        light = cycle < start + FLOOD_CYCLES and rng.random() >= 0.97
        return {"qpn": rng.choice(WAY_LIGHT if light else WAY_HEAVY), "ecn": 3, "cnp": 0, "tc": 0, "len": 1024}

    bench.rx.source = mark
    await tracker.run(start + FLOOD_CYCLES + tail)
    watch.on = False
    while bench.rx.busy() or env.model.outstanding():
        await tracker.poll()
    bench.rx.source = None

    # Read-backs with np_stale exact, the light QPs first
    certain = []
    for qpn in WAY_LIGHT + WAY_HEAVY + [1, 2, 63]:
        expected, _ = await tracker.read_qp(qpn)
        certain.append((qpn, expected))
    seen = await env.check_counters()
    if seen["CNP_SENT"] != seen["CE_RX"]:
        bench.fail(f"CE_RX {seen['CE_RX']} but CNP_SENT {seen['CNP_SENT']} with NP_INTERVAL 0 and a queue that "
                   f"never fills")
    stale = [qpn for qpn, expected in certain if qpn in WAY_LIGHT and expected]
    mixed = sum(1 for cycle in watch.low if cycle < start + FLOOD_CYCLES)
    test.logger.info(f"TB_SHIFT {tb_shift}: o_rx_ready low in {mixed} of the first {FLOOD_CYCLES} cycles and "
                     f"{len(watch.low)} of all {watch.cycles} (first {watch.low[:6]}), {seen['CE_RX']} marks, "
                     f"{tracker.found} visits in {tracker.polls} polls (widest window {tracker.widest} cycles), np_stale certain before the read "
                     f"{certain}, misses {seen['CACHE_MISSES'] - misses}")
    if watch.low:
        bench.fail(f"TB_SHIFT {tb_shift}: o_rx_ready low in {mixed} of the first {FLOOD_CYCLES} cycles of the "
                   f"flood and {len(watch.low)} of all {watch.cycles} with every context resident, first at "
                   f"cycles {watch.low[:6]}")
    if seen["CACHE_MISSES"] != misses:
        bench.fail(f"{seen['CACHE_MISSES'] - misses} misses from the flood on, so not every context was resident")
    if light_tail and len(stale) < len(WAY_LIGHT):
        bench.fail(f"only the light QPs {stale} had a visit after their last mark that the model is sure of")
    env.check()
    return watch


@pyuvm.test()
class IncastOneWayShift0(GvTest):
    """A CE mark every cycle on the QPs of one cache way, TB_SHIFT 0: o_rx_ready never low, requests,
    counters and every read-back exact, np_stale included."""

    async def body(self):
        await one_way_flood(self, 0, 130)


@pyuvm.test()
class IncastOneWayShift1(GvTest):
    """The same at TB_SHIFT 1."""

    async def body(self):
        await one_way_flood(self, 1, 131)


@pyuvm.test()
class IncastOneWayShift2(GvTest):
    """The same at TB_SHIFT 2."""

    async def body(self):
        await one_way_flood(self, 2, 132)


@pyuvm.test()
class IncastOneWayShift3(GvTest):
    """The same at TB_SHIFT 3."""

    async def body(self):
        await one_way_flood(self, 3, 133)


@pyuvm.test()
class IncastOneWayShift4(GvTest):
    """The same at TB_SHIFT 4."""

    async def body(self):
        await one_way_flood(self, 4, 134)


@pyuvm.test()
class IncastOneWayMisses(GvTest):
    """QPs 0 to 63 created in order and 48 more at random QPNs from 1,024 to 2,047 (QP_COUNT 2,048,
    TB_SHIFT 4, reads of 50 to 300 cycles). A CE mark in every cycle, 97% on QPs 0, 8, ..., 56 and
    the rest on the 48, which miss, with work for three of the 48 every 100 cycles and a read every
    2,000. Completions, doorbells and commands keep moving within the bounds of IncastPortsOpen."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(135)
        await env.configure(QP_COUNT=2048, TB_SHIFT=4, SWEEP_INTERVAL=96, NP_INTERVAL=0, TPB=50, HOLDOFF=8)
        err = await env.scrub()
        if err != ERR_OK:
            raise AssertionError(f"scrub failed with {err}")
        await env.configure(CTRL=1)
        others = sorted(rng.sample(range(1024, 2048), INCAST_QPS))
        await create_many(self, list(range(64)) + others, tc_of=lambda qpn: qpn % 8)
        env.model.cnp_queue_full = lambda: False
        for qpn in others:
            env.engine.configure(qpn, packet=1024)
        bench.store.read_latency = READS
        watch = ReadyWatch(env)
        watch.limit = PORT_LIMIT
        misses = await env.apb.read("CACHE_MISSES", check=False)
        switch = {"on": True}

        def mark(cycle):
            if not switch["on"]:
                return None
            qpn = rng.choice(WAY_HEAVY) if rng.random() < 0.97 else rng.choice(others)
            return {"qpn": qpn, "ecn": 3, "cnp": 0, "tc": 0, "len": 1024}

        bench.rx.source = mark
        commands = []

        async def read_command(index):
            if index % 20 != 10:
                return
            qpn = rng.choice(others)
            await env.start_command(OP_READ, qpn)
            written = bench.cycle
            await env.finish_command(OP_READ, limit=20000)
            commands.append((bench.cycle - written, written, qpn))
            if bench.cycle - written > COMMAND_LIMIT:
                bench.fail(f"a read of QP {qpn} written at cycle {written} took {bench.cycle - written} cycles, "
                           f"limit {COMMAND_LIMIT}")
                env.check()

        await transmit_work(env, others, rng, 20000, each_period=read_command)
        watch.active = False
        fills = await env.apb.read("CACHE_MISSES", check=False) - misses
        self.logger.info(f"{watch.summary()}, {fills} misses, {len(commands)} reads, slowest (cycles, "
                         f"written at, QP) {max(commands) if commands else None}")
        await finish(self, switch, list(range(0, 64, 4)) + others)
        if fills < 100 or watch.accepted["cpl"] < 50 or len(commands) < 5:
            bench.fail(f"{fills} misses, {watch.accepted['cpl']} completions and {len(commands)} commands, "
                       f"too few to judge")
        env.check()
