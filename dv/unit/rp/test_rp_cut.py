"""Unit tests of gv_rp_cut (catch-up, current alpha and cut) against the stepwise model."""

import random
from collections import Counter
from dataclasses import dataclass, replace
from typing import Optional

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from rp_bench import (RP_W, PipeBench, describe, pack_cfg, pack_rp, random_age, random_cfg,
                      random_ctx, unpack_rp)
from rp_model import (BSTAGE_MAX, RATE_MAX_VALUE, TICK_MOD, RpCfg, RpCtx, current_alpha,
                      recovery_apply, rp_op)

CUT_PATH_LAT = 7
BUILD_LIMIT = 20000
OP_CATCHUP = 0
OP_CUT = 1
CHAIN_FIRINGS_MAX = 8
CHAIN_DISTANCE_MAX = 7
LATE_DISTANCE = 7


def min_distance(firings):
    """Fewest cycles between a cut and a follower that chains on it across this many firings."""
    return 1 if firings <= 1 else (firings + 3) // 2


def compare(dut, item):
    want, alpha, tag, rp, now, op = item
    got = unpack_rp(int(dut.o_rp.value))
    name = "cut" if op == OP_CUT else "catch-up"
    if got != want:
        return f"{name} of {describe(rp)} at {now}: got {describe(got)}, want {describe(want)}"
    if int(dut.o_alpha.value) != alpha:
        return f"{name} of {describe(rp)} at {now}: alpha {int(dut.o_alpha.value)}, want {alpha}"
    if int(dut.o_tag.value) != tag:
        return f"tag {int(dut.o_tag.value):#x}, want {tag:#x}"
    return None


class CutBench(PipeBench):
    def __init__(self, dut, seed):
        super().__init__(dut, CUT_PATH_LAT, compare)
        self.rng = random.Random(seed)
        self.tag_mask = (1 << len(dut.i_tag)) - 1
        self.cfg = None
        self.build_cycles = []
        self.notes = set()
        self.last_alpha = None
        self.late_at = None

    async def start_with(self, cfg):
        self.dut.i_rebuild.value = 0
        self.dut.i_op.value = 0
        self.dut.i_chain.value = 0
        self.dut.i_chain_distance.value = 2
        self.dut.i_chain_firings.value = 0
        self.dut.i_late_mark.value = 0
        self.dut.i_late_firings.value = 0
        self.cfg = cfg
        self.dut.i_cfg.value = pack_cfg(cfg)
        await self.start()
        cocotb.start_soon(self.monitor())
        await self.wait_built()

    async def wait_built(self):
        for cycle in range(BUILD_LIMIT):
            await RisingEdge(self.dut.i_clk)
            await ReadOnly()
            if not int(self.dut.o_busy.value):
                self.build_cycles.append(cycle)
                return
        raise AssertionError(f"alpha tables still busy after {BUILD_LIMIT} cycles")

    async def configure(self, cfg):
        """Load a static configuration; a new gain rebuilds the alpha tables."""
        await FallingEdge(self.dut.i_clk)
        self.dut.i_valid.value = 0
        rebuild = self.cfg is None or cfg.gain != self.cfg.gain
        self.cfg = cfg
        self.dut.i_cfg.value = pack_cfg(cfg)
        if rebuild:
            self.dut.i_rebuild.value = 1
            await FallingEdge(self.dut.i_clk)
            self.dut.i_rebuild.value = 0
            await ReadOnly()
            assert int(self.dut.o_busy.value), "no rebuild after i_rebuild"
            await self.wait_built()
        await FallingEdge(self.dut.i_clk)

    async def issue(self, rp, now, op, tag=None, chain_from=None, distance=2):
        """Drive one op in this cycle; the caller is on a falling edge. A chained cut applies to
        chain_from, the result of the cut issued distance cycles before, and its i_rp is random
        bits, because chained cuts do not read the array."""
        tag = self.rng.getrandbits(32) & self.tag_mask if tag is None else tag
        source = rp if chain_from is None else chain_from
        want, alpha = rp_op(source, now, self.cfg, op == OP_CUT, self.notes)
        firings = 0
        if chain_from is not None:
            rp = unpack_rp(self.rng.getrandbits(RP_W))
            firings = ((now - chain_from.t_ref) % TICK_MOD) // self.cfg.timer
            assert firings <= CHAIN_FIRINGS_MAX and min_distance(firings) <= distance <= \
                CHAIN_DISTANCE_MAX, f"no chain at {firings} firings and distance {distance}"
            if distance == LATE_DISTANCE:
                assert self.late_at == (self.cycle - 1, firings), \
                    f"follower at distance {distance} without a late mark for {firings} firings"
        self.dut.i_late_mark.value = 0
        self.dut.i_late_firings.value = self.rng.getrandbits(4)
        self.dut.i_valid.value = 1
        self.dut.i_op.value = op
        self.dut.i_chain.value = int(chain_from is not None)
        self.dut.i_chain_distance.value = distance
        self.dut.i_chain_firings.value = firings
        self.dut.i_rp.value = pack_rp(rp)
        self.dut.i_now.value = now % TICK_MOD
        self.dut.i_tag.value = tag
        self.issued((want, alpha, tag, rp, now % TICK_MOD, op))
        self.last_alpha = alpha
        return want

    async def idle(self):
        self.dut.i_valid.value = 0
        self.dut.i_chain.value = 0
        self.dut.i_late_mark.value = 0
        self.dut.i_late_firings.value = self.rng.getrandbits(4)

    def late_mark(self, firings):
        """Mark the cut in the multiply stage for a follower seven cycles behind it. Called after
        this cycle's issue or idle, which clear the mark."""
        self.dut.i_late_mark.value = 1
        self.dut.i_late_firings.value = firings
        self.late_at = (self.cycle, firings)

    def assert_covered(self, *bins):
        missing = [name for name in bins if name not in self.notes]
        assert not missing, f"cases not reached: {missing} (reached {sorted(self.notes)})"

    async def run_ops(self, items):
        """Issue (rp, now, op) items back to back, then drain."""
        for rp, now, op in items:
            await FallingEdge(self.dut.i_clk)
            await self.issue(rp, now, op)
        await FallingEdge(self.dut.i_clk)
        await self.idle()
        await self.drain()


def random_op(rng):
    return OP_CUT if rng.random() < 0.5 else OP_CATCHUP


# ---------------------------------------------------------------------------
# Directed tests


@cocotb.test()
async def test_reset_build(dut):
    """The alpha tables build after reset with o_busy high, then a cut comes out exact."""
    bench = CutBench(dut, 1)
    cfg = RpCfg(timer=64, gain=4, stage_f=5, rate_ai=0x400, rate_hai=0x1000, rate_min=0x100,
                rate_max=RATE_MAX_VALUE)
    await bench.start_with(cfg)
    assert bench.build_cycles[0] > 100, "tables ready too soon to have been built"
    rp = RpCtx(rc=RATE_MAX_VALUE, rt=RATE_MAX_VALUE, alpha_cut=1023, t_stage=0, b_stage=0,
               byte_count=5, t_ref=100)
    await bench.run_ops([(rp, 100, OP_CUT), (rp, 100 + 64 * 3, OP_CUT), (rp, 100, OP_CATCHUP)])
    bench.assert_clean(3)
    dut._log.info("build after reset took %d cycles", bench.build_cycles[0])


@cocotb.test()
async def test_k_small(dut):
    """k = 0 and k = 1 at ages just below and at multiples of TIMER, including the wrap."""
    bench = CutBench(dut, 2)
    await bench.start_with(random_cfg(bench.rng, timer=100, gain=3))
    items = []
    for _ in range(300):
        cfg = bench.cfg
        near_wrap = TICK_MOD - 1 - bench.rng.randint(0, 150)
        rp = random_ctx(bench.rng, cfg, t_ref=bench.rng.choice([near_wrap,
                                                                 bench.rng.randint(0, near_wrap)]))
        age = bench.rng.choice([0, 1, 99, 100, 101, 199, 200])
        items.append((rp, rp.t_ref + age, random_op(bench.rng)))
    await bench.run_ops(items)
    bench.assert_clean(300)
    bench.assert_covered("k=0", "k=1", "age_wraps")


@cocotb.test()
async def test_three_phases(dut):
    """A context carried through fast recovery, additive and hyper increase and back."""
    bench = CutBench(dut, 3)
    cfg = RpCfg(timer=10, gain=2, stage_f=4, rate_ai=300, rate_hai=2000, rate_min=50,
                rate_max=200000)
    await bench.start_with(cfg)
    rp = RpCtx(rc=1000, rt=1000, alpha_cut=1023, t_stage=0, b_stage=0, byte_count=0, t_ref=0)
    now = 0
    for round_index in range(60):
        # Catch up across the t_stage crossing, sometimes after byte firings moved b_stage
        for _ in range(bench.rng.choice([0, 0, 2, 6])):
            stepped = replace(rp, b_stage=min(BSTAGE_MAX, rp.b_stage + 1))
            rp = recovery_apply(stepped, cfg)
        now += bench.rng.choice([0, 5, 10, 30, 47, 80, 200, 1500])
        op = OP_CUT if round_index % 7 == 6 else OP_CATCHUP
        await FallingEdge(dut.i_clk)
        rp = await bench.issue(rp, now, op)
        # Wait for the result so the next op sees the written-back context
        for _ in range(CUT_PATH_LAT):
            await FallingEdge(dut.i_clk)
            await bench.idle()
    await bench.drain()
    bench.assert_clean(60)
    bench.assert_covered("fast", "additive", "hyper", "fast->additive", "additive->hyper")


@cocotb.test()
async def test_cap_window(dut):
    """rt reaches RMAX at every firing in the last 25 of a catch-up, in either segment."""
    bench = CutBench(dut, 4)
    await bench.start_with(random_cfg(bench.rng, timer=1, gain=5))
    for stage_f, b_stage in ((3, 8), (3, 0), (1023, 0), (0, 15)):
        for rate_ai, rate_hai in ((7, 50), (1, 1), (3000, 90000), (100, 100), (41000, 52000)):
            cfg = RpCfg(timer=1, gain=5, stage_f=stage_f, rate_ai=rate_ai, rate_hai=rate_hai,
                        rate_min=10, rate_max=bench.rng.randint(200000, RATE_MAX_VALUE))
            await bench.configure(cfg)
            items = []
            for _ in range(60):
                t_stage = bench.rng.randint(0, 8)
                k = bench.rng.choice([bench.rng.randint(1, 120), bench.rng.randint(17, 24)])
                cap_at = bench.rng.randint(max(1, k - 25), k + 2)
                # Firing cap_at lifts rt to or past RMAX
                first = min(k, max(0, stage_f - t_stage)) if stage_f < 1023 else k
                a1 = rate_ai if b_stage > stage_f else 0
                a2 = rate_hai if b_stage > stage_f else rate_ai
                grow = sum(a1 if step <= first else a2 for step in range(1, cap_at + 1))
                rt = cfg.rate_max - grow + bench.rng.randint(0, 3)
                rt = min(cfg.rate_max, max(cfg.rate_min, rt))
                rc = bench.rng.choice([rt, max(cfg.rate_min, rt - bench.rng.randint(0, 5000)),
                                       cfg.rate_min])
                rp = RpCtx(rc=rc, rt=rt, alpha_cut=bench.rng.randint(0, 1023), t_stage=t_stage,
                           b_stage=b_stage, byte_count=0, t_ref=bench.rng.randint(0, 65535))
                items.append((rp, rp.t_ref + k, random_op(bench.rng)))
            await bench.run_ops(items)
    bench.assert_clean(20 * 60)
    bench.assert_covered("cap_last_19", "cap_older", "cap_before_crossing", "fast->additive",
                         "additive->hyper")


@cocotb.test()
async def test_cap_wide_gap(dut):
    """Large steps reach RMAX 15 to 22 firings before the end while rc is still far below.

    The remaining gap then needs all of its halvings, which pins the point where
    the gap is known to have closed to one.
    """
    bench = CutBench(dut, 10)
    await bench.start_with(random_cfg(bench.rng, timer=1, gain=4))
    for step in (1 << 19, 300000, 41000, 70001):
        for stage_f, b_stage in ((1023, 0), (0, 9)):
            cfg = RpCfg(timer=1, gain=4, stage_f=stage_f, rate_ai=step, rate_hai=step,
                        rate_min=bench.rng.randint(1, 50), rate_max=RATE_MAX_VALUE)
            await bench.configure(cfg)
            items = []
            for after_cap in range(15, 23):
                for before_cap in range(3):
                    k = before_cap + 1 + after_cap
                    rt = cfg.rate_max - (before_cap + 1) * step + bench.rng.randint(1, step)
                    rt = max(cfg.rate_min, min(cfg.rate_max - 1, rt))
                    for rc in (cfg.rate_min, cfg.rate_min + bench.rng.randint(0, 3000)):
                        rp = RpCtx(rc=min(rc, rt), rt=rt, alpha_cut=bench.rng.randint(0, 1023),
                                   t_stage=0, b_stage=b_stage, byte_count=0,
                                   t_ref=bench.rng.randint(0, 65535))
                        items.append((rp, rp.t_ref + k, random_op(bench.rng)))
            await bench.run_ops(items)
    bench.assert_clean(8 * 8 * 3 * 2)
    bench.assert_covered("cap_last_19", "cap_older")


@cocotb.test()
async def test_saturation_and_extremes(dut):
    """t_stage saturation, TIMER 1 and 65535, k up to 65535, alpha to zero and the RMIN clamp."""
    bench = CutBench(dut, 5)
    await bench.start_with(random_cfg(bench.rng, timer=1, gain=10))
    cases = [
        (RpCfg(1, 10, 5, 1, 3, 1, RATE_MAX_VALUE), [65535, 65534, 1023, 1024, 40000]),
        (RpCfg(1, 0, 1023, 5, 7, 1, 5000), [65535, 1, 2]),
        (RpCfg(65535, 7, 0, 1000, 99999, 300, 800000), [65535, 65534, 0, 1]),
        (RpCfg(2, 1, 2, 0, 0, 1, 1000), [65535, 3, 4]),
    ]
    for cfg, ages in cases:
        await bench.configure(cfg)
        items = []
        for age in ages:
            for t_stage in (0, 1, 1000, 1022, 1023):
                for alpha_cut in (0, 1, 512, 1023):
                    rp = random_ctx(bench.rng, cfg, t_stage=t_stage, alpha_cut=alpha_cut)
                    items.append((rp, rp.t_ref + age, random_op(bench.rng)))
        # Strongest cut on rates near RMIN
        for rc in (cfg.rate_min, cfg.rate_min + 1, cfg.rate_min * 2, cfg.rate_min * 2 + 3):
            rc = min(rc, cfg.rate_max)
            rp = RpCtx(rc=rc, rt=rc, alpha_cut=1023, t_stage=0, b_stage=0, byte_count=1,
                       t_ref=7)
            items.append((rp, 7, OP_CUT))
        await bench.run_ops(items)
    bench.assert_clean(100)
    bench.assert_covered("k>=60000", "t_stage_saturates", "alpha_decays_to_zero",
                         "cut_clamped_at_rmin")


@cocotb.test()
async def test_gap_fixed_points(dut):
    """rc = rt and rc = rt - 1 stay put in fast recovery; a gap of one persists at RMAX."""
    bench = CutBench(dut, 6)
    cfg = RpCfg(timer=3, gain=6, stage_f=1023, rate_ai=8, rate_hai=9, rate_min=1,
                rate_max=90000)
    await bench.start_with(cfg)
    items = []
    for rt in (1, 2, 1000, 90000):
        for gap in (0, 1, 2, 3, 1 << 10):
            rc = max(1, rt - gap)
            for age in (0, 3, 60, 3 * 21, 3 * 22, 65535):
                rp = RpCtx(rc=rc, rt=rt, alpha_cut=300, t_stage=0, b_stage=0, byte_count=0,
                           t_ref=500)
                items.append((rp, 500 + age, OP_CATCHUP))
    await bench.run_ops(items)
    bench.assert_clean(len(items))


@cocotb.test()
async def test_alpha_every_gain(dut):
    """Current alpha for every J against stepwise decay, with k = 0 so t_stage is the input."""
    bench = CutBench(dut, 7)
    await bench.start_with(random_cfg(bench.rng, gain=0))
    for gain in range(11):
        cfg = random_cfg(bench.rng, gain=gain)
        await bench.configure(cfg)
        items = []
        for _ in range(2500):
            rp = random_ctx(bench.rng, cfg, alpha_cut=bench.rng.randint(0, 1023),
                            t_stage=bench.rng.choice([bench.rng.randint(0, 1023),
                                                      bench.rng.randint(0, 40)]))
            items.append((rp, rp.t_ref, random_op(bench.rng)))
        await bench.run_ops(items)
        depth = max(t for t in range(1024) if current_alpha(1023, t, gain) > 0 or t == 0)
        dut._log.info("J=%d: alpha 1023 reaches zero after %d firings", gain, depth + 1)
    bench.assert_clean(11 * 2500)


@cocotb.test()
async def test_rebuild_restart(dut):
    """A rebuild pulse during a build restarts it for the new gain."""
    bench = CutBench(dut, 8)
    await bench.start_with(random_cfg(bench.rng, gain=9))
    for first, second in ((2, 10), (10, 0), (5, 1)):
        await FallingEdge(dut.i_clk)
        dut.i_cfg.value = pack_cfg(random_cfg(bench.rng, gain=first))
        dut.i_rebuild.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_rebuild.value = 0
        for _ in range(bench.rng.randint(3, 900)):
            await FallingEdge(dut.i_clk)
            assert int(dut.o_busy.value)
        cfg = random_cfg(bench.rng, gain=second)
        bench.cfg = None
        await bench.configure(cfg)
        items = [(random_ctx(bench.rng, cfg), 0, OP_CATCHUP) for _ in range(800)]
        items = [(rp, rp.t_ref + random_age(bench.rng, cfg, 200), random_op(bench.rng))
                 for rp, _, _ in items]
        await bench.run_ops(items)
    bench.assert_clean(3 * 800)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset with ops in flight drops them, raises o_busy from the first cycle, rebuilds."""
    bench = CutBench(dut, 11)
    cfg = random_cfg(bench.rng, gain=6)
    await bench.start_with(cfg)
    for _ in range(3):
        for _ in range(bench.rng.randint(1, CUT_PATH_LAT + 3)):
            await FallingEdge(dut.i_clk)
            rp = random_ctx(bench.rng, cfg)
            await bench.issue(rp, rp.t_ref + random_age(bench.rng, cfg, 100), random_op(bench.rng))
        await FallingEdge(dut.i_clk)
        await bench.idle()
        dut.i_rst_n.value = 0
        bench.expected.clear()
        for _ in range(3):
            await FallingEdge(dut.i_clk)
            assert not int(dut.o_valid.value), "result during reset"
        dut.i_rst_n.value = 1
        await ReadOnly()
        assert int(dut.o_busy.value), "o_busy low in the first cycle after reset"
        await bench.wait_built()
        items = []
        for _ in range(200):
            rp = random_ctx(bench.rng, cfg)
            items.append((rp, rp.t_ref + random_age(bench.rng, cfg, 100), random_op(bench.rng)))
        await bench.run_ops(items)
    bench.assert_clean(600)


def link_notes(pred, pred_alpha, firings, cfg):
    """Cover bins of one chain link from the cut it follows: firings, phases, cap and clamp."""
    notes = {f"link_k={firings}"}
    if firings:
        notes.add("link_additive" if firings > cfg.stage_f else "link_fast")
    steps = [cfg.rate_ai * max(0, step - cfg.stage_f) for step in range(1, firings + 1)]
    if any(pred.rt + step > cfg.rate_max for step in steps):
        notes.add("link_cap")
    if pred.rt - ((pred.rt * pred_alpha) >> 11) < cfg.rate_min:
        notes.add("link_after_clamp")
    return notes


def chain_stamp(rng, pred, firings, cfg):
    return (pred.t_ref + firings * cfg.timer + rng.randint(0, cfg.timer - 1)) % TICK_MOD


@dataclass
class Chain:
    """A cut that a follower may still chain on, and the firings of a follower planned by a late
    mark."""
    issued: int
    result: RpCtx
    alpha: int
    length: int = 0
    late: Optional[int] = None


def live_chains(bench, chains, cycle):
    """Chains a follower can still reach. A late mark whose follower never came is noted."""
    kept = []
    for chain in chains:
        if cycle - chain.issued <= CHAIN_DISTANCE_MAX:
            kept.append(chain)
        elif chain.late is not None:
            bench.notes.add("late_unused")
    return kept


def plan_late(rng, chains, cycle, allowed, chance):
    """The cut issued six cycles ago is in the multiply stage now. With this chance its follower
    seven cycles behind is planned, and the late mark is given whether or not it comes."""
    for chain in chains:
        if chain.issued == cycle - LATE_DISTANCE + 1 and rng.random() < chance:
            chain.late = rng.choice(allowed)
            return chain
    return None


def reachable(chains, cycle):
    """Chains a follower can issue on in this cycle: one to six cycles back, or seven once
    marked."""
    return [chain for chain in chains
            if 1 <= cycle - chain.issued < LATE_DISTANCE or chain.late is not None]


def follower_firings(rng, chain, cycle, allowed):
    if chain.late is not None:
        return chain.late
    return rng.choice([k for k in allowed if min_distance(k) <= cycle - chain.issued])


def count_link(bench, links, chain, cycle, firings):
    distance = cycle - chain.issued
    links[(firings, distance)] += 1
    if chain.late is not None and distance < LATE_DISTANCE:
        bench.notes.add("late_beside_six")


@cocotb.test()
async def test_chained_cuts(dut):
    """Chains of cuts across up to eight firings at every distance the link allows, several
    chains overlapping and other ops between them. Each chained cut must match the model applied
    to the result of the cut before it, whatever the array read gives it. A follower seven cycles
    behind comes after a late mark, and some late marks are given for followers that come at six
    cycles or not at all."""
    bench = CutBench(dut, 12)
    rng = bench.rng
    await bench.start_with(random_cfg(rng))
    links = Counter()
    for _ in range(16):
        timer = rng.choice([1, 2, 3, 64, rng.randint(1, 7000), 32768])
        cfg = random_cfg(rng, timer=timer,
                         stage_f=rng.choice([0, 1, 2, 3, 5, 8, rng.randint(0, 10), 1023]),
                         rate_ai=rng.choice([1, 0x400, rng.randint(0, 3000),
                                             rng.randint(0, RATE_MAX_VALUE)]))
        await bench.configure(cfg)
        allowed = [k for k in range(CHAIN_FIRINGS_MAX + 1) if (k + 1) * timer <= TICK_MOD]
        chains = []
        for cycle in range(500):
            await FallingEdge(dut.i_clk)
            chains = live_chains(bench, chains, cycle)
            marked = plan_late(rng, chains, cycle, allowed, 0.5)
            ready = reachable(chains, cycle)
            late = [chain for chain in ready if cycle - chain.issued == LATE_DISTANCE]
            chain = None
            if late and rng.random() < 0.8:
                chain = late[0]
            elif ready and rng.random() < 0.7:
                chain = rng.choice(ready)
            if chain is not None:
                firings = follower_firings(rng, chain, cycle, allowed)
                bench.notes.update(link_notes(chain.result, chain.alpha, firings, cfg))
                now = chain_stamp(rng, chain.result, firings, cfg)
                result = await bench.issue(None, now, OP_CUT, chain_from=chain.result,
                                           distance=cycle - chain.issued)
                count_link(bench, links, chain, cycle, firings)
                chains.remove(chain)
                if chain.length < 12:
                    chains.append(Chain(cycle, result, bench.last_alpha, chain.length + 1))
            elif rng.random() < 0.5 and len(chains) < 4:
                rp = random_ctx(rng, cfg)
                result = await bench.issue(rp, rp.t_ref + random_age(rng, cfg), OP_CUT)
                chains.append(Chain(cycle, result, bench.last_alpha))
            elif rng.random() < 0.5:
                rp = random_ctx(rng, cfg)
                await bench.issue(rp, rp.t_ref + random_age(rng, cfg), random_op(rng))
            else:
                await bench.idle()
            if marked is not None:
                bench.late_mark(marked.late)
        await FallingEdge(dut.i_clk)
        await bench.idle()
        await bench.drain()
    dut._log.info("%d chained cuts, fewest at one firing count and distance %d",
                  sum(links.values()), min(links.values()))
    for firings in range(CHAIN_FIRINGS_MAX + 1):
        for distance in range(min_distance(firings), CHAIN_DISTANCE_MAX + 1):
            assert links[(firings, distance)] >= 5, \
                f"{links[(firings, distance)]} links at k = {firings}, distance {distance}"
    bench.assert_clean(16 * 400)
    bench.assert_covered("link_fast", "link_additive", "link_cap", "link_after_clamp",
                         "late_unused", "late_beside_six",
                         *[f"link_k={k}" for k in range(CHAIN_FIRINGS_MAX + 1)])


@cocotb.test()
async def test_one_cycle_chains(dut):
    """Runs of chained cuts one cycle apart across zero or one firing, tens of cuts long, broken
    up by links two to seven cycles apart and by other ops. Configurations that clamp at RMIN and
    cap at RMAX come up often, and STAGE_F = 0 makes the first firing additive."""
    bench = CutBench(dut, 14)
    rng = bench.rng
    await bench.start_with(random_cfg(rng))
    links = Counter()
    longest = 0
    for _ in range(24):
        timer = rng.choice([1, 2, 3, 64, rng.randint(1, 7000)])
        rate_max = rng.choice([RATE_MAX_VALUE, rng.randint(2, 5000), rng.randint(2, RATE_MAX_VALUE)])
        rate_min = rng.choice([1, rng.randint(1, rate_max), max(1, rate_max - rng.randint(0, 40)),
                               rate_max // 2])
        cfg = random_cfg(rng, timer=timer, rate_max=rate_max, rate_min=rate_min,
                         stage_f=rng.choice([0, 0, 1, 2, rng.randint(0, 10), 1023]),
                         rate_ai=rng.choice([0, 1, 0x400, rng.randint(0, 3000),
                                             rng.randint(0, RATE_MAX_VALUE)]))
        await bench.configure(cfg)
        allowed = [k for k in range(CHAIN_FIRINGS_MAX + 1) if (k + 1) * timer <= TICK_MOD]
        chains = []
        run = 0
        for cycle in range(400):
            await FallingEdge(dut.i_clk)
            chains = live_chains(bench, chains, cycle)
            marked = plan_late(rng, chains, cycle, allowed, 0.5)
            ready = reachable(chains, cycle)
            fresh = [chain for chain in ready if chain.issued == cycle - 1]
            older = [chain for chain in ready if chain.issued < cycle - 1]
            late = [chain for chain in older if cycle - chain.issued == LATE_DISTANCE]
            if fresh and rng.random() < 0.85:
                chain = fresh[0]
                firings = rng.choice([0, 1])
                run += 1
            elif older and rng.random() < 0.6:
                chain = late[0] if late else rng.choice(older)
                firings = follower_firings(rng, chain, cycle, allowed)
                run = 0
            else:
                chain = None
                run = 0
            longest = max(longest, run)
            if chain is not None:
                distance = cycle - chain.issued
                bench.notes.update(link_notes(chain.result, chain.alpha, firings, cfg))
                if distance == 1:
                    bench.notes.update(f"one_cycle_{note}"
                                       for note in link_notes(chain.result, chain.alpha, firings,
                                                              cfg))
                now = chain_stamp(rng, chain.result, firings, cfg)
                result = await bench.issue(None, now, OP_CUT, chain_from=chain.result,
                                           distance=distance)
                count_link(bench, links, chain, cycle, firings)
                chains.remove(chain)
                chains.append(Chain(cycle, result, bench.last_alpha))
            elif rng.random() < 0.6:
                rp = random_ctx(rng, cfg)
                result = await bench.issue(rp, rp.t_ref + random_age(rng, cfg), OP_CUT)
                chains.append(Chain(cycle, result, bench.last_alpha))
            elif rng.random() < 0.7:
                rp = random_ctx(rng, cfg)
                await bench.issue(rp, rp.t_ref + random_age(rng, cfg), random_op(rng))
            else:
                await bench.idle()
            if marked is not None:
                bench.late_mark(marked.late)
        await FallingEdge(dut.i_clk)
        await bench.idle()
        await bench.drain()
    dut._log.info("%d chained cuts, %d of them one cycle apart, longest run %d",
                  sum(links.values()), links[(0, 1)] + links[(1, 1)], longest)
    assert longest >= 20, f"longest run of one-cycle links is {longest}"
    for distance in range(2, CHAIN_DISTANCE_MAX + 1):
        assert sum(links[(k, distance)] for k in range(CHAIN_FIRINGS_MAX + 1)) >= 20, \
            f"too few links at distance {distance} between the runs"
    bench.assert_clean(24 * 300)
    bench.assert_covered(*[f"one_cycle_{note}" for note in
                           ("link_k=0", "link_k=1", "link_fast", "link_additive", "link_cap",
                            "link_after_clamp")])


@cocotb.test()
async def test_distance_seven(dut):
    """Followers exactly seven cycles behind their predecessors for k = 0 to 8, an issue in every
    cycle where the schedule allows, so a late mark is given in most cycles. Followers of
    followers at seven cycles, late marks whose follower comes at six cycles or not at all, and
    links at one to six cycles are mixed in."""
    bench = CutBench(dut, 15)
    rng = bench.rng
    await bench.start_with(random_cfg(rng))
    links = Counter()
    for round_index in range(12):
        timer = rng.choice([1, 2, 3, 64, rng.randint(1, 7000)])
        cfg = random_cfg(rng, timer=timer, gain=rng.randint(0, 10),
                         stage_f=rng.choice([0, 1, 2, 4, rng.randint(0, 10), 1023]),
                         rate_ai=rng.choice([0, 1, 0x400, rng.randint(0, 3000),
                                             rng.randint(0, RATE_MAX_VALUE)]))
        await bench.configure(cfg)
        allowed = [k for k in range(CHAIN_FIRINGS_MAX + 1) if (k + 1) * timer <= TICK_MOD]
        chains = []
        for cycle in range(600):
            await FallingEdge(dut.i_clk)
            chains = live_chains(bench, chains, cycle)
            ready = reachable(chains, cycle)
            late = [chain for chain in ready if cycle - chain.issued == LATE_DISTANCE]
            in_multiply = [chain for chain in chains if chain.issued == cycle - LATE_DISTANCE + 1]
            marked = None
            if in_multiply and rng.random() < 0.9:
                marked = in_multiply[0]
                marked.late = allowed[(cycle // 7 + round_index) % len(allowed)]
            chain = None
            if late and rng.random() < 0.9:
                chain = late[0]
            elif marked is not None and rng.random() < 0.05:
                chain = marked
            elif ready and rng.random() < 0.1:
                chain = rng.choice(ready)
            if chain is not None:
                firings = follower_firings(rng, chain, cycle, allowed)
                bench.notes.update(link_notes(chain.result, chain.alpha, firings, cfg))
                now = chain_stamp(rng, chain.result, firings, cfg)
                result = await bench.issue(None, now, OP_CUT, chain_from=chain.result,
                                           distance=cycle - chain.issued)
                count_link(bench, links, chain, cycle, firings)
                chains.remove(chain)
                chains.append(Chain(cycle, result, bench.last_alpha))
            elif rng.random() < 0.8:
                rp = random_ctx(rng, cfg)
                result = await bench.issue(rp, rp.t_ref + random_age(rng, cfg), OP_CUT)
                chains.append(Chain(cycle, result, bench.last_alpha))
            elif rng.random() < 0.7:
                rp = random_ctx(rng, cfg)
                await bench.issue(rp, rp.t_ref + random_age(rng, cfg), OP_CATCHUP)
            else:
                await bench.idle()
            if marked is not None:
                bench.late_mark(marked.late)
        await FallingEdge(dut.i_clk)
        await bench.idle()
        await bench.drain()
    sevens = [links[(k, LATE_DISTANCE)] for k in range(CHAIN_FIRINGS_MAX + 1)]
    dut._log.info("%d chained cuts, at seven cycles for k = 0 to 8: %s", sum(links.values()),
                  sevens)
    for firings, count in enumerate(sevens):
        assert count >= 40, f"{count} links at k = {firings}, distance 7"
    bench.assert_clean(12 * 500)
    bench.assert_covered("late_unused", "late_beside_six", "link_cap", "link_after_clamp",
                         "link_additive", "link_fast")


@cocotb.test()
async def test_alpha_link_every_value(dut):
    """Every gain, every alpha a cut starts from and every firing count up to eight: the chained
    cut's alpha decay^k(upd(alpha)) and its own update, at the smallest distance and at random
    larger ones, with pairs of cuts packed as tightly as their distances allow."""
    bench = CutBench(dut, 13)
    rng = bench.rng
    await bench.start_with(random_cfg(rng, gain=0))
    for gain in range(11):
        cfg = random_cfg(rng, gain=gain, timer=rng.choice([1, 3, 100]))
        await bench.configure(cfg)
        pairs = [(alpha, firings) for alpha in range(1024)
                 for firings in range(CHAIN_FIRINGS_MAX + 1)]
        rng.shuffle(pairs)
        schedule = {}
        marks = {}
        cursor = 0
        for alpha, firings in pairs:
            distance = min_distance(firings)
            if rng.random() < 0.3:
                distance = rng.randint(distance, CHAIN_DISTANCE_MAX)
            start = cursor
            while start in schedule or start + distance in schedule:
                start += 1
            schedule[start] = ("cut", alpha, firings)
            schedule[start + distance] = ("chain", start)
            if distance == LATE_DISTANCE:
                marks[start + distance - 1] = firings
            while cursor in schedule:
                cursor += 1
        sources = {}
        for cycle in range(max(schedule) + 1):
            await FallingEdge(dut.i_clk)
            action = schedule.get(cycle)
            if action is None:
                await bench.idle()
            elif action[0] == "cut":
                _, alpha, firings = action
                rp = random_ctx(rng, cfg, alpha_cut=alpha, t_stage=0)
                sources[cycle] = (await bench.issue(rp, rp.t_ref, OP_CUT), firings)
            else:
                pred, firings = sources.pop(action[1])
                await bench.issue(None, chain_stamp(rng, pred, firings, cfg), OP_CUT,
                                  chain_from=pred, distance=cycle - action[1])
            if cycle in marks:
                bench.late_mark(marks[cycle])
        await FallingEdge(dut.i_clk)
        await bench.idle()
        await bench.drain()
    bench.assert_clean(11 * 1024 * (CHAIN_FIRINGS_MAX + 1) * 2)


# ---------------------------------------------------------------------------
# Random


@cocotb.test()
async def test_random(dut):
    """Random configurations, contexts and stamps, one op per cycle with idle gaps."""
    bench = CutBench(dut, 9)
    await bench.start_with(random_cfg(bench.rng))
    for _ in range(30):
        cfg = random_cfg(bench.rng)
        await bench.configure(cfg)
        for _ in range(200):
            await FallingEdge(dut.i_clk)
            if bench.rng.random() < 0.15:
                await bench.idle()
                continue
            rp = random_ctx(bench.rng, cfg)
            await bench.issue(rp, rp.t_ref + random_age(bench.rng, cfg), random_op(bench.rng))
        await FallingEdge(dut.i_clk)
        await bench.idle()
        await bench.drain()
    bench.assert_clean(30 * 150)
