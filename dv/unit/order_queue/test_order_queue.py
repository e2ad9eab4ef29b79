"""Unit tests of gv_order_queue against the reference model in oq_model.py."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from oq_model import LANES, OrderQueueModel

PARK_W = 105  # matches PARAMS in the Makefile
LISTS = int(os.environ.get("OQ_LISTS", "72"))
ENTRIES = int(os.environ.get("OQ_ENTRIES", "256"))
RESERVE = int(os.environ.get("OQ_RESERVE", "64"))
OUT_DEPTH = int(os.environ.get("OQ_OUT_DEPTH", "4"))
LIST_MASK = (1 << 8) - 1
SERIAL_MASK = (1 << 24) - 1


def make_payload(rng, lst, lane, serial):
    """Lane in bit 0, list in bits 8:1, serial in bits 32:9, random filler above."""
    filler = rng.getrandbits(PARK_W - 33)
    return (filler << 33) | ((serial & SERIAL_MASK) << 9) | ((lst & LIST_MASK) << 1) | lane


def payload_list(payload):
    return (payload >> 1) & LIST_MASK


class Bench:
    """Drives the append, start and replay ports and checks every cycle against the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = OrderQueueModel(LISTS, ENTRIES, RESERVE)
        self.serial = 0
        self.cycle = 0
        self.both_busy_cycles = 0
        self.replays = 0
        self.refused = 0
        self.seen = {"bypass": 0, "spare_push": 0, "pop": 0, "forward": 0}

    async def start(self):
        # Reset is driven before the first clock edge, so nothing starts from random state
        self.idle_inputs()
        self.dut.i_rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        await self.reset(4)

    def idle_inputs(self):
        self.dut.i_append_valid.value = 0
        self.dut.i_append_lane.value = 0
        self.dut.i_append_list.value = 0
        self.dut.i_append_new.value = 0
        self.dut.i_append_ev.value = 0
        self.dut.i_go.value = 0
        self.dut.i_rpl_ready.value = 0

    async def reset(self, cycles):
        await FallingEdge(self.dut.i_clk)
        self.idle_inputs()
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.model.reset()

    def watch_free_list(self):
        """Count how entries were recycled this cycle, so tests can require each path."""
        dut = self.dut
        releasing = int(dut.s1_valid_r.value)
        appending = int(dut.i_append_valid.value)
        self.seen["bypass"] += releasing & appending
        self.seen["spare_push"] += int(dut.spare_push.value)
        self.seen["pop"] += int(dut.free_pop.value)
        self.seen["forward"] += int(dut.s2_valid_r.value) & int(dut.s2_forward_r.value)

    def check_idle_outputs(self):
        assert int(self.dut.o_rpl_valid.value) == 0, "replay valid after reset"
        assert int(self.dut.o_done.value) == 0, "list done after reset"
        assert int(self.dut.o_drained.value) == 0, "list drained after reset"
        assert int(self.dut.o_empty.value) == 1, "store not empty after reset"
        assert int(self.dut.o_share_ok.value) == 3, "share closed after reset"

    async def step(self, append=None, starts=(), ready=(1, 1)):
        """One cycle, entered at the falling edge. append = (list, lane, new) or None."""
        dut = self.dut
        model = self.model
        share_ok = int(dut.o_share_ok.value)
        rpl_valid = int(dut.o_rpl_valid.value)
        rpl_ev = int(dut.o_rpl_ev.value)

        for lane in range(LANES):
            if model.share_guaranteed(lane):
                assert (share_ok >> lane) & 1, (
                    f"cycle {self.cycle}: lane {lane} refused with only {model.pending} parked")

        appended_list = None
        if append is not None:
            lst, lane, new = append
            assert (share_ok >> lane) & 1
            payload = make_payload(self.rng, lst, lane, self.serial)
            self.serial += 1
            dut.i_append_valid.value = 1
            dut.i_append_lane.value = lane
            dut.i_append_list.value = lst
            dut.i_append_new.value = int(new)
            dut.i_append_ev.value = payload
            appended_list = lst
        else:
            dut.i_append_valid.value = 0
        go_vector = 0
        for lst in starts:
            go_vector |= 1 << lst
        dut.i_go.value = go_vector
        dut.i_rpl_ready.value = ready[0] | (ready[1] << 1)

        await ReadOnly()
        self.watch_free_list()
        if os.environ.get("OQ_TRACE"):
            dut._log.info("c%d share %d valid %d ev %#x append %s starts %s ready %s", self.cycle,
                          share_ok, rpl_valid, rpl_ev, append, list(starts), ready)
        done = int(dut.o_done.value)
        expected = model.expected_done(-1 if appended_list is None else appended_list)
        assert done == expected, (
            f"cycle {self.cycle}: done {done:#x}, model expects {expected:#x}")
        drained = int(dut.o_drained.value)
        expected = model.expected_done(-1)
        assert drained == expected, (
            f"cycle {self.cycle}: drained {drained:#x}, model expects {expected:#x}")

        # Replays taken this cycle
        heads = []
        for lane in range(LANES):
            if (rpl_valid >> lane) & 1:
                heads.append((lane, (rpl_ev >> (lane * PARK_W)) & ((1 << PARK_W) - 1)))
        if len(heads) == 2:
            self.both_busy_cycles += 1
            assert payload_list(heads[0][1]) != payload_list(heads[1][1]), (
                f"cycle {self.cycle}: list {payload_list(heads[0][1])} on both streams")
        for lane, replayed in heads:
            if ready[lane]:
                model.accept(lane, payload_list(replayed), replayed)
                self.replays += 1

        if append is not None:
            lst, lane, new = append
            model.append(lst, lane, payload, new)
        for lst in starts:
            model.start(lst)
        for lst in range(LISTS):
            if (done >> lst) & 1:
                model.retire(lst)

        await FallingEdge(dut.i_clk)
        self.cycle += 1

    def random_append(self, lane_weights=(1, 1), hot=None):
        """A legal random append, or None when the chosen lane is full."""
        share_ok = int(self.dut.o_share_ok.value)
        lane = self.rng.choices(range(LANES), weights=lane_weights)[0]
        if not (share_ok >> lane) & 1:
            return None
        live = self.model.live_lists()
        idle = self.model.idle_lists()
        if hot is not None and self.model.live[hot]:
            return (hot, lane, False)
        if hot is not None and not self.model.live[hot]:
            return (hot, lane, True)
        if live and (not idle or self.rng.random() < 0.7):
            return (self.rng.choice(live), lane, False)
        if idle:
            return (self.rng.choice(idle), lane, True)
        return None

    def random_starts(self, append, probability):
        """Start some waiting lists; a new list may start in its own cycle (context resident)."""
        starts = []
        for lst in self.model.live_lists():
            if not self.model.go[lst] and self.rng.random() < probability:
                starts.append(lst)
        if append is not None and append[2] and self.rng.random() < probability:
            starts.append(append[0])
        return starts

    async def drain(self, limit):
        starts = [lst for lst in self.model.live_lists() if not self.model.go[lst]]
        await self.step(starts=starts)
        for _ in range(limit):
            if not any(self.model.live) and int(self.dut.o_empty.value):
                break
            await self.step()
        assert not any(self.model.live), f"lists still live after {limit} cycles"
        assert self.model.total_pending() == 0
        assert int(self.dut.o_empty.value) == 1, "store not empty after drain"
        assert int(self.dut.o_rpl_valid.value) == 0


async def run_random(dut, seed, cycles, append_rate, ready_rate, start_rate, lane_weights=(1, 1)):
    bench = Bench(dut, seed)
    await bench.start()
    bench.check_idle_outputs()
    for _ in range(cycles):
        append = bench.random_append(lane_weights) if bench.rng.random() < append_rate else None
        starts = bench.random_starts(append, start_rate)
        ready = tuple(int(bench.rng.random() < ready_rate) for _ in range(LANES))
        await bench.step(append, starts, ready)
    await bench.drain(8 * ENTRIES + 200)
    assert bench.model.appended == bench.model.replayed
    dut._log.info(
        "seed %d: %d parked, %d replayed, both streams busy in %d cycles",
        seed, bench.model.appended, bench.replays, bench.both_busy_cycles)
    return bench


@cocotb.test()
async def test_random_light(dut):
    """Sparse misses, fast lanes: short lists, quick turnover."""
    await run_random(dut, seed=11, cycles=4000, append_rate=0.3, ready_rate=0.9, start_rate=0.2)


@cocotb.test()
async def test_random_heavy(dut):
    """Dense appends with slow fills and back-pressured streams: shares fill up."""
    bench = await run_random(dut, seed=23, cycles=6000, append_rate=0.95, ready_rate=0.5,
                             start_rate=0.02)
    assert bench.model.appended > ENTRIES, "heavy test never filled the store"


@cocotb.test()
async def test_random_one_lane(dut):
    """Lane T alone, with lane F stalled, to push one lane past its reserve."""
    await run_random(dut, seed=37, cycles=5000, append_rate=0.9, ready_rate=0.3,
                     start_rate=0.05, lane_weights=(0, 1))


@cocotb.test()
async def test_hot_list(dut):
    """One list receives an event every cycle while it replays, so appends meet pops at the head."""
    bench = Bench(dut, 41)
    await bench.start()
    hot = LISTS - 1
    for cycle in range(3000):
        append = bench.random_append(hot=hot)
        starts = []
        if bench.model.live[hot] and not bench.model.go[hot] and bench.rng.random() < 0.3:
            starts.append(hot)
        if append is not None and append[2] and bench.rng.random() < 0.5:
            starts.append(hot)
        ready = (int(bench.rng.random() < 0.8), int(bench.rng.random() < 0.8))
        # Pause appends now and then, so the list drains and restarts
        if cycle % 97 > 80:
            append = None
            starts = [hot] if bench.model.live[hot] and not bench.model.go[hot] else []
        await bench.step(append, starts, ready)
    await bench.drain(8 * ENTRIES + 200)


@cocotb.test()
async def test_lane_reserve(dut):
    """Lane F fills its reserve and the shared part; lane T still gets its own reserve."""
    bench = Bench(dut, 53)
    await bench.start()
    flooded = 0
    while int(dut.o_share_ok.value) & 1:
        lst = flooded % LISTS
        new = not bench.model.live[lst]
        await bench.step((lst, 0, new), ready=(0, 0))
        flooded += 1
        assert flooded <= ENTRIES, "lane F never back-pressured"
    assert flooded == ENTRIES - RESERVE, f"lane F got {flooded} entries"
    for count in range(RESERVE):
        assert int(dut.o_share_ok.value) & 2, f"lane T refused after {count} entries"
        await bench.step((count % LISTS, 1, False), ready=(0, 0))
    assert int(dut.o_share_ok.value) == 0, "store over-committed"
    await bench.drain(8 * ENTRIES + 200)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with lists live and replays pending, then append in the first cycle after reset."""
    bench = Bench(dut, 67)
    await bench.start()
    for _ in range(700):
        append = bench.random_append() if bench.rng.random() < 0.8 else None
        starts = bench.random_starts(append, 0.05)
        await bench.step(append, starts, (int(bench.rng.random() < 0.5), 1))
    assert bench.model.total_pending() > 0, "nothing pending at reset"
    await bench.reset(3)
    bench.check_idle_outputs()
    await bench.step((0, 1, True), starts=[0])
    for _ in range(1500):
        append = bench.random_append() if bench.rng.random() < 0.6 else None
        starts = bench.random_starts(append, 0.1)
        await bench.step(append, starts, (int(bench.rng.random() < 0.7), 1))
    await bench.drain(8 * ENTRIES + 200)


@cocotb.test()
async def test_replay_rate(dut):
    """Many started lists replay back to back: measure events per cycle over a burst."""
    bench = Bench(dut, 71)
    await bench.start()
    lists = min(LISTS, 16)
    per_list = max(1, (ENTRIES - 2) // lists)
    for lst in range(lists):
        for index in range(per_list):
            lane = (index // 3) % 2
            if not (int(dut.o_share_ok.value) >> lane) & 1:
                break
            await bench.step((lst, lane, index == 0), ready=(0, 0))
    start_cycle = bench.cycle
    first = bench.replays
    await bench.step(starts=list(range(lists)))
    while any(bench.model.live):
        await bench.step()
        assert bench.cycle - start_cycle < 20 * ENTRIES, "burst never drained"
    rate = (bench.replays - first) / (bench.cycle - start_cycle)
    dut._log.info("replayed %d events in %d cycles (%.2f per cycle)",
                  bench.replays - first, bench.cycle - start_cycle, rate)
    # Three cycles pass from pick to stream, so a depth of 4 is needed for one event per cycle
    if OUT_DEPTH >= 4:
        assert rate > 0.9, f"replay rate {rate:.2f} per cycle"


async def fill_one_list(bench, lst, ready=(0, 0)):
    """Append to one list until both lanes are refused; returns the number of events parked."""
    dut = bench.dut
    parked = 0
    while True:
        share_ok = int(dut.o_share_ok.value)
        if share_ok == 0:
            return parked
        lane = bench.rng.randrange(LANES)
        if not (share_ok >> lane) & 1:
            lane ^= 1
        await bench.step((lst, lane, not bench.model.live[lst]), ready=ready)
        parked += 1
        assert parked <= ENTRIES, "store took more events than it has entries"


@cocotb.test()
async def test_one_list_full(dut):
    """Every entry in one list, replayed, then the same again so the free stack is reused."""
    bench = Bench(dut, 83)
    await bench.start()
    for round_index in range(4):
        lst = (round_index * 5) % LISTS
        parked = await fill_one_list(bench, lst)
        assert parked == ENTRIES, f"round {round_index}: one list took {parked} entries"
        assert int(dut.o_empty.value) == 0
        await bench.step(starts=[lst])
        while bench.model.live[lst]:
            ready = tuple(int(bench.rng.random() < 0.7) for _ in range(LANES))
            await bench.step(ready=ready)
            assert bench.cycle < 40 * ENTRIES * (round_index + 1), "full list never drained"
        assert int(dut.o_empty.value) == 1, "store not empty after the list drained"
        assert int(dut.o_share_ok.value) == 3, "shares not reopened after the list drained"
    assert bench.seen["pop"] >= 3 * ENTRIES - 3, f"free stack popped only {bench.seen['pop']} times"
    assert bench.seen["spare_push"] > 0
    dut._log.info("free list use: %s", bench.seen)


@cocotb.test()
async def test_full_duplex(dut):
    """An append every cycle while both streams take replays in the same cycles."""
    bench = Bench(dut, 89)
    await bench.start()
    lists = min(LISTS, 8)
    cycles = 3000
    for cycle in range(cycles):
        lst = cycle % lists
        lane = lst % 2
        new = not bench.model.live[lst]
        if (int(dut.o_share_ok.value) >> lane) & 1:
            append = (lst, lane, new)
        else:
            append = None
            bench.refused += 1
        starts = [lst] if append is not None and new else []
        ready = tuple(int(bench.rng.random() < 0.8) for _ in range(LANES))
        await bench.step(append, starts, ready)
    parked = bench.model.appended
    await bench.drain(8 * ENTRIES + 200)
    dut._log.info("%d appends in %d cycles, %d refused, both streams busy in %d cycles, %s",
                  parked, cycles, bench.refused, bench.both_busy_cycles, bench.seen)
    assert bench.both_busy_cycles > cycles // 10, "streams rarely replayed in the same cycle"
    assert bench.seen["bypass"] > cycles // 2, "released entries were seldom reused at once"
    # With four-deep output FIFOs the replay keeps up with an append every cycle
    if OUT_DEPTH >= 4:
        assert bench.refused == 0, f"{bench.refused} appends refused"


@cocotb.test()
async def test_append_meets_last_pick(dut):
    """A list holding one event gets the next one at every offset around the pick of the first."""
    bench = Bench(dut, 97)
    await bench.start()
    lst = LISTS - 1
    for offset in range(8):
        for lanes in ((0, 0), (1, 1), (0, 1), (1, 0)):
            await bench.step((lst, lanes[0], True), starts=[lst])
            for _ in range(offset):
                await bench.step()
            await bench.step((lst, lanes[1], not bench.model.live[lst]))
            for _ in range(3):
                await bench.step()
            await bench.drain(100)
    assert bench.seen["forward"] > 0, "no append linked behind an entry in its own pick"
    dut._log.info("append and pick races: %s", bench.seen)


@cocotb.test()
async def test_reset_full_store(dut):
    """Reset while the store is full and replaying, then fill it again from fresh entries."""
    bench = Bench(dut, 101)
    await bench.start()
    for lst in range(2):
        parked = await fill_one_list(bench, lst)
        assert parked > 0
        await bench.step(starts=[lst])
        for _ in range(ENTRIES // 2):
            await bench.step((lst, 1, False) if int(dut.o_share_ok.value) & 2 else None)
        for _ in range(ENTRIES // 4):
            await bench.step()
    assert bench.model.total_pending() > ENTRIES // 4, "store nearly empty at reset"
    await bench.reset(2)
    bench.check_idle_outputs()
    parked = await fill_one_list(bench, 1)
    assert parked == ENTRIES, f"after reset the store took {parked} entries"
    await bench.drain(8 * ENTRIES + 200)
