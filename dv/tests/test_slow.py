"""Per-QP order behind slow fills, and the cache-protocol collisions between fills, replays and hits."""

import pyuvm

from gv_env import SLOT_BYTES, GvTest
from gv_regmap import OP_CREATE, OP_DESTROY, OP_MODIFY, OP_READ
from gv_stimulus import (
    evict,
    grant_out,
    port_summary,
    push_out,
    quiesce,
    record_completions,
    release_completion,
    same_set,
    slot_reads,
    slot_writes,
    watch_read_returns,
)

QP_COUNT = 1536
NORMAL_LATENCY = (4, 12)


async def setup_small(test, qp_count=QP_COUNT):
    """1,536 QPs on 1,024 lines, tick of 8 cycles so the sweep rule holds."""
    env = test.env
    await test.standard_setup(qp_count=qp_count, tb_shift=3, timer=16, SLACK=32)
    await env.configure(HOLDOFF=4, NP_INTERVAL=8, BYTE_THRESH=2048)


def queue_events(env, qpn, start, end, rng, gap=(20, 300)):
    """Receive events of one QP from start to end: CE marks, CNPs and a few other packets."""
    cycle = start
    count = 0
    while cycle < end:
        roll = rng.random()
        if roll < 0.5:
            env.send_rx(qpn, ecn=3, at=cycle)
        elif roll < 0.9:
            env.send_rx(qpn, cnp=1, at=cycle)
        else:
            env.send_rx(qpn, ecn=rng.randrange(3), at=cycle)
        count += 1
        cycle += rng.randint(*gap)
    return count


def accepted_for(env, qpn, since=0):
    return [cycle for cycle, item in env.bench.rx_seen if item["qpn"] == qpn and cycle >= since]


def record_doorbells(env):
    """Wrap the model's doorbell entry so the test sees each acceptance cycle."""
    model = env.model
    accepted = []
    original = model.doorbell

    def doorbell(cycle, qpn):
        accepted.append((cycle, qpn))
        original(cycle, qpn)

    model.doorbell = doorbell
    return accepted


async def one_qp_across_miss(test, latency, seed):
    """CE marks, CNPs, a completion, a doorbell and commands of one QP before, during and after its miss."""
    env = test.env
    bench = env.bench
    rng = env.random(seed)
    await setup_small(test)
    # Fewer than 56 requesting marks may wait behind the fill, because the model counts a
    # request from its mark while the block queues it only after the fill
    await env.configure(NP_INTERVAL=latency // 200)
    victim = 37
    await env.create(victim, tc=1)
    await env.modify(victim, tc=6)
    accepted = record_completions(env)

    # Hits, then a grant left outstanding
    queue_events(env, victim, bench.cycle + 10, bench.cycle + 600, rng)
    while bench.rx.busy():
        await env.cycles(1)
    await grant_out(env, victim)
    await evict(env, victim, range(600, QP_COUNT))
    await env.cycles(100)

    # Everything below parks behind one fill of the victim
    bench.store.read_latency = (latency, latency)
    start = bench.cycle + 20
    env.send_rx(victim, cnp=1, at=start)
    events = 1 + queue_events(env, victim, start + 20, start + latency + 1500, rng, (20, max(60, latency // 25)))
    # Lane T events early in the miss, before the block may raise an order hold
    release_at = start + 100
    doorbell_at = start + 300
    while bench.cycle < release_at:
        await env.cycles(1)
    if not release_completion(env, victim, bench.cycle):
        bench.fail(f"no held completion for QP {victim}")
    env.engine.latency = NORMAL_LATENCY
    while bench.cycle < doorbell_at:
        await env.cycles(1)
    env.engine.configure(victim, packet=512)
    env.engine.add_work(bench.cycle, victim, packets=6)
    while bench.cycle < start + 3 * latency // 4:
        await env.cycles(1)
    await env.start_command(OP_MODIFY, victim, tc=2, set_tc=1, set_rate=1, rate=0x30000)
    await env.finish_command(OP_MODIFY, limit=latency + 5000)
    await env.drain(limit=latency + 40000)
    bench.store.read_latency = None
    await env.read_qp(victim)
    await quiesce(env)
    seen = await env.check_counters()

    # The stimulus must really have parked events for longer than the old 2,048-cycle horizon
    reads = slot_reads(env, victim, start)
    during = [cycle for cycle in accepted_for(env, victim, start) if reads and cycle < reads[0] + latency]
    completed = [cycle for cycle, qpn in accepted if qpn == victim and cycle >= start]
    test.logger.info(
        f"latency {latency}: {events} receive events, fill read at {reads[:2]}, {len(during)} accepted "
        f"during the miss from {during[:1]} to {during[-1:]}, completions at {completed}, "
        f"CNP_SENT {seen['CNP_SENT']} CNP_HANDLED {seen['CNP_HANDLED']} CNP_IGN_HOLDOFF {seen['CNP_IGN_HOLDOFF']}"
    )
    if not reads:
        bench.fail(f"QP {victim} never missed")
    elif len(during) < 5:
        bench.fail(f"only {len(during)} receive events parked behind the fill")
    if not completed or not reads or completed[0] > reads[0] + latency:
        bench.fail(f"completion at {completed} was not accepted while the fill was outstanding")
    env.check()


@pyuvm.test()
class SlowOneQp1500(GvTest):
    """Events of one QP on both sides of a 1,500-cycle fill."""

    async def body(self):
        await one_qp_across_miss(self, 1500, 70)


@pyuvm.test()
class SlowOneQp5k(GvTest):
    """Events of one QP on both sides of a 5,000-cycle fill."""

    async def body(self):
        await one_qp_across_miss(self, 5000, 71)


@pyuvm.test()
class SlowOneQp40k(GvTest):
    """Events of one QP on both sides of a 40,000-cycle fill."""

    async def body(self):
        await one_qp_across_miss(self, 40000, 71)


@pyuvm.test()
class SlowRandomJitter(GvTest):
    """Random traffic over 1,536 QPs on 1,024 lines with reads taking 300 to 5,000 cycles."""

    async def body(self):
        await random_slow_traffic(self, (300, 5000))


@pyuvm.test()
class SlowRandomJitterReceive(GvTest):
    """Receive events in range only, with reads taking 300 to 5,000 cycles."""

    async def body(self):
        await random_slow_traffic(self, (300, 5000), transmit=False, out_of_range=False)


@pyuvm.test()
class SlowRandomInOrder(GvTest):
    """The same traffic with every read taking 2,500 cycles, so reads return in issue order."""

    async def body(self):
        await random_slow_traffic(self, (2500, 2500))


async def random_slow_traffic(test, latency, transmit=True, out_of_range=True):
    """300 valid QPs among 1,536 QPNs, random receive events, doorbells and completions."""
    env = test.env
    bench = env.bench
    rng = env.random(73)
    await setup_small(test)
    # A long interval keeps fewer than 56 requests between acceptance and o_cnp_*, because
    # the model counts a request from its mark while the block only queues it after the fill
    await env.configure(NP_INTERVAL=1000)
    valid = sorted(rng.sample(range(QP_COUNT), 300))
    for qpn in valid:
        await env.command(1, qpn, tc=qpn % 8)
    marked = valid[:16]
    hot = valid[16:56]
    others = sorted(set(range(QP_COUNT)) - set(valid))
    for qpn in hot:
        env.engine.configure(qpn, packet=rng.choice((256, 1024)))
    env.engine.latency = (4, 40)
    bench.store.read_latency = latency
    bench.rx.gap = 0.3
    for _ in range(30):
        for _ in range(40):
            roll = rng.random()
            if roll < 0.3:
                env.send_rx(rng.choice(marked), ecn=3)
            elif roll < 0.45:
                env.send_rx(rng.choice(others), ecn=3)
            elif roll < 0.75:
                env.send_rx(rng.choice(valid if rng.random() < 0.7 else others), cnp=1)
            elif roll < 0.9 or not out_of_range:
                env.send_rx(rng.randrange(QP_COUNT), ecn=rng.randrange(3))
            else:
                env.send_rx(rng.randrange(QP_COUNT, 1 << 14), ecn=3, cnp=rng.randrange(2))
        if transmit:
            for qpn in rng.sample(hot, 6):
                env.engine.add_work(bench.cycle, qpn, packets=rng.randint(1, 4))
        await env.cycles(rng.randint(100, 400))
    try:
        await env.drain(limit=60000)
    except AssertionError:
        test.logger.error(port_summary(env))
        raise
    bench.store.read_latency = None
    await quiesce(env)
    seen = await env.check_counters()
    for qpn in marked + hot + rng.sample(valid[56:], 24):
        await env.read_qp(qpn)
    test.logger.info(
        f"misses {seen['CACHE_MISSES']} evictions {seen['EVICTIONS']} hits {seen['CACHE_HITS']}, "
        f"receive stalls {bench.rx.stalls}"
    )
    if seen["CACHE_MISSES"] < 500 or not seen["EVICTIONS"]:
        bench.fail(f"{seen['CACHE_MISSES']} misses and {seen['EVICTIONS']} evictions, too few to test order")
    env.check()


async def long_list(test, owner, latency, length, rng):
    """Park length events of owner behind one fill; returns the cycle of the owner's first event."""
    env = test.env
    env.bench.store.read_latency = (latency, latency)
    start = env.bench.cycle + 10
    for index in range(length):
        if index % 3 == 2:
            env.send_rx(owner, cnp=1, at=start + index)
        else:
            env.send_rx(owner, ecn=3 if rng.random() < 0.7 else 1, at=start + index)
    return start


@pyuvm.test()
class SlowReplayWhileFillEvicts(GvTest):
    """A list of 40 events replays while fills of its own set look for victims (protocol case C3 b)."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(74)
        await setup_small(self, qp_count=2048)
        await env.configure(HOLDOFF=0)
        owner = 40
        peers = same_set(env, owner, 5)
        valid_peers = peers[:2]
        for qpn in [owner] + valid_peers:
            await env.create(qpn, tc=3)
        await evict(env, owner, range(700, QP_COUNT))
        returns = watch_read_returns(env)

        # The owner's burst, then misses of its set one at a time behind it
        latency = 800
        start = await long_list(self, owner, latency, 40, rng)
        for index, qpn in enumerate(peers):
            env.send_rx(qpn, ecn=3 if qpn not in valid_peers else 1, at=start + 42 + 8 * index)
        while bench.rx.busy():
            await env.cycles(1)
        await env.drain(limit=20000)
        bench.store.read_latency = None
        await quiesce(env)
        await env.check_counters()
        for qpn in [owner] + valid_peers:
            await env.read_qp(qpn)

        owner_fill = [cycle for cycle, qpn in returns if qpn == owner]
        peer_fills = [cycle for cycle, qpn in returns if qpn in peers]
        replays = accepted_for(env, owner, start)
        self.logger.info(f"owner fill at {owner_fill}, peer fills at {peer_fills}, owner events {len(replays)}")
        if not owner_fill:
            bench.fail(f"QP {owner} never missed")
        elif not any(owner_fill[0] < cycle < owner_fill[0] + 3 * 40 for cycle in peer_fills):
            bench.fail(f"no fill of the set returned while QP {owner}'s list replayed")
        env.check()


@pyuvm.test()
class SlowHitAsFillReturns(GvTest):
    """Events of a resident QP every cycle around fills of its own set (protocol case C3 c)."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(75)
        await setup_small(self, qp_count=2048)
        await env.configure(HOLDOFF=0)
        resident = 44
        await env.create(resident, tc=4)
        accepted = record_completions(env)
        returns = watch_read_returns(env)
        latency = 600
        bench.store.read_latency = (latency, latency)
        offsets = set()
        peers = same_set(env, resident, 5)
        lag = 0

        # Five fills with the completion at spread offsets, then more fills that aim the
        # completion at offsets still missing, because o_rx_ready may be low in some of them
        for round_index in range(12):
            wanted = [offset for offset in range(-4, 12) if offset not in offsets]
            if round_index >= len(peers) and not wanted:
                break
            missing = peers[round_index % len(peers)]
            await grant_out(env, resident, packet=64, packets=1)
            env.engine.latency = NORMAL_LATENCY
            asked = bench.cycle
            env.send_rx(missing, ecn=3)
            for _ in range(3000):
                if slot_reads(env, missing, asked):
                    break
                await env.cycles(1)
            if not slot_reads(env, missing, asked):
                release_completion(env, resident, bench.cycle)
                await env.drain(limit=20000)
                continue
            fill = slot_reads(env, missing, asked)[0] + latency
            for cycle in range(fill - 12, fill + 24):
                if rng.random() < 0.2:
                    env.send_rx(resident, cnp=1, at=cycle)
                else:
                    env.send_rx(resident, ecn=3, at=cycle)
            aim = -4 + 3 * round_index if round_index < len(peers) else wanted[0] + lag
            release_completion(env, resident, fill + aim)
            await env.drain(limit=20000)
            landed = [cycle for cycle, qpn in returns if qpn == missing and cycle > asked]
            if landed:
                lag = landed[0] - fill
                offsets |= {cycle - landed[0] for cycle in accepted_for(env, resident, fill - 20)}
                offsets |= {cycle - landed[0] for cycle, qpn in accepted if qpn == resident and cycle > fill - 20}
            await env.read_qp(resident)
        bench.store.read_latency = None
        await quiesce(env)
        await env.check_counters()
        await env.read_qp(resident)
        missing_offsets = [offset for offset in range(-4, 12) if offset not in offsets]
        self.logger.info(f"event offsets from the R beat: {sorted(offsets)}")
        if missing_offsets:
            bench.fail(f"no event of QP {resident} at offsets {missing_offsets} from a fill's R beat")
        env.check()


@pyuvm.test()
class SlowMissDuringReplay(GvTest):
    """While a list replays, a QP of another set and one of the same set miss."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(76)
        await setup_small(self, qp_count=2048)
        await env.configure(HOLDOFF=0)
        owner = 48
        same = same_set(env, owner, 1)[0]
        other = 300
        for qpn in (owner, same, other):
            await env.create(qpn, tc=5)
        await evict(env, other, range(700, QP_COUNT))
        await evict(env, same, range(700, QP_COUNT))
        await evict(env, owner, range(700, QP_COUNT))
        returns = watch_read_returns(env)

        latency = 800
        start = await long_list(self, owner, latency, 30, rng)
        while not slot_reads(env, owner, start - 10):
            await env.cycles(1)
        fill = slot_reads(env, owner, start - 10)[0] + latency
        for step, qpn in enumerate((other, same, other, same, owner, other, same)):
            env.send_rx(qpn, cnp=step % 2, ecn=3, at=fill + 3 + 6 * step)
        while bench.rx.busy():
            await env.cycles(1)
        await env.drain(limit=20000)
        bench.store.read_latency = None
        await quiesce(env)
        await env.check_counters()
        for qpn in (owner, same, other):
            await env.read_qp(qpn)

        owner_fill = [cycle for cycle, qpn in returns if qpn == owner]
        missed = {qpn for _, qpn in returns if qpn in (same, other)}
        self.logger.info(f"owner fill at {owner_fill}, later misses of {sorted(missed)}")
        if not owner_fill or missed != {same, other}:
            bench.fail(f"owner fill {owner_fill}, misses during its replay only for {sorted(missed)}")
        env.check()


async def command_behind_fill(test, victim, peers, op, latency, rng, release=False, **fields):
    """Evict the victim with misses of its peers, park its receive events behind one slow fill, and
    run op during the fill.

    The events accepted before the write of CMD must take effect before the command. With release,
    the victim's held completion is offered once the command is done. Returns the error code.
    """
    env = test.env
    bench = env.bench
    await push_out(env, victim, peers)
    slot = env.model.regs["CTX_BASE_LO"] + victim * SLOT_BYTES
    bench.store.slot_latency[slot] = latency
    returns = watch_read_returns(env)
    listener = bench.listeners[-1]
    start = bench.cycle + 10
    queue_events(env, victim, start, start + latency + 600, rng, (15, 60))
    while not slot_reads(env, victim, start):
        if bench.cycle > start + 2000:
            bench.fail(f"QP {victim} was not fetched after its events from {start} (reads of its slot "
                       f"{slot_reads(env, victim)[-3:]}, writes {slot_writes(env, victim)[-3:]})")
            env.check()
        await env.cycles(1)
    issued = slot_reads(env, victim, start)[0]
    while bench.cycle < issued + latency // 3:
        await env.cycles(1)
    await env.start_command(op, victim, **fields)
    written = bench.cycle
    err, _ = await env.finish_command(op, limit=latency + 5000)
    if release:
        if not release_completion(env, victim, bench.cycle):
            bench.fail(f"no held completion for QP {victim}")
        env.engine.latency = NORMAL_LATENCY
    await env.drain(limit=latency + 20000)
    await quiesce(env)
    del bench.store.slot_latency[slot]
    bench.listeners.remove(listener)
    landed = [cycle for cycle, qpn in returns if qpn == victim and cycle > issued]
    stamp = env.model.command_cycle_last
    parked = [cycle for cycle in accepted_for(env, victim, issued) if cycle < written]
    test.logger.info(f"command {op} error {err}: fill read at {issued}, returned {landed[:1]}, CMD written at "
                     f"{written}, stamp at {stamp}, {len(parked)} events of QP {victim} accepted before the write")
    if not landed or not issued < written < landed[0]:
        bench.fail(f"command {op} written at {written}, outside the fill from {issued} to {landed[:1]}")
    elif len(parked) < 3:
        bench.fail(f"only {len(parked)} events of QP {victim} were parked ahead of command {op}")
    env.check()
    return err


@pyuvm.test()
class SlowCommandsDuringFill(GvTest):
    """Read, modify, destroy and create of a QP while its events wait behind a 1,500-cycle fill."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(77)
        await setup_small(self)
        latency = 1500
        await env.configure(NP_INTERVAL=latency // 200)
        bench.store.read_latency = NORMAL_LATENCY
        victim = 37
        peers = same_set(env, victim, 5)
        for qpn in [victim] + peers:
            await env.create(qpn, tc=qpn % 8)

        await command_behind_fill(self, victim, peers, OP_READ, latency, rng)
        await env.read_qp(victim)
        await command_behind_fill(self, victim, peers, OP_MODIFY, latency, rng, tc=5, set_tc=1, set_rate=1,
                                  rate=0x48000)
        await env.read_qp(victim)

        # A grant is out at the destroy, so a tombstone waits for the stray completion
        await grant_out(env, victim, packet=512, packets=2)
        await command_behind_fill(self, victim, peers, OP_DESTROY, latency, rng, release=True)
        await env.read_qp(victim)
        await command_behind_fill(self, victim, peers, OP_CREATE, latency, rng, tc=3)
        await env.read_qp(victim)
        await command_behind_fill(self, victim, peers, OP_DESTROY, latency, rng)
        await command_behind_fill(self, victim, peers, OP_READ, latency, rng)
        for qpn in peers:
            await env.read_qp(qpn)

        bench.store.read_latency = None
        await quiesce(env)
        await env.check_counters()
        env.check()


@pyuvm.test()
class SlowDestroyParkedDoorbell(GvTest):
    """A doorbell of an idle QP parks behind its fill, and a destroy is written during the fill.

    The doorbell goes first, so the QP is BUSY when the destroy takes effect and its node becomes
    a tombstone. A grant may still be presented before the destroy is done, and its completion is
    then stray. No grant may be presented after DONE, and the create that follows must wait for
    the tombstone.
    """

    async def body(self):
        env = self.env
        bench = env.bench
        await setup_small(self)
        latency = 1500
        bench.store.read_latency = NORMAL_LATENCY
        victim = 37
        peers = same_set(env, victim, 5)
        for qpn in [victim] + peers:
            await env.create(qpn, tc=qpn % 8)
        env.engine.configure(victim, packet=512)
        slot = env.model.regs["CTX_BASE_LO"] + victim * SLOT_BYTES
        taken = record_doorbells(env)
        for round_index in range(4):
            await push_out(env, victim, peers)
            bench.store.slot_latency[slot] = latency
            start = bench.cycle
            env.send_rx(victim, ecn=3)
            env.engine.add_work(bench.cycle + 20 + 40 * round_index, victim, packets=2)
            while not slot_reads(env, victim, start):
                await env.cycles(1)
            issued = slot_reads(env, victim, start)[0]
            while bench.cycle < issued + latency // 2:
                await env.cycles(1)
            doorbells = [cycle for cycle, qpn in taken if qpn == victim and cycle >= start]
            await env.start_command(OP_DESTROY, victim)
            await env.finish_command(OP_DESTROY, limit=latency + 5000)
            done = bench.cycle
            await env.command(OP_CREATE, victim, tc=round_index, limit=latency + 5000)
            del bench.store.slot_latency[slot]
            await env.drain(limit=20000)
            await env.read_qp(victim)
            grants = [cycle for cycle, grant in bench.grants if grant["qpn"] == victim and cycle >= start]
            self.logger.info(f"round {round_index}: fill read at {issued}, doorbell taken at {doorbells}, "
                             f"destroy done by {done}, grants of the QP at {grants}")
            if not doorbells or doorbells[0] > issued + latency:
                bench.fail(f"the doorbell at {doorbells} was not taken while the fill was out")
            env.engine.stop(victim)
        await env.check_counters()
        env.check()
