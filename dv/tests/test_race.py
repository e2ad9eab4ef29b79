"""Cache races at the ports: replays against new events, victims in use, and commands followed by CE marks."""

import pyuvm

from gv_env import SLOT_BYTES, GvTest
from gv_regmap import OP_CREATE, OP_DESTROY, OP_MODIFY, OP_READ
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

QP_COUNT = 1536
FAST_READS = (4, 12)
FILL = 8
NORMAL_LATENCY = (4, 12)
KINDS = ("ce", "cnp", "cpl", "db")


async def setup_fast(test):
    """1,536 QPs on the small build's 1,024 lines, a store that answers in 4 to 12 cycles.

    HOLDOFF 0 makes every CNP cut, so each one writes its line, and a zero TPB keeps the rates
    that the cuts leave from pacing the grants out of the drain.
    """
    env = test.env
    await test.standard_setup(qp_count=QP_COUNT, tb_shift=3, timer=16, SLACK=32)
    await env.configure(HOLDOFF=0, NP_INTERVAL=8, BYTE_THRESH=2048, TPB=0)
    env.bench.store.read_latency = FAST_READS


def record_doorbells(env):
    model = env.model
    accepted = []
    original = model.doorbell

    def doorbell(cycle, qpn):
        accepted.append((cycle, qpn))
        original(cycle, qpn)

    model.doorbell = doorbell
    return accepted


def offer(env, kind, qpn, cycle):
    """Offer an event of qpn from cycle on. A completion must be held in the engine."""
    if kind == "ce":
        env.send_rx(qpn, ecn=3, at=cycle)
    elif kind == "cnp":
        env.send_rx(qpn, cnp=1, at=cycle)
    elif kind == "cpl":
        if not release_completion(env, qpn, cycle):
            env.bench.fail(f"test defect: no held completion of QP {qpn}")
    else:
        env.engine.doorbells.append((cycle, qpn))


def release_all(env):
    """Back to normal completion latency; every held completion goes out now."""
    engine = env.engine
    engine.latency = NORMAL_LATENCY
    now = env.bench.cycle
    engine.completions = [(min(ready, now + 1), order, fields) for ready, order, fields in engine.completions]


class Acceptance:
    """Acceptance cycles of every event, by kind and QP."""

    def __init__(self, env):
        self.bench = env.bench
        self.completions = record_completions(env)
        self.doorbells = record_doorbells(env)

    def cycles(self, kind, qpn, since):
        if kind in ("ce", "cnp"):
            cnp = int(kind == "cnp")
            return [cycle for cycle, item in self.bench.rx_seen
                    if item["qpn"] == qpn and cycle >= since and item["cnp"] == cnp
                    and (cnp or item["ecn"] == 3)]
        taken = self.completions if kind == "cpl" else self.doorbells
        return [cycle for cycle, which in taken if which == qpn and cycle >= since]


async def settle(env, qpns):
    release_all(env)
    await env.drain(limit=20000)
    for qpn in qpns:
        await env.read_qp(qpn)


@pyuvm.test()
class RaceReplayAppend(GvTest):
    """A list of one event behind a short fill, and a second event of the same QP from two cycles
    before to three after the fill's R beat, for every pair of kinds. Order, counters and contexts
    against the model."""

    async def body(self):
        env = self.env
        bench = env.bench
        await setup_fast(self)
        victim = 37
        peers = same_set(env, victim, 5)
        for qpn in [victim] + peers:
            await env.create(qpn, tc=qpn % 8)
        accepted = Acceptance(env)
        returns = watch_read_returns(env)
        slot = env.model.regs["CTX_BASE_LO"] + victim * SLOT_BYTES
        bench.store.slot_latency[slot] = FILL
        lag = 1
        reached = {}
        missed = 0
        rounds = 0
        for first in KINDS:
            for second in KINDS:
                if first == second == "cpl":
                    continue
                for offset in range(-2, 4):
                    rounds += 1

                    # The victim goes out with a grant out and its completion held
                    await grant_out(env, victim, packet=512, packets=1)
                    await push_out(env, victim, peers)
                    await env.cycles(20)
                    start = bench.cycle + 10
                    reads_before = len(bench.axi_reads)
                    plan = {}

                    def aim(cycle, second=second, offset=offset, start=start, reads_before=reads_before,
                            plan=plan):
                        if plan:
                            return
                        for issued, address in bench.axi_reads[reads_before:]:
                            if address == slot and issued >= start:
                                plan["beat"] = issued + FILL + lag
                                offer(env, second, victim, max(plan["beat"] + offset, cycle + 1))
                                return

                    bench.listeners.append(aim)
                    offer(env, first, victim, start)
                    await env.cycles(FILL + 60)
                    bench.listeners.remove(aim)
                    await settle(env, [victim])
                    if not plan:
                        self.logger.info(f"{first} then {second}: no fill of QP {victim} after cycle {start}")
                        continue
                    missed += 1
                    landed = [cycle for cycle, qpn in returns if qpn == victim and cycle > start]
                    if landed:
                        lag += landed[0] - plan["beat"]
                        plan["beat"] = landed[0]
                    taken = accepted.cycles(second, victim, start)
                    if first == second:
                        taken = taken[1:]
                    if taken:
                        seen = taken[0] - plan["beat"]
                        reached.setdefault(second, set()).add(seen)
        await quiesce(env)
        await env.check_counters()
        for qpn in peers:
            await env.read_qp(qpn)

        self.logger.info(f"{missed} of {rounds} rounds missed; second event minus R beat by kind: "
                         f"{ {key: sorted(value) for key, value in reached.items()} }")
        if missed < rounds * 3 // 4:
            bench.fail(f"only {missed} of {rounds} rounds found QP {victim} out of the cache")
        for kind in KINDS:
            short = [offset for offset in range(-2, 4) if offset not in reached.get(kind, set())]
            if short:
                bench.fail(f"a {kind} never arrived at offsets {short} from the fill's R beat")
        env.check()


async def evict_with(env, out, touches):
    """Use touches in turn until out has been written back after its last fetch."""
    for _ in range(4):
        for qpn in touches:
            env.send_rx(qpn, cnp=1)
        while env.bench.rx.busy():
            await env.cycles(1)
        await env.cycles(60)
        reads = slot_reads(env, out)
        writes = slot_writes(env, out)
        if writes and (not reads or writes[-1] > reads[-1]):
            return True
    return False


@pyuvm.test()
class RaceMissHitVictim(GvTest):
    """A miss of QP B and a hit of QP V of the same set in one cycle, in both port orders, and a CE
    mark of V with a miss of B one to three cycles later. V was used least recently of the set
    before the race, so B's miss may choose V's line. In two more shapes a CE mark or CNP of V is
    followed by hits of the three other lines of the set and then B's miss, so V is again the
    oldest line while its own event may still be in flight. Contexts and counters against the
    model."""

    async def body(self):
        env = self.env
        bench = env.bench
        await setup_fast(self)
        victim = 41
        mates = same_set(env, victim, 5)
        other, fillers = mates[0], mates[1:4]
        for qpn in [victim] + mates:
            await env.create(qpn, tc=qpn % 8)
        accepted = Acceptance(env)
        tally = {}
        plans = ([("cnp_cpl", 0)] * 8 + [("cpl_cnp", 0)] * 8 + [("ce_then", k) for k in (1, 2, 3)] * 4
                 + [("ce_mates_then", 4), ("cnp_mates_then", 4)] * 4)
        for shape, gap in plans:
            if shape == "cnp_cpl":
                await grant_out(env, other, packet=512, packets=1)
                touches = [victim] + fillers
            else:
                if shape == "cpl_cnp":
                    await grant_out(env, victim, packet=512, packets=1)
                touches = [other, victim] + fillers
            if not await evict_with(env, other, touches):
                self.logger.info(f"{shape}: QP {other} stayed resident")
                await settle(env, [victim, other])
                continue
            await env.cycles(40)
            start = bench.cycle + 10
            if shape == "cnp_cpl":
                offer(env, "cnp", victim, start)
                offer(env, "cpl", other, start)
                kinds = ("cnp", "cpl")
            elif shape == "cpl_cnp":
                offer(env, "cpl", victim, start)
                offer(env, "cnp", other, start + gap)
                kinds = ("cpl", "cnp")
            else:
                kinds = ("cnp" if shape == "cnp_mates_then" else "ce", "cnp")
                offer(env, kinds[0], victim, start)
                if shape != "ce_then":
                    for step, qpn in enumerate(fillers):
                        offer(env, "ce", qpn, start + 1 + step)
                offer(env, "cnp", other, start + gap)
            await env.cycles(80)
            written = slot_writes(env, victim, start)
            await settle(env, [victim, other])

            seen_victim = accepted.cycles(kinds[0], victim, start)
            seen_other = accepted.cycles(kinds[1], other, start)
            timed = bool(seen_victim and seen_other) and seen_other[0] - seen_victim[0] == gap
            fetched = bool(slot_reads(env, other, start))
            evicted = bool(written)
            entry = tally.setdefault((shape, gap), {"rounds": 0, "timed": 0, "evicted": 0})
            entry["rounds"] += 1
            entry["timed"] += int(timed and fetched)
            entry["evicted"] += int(timed and fetched and evicted)
        await quiesce(env)
        await env.check_counters()
        for qpn in fillers:
            await env.read_qp(qpn)

        self.logger.info(f"rounds by shape and gap (timed with a miss of QP {other}, and V written back "
                         f"after it): {tally}")
        for key, entry in tally.items():
            if entry["timed"] < 2:
                bench.fail(f"{key}: only {entry['timed']} of {entry['rounds']} rounds met at the planned cycles "
                           f"with a miss of QP {other}")
        for key in set(plans):
            if key not in tally:
                bench.fail(f"{key}: no round ran")
        env.check()


@pyuvm.test()
class RaceCommandThenMarks(GvTest):
    """Create, modify, read and destroy of a resident QP, each with a CE mark of that QP offered in
    every cycle from the CMD write on. TB_SHIFT 0 gives every mark its own tick, so a read or a CNP
    request shows on which side of the command's stamp each mark took effect. Every opcode must
    have marks taken one to four cycles after the PREADY cycle of its CMD write."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=16, tb_shift=0, timer=16, SLACK=32)
        await env.configure(HOLDOFF=0, TPB=0)
        qpn = 5
        offsets = {}
        after_stamp = {}
        await env.create(qpn, tc=2)
        for index, op in enumerate([OP_DESTROY, OP_CREATE, OP_MODIFY, OP_READ] * 6):
            await env.configure(NP_INTERVAL=(0, 2, 5)[index % 3])

            # Every other destroy finds a grant out, which leaves a tombstone for its stray completion
            granted = op == OP_DESTROY and index % 8 == 4
            if granted:
                await grant_out(env, qpn, packet=512, packets=1)
            arg, rate = 0, 0
            if op == OP_CREATE:
                arg = index % 8
            elif op == OP_MODIFY:
                arg, rate = index % 8 | 1 << 8 | 1 << 9, 0x20000 + 0x1000 * index
            await env.apb.write("CMD_QPN", qpn)
            await env.apb.write("CMD_ARG", arg)
            await env.apb.write("CMD_RATE", rate)
            first = bench.cycle + 1
            for cycle in range(first, first + 20):
                env.send_rx(qpn, ecn=3, at=cycle)
            written = (await env.apb.write("CMD", op))["cycle"]
            await env.finish_command(op, limit=20000)
            if granted:
                release_all(env)
            stamp = env.model.command_cycle_last
            marks = [cycle for cycle, item in bench.rx_seen if item["qpn"] == qpn and cycle >= first]
            offsets.setdefault(op, set()).update(cycle - written for cycle in marks)
            after_stamp.setdefault(op, set()).update(cycle - stamp for cycle in marks)
            await env.drain()
            if op != OP_DESTROY:
                await env.read_qp(qpn)
        await env.check_counters()

        names = {OP_CREATE: "create", OP_MODIFY: "modify", OP_READ: "read", OP_DESTROY: "destroy"}
        for label, table in (("CMD write", offsets), ("stamp", after_stamp)):
            self.logger.info(f"mark minus {label} cycle: { {names[op]: sorted(value) for op, value in table.items()} }")
        for op, seen in offsets.items():
            short = [gap for gap in range(1, 5) if gap not in seen]
            if short:
                bench.fail(f"{names[op]}: no CE mark taken {short} cycles after the CMD write")
        env.check()
