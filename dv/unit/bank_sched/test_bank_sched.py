"""gv_bank_sched alone: every grant and every write-due bit against a cycle model of the unit page."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

WAYS = 4
WAY_BITS = 2
OFFSET_BITS = 5
F, MAIN, LIGHT = range(3)
NAMES = ("lane F", "main", "light")
MAIN_AGE_LIMIT = 2
LIGHT_AGE_LIMIT = 1

# bank_req_t, most significant field first
FIELDS = [("valid", 1), ("bank", WAY_BITS), ("rp_read", 1), ("tx_read", 1), ("np2_read", 1),
          ("rp_write", 1), ("rp_offset", OFFSET_BITS), ("tx_write", 1), ("tx_offset", OFFSET_BITS)]
REQ_BITS = sum(bits for _, bits in FIELDS)
IDLE = {name: 0 for name, _ in FIELDS}


def pack_request(request):
    word = 0
    for name, bits in FIELDS:
        word = (word << bits) | (request[name] & ((1 << bits) - 1))
    return word


def clash(first, second):
    same_bank = first["bank"] == second["bank"]
    return ((same_bank and first["rp_read"] and second["rp_read"])
            or (same_bank and first["tx_read"] and second["tx_read"])
            or (first["np2_read"] and second["np2_read"])
            or (same_bank and first["rp_write"] and second["rp_write"]
                and first["rp_offset"] == second["rp_offset"])
            or (same_bank and first["tx_write"] and second["tx_write"]
                and first["tx_offset"] == second["tx_offset"]))


class Model:
    """Precedence, clashes and booked writes as the cache unit page states them.

    Lane F goes first, the main slot goes first once it has waited two cycles and the light slot
    once it has waited one. A lane T slot flagged a cycle earlier as holding a take goes ahead of
    the others, and a flagged main slot puts the light slot last. A request is granted when its writes meet no booked write and no
    request ahead of it that is granted clashes with it. A grant in cycle t books its writes for
    cycle t + offset on its bank. The main slot's alternate is granted only when the main request
    is not, after the three grants, and its grant books its writes like a main grant.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.cycle = 0
        self.waited = [0, 0, 0]
        self.booked = set()
        self.take = [False, False, False]

    def order(self):
        take_main, take_light = self.take[MAIN], self.take[LIGHT]
        main_first = self.waited[MAIN] >= MAIN_AGE_LIMIT or take_main
        light_first = (self.waited[LIGHT] >= LIGHT_AGE_LIMIT or take_light) and not take_main
        first = [MAIN, F] if main_first else [F, MAIN]
        if light_first:
            return [LIGHT] + first
        return first + [LIGHT]

    def able(self, request):
        if not request["valid"]:
            return False
        for array in ("rp", "tx"):
            if request[f"{array}_write"]:
                due = self.cycle + request[f"{array}_offset"]
                if (array, request["bank"], due) in self.booked:
                    return False
        return True

    def step(self, requests, alternate, take_next=(False, False, False)):
        granted = []
        for slot in self.order():
            if self.able(requests[slot]) and not any(clash(requests[slot], requests[other])
                                                     for other in granted):
                granted.append(slot)
        alternate_granted = (MAIN not in granted and self.able(alternate)
                             and not any(clash(alternate, requests[other]) for other in granted))
        due = {array: sum(1 << bank for bank in range(WAYS)
                          if (array, bank, self.cycle) in self.booked) for array in ("rp", "tx")}
        booking = [requests[slot] for slot in granted]
        if alternate_granted:
            booking.append(alternate)
        for request in booking:
            for array in ("rp", "tx"):
                if request[f"{array}_write"]:
                    booking = (array, request["bank"], self.cycle + request[f"{array}_offset"])
                    assert booking not in self.booked, f"model booked {booking} twice"
                    self.booked.add(booking)
        self.booked = {booking for booking in self.booked if booking[2] > self.cycle}
        for slot in range(3):
            if slot in granted or not requests[slot]["valid"]:
                self.waited[slot] = 0
            else:
                self.waited[slot] += 1
        self.take = list(take_next)
        self.cycle += 1
        return sum(1 << slot for slot in granted), alternate_granted, due


class Bench:
    def __init__(self, dut, seed, banks, offsets, hold=0.8, busy=0.7):
        self.dut = dut
        self.rng = random.Random(seed + 1000 * int(os.environ.get("SEED", "1")))
        self.banks = banks
        self.offsets = offsets
        self.hold = hold
        self.busy = busy
        self.model = Model()
        self.requests = [dict(IDLE) for _ in range(3)]
        self.alternate = dict(IDLE)
        self.alternate_grants = 0
        self.alternate_own_write = 0
        self.grants = [0, 0, 0]
        self.refusals = [0, 0, 0]
        self.aged_grants = [0, 0, 0]
        self.take_rate = 0.0
        self.take_next = [False, False, False]
        self.take_wins = [0, 0, 0]

    def new_request(self, slot):
        rng = self.rng
        if rng.random() > self.busy:
            return dict(IDLE)
        request = {"valid": 1, "bank": rng.choice(self.banks), "rp_read": int(rng.random() < 0.7),
                   "tx_read": int(rng.random() < 0.4), "np2_read": int(rng.random() < 0.2),
                   "rp_write": int(rng.random() < 0.6), "tx_write": int(rng.random() < 0.4)}
        for array in ("rp", "tx"):
            request[f"{array}_offset"] = rng.choice(self.offsets[slot]) if request[
                f"{array}_write"] else rng.randrange(1 << OFFSET_BITS)
        return request

    def new_alternate(self):
        """An entry on another bank, with the main request's write offsets, or none. Its RP
        write is its own, as for a visit that skips RP beside a completion."""
        rng = self.rng
        main = self.requests[MAIN]
        if not main["valid"] or rng.random() < 0.4:
            return dict(IDLE)
        alternate = dict(main)
        alternate["bank"] = rng.choice([bank for bank in range(WAYS) if bank != main["bank"]])
        alternate["rp_read"] = int(rng.random() < 0.7)
        alternate["tx_read"] = int(rng.random() < 0.4)
        alternate["np2_read"] = int(rng.random() < 0.2)
        alternate["rp_write"] = int(rng.random() < 0.6)
        return alternate

    def drive(self, requests, alternate):
        self.dut.i_req.value = sum(pack_request(requests[slot]) << (slot * REQ_BITS)
                                   for slot in range(3))
        self.dut.i_alt_req.value = pack_request(alternate)
        self.dut.i_main_take_next.value = int(self.take_next[MAIN])
        self.dut.i_light_take_next.value = int(self.take_next[LIGHT])

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        self.take_next = [False, False, False]
        self.drive([dict(IDLE) for _ in range(3)], dict(IDLE))
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.model.reset()

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 2, unit="ns").start(start_high=False))
        await self.reset()

    async def cycle(self, requests, alternate=IDLE):
        """Drive one cycle's requests at the falling edge and compare the outputs."""
        dut = self.dut
        self.take_next = [False] + [self.rng.random() < self.take_rate for _ in range(2)]
        self.drive(requests, alternate)
        await ReadOnly()
        aged = [False, self.model.waited[MAIN] >= MAIN_AGE_LIMIT,
                self.model.waited[LIGHT] >= LIGHT_AGE_LIMIT]
        taking = list(self.model.take)
        grant, alternate_grant, due = self.model.step(requests, alternate, self.take_next)
        seen = int(dut.o_grant.value)
        seen_alternate = int(dut.o_alt_grant.value)
        rp_due = int(dut.o_rp_write_due.value)
        tx_due = int(dut.o_tx_write_due.value)
        cycle = self.model.cycle - 1
        assert seen == grant, (f"cycle {cycle}: grants {seen:03b}, model {grant:03b}, "
                               f"requests {requests}")
        assert seen_alternate == alternate_grant, (
            f"cycle {cycle}: alternate grant {seen_alternate}, model {int(alternate_grant)}, "
            f"requests {requests}, alternate {alternate}")
        self.alternate_grants += int(alternate_grant)
        self.alternate_own_write += int(alternate_grant
                                        and alternate["rp_write"] != requests[MAIN]["rp_write"])
        assert rp_due == due["rp"], f"cycle {cycle}: RP writes due {rp_due:04b}, model {due['rp']:04b}"
        assert tx_due == due["tx"], f"cycle {cycle}: TX writes due {tx_due:04b}, model {due['tx']:04b}"
        for slot in range(3):
            if grant >> slot & 1:
                self.grants[slot] += 1
                self.aged_grants[slot] += int(aged[slot])
                self.take_wins[slot] += int(taking[slot] and not aged[slot] and any(
                    requests[other]["valid"] and clash(requests[slot], requests[other])
                    for other in range(3) if other != slot))
            elif requests[slot]["valid"]:
                self.refusals[slot] += 1
        await FallingEdge(dut.i_clk)
        return grant

    async def run(self, cycles):
        """Requests wait for their grant with probability hold, as an issuing slot does."""
        for _ in range(cycles):
            grant = await self.cycle(self.requests, self.alternate)
            for slot in range(3):
                kept = self.requests[slot]["valid"] and not grant >> slot & 1 and \
                    self.rng.random() < self.hold
                if not kept:
                    self.requests[slot] = self.new_request(slot)
            self.alternate = self.new_alternate()

    def summary(self):
        for slot in range(3):
            self.dut._log.info(f"{NAMES[slot]}: {self.grants[slot]} grants "
                               f"({self.aged_grants[slot]} after waiting to the limit), "
                               f"{self.refusals[slot]} refusals")
        self.dut._log.info(f"alternate: {self.alternate_grants} grants, "
                           f"{self.alternate_own_write} with an RP write unlike the main request's")
        assert all(self.refusals), "a slot was never refused, the precedence went unchecked"
        assert self.alternate_grants, "the alternate was never granted"
        assert self.alternate_own_write, "no alternate with its own RP write was granted"
        assert self.aged_grants[MAIN] and self.aged_grants[LIGHT], "the main or the light slot never reached its wait limit"
        if self.take_rate:
            self.dut._log.info(f"grants over a clashing request by a take: main {self.take_wins[MAIN]}, "
                               f"light {self.take_wins[LIGHT]}")
            assert self.take_wins[MAIN] and self.take_wins[LIGHT], "a take never went first"


# Write offsets of the issuing slots (cut or command; completion, sweep or doorbell; fill)
CACHE_OFFSETS = {F: [9], MAIN: [2, 10, 17], LIGHT: [1, 2, 10, 17]}
ANY_OFFSETS = {slot: list(range(1, 1 << OFFSET_BITS)) for slot in range(3)}


@cocotb.test()
async def test_cache_offsets(dut):
    """Requests shaped like the cache slots' on two busy banks, with a take flagged now and then."""
    bench = Bench(dut, seed=1, banks=[0, 1], offsets=CACHE_OFFSETS)
    bench.take_rate = 0.1
    await bench.start()
    await bench.run(6000)
    bench.summary()


@cocotb.test()
async def test_any_offsets(dut):
    """Every bank and every nonzero offset, with requests that change while they wait and takes
    flagged in both slots, sometimes together."""
    bench = Bench(dut, seed=2, banks=list(range(WAYS)), offsets=ANY_OFFSETS, hold=0.5, busy=0.9)
    bench.take_rate = 0.2
    await bench.start()
    await bench.run(6000)
    bench.summary()


@cocotb.test()
async def test_contention_after_reset(dut):
    """All three slots ask for one bank in the first cycle after each reset.

    Nothing has waited yet, so lane F goes first, then the main slot, and the light slot last.
    """
    bench = Bench(dut, seed=3, banks=[2], offsets=CACHE_OFFSETS, hold=0.9, busy=0.9)
    await bench.start()
    for _ in range(20):
        clashing = [{**IDLE, "valid": 1, "bank": 2, "rp_read": 1} for _ in range(3)]
        await bench.cycle(clashing)
        bench.requests = [dict(request) for request in clashing]
        bench.requests[F] = bench.new_request(F)
        bench.alternate = bench.new_alternate()
        await bench.run(bench.rng.randrange(1, 40))
        await bench.reset()
    bench.summary()
