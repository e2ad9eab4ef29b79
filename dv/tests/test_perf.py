"""Targets in short runs: receive and grant throughput, pacing, CNP latency and the tick wrap."""

import pyuvm

from gv_env import GvTest, read_int
from gv_measure import (check_grant_slots, create_many, create_paced, drain_paced, one_slot_grants,
                        pacing_accuracy, rate_for_interval, rx_throughput, tpb_for, watch_grant_slots)
from gv_regmap import NP_INTERVAL_MAX


@pyuvm.test()
class PerfRxFourQps(GvTest):
    """Receive events every cycle over 4 resident QPs are never held back."""

    async def body(self):
        stalls = await rx_throughput(self, 4, 3000, seed=51)
        if stalls:
            self.env.bench.fail(f"o_rx_ready low for {stalls} cycles with 4 resident QPs")


@pyuvm.test()
class PerfRxManyQps(GvTest):
    """Receive events every cycle over 256 resident QPs are never held back."""

    async def body(self):
        stalls = await rx_throughput(self, 256, 3000, seed=52)
        if stalls:
            self.env.bench.fail(f"o_rx_ready low for {stalls} cycles with 256 resident QPs")


@pyuvm.test()
class PerfGrantRate(GvTest):
    """96 backlogged QPs with 64-byte grants, without and then under a CNP flood: no lost grant slot."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=128, timer=64, SLACK=256)
        await env.configure(GRANT_BYTES=64, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF, HOLDOFF=64)
        await create_many(self, range(96))
        env.engine.latency = (8, 8)
        for qpn in range(96):
            env.engine.configure(qpn, packet=64)
            env.engine.add_work(bench.cycle, qpn, packets=1000)
        await env.cycles(600)
        quiet = await watch_grant_slots(env, 1000)

        # A CNP every cycle, mostly inside the hold-off, must not take grant slots
        rng = env.random(53)
        for _ in range(2000):
            env.send_rx(rng.randrange(96), cnp=1)
        flood = await watch_grant_slots(env, 2000)
        bench.logger.info(f"completion stalls {bench.cpl.stalls}")
        check_grant_slots(env, "96 QPs", quiet)
        check_grant_slots(env, "96 QPs, CNP flood", flood)
        for qpn in range(96):
            env.engine.stop(qpn)
        await env.drain(limit=40000)
        await env.check_counters()


@pyuvm.test()
class PerfGrantRateFourQps(GvTest):
    """Random bursts over 4 QPs of four classes, then under a CNP flood: every lone node offered in time."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=16, timer=64, SLACK=256)
        await env.configure(GRANT_BYTES=512, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF, HOLDOFF=64)
        rng = env.random(57)
        qpns = (0, 5, 10, 15)
        for qpn in qpns:
            await env.create(qpn, tc=rng.randrange(8))
            env.engine.configure(qpn, packet=rng.choice((64, 256, 1024)))
        env.engine.latency = (2, 12)

        def bursts(cycle):
            if rng.random() < 0.05:
                env.engine.add_work(cycle, rng.choice(qpns), packets=rng.randint(1, 30))

        quiet = await watch_grant_slots(env, 3000, bursts)
        for _ in range(3000):
            env.send_rx(rng.choice(qpns), cnp=1)
        flood = await watch_grant_slots(env, 3000, bursts)
        check_grant_slots(env, "4 QPs", quiet)
        check_grant_slots(env, "4 QPs, CNP flood", flood)
        if quiet.grant < 100 or flood.grant < 100:
            bench.fail(f"only {quiet.grant} and {flood.grant} grants, too few to measure")
        for qpn in qpns:
            env.engine.stop(qpn)
        await env.drain(limit=40000)
        for qpn in qpns:
            await env.read_qp(qpn)
        await env.check_counters()


@pyuvm.test()
class PerfGrantRateLongIntervals(GvTest):
    """1,024 backlogged QPs paced 256 to 32,768 cycles apart, so most nodes wait past the wheel's
    first level: no lost grant slot."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=1024, timer=64, RATE_AI=0, RATE_HAI=0, RATE_MIN=1)
        await env.configure(GRANT_BYTES=64, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF, SLACK=64)
        rng = env.random(61)
        # Log-uniform intervals offer about 0.8 grants per cycle in all
        rates = {qpn: rate_for_interval(env.model, 64, round(2 ** rng.uniform(8, 15))) for qpn in range(1024)}
        await create_paced(self, range(1024), rates.get, tc_of=lambda qpn: qpn % 8)
        env.engine.latency = (4, 12)
        for qpn in range(1024):
            env.engine.configure(qpn, packet=64)
            env.engine.add_work(bench.cycle, qpn, packets=1 << 20)
        await env.cycles(3000)
        slots = await watch_grant_slots(env, 20000)
        check_grant_slots(env, "1,024 QPs paced 256 to 32,768 cycles apart", slots)
        for qpn in range(1024):
            env.engine.stop(qpn)
        await drain_paced(env, 200000)
        await env.check_counters()


@pyuvm.test()
class PerfGrantRateOneSlot(GvTest):
    """2,048 nodes fall due in one level-1 slot of the wheel, half of them in one cycle: no lost
    grant slot while they drain through the grant port."""

    async def body(self):
        await one_slot_grants(self, 2048, tb_shift=4)


class RxCutLimit(GvTest):
    """Receive events every cycle over resident QPs with handled cuts packed at the hold-off, first with
    HOLDOFF * 2^TB_SHIFT at 32 cycles, where o_rx_ready must stay high, then at 16 and 0 cycles,
    where only the results are checked and the refused cycles are logged."""

    qp_count = 4
    cycles = 3000

    async def body(self):
        env = self.env
        bench = env.bench
        count = self.qp_count
        tb_shift = 2 if count <= 1024 else 4
        await self.standard_setup(qp_count=count, tb_shift=tb_shift, timer=64)
        await env.configure(NP_INTERVAL=min(4 * count + 64, NP_INTERVAL_MAX))
        await create_many(self, sorted(range(count), key=lambda qpn: qpn % 8), tc_of=lambda qpn: qpn % 8)
        self.outcomes = {}
        record_cnp_outcomes(env.model, self.outcomes)
        misses = await env.apb.read("CACHE_MISSES", check=False)

        limit = 32 >> tb_shift
        hot = min(count, 16)
        low, exact = await self.phase(limit, 32, hot, self.cycles, 111)
        self.logger.info(f"HOLDOFF {limit} ({32} cycles): o_rx_ready low in {len(low)} cycles, "
                         f"{exact} cuts exactly one hold-off after the previous cut of their QP")
        if low:
            bench.fail(f"o_rx_ready low in {len(low)} cycles with every context resident and cuts at "
                       f"HOLDOFF * 2^TB_SHIFT = 32 cycles, first at {low[:6]}")
        if exact < self.cycles // 64:
            bench.fail(f"only {exact} cuts came exactly one hold-off after the previous cut of their QP")

        # Below the limit the specification promises no throughput, so we only log the refusals
        for holdoff, frame, pairs in ((limit // 2, 16, False), (0, 8, True)):
            low, exact = await self.phase(holdoff, frame, min(hot, frame // 2), self.cycles // 2, 112 + frame,
                                          pairs=pairs)
            self.logger.info(f"HOLDOFF {holdoff} ({holdoff << tb_shift} cycles): o_rx_ready low in {len(low)} "
                             f"cycles, {exact} cuts at the hold-off of their QP")
        for qpn in env.random(115).sample(range(count), min(count, 16)):
            await env.read_qp(qpn)
        seen = await env.check_counters()
        if seen["CACHE_MISSES"] != misses:
            bench.fail(f"{seen['CACHE_MISSES'] - misses} misses, so not every context was resident")

    async def phase(self, holdoff, frame, hot_count, cycles, seed, pairs=False):
        """Queue one receive event a cycle: hot_count CNPs at the start of every frame on QPs that keep
        their place for 16 frames, random CE marks and other events after them. Returns the cycles
        with o_rx_ready low while events waited and how many hot CNPs cut exactly one frame after
        the previous cut of their QP."""
        env = self.env
        bench = env.bench
        count = self.qp_count
        rng = env.random(seed)
        await env.configure(HOLDOFF=holdoff)
        hot = []
        for index in range(cycles):
            offset = index % frame
            # A new hot set leaves out the last one, so no QP comes back early in its frame
            if index % (16 * frame) == 0 and (not hot or count >= 2 * hot_count):
                hot = rng.sample([qpn for qpn in range(count) if qpn not in hot], hot_count)
            if offset < (2 * hot_count if pairs else hot_count):
                qpn = hot[offset // 2 if pairs else offset]
                bench.rx.queue.append({"qpn": qpn, "ecn": rng.randrange(4), "cnp": 1, "tc": rng.randrange(8),
                                       "len": 64, "hot": 1})
            else:
                qpn = rng.randrange(count)
                ecn = 3 if rng.random() < 0.7 else rng.randrange(3)
                bench.rx.queue.append({"qpn": qpn, "ecn": ecn, "cnp": 0, "tc": rng.randrange(8), "len": 1024})

        low = []

        def watch(cycle):
            if bench.rx.busy() and not read_int(bench.dut.o_rx_ready):
                low.append(cycle)

        first = len(bench.rx_seen)
        bench.listeners.append(watch)
        while bench.rx.busy():
            await env.cycles(1)
        bench.listeners.remove(watch)
        await env.drain(limit=cycles * 4)

        # Every hot CNP must cut, or the phase did not run at its hold-off
        last_cut = {}
        exact = 0
        ignored = []
        for cycle, item in bench.rx_seen[first:]:
            if not item["cnp"]:
                continue
            handled = self.outcomes.get((cycle, item["qpn"]))
            if item.get("hot") and not handled:
                ignored.append((cycle, item["qpn"]))
            if handled:
                if item.get("hot") and cycle - last_cut.get(item["qpn"], -frame - 1) == frame:
                    exact += 1
                last_cut[item["qpn"]] = cycle
        if ignored:
            bench.fail(f"test defect: {len(ignored)} hot CNPs were not handled at HOLDOFF {holdoff}, "
                       f"first {ignored[:4]}")
        env.check()
        return low, exact


def record_cnp_outcomes(model, outcomes):
    """Keep whether the model handled each CNP, by acceptance cycle and QP."""
    original = model._cnp

    def cnp(cycle, qpn):
        handled = model.counters["CNP_HANDLED"]
        original(cycle, qpn)
        outcomes[(cycle, qpn)] = model.counters["CNP_HANDLED"] > handled

    model._cnp = cnp


@pyuvm.test()
class PerfRxCutLimitFourQps(RxCutLimit):
    qp_count = 4


@pyuvm.test()
class PerfRxCutLimitManyQps(RxCutLimit):
    qp_count = 4096


class PacingCase(GvTest):
    rate = 0xFFFFF
    packet = 1024
    packets = 200

    async def body(self):
        ratio, sent = await pacing_accuracy(self, self.rate, self.packet, self.packets)
        self.env.bench.logger.info(f"pacing {self.rate:#x} {self.packet} B: achieved/expected {ratio:.5f} over {sent} packets")
        if abs(ratio - 1) > 0.01:
            self.env.bench.fail(f"pacing at rc {self.rate:#x} with {self.packet} B: ratio {ratio:.4f}")


@pyuvm.test()
class PerfPacingLine1K(PacingCase):
    rate, packet, packets = 0xFFFFF, 1024, 400


@pyuvm.test()
class PerfPacingLine64(PacingCase):
    rate, packet, packets = 0xFFFFF, 64, 4000


@pyuvm.test()
class PerfPacingTenth(PacingCase):
    rate, packet, packets = 0x1999A, 1024, 100


@pyuvm.test()
class PerfCnpLatency(GvTest):
    """CNPs against a backlogged QP, idle line and busy line: later grants use the cut rate."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=32, timer=64, SLACK=64, RATE_AI=0, RATE_HAI=0)
        await env.configure(HOLDOFF=0, TPB=tpb_for(env.model.build, 2), GRANT_BYTES=8192)
        await env.create(1)
        env.engine.latency = (6, 6)
        env.engine.configure(1, packet=1024)
        env.engine.add_work(env.bench.cycle, 1, packets=100000)
        measured = []
        for busy in (False, True):
            if busy:
                for qpn in range(2, 20):
                    await env.create(qpn)
                    env.engine.configure(qpn, packet=1024)
                    env.engine.add_work(env.bench.cycle, qpn, packets=100000)
            for _ in range(3):
                # Start each trial at the line rate, so the cut shows in the allowance
                await env.modify(1, rate=0xFFFFF)
                await env.cycles(400)
                cnp_cycle = env.bench.cycle
                mark = len(env.bench.grants)
                env.send_rx(1, cnp=1)

                # The waiting node may keep the old allowance, the next one must not
                def grants_after():
                    return [(c, g["allow"]) for c, g in env.bench.grants[mark:] if g["qpn"] == 1]

                for _ in range(3000):
                    if len(grants_after()) >= 2:
                        break
                    await env.cycles(1)
                allow_before = [g["allow"] for c, g in env.bench.grants[:mark] if g["qpn"] == 1][-1]
                after = grants_after()
                changed = [c for c, allow in after if allow < allow_before]
                if not changed:
                    env.bench.fail(f"no grant with the cut allowance in {len(after)} grants after a CNP")
                else:
                    kept = sum(1 for c, _ in after if c < changed[0])
                    measured.append((busy, changed[0] - cnp_cycle, kept))
                    if kept > 1:
                        env.bench.fail(f"{kept} grants kept the old allowance after a CNP")
        env.bench.logger.info(f"CNP to first cut-rate grant (busy, cycles, grants kept): {measured}")
        for qpn in range(1, 20):
            env.engine.stop(qpn)
        await env.drain(limit=40000)
        await env.read_qp(1)
        await env.check_counters()


@pyuvm.test()
class PerfIdlePastWrap(GvTest):
    """A QP idle for more than the 2^16-tick wrap behaves as if time had no wrap."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=64, timer=64, tb_shift=0)
        await env.configure(NP_INTERVAL=100, HOLDOFF=8, SLACK=32)
        await env.create(3)
        await env.create(4)
        env.send_rx(3, ecn=3)
        env.send_rx(3, cnp=1)
        env.engine.add_work(env.bench.cycle, 3, packets=3)
        await env.drain()
        await env.read_qp(3)
        await env.cycles(70000)
        start = env.bench.cycle
        env.send_rx(3, ecn=3)
        env.send_rx(3, cnp=1)
        env.engine.add_work(env.bench.cycle, 3, packets=1)
        env.send_rx(4, ecn=3)
        await env.drain()
        grant_cycle = [c for c, g in env.bench.grants if g["qpn"] == 3][-1]
        if grant_cycle - start > 200:
            env.bench.fail(f"grant {grant_cycle - start} cycles after the doorbell past the wrap")
        await env.read_qp(3)
        await env.read_qp(4)
        await env.check_counters()
        visits = await env.apb.read("SWEEP_VISITS", check=False)
        if visits < 70000 // 96 - 10:
            env.bench.fail(f"only {visits} sweeper visits in 70,000 cycles at SWEEP_INTERVAL 96")


class EventTimes:
    """Acceptance cycles of completions and doorbells, and grant offers, of one QP."""

    def __init__(self, bench, qpn):
        self.bench = bench
        self.qpn = qpn
        self.completions = []
        self.doorbells = []
        self.seen = (bench.cpl.accepted, bench.db.accepted)

    def __call__(self, cycle):
        bench = self.bench
        if bench.cpl.accepted != self.seen[0]:
            self.completions.append(cycle)
        if bench.db.accepted != self.seen[1]:
            self.doorbells.append(cycle)
        self.seen = (bench.cpl.accepted, bench.db.accepted)

    def grants_since(self, cycle):
        return [g for c, g in self.bench.grants if g["qpn"] == self.qpn and g["first_valid"] >= cycle]


class CnpToRate(GvTest):
    """CNP to the first grant computed with the cut rate, line idle and busy, from the ports.

    A handled CNP shows at the ports only through the QP's next doorbell or completion, which
    must use the cut rate and may be held while the cut is in flight. With a zero TPB and no
    slack every node is due at once, so a probe's grant comes a fixed number of cycles after
    its acceptance. For each offset d we run the probe without a CNP and then d cycles after
    one. Any extra delay means the cut was not yet usable at d plus that delay, which must
    not exceed the 20-cycle target.
    """

    target = 20
    latency = 30
    timer = 4096
    gain = 4
    qp_count = 2
    sweep_interval = 12288
    cases = [("idle", None), ("busy_doorbell", 1), ("busy_doorbell", 2), ("busy_doorbell", 4),
             ("busy_doorbell", 8), ("busy_completion", None)]
    offsets = range(0, 25)

    async def body(self):
        env = self.env
        bench = env.bench
        qpn = self.qp_count - 1
        await self.standard_setup(qp_count=self.qp_count, tb_shift=0, timer=self.timer, RATE_AI=0, RATE_HAI=0,
                                  ALPHA_GAIN=self.gain, SWEEP_INTERVAL=self.sweep_interval)
        await env.configure(HOLDOFF=0, TPB=0, SLACK=0, GRANT_BYTES=8192, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF)
        enable = bench.ctrl_changed + 1
        await env.create(qpn)
        env.engine.latency = (self.latency, self.latency)
        env.engine.configure(qpn, packet=64)
        times = EventTimes(bench, qpn)
        bench.listeners.append(times)
        windows = []

        def visited(window):
            """True if a visit of the QP fell due in the window, give or take two cycles."""
            first, last = window
            interval = self.sweep_interval
            number = max(1, -(-(first - 2 - enable) // interval))
            while enable + number * interval <= last + 2:
                if (number - 1) % self.qp_count == qpn:
                    return True
                number += 1
            return False

        async def trial(kind, d, j, with_cnp):
            """One probe; returns its stall at the port, the delay to its grant and the allowance."""
            await env.modify(qpn, rate=0xFFFFF)
            await env.cycles(40)
            begin = bench.cycle
            start = begin + 8
            plan = {}

            cuts = []
            if kind == "idle":
                offer = start + 32
                if with_cnp:
                    env.send_rx(qpn, cnp=1, at=offer - d)
                env.engine.add_work(offer, qpn, packets=1)
                plan["offer"] = offer
            elif kind == "visit":
                # Visits of the only QP fall due every sweep interval from the enable
                interval = self.sweep_interval
                visit = enable + -(-(start + 40 - enable) // interval) * interval + self.visit_lag
                if with_cnp:
                    env.send_rx(qpn, cnp=1, at=visit + j)
                plan["offer"] = visit + j + d
                env.engine.add_work(plan["offer"], qpn, packets=1)
            else:
                # Completion of the QP offered at a known cycle, the CNP and the probe around it
                def arm(cycle, granted):
                    if granted != qpn or plan:
                        return
                    done = cycle + self.latency
                    plan["done"] = done
                    if kind == "queued":
                        # A cut right before the completion keeps it waiting in the block
                        env.send_rx(qpn, cnp=1, at=done - 1)
                        cuts.append(done - 1)
                    if kind in ("busy_doorbell", "queued"):
                        if with_cnp:
                            env.send_rx(qpn, cnp=1, at=done + j)
                        plan["offer"] = done + j + d
                        env.engine.add_work(plan["offer"], qpn, packets=1)
                    else:
                        if with_cnp:
                            env.send_rx(qpn, cnp=1, at=done - d)
                        plan["offer"] = done

                env.engine.after_grant = arm
                # The first grant takes 128 packets, so its completion asks for one more grant
                env.engine.add_work(start, qpn, packets=129 if kind == "busy_completion" else 1)
            await env.drain(limit=4000)
            env.engine.after_grant = None
            offer = plan["offer"]
            accepted = times.completions if kind == "busy_completion" else times.doorbells
            accept = next(c for c in accepted if c >= offer)
            grant = times.grants_since(accept)[0]
            cnp = [c for c, item in bench.rx_seen if item["cnp"] and c >= begin]
            if cnp != cuts + ([offer - d] if with_cnp else []):
                bench.fail(f"{kind} d={d}: CNP taken at {cnp}, planned at cycles {cuts + [offer - d]}")
            if kind in ("busy_doorbell", "queued") and plan["done"] not in times.completions:
                bench.fail(f"{kind} j={j} d={d}: the completion was not taken at cycle {plan['done']}")
            windows.append((begin, grant["first_valid"]))
            return accept - offer, grant["first_valid"] - accept, grant["allow"]

        # The edge at which the block takes a visit: a doorbell at that edge goes ahead of the visit
        # and one a cycle later waits behind it
        self.visit_lag = 0
        if any(kind == "visit" for kind, _ in self.cases):
            delays = [(await trial("visit", d=0, j=k, with_cnp=False))[1] for k in range(5)]
            later = [k for k in range(1, 5) if delays[k] > delays[0] + 8]
            self.visit_lag = later[0] - 1 if later else 0
            bench.logger.info(f"probe-to-grant for a doorbell 0 to 4 cycles after a visit's due cycle: {delays}, "
                              f"so the visit is taken {self.visit_lag} cycles after it")

        results = {}
        rerun = 0
        for kind, j in self.cases:
            seen = []
            for d in self.offsets:
                # The same probe without the CNP, because a completion in flight delays it too. A
                # visit of the QP inside either trial of a pair delays the probe for as long as the
                # visit takes, which is not bounded, so such a pair is run again.
                for _ in range(3):
                    base_stall, base_delay, base_allow = await trial(kind, j=j, with_cnp=False, d=d)
                    handled = env.model.counters["CNP_HANDLED"]
                    stall, delay, allow = await trial(kind, j=j, with_cnp=True, d=d)
                    if kind == "visit" or not any(visited(window) for window in windows[-2:]):
                        break
                    rerun += 1
                if base_stall:
                    bench.fail(f"{kind} j={j} d={d}: probe held {base_stall} cycles at the port without a CNP")
                if env.model.counters["CNP_HANDLED"] != handled + (2 if kind == "queued" else 1):
                    bench.fail(f"{kind} j={j} d={d}: the CNP was not handled")
                # Recovery firings inside the trial may bring the rate back, so the allowance
                # shows the cut only with a long timer
                if self.timer > 1000 and allow >= base_allow:
                    bench.fail(f"{kind} j={j} d={d}: grant allowance {allow} is not cut from {base_allow}")
                late = stall + max(0, delay - base_delay)
                seen.append((d, base_delay, stall, delay - base_delay))
                if late:
                    results.setdefault((kind, j), []).append(d + late)
            bench.logger.info(f"{kind} j={j}: (d, probe-to-grant without a CNP, stall, extra delay) with "
                              f"the probe d cycles after a CNP: {seen}")
        bench.listeners.remove(times)

        report = {case: max(values) for case, values in results.items()}
        bench.logger.info(f"{rerun} pairs of trials run again for a visit of the QP")
        bench.logger.info(f"CNP to cut rate usable at the ports, cycles (case, j): {report or 'no delay seen'}")
        for (kind, j), cycles in report.items():
            if cycles > self.target:
                bench.fail(f"{kind} j={j}: the cut rate was not usable until {cycles} cycles after the CNP")
        await env.read_qp(qpn)
        await env.check_counters()


@pyuvm.test()
class PerfCnpToRate(CnpToRate):
    pass


# A timer firing every 2 cycles leaves about 300 firings between cuts, so each cut decays alpha
# through a large t_stage (gain 2^-10 keeps alpha well above zero)
@pyuvm.test()
class PerfCnpToRateDecayed(CnpToRate):
    timer, gain = 2, 10


# A CNP 1 to 20 cycles behind a completion of its QP, a sweeper visit of its QP or a completion
# still waiting behind a cut, with the probe 0 to 16 cycles after the CNP. A CNP at the same edge
# goes first, so the doorbell probe would wait for the completion or visit queued behind the cut.
# That edge is covered with the completion as the probe (busy_completion at d 0 in PerfCnpToRate).
SWEEP_OFFSETS = (0, 2, 4, 8, 12, 16)


@pyuvm.test()
class PerfCnpBehindCompletion(CnpToRate):
    cases = [("busy_doorbell", j) for j in range(1, 21)]
    offsets = SWEEP_OFFSETS


@pyuvm.test()
class PerfCnpBehindVisit(CnpToRate):
    qp_count, sweep_interval = 1, 256
    cases = [("visit", j) for j in range(1, 21)]
    offsets = SWEEP_OFFSETS


@pyuvm.test()
class PerfCnpBehindQueuedCompletion(CnpToRate):
    cases = [("queued", j) for j in range(1, 21)]
    offsets = SWEEP_OFFSETS
