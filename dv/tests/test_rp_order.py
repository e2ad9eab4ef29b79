"""Cuts of a QP close together, with its completions, doorbells and sweeper visits among them."""

import bisect
import copy
from collections import Counter

import pyuvm

from gv_env import GvTest
from gv_measure import create_many
from gv_stimulus import HELD

SWEEP_INTERVAL = 96
# Gaps between the CNPs of one run, mostly one to three cycles
GAPS = (1, 1, 1, 2, 2, 2, 3, 3, 3, 4, 6, 10)
# Cuts closer than this count as a pair for the coverage of events between them
PAIR_SPAN = 4


def visit_dues(regs, enable, qpn, first, last):
    """Due cycles of the sweeper visits of qpn from first to last, on the grid that starts at enable."""
    interval = regs["SWEEP_INTERVAL"]
    period = interval * regs["QP_COUNT"]
    due = enable + (qpn + 1) * interval
    if due < first:
        due += -(-(first - due) // period) * period
    found = []
    while due <= last:
        found.append(due)
        due += period
    return found


class Record:
    """What the model applied, by QP: handled cuts, completions, doorbells and grant checks."""

    def __init__(self, env):
        model = env.model
        self.model = model
        self.cuts = {}
        self.completions = {}
        self.doorbells = {}
        self.counts = Counter()
        self.fired = False

        cnp = model._cnp
        completion = model.completion_held
        doorbell = model.doorbell_held
        byte_firing = model._byte_firing
        recovery = model._recovery
        grant = model.grant_held

        def on_cnp(cycle, qpn):
            q = model.qp(qpn)
            before = copy.deepcopy(q.ctx)
            handled = model.counters["CNP_HANDLED"]
            cnp(cycle, qpn)
            if before is None or model.counters["CNP_HANDLED"] == handled:
                return
            self.cuts.setdefault(qpn, []).append(cycle)
            model.catch_up(before, model.tick(cycle))
            raw = before.rc - ((before.rc * before.alpha) >> 11)
            self.counts["cut clamped" if raw < model.regs["RATE_MIN"] else "cut above RATE_MIN"] += 1
            if before.t_stage or before.b_stage:
                self.counts["cut after firings"] += 1

        def on_completion(cycle, qpn, *rest):
            self.fired = False
            completion(cycle, qpn, *rest)
            self.completions.setdefault(qpn, []).append((cycle, self.fired))
            self.counts["completion with a byte firing" if self.fired else "completion without a byte firing"] += 1

        def on_doorbell(cycle, qpn):
            doorbell(cycle, qpn)
            self.doorbells.setdefault(qpn, []).append(cycle)

        def on_byte_firing(ctx):
            self.fired = True
            byte_firing(ctx)

        def on_recovery(ctx):
            regs = model.regs
            past = (ctx.t_stage > regs["STAGE_F"]) + (ctx.b_stage > regs["STAGE_F"])
            self.counts[("fast recovery", "additive", "hyper")[past]] += 1
            recovery(ctx)

        def on_grant(cycle, first_valid, qpn, *rest):
            q = model.qps.get(qpn)
            node = None if q is None else q.node
            if node is not None and not node.granted:
                self.counts["grant allowance exact" if node.allow_lo == node.allow_hi else "grant allowance in range"] += 1
            grant(cycle, first_valid, qpn, *rest)

        model._cnp = on_cnp
        model.completion_held = on_completion
        model.doorbell_held = on_doorbell
        model._byte_firing = on_byte_firing
        model._recovery = on_recovery
        model.grant_held = on_grant

    def shapes(self, since, visits):
        """Handled cuts of a QP 1 to 3 cycles apart, and completions, doorbells and due visits of the QP
        between two of its cuts at most PAIR_SPAN cycles apart, counted from since on."""
        found = Counter()
        for qpn, cuts in self.cuts.items():
            cuts = sorted(cycle for cycle in cuts if cycle >= since)
            for earlier, later in zip(cuts, cuts[1:]):
                if later - earlier <= 3:
                    found[f"cuts {later - earlier} apart"] += 1

            def between(cycle):
                index = bisect.bisect_right(cuts, cycle)
                return 0 < index < len(cuts) and cuts[index] - cuts[index - 1] <= PAIR_SPAN

            for cycle, fired in self.completions.get(qpn, []):
                if cycle >= since and between(cycle):
                    found["completion between cuts"] += 1
                    if fired:
                        found["byte firing between cuts"] += 1
            found["doorbell between cuts"] += sum(1 for cycle in self.doorbells.get(qpn, [])
                                                  if cycle >= since and between(cycle))
            found["visit due between cuts"] += sum(1 for cycle in visits.get(qpn, []) if between(cycle))
        return found


class Burst:
    """Plans one burst: runs of CNPs per QP, doorbells among them, and the release of each held completion
    into a gap of its QP's run where one comes soon. Completions carry random bytes and more-work flags."""

    def __init__(self, env, rng, qpns, start, length, shape, visits):
        self.env = env
        self.rng = rng
        self.qpns = qpns
        self.start = start
        self.end = start + length
        self.shape = shape
        self.closing = False
        self.rx = {}
        self.cnps = {qpn: [] for qpn in qpns}
        self.doorbells = []

        # Runs around the visits first, then runs anywhere
        for qpn, dues in visits.items():
            for due in dues:
                if rng.random() < 0.6:
                    self.run(qpn, due - rng.randint(0, 4))
        at = start
        while at < self.end:
            self.run(rng.choice(qpns), at)
            at += rng.randint(0, shape["spacing"])
        for cycles in self.cnps.values():
            cycles.sort()

        # Doorbells: one per QP at the start, some between two CNPs of a run, some anywhere
        for qpn in qpns:
            self.doorbells.append((start, qpn))
        for qpn, cycles in self.cnps.items():
            for earlier, later in zip(cycles, cycles[1:]):
                if later - earlier <= PAIR_SPAN and rng.random() < shape["doorbell"]:
                    self.doorbells.append((rng.randint(earlier, later - 1), qpn))
        for cycle in range(start, self.end, 16):
            if rng.random() < shape["doorbell"]:
                self.doorbells.append((cycle + rng.randrange(16), rng.choice(qpns)))

    def run(self, qpn, first):
        at = max(first, self.start)
        for _ in range(self.rng.randint(2, 8)):
            while at in self.rx:
                at += 1
            if at >= self.end:
                return
            self.rx[at] = qpn
            self.cnps[qpn].append(at)
            at += self.rng.choice(GAPS)

    def launch(self):
        env = self.env
        for cycle in sorted(self.rx):
            env.send_rx(self.rx[cycle], cnp=1, at=cycle)
        env.engine.doorbells.extend(sorted(self.doorbells))
        env.engine.latency = (HELD, HELD)
        env.engine.after_grant = self.after_grant
        env.bench.cycle_hooks.append(self.step)

    def close(self):
        self.closing = True
        self.env.engine.latency = (1, 8)

    def detach(self):
        self.env.engine.after_grant = None
        self.env.bench.cycle_hooks.remove(self.step)

    def after_grant(self, cycle, qpn):
        fields = self.env.engine.completions[-1][2]
        fields["bytes"] = self.draw_bytes()
        fields["more"] = 0 if self.closing else int(self.rng.random() < self.shape["more"])

    def draw_bytes(self):
        rng = self.rng
        thresh = self.shape["byte_thresh"]
        roll = rng.random()
        if roll < 0.05:
            return 0
        if thresh <= 4000:
            if roll < 0.2:
                return rng.choice((thresh - 1, thresh, thresh + 1, 2 * thresh))
            return rng.randint(1, 2 * thresh)
        if roll < 0.1 and not self.shape["tpb"]:
            return rng.randint(thresh, min(3 * thresh, 0xFFFFFF))
        return rng.randint(1, 0x10000)

    def step(self, cycle):
        """At the end of each cycle, give every newly held completion its release cycle."""
        rng = self.rng
        completions = self.env.engine.completions
        for index, (ready, order, fields) in enumerate(completions):
            if ready < HELD // 2:
                continue
            release = cycle + rng.randint(1, 12)
            cycles = self.cnps.get(fields["qpn"], [])
            if not self.closing and rng.random() < self.shape["between"]:
                position = bisect.bisect_right(cycles, cycle)
                for earlier, later in zip(cycles[position:], cycles[position + 1:]):
                    if earlier > cycle + 40:
                        break
                    if later - earlier <= PAIR_SPAN:
                        release = rng.randint(earlier, later - 1)
                        break
            completions[index] = (release, order, fields)


class RpOrder(GvTest):
    """Resident QPs at HOLDOFF 0 under dense random runs of handled CNPs, 1 to 3 cycles apart for the most
    part, with completions of random size and doorbells of the QP released between two of its cuts, and
    sweeper visits every SWEEP_INTERVAL (96) cycles over QP_COUNT equal to the number of QPs. Each round
    sets its own QP count, STAGE_F, ALPHA_GAIN and rate registers. Each burst then sets BYTE_THRESH (small
    or the reset value), TPB and the rates of the QPs, and after it the block settles, every QP is read
    back against the model and the counters are checked. The model also checks every grant's allowance
    against the rc of the event that scheduled its node."""

    tb_shift = 0
    timer = 1
    seed = 310
    rounds = 6
    bursts = 2
    length = 3000
    rate_min = (0x20000, 0x90000)
    spacings = (2, 4, 8, 16)
    gains = (0, 1, 2, 4, 4, 6, 10)
    alpha_inits = (1023, 1023, 512, None)
    # TPB is 2^step >> TB_SHIFT, for the small BYTE_THRESH and for the reset value, whose completions
    # carry up to 64 KiB. At step 17 a grant of 4 KiB at the line rate is paced 32 cycles on.
    tpb_steps = ((15, 17), (12, 13))
    needs = {"cuts 1 apart": 200, "cuts 2 apart": 200, "cuts 3 apart": 200, "completion between cuts": 150,
             "byte firing between cuts": 40, "doorbell between cuts": 100, "visit due between cuts": 20,
             "cut clamped": 200, "cut above RATE_MIN": 200, "grant allowance exact": 500,
             "completion with a byte firing": 200, "completion without a byte firing": 200}

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(self.seed)
        await env.configure(QP_COUNT=8, SWEEP_INTERVAL=SWEEP_INTERVAL, TB_SHIFT=self.tb_shift, HOLDOFF=0,
                            TIMER=self.timer, NP_INTERVAL=0, SLACK=0, ALLOW_MIN=1, GRANT_BYTES=0xFFFF)
        await env.wait_ready()
        if await env.scrub():
            raise AssertionError("scrub failed")
        self.record = Record(env)
        counts = [1, 2, 3, 4, 5, 6, 7, 8]
        rng.shuffle(counts)
        stage_fs = [0, 1] + [rng.randint(0, 6) for _ in range(self.rounds)]
        shapes = Counter()
        qpns = []
        for index in range(self.rounds):
            qpns = await self.setup_round(rng, qpns, counts[index % len(counts)], stage_fs[index], index % 2 == 0)
            for burst in range(self.bursts):
                shapes.update(await self.burst(rng, qpns, small=burst % 2 == 0))
        found = Counter(self.record.counts)
        found.update(shapes)
        self.logger.info(f"coverage: {dict(sorted(found.items()))}")
        short = {name: found[name] for name, least in self.needs.items() if found[name] < least}
        if short:
            bench.fail(f"test defect: coverage short of {self.needs}: {short}")
        env.check()

    async def setup_round(self, rng, qpns, count, stage_f, high_floor):
        env = self.env
        for qpn in qpns:
            await env.destroy(qpn)
        await env.configure(CTRL=0)

        rate_max = rng.choice((0xFFFFF, 0xFFFFF, rng.randint(0xA0000, 0xFFFFF)))
        # Every other round keeps RATE_MIN in the upper half of its range, so that cuts clamp often
        low, high = self.rate_min
        rate_min = rng.randint((low + high) // 2 if high_floor else low, high)
        rate_ai = rng.choice((0x100, rng.randint(0x400, 0x20000)))
        statics = {
            "QP_COUNT": count,
            "STAGE_F": stage_f,
            "ALPHA_GAIN": rng.choice(self.gains),
            "RATE_AI": rate_ai,
            "RATE_HAI": rng.randint(rate_ai, 0x80000),
            "RATE_MIN": 1,
            "RATE_MAX": 0xFFFFF,
        }
        await env.configure(**statics)
        await env.configure(RATE_INIT=rng.randint(rate_min, rate_max), RATE_MAX=rate_max, RATE_MIN=rate_min,
                            ALPHA_INIT=rng.choice(self.alpha_inits) or rng.randint(0, 1023))
        await env.wait_ready()

        # SLACK changes only here, before the creates, because the model lets a read-back show t_next
        # raised by a visit to no more than now - SLACK, and a visit made under a smaller SLACK can
        # leave it higher
        await env.configure(SLACK=rng.choice((0, 0, 8, 64)))

        # A new grid of visits starts when the sweeper is enabled again
        qpns = list(range(count))
        await create_many(self, qpns, tc_of=lambda qpn: rng.randrange(8))
        await env.configure(CTRL=1)
        self.enable = env.bench.ctrl_changed + 1
        regs = env.model.regs
        self.logger.info(f"round: {count} QPs, STAGE_F {stage_f}, ALPHA_GAIN {regs['ALPHA_GAIN']}, ALPHA_INIT "
                         f"{regs['ALPHA_INIT']}, RATE_AI {rate_ai:#x}, RATE_HAI {regs['RATE_HAI']:#x}, RATE_MIN "
                         f"{rate_min:#x}, RATE_MAX {rate_max:#x}, SLACK {regs['SLACK']}")
        return qpns

    async def burst(self, rng, qpns, small):
        env = self.env
        bench = env.bench
        regs = env.model.regs
        thresh = rng.choice((1, 64, 500, 4000, rng.randint(1, 4000))) if small else 0x100000
        tpb = rng.choice([0] + [(1 << step) >> self.tb_shift for step in self.tpb_steps[0 if small else 1]])
        await env.configure(BYTE_THRESH=thresh, TPB=tpb)
        for qpn in qpns:
            if rng.random() < 0.7:
                await env.modify(qpn, rate=rng.randint(regs["RATE_MIN"], regs["RATE_MAX"]))
        shape = {
            "spacing": rng.choice(self.spacings),
            "doorbell": rng.uniform(0.1, 0.4),
            "between": rng.uniform(0.5, 0.9),
            "more": rng.uniform(0.6, 0.95),
            "byte_thresh": thresh,
            "tpb": tpb,
            "grant_ready": rng.choice((1.0, 1.0, 0.6)),
            "reads": rng.choice((0.0, 0.3, 0.6)),
        }
        bench.gnt_ready.set(shape["grant_ready"], burst=4)
        start = bench.cycle + 20
        visits = {qpn: visit_dues(regs, self.enable, qpn, start, start + self.length) for qpn in qpns}
        before = await env.read_counters()
        plan = Burst(env, rng, qpns, start, self.length, shape, visits)
        plan.launch()
        reads = 0
        while bench.cycle < plan.end:
            if rng.random() < shape["reads"]:
                await env.read_qp(rng.choice(qpns))
                reads += 1
            else:
                await env.cycles(rng.randint(1, 60))
        while bench.rx.busy():
            await env.cycles(1)
        plan.close()
        await env.drain(limit=60000)
        plan.detach()

        for qpn in qpns:
            await env.read_qp(qpn)
        seen = await env.check_counters()
        delta = {name: seen[name] - before[name] for name in ("CNP_HANDLED", "COMPLETIONS", "DOORBELLS", "GRANTS",
                                                              "SWEEP_VISITS")}
        shapes = self.record.shapes(start, visits)
        self.logger.info(f"burst at cycle {start}, {len(qpns)} QPs, {shape}, {reads} reads: {delta}, {dict(shapes)}")
        if seen["CACHE_MISSES"] != before["CACHE_MISSES"]:
            bench.fail(f"{seen['CACHE_MISSES'] - before['CACHE_MISSES']} misses, so a context was not resident")
        if not delta["CNP_HANDLED"] or not delta["COMPLETIONS"] or not delta["SWEEP_VISITS"]:
            bench.fail(f"test defect: the burst lacks cuts, completions or visits: {delta}")
        env.check()
        return shapes


@pyuvm.test()
class RpOrderShift0Timer1(RpOrder):
    pass


@pyuvm.test()
class RpOrderShift0Timer2(RpOrder):
    timer = 2
    seed = 311


@pyuvm.test()
class RpOrderShift1Timer1(RpOrder):
    tb_shift = 1
    seed = 312


@pyuvm.test()
class RpOrderShift2Timer3(RpOrder):
    tb_shift = 2
    timer = 3
    seed = 313


@pyuvm.test()
class RpOrderShift4Timer64(RpOrder):
    """At 1,024 cycles per timer firing, only byte firings recover a QP within a burst, so the runs are
    sparser, alpha smaller and RATE_MIN lower than at the short timers, to keep some cuts above the floor."""

    tb_shift = 4
    timer = 64
    seed = 314
    rate_min = (0x1000, 0x30000)
    spacings = (8, 16, 32)
    gains = (6, 8, 10)
    alpha_inits = (8, 32, 128, None)
    tpb_steps = ((15,), (12,))
