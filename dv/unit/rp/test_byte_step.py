"""Unit tests of gv_byte_step against the stepwise model."""

import random
from collections import deque
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from rp_bench import describe, pack_cfg, pack_rp, random_cfg, random_ctx, unpack_rp
from rp_model import BSTAGE_MAX, byte_step

BYTE_STEP_LAT = 3
BYTES_MAX = (1 << 24) - 1


class StepBench:
    """Drives one step per cycle and checks every output against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.expected = deque()
        self.errors = []
        self.checked = 0
        self.cycle = 0
        self.notes = set()

    async def start(self, cfg):
        self.dut.i_cfg.value = pack_cfg(cfg)
        self.dut.i_rp.value = 0
        self.dut.i_cpl.value = 0
        self.dut.i_bytes.value = 0
        Clock(self.dut.i_clk, 10, unit="ns").start()
        # The pipeline has no reset, so the first outputs are not checked
        for _ in range(BYTE_STEP_LAT + 1):
            await RisingEdge(self.dut.i_clk)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        while True:
            await RisingEdge(self.dut.i_clk)
            await ReadOnly()
            self.cycle += 1
            if not self.expected or self.expected[0][0] > self.cycle:
                continue
            due, want, rp, nbytes, cpl = self.expected.popleft()
            if due < self.cycle:
                self.errors.append(f"cycle {self.cycle}: result due at {due} not checked")
            got = unpack_rp(int(self.dut.o_rp.value))
            if got != want:
                self.errors.append(f"step of {describe(rp)} with {nbytes} bytes, cpl {cpl}: "
                                   f"got {describe(got)}, want {describe(want)}")
            self.checked += 1

    async def issue(self, cfg, rp, nbytes, cpl):
        """Drive one step on a falling edge. Its result is checked three edges later."""
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rp.value = pack_rp(rp)
        self.dut.i_bytes.value = nbytes
        self.dut.i_cpl.value = int(cpl)
        want = byte_step(rp, nbytes, cpl, cfg, self.notes)
        self.expected.append((self.cycle + BYTE_STEP_LAT, want, rp, nbytes, cpl))

    async def drain(self):
        while self.expected:
            await RisingEdge(self.dut.i_clk)

    def assert_clean(self, minimum, notes):
        assert not self.errors, "\n".join(self.errors[:20]) + f"\n({len(self.errors)} errors)"
        assert self.checked >= minimum, f"only {self.checked} results checked"
        missing = set(notes) - self.notes
        assert not missing, f"cases not reached: {sorted(missing)}"


def random_bytes(rng, cfg):
    pick = rng.random()
    if pick < 0.1:
        return 0
    if pick < 0.8:
        return rng.randint(0, min(BYTES_MAX, 2 * cfg.byte_thresh))
    return rng.randint(0, BYTES_MAX)


def random_thresh(rng):
    return rng.choice([1, 2, 1024, 0x100000, BYTES_MAX, rng.randint(1, 5000),
                       rng.randint(1, BYTES_MAX)])


def random_step_ctx(rng, cfg):
    rp = random_ctx(rng, cfg)
    count = rng.choice([0, cfg.byte_thresh - 1, rng.randint(0, cfg.byte_thresh - 1),
                        rng.randint(0, BYTES_MAX)])
    return replace(rp, byte_count=count, b_stage=rng.choice([0, BSTAGE_MAX, rp.b_stage]))


@cocotb.test()
async def test_random(dut):
    """Random static configurations, contexts and byte counts, one step per cycle."""
    rng = random.Random(21)
    cfg = random_cfg(rng, byte_thresh=random_thresh(rng))
    bench = StepBench(dut)
    await bench.start(cfg)
    for _ in range(60):
        cfg = random_cfg(rng, byte_thresh=random_thresh(rng))
        await bench.drain()
        await FallingEdge(dut.i_clk)
        dut.i_cfg.value = pack_cfg(cfg)
        for _ in range(150):
            rp = random_step_ctx(rng, cfg)
            await bench.issue(cfg, rp, random_bytes(rng, cfg), rng.random() < 0.85)
    await bench.drain()
    bench.assert_clean(60 * 150, ["fast", "additive", "hyper", "byte_count_capped",
                                  "byte_count_left", "byte_rt_capped"])


@cocotb.test()
async def test_thresholds(dut):
    """Sums just below, at and above one and two thresholds, with b_stage at its limit."""
    rng = random.Random(22)
    cfg = random_cfg(rng, byte_thresh=1000, stage_f=rng.choice([0, 3, 14]))
    bench = StepBench(dut)
    await bench.start(cfg)
    for thresh in (1, 2, 1000, BYTES_MAX // 2, BYTES_MAX):
        cfg = random_cfg(rng, byte_thresh=thresh, stage_f=rng.choice([0, 3, 14, 15]))
        await bench.drain()
        await FallingEdge(dut.i_clk)
        dut.i_cfg.value = pack_cfg(cfg)
        for total in (thresh - 1, thresh, thresh + 1, 2 * thresh - 1, 2 * thresh,
                      2 * thresh + 1):
            for b_stage in (0, BSTAGE_MAX - 1, BSTAGE_MAX):
                if total > 2 * BYTES_MAX:
                    continue
                count = rng.randint(max(0, total - BYTES_MAX), min(total, BYTES_MAX))
                nbytes = total - count
                rp = replace(random_ctx(rng, cfg), byte_count=count, b_stage=b_stage)
                await bench.issue(cfg, rp, nbytes, True)
                await bench.issue(cfg, rp, nbytes, False)
    await bench.drain()
    bench.assert_clean(150, ["byte_count_capped", "byte_count_left"])
