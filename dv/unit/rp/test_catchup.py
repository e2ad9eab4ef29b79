"""Unit tests of gv_catchup (the lane T instance) against the stepwise model."""

import random
from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge

from rp_bench import (PipeBench, describe, pack_cfg, pack_rp, random_age, random_cfg, random_ctx,
                      unpack_rp)
from rp_model import TICK_MOD, catch_up

CATCHUP_LAT = 6


def compare(dut, item):
    want, tag, rp, now, restart = item
    got = unpack_rp(int(dut.o_rp.value))
    if got != want:
        return (f"catch-up of {describe(rp)} to {now} (restart {restart}): got {describe(got)}, "
                f"want {describe(want)}")
    if int(dut.o_tag.value) != tag:
        return f"tag {int(dut.o_tag.value):#x}, want {tag:#x}"
    return None


async def run_epoch(bench, rng, cfg, ops, idle=0.1, restarts=0.2):
    dut = bench.dut
    tag_mask = (1 << len(dut.i_tag)) - 1
    dut.i_cfg.value = pack_cfg(cfg)
    for _ in range(ops):
        await FallingEdge(dut.i_clk)
        if rng.random() < idle:
            dut.i_valid.value = 0
            continue
        rp = random_ctx(rng, cfg)
        now = (rp.t_ref + random_age(rng, cfg)) % TICK_MOD
        tag = rng.getrandbits(32) & tag_mask
        # A restart (the cut's) moves t_ref to the stamp and changes nothing else
        restart = rng.random() < restarts
        want = catch_up(rp, now, cfg)
        if restart:
            want = replace(want, t_ref=now)
        dut.i_valid.value = 1
        dut.i_rp.value = pack_rp(rp)
        dut.i_now.value = now
        dut.i_tag.value = tag
        dut.i_restart.value = int(restart)
        bench.issued((want, tag, rp, now, restart))
    await FallingEdge(dut.i_clk)
    dut.i_valid.value = 0
    await bench.drain()


@cocotb.test()
async def test_random(dut):
    """Random static configurations and contexts, one op per cycle."""
    bench = PipeBench(dut, CATCHUP_LAT, compare)
    dut.i_restart.value = 0
    rng = random.Random(11)
    cfg = random_cfg(rng)
    dut.i_cfg.value = pack_cfg(cfg)
    await bench.start()
    cocotb.start_soon(bench.monitor())
    for _ in range(40):
        cfg = random_cfg(rng)
        # The rate multiples follow the configuration one cycle later
        dut.i_cfg.value = pack_cfg(cfg)
        await FallingEdge(dut.i_clk)
        await run_epoch(bench, rng, cfg, 150)
    bench.assert_clean(40 * 120)


@cocotb.test()
async def test_back_to_back_long(dut):
    """Long gaps (large k) in every phase, no idle cycles."""
    bench = PipeBench(dut, CATCHUP_LAT, compare)
    dut.i_restart.value = 0
    rng = random.Random(12)
    cfg = random_cfg(rng, timer=1)
    dut.i_cfg.value = pack_cfg(cfg)
    await bench.start()
    cocotb.start_soon(bench.monitor())
    for stage_f in (0, 3, 14, 1023):
        cfg = random_cfg(rng, timer=rng.choice([1, 2, 5]), stage_f=stage_f,
                         rate_ai=rng.randint(1, 40), rate_hai=rng.randint(1, 400))
        dut.i_cfg.value = pack_cfg(cfg)
        await FallingEdge(dut.i_clk)
        await run_epoch(bench, rng, cfg, 60, idle=0.0)
    bench.assert_clean(200)
