"""Event order across the two lanes, bank writes and write-back, from the protocol-model cases."""

import pyuvm
from cocotb.triggers import RisingEdge

from gv_env import SLOT_BYTES, GvTest
from gv_regmap import OP_CREATE, OP_DESTROY, OP_MODIFY, OP_READ
from gv_stimulus import grant_out, release_completion, same_set


def record_completions(env):
    """Wrap the model's completion entry so the test sees each acceptance cycle."""
    model = env.model
    accepted = []
    original = model.completion

    def completion(cycle, qpn, *rest):
        accepted.append((cycle, qpn))
        original(cycle, qpn, *rest)

    model.completion = completion
    return accepted


def slow_write_response(env, cycles, slot):
    """Hold the writes of one slot for a number of cycles before they land and BRESP goes out."""
    store = env.bench.store
    writer = store.write_if
    clock = env.bench.dut.i_clk
    landed = []

    async def write(address, data):
        if address & ~(SLOT_BYTES - 1) == slot:
            for _ in range(cycles):
                await RisingEdge(clock)
        writer.write(address % writer.size, data)
        landed.append((env.bench.cycle, address & ~(SLOT_BYTES - 1)))

    writer._write = write
    return landed


async def evict_by_misses(env, first, count, stop=lambda: False):
    """CE marks to count QPs from first, which miss and take lines from resident QPs."""
    for qpn in range(first, first + count):
        if stop():
            break
        env.send_rx(qpn, ecn=3)
        while len(env.bench.rx.queue) > 4:
            await env.cycles(1)


@pyuvm.test()
class OrderCnpAroundCompletion(GvTest):
    """A CNP of one QP from 3 cycles before to 3 cycles after its completion."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=16, SLACK=16)
        await env.configure(HOLDOFF=0, RATE_AI=0, RATE_HAI=0)
        await env.create(2, tc=1)
        accepted = record_completions(env)
        latency = 16
        env.engine.latency = (latency, latency)
        offsets = [0, -1, 1, -2, 2, -3, 3] * 3

        def cnp_near_completion(cycle, qpn):
            if qpn == 2 and offsets:
                env.send_rx(2, cnp=1, at=cycle + latency + offsets.pop(0))

        env.engine.after_grant = cnp_near_completion
        env.engine.configure(2, packet=512)
        env.engine.add_work(env.bench.cycle, 2, packets=40)
        await env.drain(limit=80000)
        env.engine.after_grant = None
        await env.read_qp(2)
        await env.check_counters()

        # Every offset must really have been offered at the ports
        cnps = [cycle for cycle, item in env.bench.rx_seen if item["cnp"]]
        reached = set()
        for cnp_cycle in cnps:
            nearest = min((cycle for cycle, _ in accepted), key=lambda c: abs(c - cnp_cycle))
            reached.add(cnp_cycle - nearest)
        missing = set(range(-3, 4)) - reached
        self.logger.info(f"CNP minus completion offsets reached: {sorted(reached)}")
        if missing:
            env.bench.fail(f"offsets {sorted(missing)} between a CNP and its completion were never reached")
        env.check()


@pyuvm.test()
class OrderCompletionDoorbellBanks(GvTest):
    """Completions of some QPs with doorbells of others 0 to 12 cycles later, over many pairs."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=256, timer=16, SLACK=32)
        senders = list(range(8))
        others = list(range(8, 200))
        for qpn in senders + others:
            await env.command(OP_CREATE, qpn, tc=qpn % 4)
        accepted = record_completions(env)
        rng = env.random(17)
        latency = 10
        env.engine.latency = (latency, latency)
        plan = []

        def doorbell_after_completion(cycle, qpn):
            if qpn in senders:
                offset = len(plan) % 13
                other = rng.choice(others)
                plan.append((offset, other))
                env.engine.add_work(cycle + latency + offset, other, packets=1)

        env.engine.after_grant = doorbell_after_completion
        for qpn in senders:
            env.engine.configure(qpn, packet=1024)
            env.engine.add_work(env.bench.cycle, qpn, packets=64)
        await env.drain(limit=120000)
        env.engine.after_grant = None
        seen = await env.check_counters()
        for qpn in senders + rng.sample(others, 40):
            await env.read_qp(qpn)
        self.logger.info(f"{len(plan)} doorbells placed after {len(accepted)} completions")
        placed = [sum(1 for offset, _ in plan if offset == step) for step in range(13)]
        if min(placed) < 5:
            env.bench.fail(f"doorbells placed per offset {placed}, expected at least 5 at each")
        if seen["GRANTS"] < len(plan):
            env.bench.fail(f"GRANTS {seen['GRANTS']} below the {len(plan)} doorbells placed")


async def setup_beyond_cache(test):
    """Half again as many QPs as cache lines, with a tick long enough for the sweep rule."""
    env = test.env
    count = 3 * env.model.figures["lines"] // 2
    shift = 4 if count <= 4096 else 5
    await env.configure(QP_COUNT=16, TB_SHIFT=shift)
    await test.standard_setup(qp_count=count, tb_shift=shift, timer=16, SLACK=32)
    return count


async def dirty_then_evicted(test, victim, events):
    """Make the victim dirty and busy, then evict it while its write-back is held."""
    env = test.env
    count = await setup_beyond_cache(test)
    await env.configure(HOLDOFF=0)
    await env.create(victim, tc=2)
    env.engine.latency = (1 << 30, 1 << 30)
    env.engine.configure(victim, packet=1024)
    env.engine.add_work(env.bench.cycle, victim, packets=3)
    while not env.bench.grants:
        await env.cycles(1)
    env.send_rx(victim, ecn=3)
    while env.bench.rx.busy():
        await env.cycles(1)
    await env.cycles(100)

    slot = victim * SLOT_BYTES
    landed = slow_write_response(env, 300, slot)
    written = []
    start = len(env.bench.axi_writes)

    def watch(cycle):
        if not written and any(addr == slot for _, addr in env.bench.axi_writes[start:]):
            written.append(cycle)
            events(cycle)

    env.bench.listeners.append(watch)
    test.logger.info(f"eviction traffic from cycle {env.bench.cycle}")
    await evict_by_misses(env, 1, count - 1, stop=lambda: bool(written))
    for _ in range(20000):
        if written:
            break
        await env.cycles(1)
    env.bench.listeners.remove(watch)
    if not written:
        seen = await env.read_counters()
        earlier = [cycle for cycle, addr in env.bench.axi_writes if addr == slot]
        reads = [cycle for cycle, addr in env.bench.axi_reads if addr == slot]
        env.bench.fail(
            f"QP {victim} was never written back after misses to {count - 1} other QPs "
            f"(writes of its slot at {earlier[-3:]}, reads at {reads[-3:]}, now {env.bench.cycle}, "
            f"EVICTIONS {seen['EVICTIONS']}, CACHE_MISSES {seen['CACHE_MISSES']})"
        )
        env.check()
    return slot, written[0], landed


@pyuvm.test()
class OrderEventDuringWriteBack(GvTest):
    """A completion and a CNP for a QP while its write-back waits for BRESP."""

    async def body(self):
        env = self.env
        victim = 0

        def events(cycle):
            for index, (_, _, fields) in enumerate(env.engine.completions):
                if fields["qpn"] == victim:
                    env.engine.completions[index] = (cycle + 1, 0, fields)
            env.send_rx(victim, cnp=1, at=cycle + 3)

        accepted = record_completions(env)
        slot, write_cycle, landed = await dirty_then_evicted(self, victim, events)
        env.engine.latency = (4, 12)
        await env.drain(limit=60000)
        await env.read_qp(victim)
        await env.check_counters()

        # One fetch of the slot, after its write-back is complete
        done = [cycle for cycle, addr in landed if addr == slot]
        later_writes = [cycle for cycle, addr in env.bench.axi_writes if addr == slot and cycle > write_cycle]
        horizon = later_writes[0] if later_writes else env.bench.cycle
        reads = [cycle for cycle, addr in env.bench.axi_reads if addr == slot and write_cycle < cycle < horizon]
        completed = [cycle for cycle, qpn in accepted if qpn == victim]
        cuts = [cycle for cycle, item in env.bench.rx_seen if item["cnp"] and item["qpn"] == victim]
        self.logger.info(
            f"write-back at {write_cycle}, landed {done}, reads {reads}, completion at {completed}, CNP at {cuts}"
        )
        if not done or not completed or not cuts:
            env.bench.fail(f"write-back landed {done}, completion at {completed}, CNP at {cuts}")
        elif not write_cycle < completed[0] < done[0] or not write_cycle < cuts[0] < done[0]:
            env.bench.fail(f"completion at {completed[0]} or CNP at {cuts[0]} outside the write-back window")
        if len(reads) != 1:
            env.bench.fail(f"{len(reads)} reads of QP {victim}'s slot after its write-back, expected exactly 1")
        elif not done or reads[0] <= done[0]:
            env.bench.fail(f"read of QP {victim}'s slot at cycle {reads[0]} before its BRESP (write landed {done})")
        env.check()


@pyuvm.test()
class OrderMarksPastQueuedCuts(GvTest):
    """CE marks among bursts of HOLDOFF 0 CNPs while completions hold lane T."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=64, timer=16, SLACK=32)
        await env.configure(HOLDOFF=0, NP_INTERVAL=4)
        for qpn in range(40):
            await env.create(qpn, tc=qpn % 4)
        refused = []

        def count_refusals(cycle):
            item = env.bench.rx.current
            if item is not None and not item["cnp"] and item["ecn"] == 3:
                refused.append(cycle)

        env.bench.listeners.append(count_refusals)
        env.engine.latency = (1, 2)
        env.engine.configure(0, packet=256)
        env.engine.add_work(env.bench.cycle, 0, packets=300)
        await env.cycles(40)
        rng = env.random(23)
        for _ in range(30):
            for _ in range(6):
                env.send_rx(rng.randrange(1, 20), cnp=1)
            for _ in range(3):
                env.send_rx(rng.randrange(20, 40), ecn=3)
            await env.cycles(rng.randint(2, 10))
        await env.drain(limit=60000)
        env.bench.listeners.remove(count_refusals)
        seen = await env.check_counters()
        for qpn in range(40):
            await env.read_qp(qpn)
        self.logger.info(f"CE refusal cycles with HOLDOFF 0: {len(refused)}, receive stalls {env.bench.rx.stalls}")
        if seen["CNP_RX"] != 180 or seen["CE_RX"] != 90:
            env.bench.fail(f"CNP_RX {seen['CNP_RX']} CE_RX {seen['CE_RX']}, expected 180 and 90")


@pyuvm.test()
class OrderStalledLookupThenCnp(GvTest):
    """A completion stalled at lookup behind misses, then a CNP of its QP one cycle later."""

    async def body(self):
        env = self.env
        count = await setup_beyond_cache(self)
        await env.configure(HOLDOFF=0)
        busy = list(range(1, 65))
        target = busy[-1]
        for qpn in busy:
            await env.command(OP_CREATE, qpn, tc=qpn % 4)
        env.engine.latency = (1 << 30, 1 << 30)
        for qpn in busy:
            env.engine.configure(qpn, packet=1024)
            env.engine.add_work(env.bench.cycle, qpn, packets=2)
        while len(env.bench.grants) < len(busy):
            await env.cycles(1)

        # Push the granted QPs out of the cache
        await evict_by_misses(env, busy[-1] + 1, count - busy[-1] - 1)
        while env.bench.rx.busy():
            await env.cycles(1)
        await env.cycles(200)

        accepted = record_completions(env)
        env.bench.store.latency = (150, 150)
        original = env.model.completion

        def cnp_after_target(cycle, qpn, *rest):
            original(cycle, qpn, *rest)
            if qpn == target:
                env.send_rx(target, cnp=1, at=cycle + 1)

        env.model.completion = cnp_after_target
        now = env.bench.cycle
        reads_before = len(env.bench.axi_reads)
        stalls_before = env.bench.cpl.stalls
        order = sorted(env.engine.completions, key=lambda entry: entry[2]["qpn"] == target)
        env.engine.completions = [(now, index, fields) for index, (_, _, fields) in enumerate(order)]
        env.engine.latency = (4, 12)
        await env.drain(limit=60000)
        env.bench.store.latency = (0, 0)
        await env.read_qp(target)
        await env.check_counters()
        stalls = env.bench.cpl.stalls - stalls_before
        completed = [cycle for cycle, qpn in accepted if qpn == target]
        cuts = [cycle for cycle, item in env.bench.rx_seen if item["cnp"] and item["qpn"] == target]
        fetched = {addr // SLOT_BYTES for _, addr in env.bench.axi_reads[reads_before:]}
        missed = sorted(set(busy) & fetched)
        self.logger.info(
            f"completion stalls {stalls}, completions {len(accepted)}, QP {target} completion at "
            f"{completed} and CNP at {cuts}, misses on {missed}"
        )
        if len(completed) != 1 or len(cuts) != 1 or cuts[0] != completed[0] + 1:
            env.bench.fail(f"QP {target} completion at {completed} and CNP at {cuts}, expected one cycle apart")
        if stalls == 0:
            env.bench.fail("no completion was held at the port, so lane T never backed up")
        if target not in missed:
            env.bench.fail(f"QP {target} was still resident, so its completion did not miss")
        env.check()


@pyuvm.test()
class OrderCompletionModifySameCycle(GvTest):
    """A modify of a QP whose completion arrives 0 to 15 cycles after the CMD write (protocol case L5)."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=16, timer=16, SLACK=16, STAGE_F=0, RATE_AI=0x4000)
        await env.configure(HOLDOFF=0, BYTE_THRESH=1024, ALLOW_MIN=2048)
        qpn = 2
        await env.create(qpn, tc=1)
        accepted = record_completions(env)
        offsets = []
        for round_index in range(32):
            await grant_out(env, qpn, packet=512, packets=4)
            env.engine.latency = (4, 12)
            rate = (0x20000, 0x60000)[round_index % 2]
            await env.apb.write("CMD_QPN", qpn)
            await env.apb.write("CMD_ARG", 1 << 9)
            await env.apb.write("CMD_RATE", rate)
            release_completion(env, qpn, bench.cycle + round_index % 16)
            await env.apb.write("CMD", OP_MODIFY)
            await env.finish_command(OP_MODIFY)
            await env.drain()
            completed = [cycle for cycle, which in accepted if which == qpn]
            offsets.append(completed[-1] - env.model.command_cycle_last)
            await env.read_qp(qpn)
        await env.check_counters()
        self.logger.info(f"completion minus command stamp cycle: {offsets}")
        reached = set(offsets)
        if not {-1, 0, 1} <= reached:
            bench.fail(f"a completion and the modify of its QP never met within one cycle: {sorted(reached)}")
        env.check()


async def command_during_write_back(test, victim, op, landed, **fields):
    """Evict the dirty victim and start op on it as soon as its write-back is offered.

    The store holds the victim's writes, so the command and a CNP of the victim arrive while the
    write-back waits for its BRESP. Returns the write-back cycle.
    """
    env = test.env
    bench = env.bench
    slot = victim * SLOT_BYTES
    start = len(bench.axi_writes)
    written = []

    def watch(cycle):
        if not written and any(addr == slot for _, addr in bench.axi_writes[start:]):
            written.append(cycle)

    bench.listeners.append(watch)
    peers = [qpn for qpn in same_set(env, victim, 12) if env.model.qp(qpn).state == 0]
    for qpn in peers:
        env.send_rx(qpn, ecn=3)
    for _ in range(3000):
        if written:
            break
        await env.cycles(1)
    count = env.model.regs["QP_COUNT"]
    await evict_by_misses(env, 1, count - 1, stop=lambda: bool(written))
    for _ in range(20000):
        if written:
            break
        await env.cycles(1)
    bench.listeners.remove(watch)
    if not written:
        seen = await env.read_counters()
        bench.fail(f"QP {victim} was never written back after misses of {len(peers)} QPs of its set and "
                   f"a walk (writes since {len(bench.axi_writes) - start}, reads of its slot "
                   f"{[cycle for cycle, addr in bench.axi_reads if addr == slot][-3:]}, EVICTIONS "
                   f"{seen['EVICTIONS']}, CACHE_MISSES {seen['CACHE_MISSES']})")
        env.check()
    write_cycle = written[0]
    await env.start_command(op, victim, **fields)
    written_cmd = bench.cycle
    env.send_rx(victim, cnp=1)
    await env.finish_command(op)
    stamp = env.model.command_cycle_last
    while not any(addr == slot and cycle > write_cycle for cycle, addr in landed):
        await env.cycles(1)
    done = next(cycle for cycle, addr in landed if addr == slot and cycle > write_cycle)
    await env.drain(limit=20000)
    await env.cycles(400)
    reads = [cycle for cycle, addr in bench.axi_reads if addr == slot and cycle > write_cycle]
    test.logger.info(f"command {op}: write-back at {write_cycle}, landed at {done}, CMD written at "
                     f"{written_cmd}, stamp at {stamp}, reads of the slot after it {reads[:3]}")
    if not write_cycle < written_cmd < done:
        bench.fail(f"command {op} written at {written_cmd}, outside the write-back from {write_cycle} to {done}")
    if any(cycle <= done for cycle in reads):
        bench.fail(f"slot of QP {victim} read at {reads[0]} before its write-back landed at {done}")
    env.check()
    return write_cycle


@pyuvm.test()
class OrderCommandsDuringWriteBack(GvTest):
    """Read, modify, destroy and create of a QP while its write-back waits 300 cycles for BRESP."""

    async def body(self):
        env = self.env
        bench = env.bench
        await setup_beyond_cache(self)
        await env.configure(HOLDOFF=0, NP_INTERVAL=1)
        victim = 5
        await env.create(victim, tc=2)
        landed = slow_write_response(env, 300, victim * SLOT_BYTES)
        plan = [
            (OP_READ, {}),
            (OP_MODIFY, {"tc": 6, "set_tc": 1, "set_rate": 1, "rate": 0x28000}),
            (OP_DESTROY, {}),
            (OP_CREATE, {"tc": 1}),
            (OP_MODIFY, {"set_rate": 1, "rate": 0x90000}),
        ]
        for op, fields in plan:
            # A CE mark and a CNP leave the line dirty, and a destroy has done so already
            env.send_rx(victim, ecn=3)
            env.send_rx(victim, cnp=1)
            while bench.rx.busy():
                await env.cycles(1)
            await env.cycles(50)
            await command_during_write_back(self, victim, op, landed, **fields)
            await env.read_qp(victim)
        await env.check_counters()
        env.check()
