"""Shared driver and scoreboard for the reaction-point unit tests."""

from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from rp_model import RATE_MAX_VALUE, RpCfg, RpCtx, TICK_MOD, timer_recip

# Packed layouts, most significant field first, as declared in gv_pkg
RP_FIELDS = [("rc", 20), ("rt", 20), ("alpha_cut", 10), ("t_stage", 10), ("b_stage", 4),
             ("byte_count", 24), ("t_ref", 16)]
CFG_FIELDS = [("enable", 1), ("tb_shift", 4), ("timer", 16), ("timer_recip", 32),
              ("alpha_gain", 4), ("stage_f", 10), ("rate_ai", 20), ("rate_hai", 20),
              ("rate_min", 20), ("rate_max", 20), ("qp_count", 19), ("ctx_base", 40),
              ("np_interval", 16), ("holdoff", 16), ("rate_init", 20), ("alpha_init", 10),
              ("byte_thresh", 24), ("tpb", 32), ("slack", 16), ("grant_bytes", 16),
              ("allow_min", 16), ("cnp_tc", 3), ("sweep_interval", 24), ("quantum", 128),
              ("node_quota", 104)]
RP_W = sum(width for _, width in RP_FIELDS)
CFG_W = sum(width for _, width in CFG_FIELDS)


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack_rp(rp):
    return pack(RP_FIELDS, rp.__dict__)


def unpack_rp(word):
    return RpCtx(**unpack(RP_FIELDS, word))


def pack_cfg(cfg, recip=None):
    values = dict(cfg.__dict__)
    values["alpha_gain"] = values.pop("gain")
    values["timer_recip"] = timer_recip(cfg.timer) if recip is None else recip
    values["enable"] = 1
    return pack(CFG_FIELDS, values)


def random_cfg(rng, **fixed):
    """A legal static configuration; keyword arguments pin fields."""
    rate_max = fixed.get("rate_max", rng.choice([
        RATE_MAX_VALUE, rng.randint(2, RATE_MAX_VALUE), rng.randint(2, 5000)]))
    rate_min = fixed.get("rate_min", rng.choice([1, rng.randint(1, rate_max)]))
    values = {
        "timer": rng.choice([1, 2, 3, 64, 65535, rng.randint(1, 300), rng.randint(1, 65535)]),
        "gain": rng.randint(0, 10),
        "stage_f": rng.choice([0, 1, 5, 14, 15, 1022, 1023, rng.randint(0, 1023), rng.randint(0, 20)]),
        "rate_ai": rng.choice([0, 1, 0x400, rng.randint(0, 3000), rng.randint(0, RATE_MAX_VALUE)]),
        "rate_hai": rng.choice([0, 1, 0x1000, rng.randint(0, 30000),
                                rng.randint(0, RATE_MAX_VALUE)]),
        "rate_min": rate_min,
        "rate_max": rate_max,
    }
    values.update(fixed)
    return RpCfg(**values)


def random_ctx(rng, cfg, **fixed):
    """A context that satisfies RMIN <= rc <= rt <= RMAX."""
    rt = fixed.get("rt", rng.choice([cfg.rate_max, cfg.rate_min,
                                      rng.randint(cfg.rate_min, cfg.rate_max),
                                      max(cfg.rate_min, cfg.rate_max - rng.randint(0, 64))]))
    rc = fixed.get("rc", rng.choice([rt, cfg.rate_min, rng.randint(cfg.rate_min, rt),
                                      max(cfg.rate_min, rt - 1),
                                      max(cfg.rate_min, rt - rng.randint(0, 64))]))
    values = {
        "rc": rc,
        "rt": rt,
        "alpha_cut": rng.choice([0, 1, 1023, rng.randint(0, 1023)]),
        "t_stage": rng.choice([0, 1, 1023, 1022, rng.randint(0, 1023), rng.randint(0, 20)]),
        "b_stage": rng.randint(0, 15),
        "byte_count": rng.randint(0, (1 << 24) - 1),
        "t_ref": rng.randint(0, TICK_MOD - 1),
    }
    values.update(fixed)
    return RpCtx(**values)


def random_age(rng, cfg, budget=3000):
    """An age whose firing count stays mostly within the model's budget."""
    pick = rng.random()
    if pick < 0.1:
        return 0
    if pick < 0.2:
        return rng.randint(0, cfg.timer * 2)
    if pick < 0.97:
        return rng.randint(0, min(TICK_MOD - 1, cfg.timer * budget))
    return rng.randint(0, TICK_MOD - 1)


class PipeBench:
    """Drives one op per cycle into a fixed-latency plug-in and checks each result."""

    def __init__(self, dut, latency, compare):
        self.dut = dut
        self.latency = latency
        self.compare = compare
        self.expected = deque()
        self.cycle = 0
        self.checked = 0
        self.errors = []

    async def start(self):
        self.dut.i_valid.value = 0
        self.dut.i_rst_n.value = 0
        clock = Clock(self.dut.i_clk, 10, unit="ns")
        clock.start()
        self._clock = clock
        await ClockCycles(self.dut.i_clk, 4)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    async def monitor(self):
        """Runs forever: counts cycles and compares every output against its expectation."""
        while True:
            await RisingEdge(self.dut.i_clk)
            await ReadOnly()
            self.cycle += 1
            if int(self.dut.o_valid.value):
                if not self.expected:
                    self.errors.append(f"cycle {self.cycle}: unexpected o_valid")
                    continue
                due, item = self.expected.popleft()
                if due != self.cycle:
                    self.errors.append(f"cycle {self.cycle}: result due at {due}")
                message = self.compare(self.dut, item)
                if message:
                    self.errors.append(f"cycle {self.cycle}: {message}")
                self.checked += 1
            elif self.expected and self.expected[0][0] <= self.cycle:
                self.errors.append(f"cycle {self.cycle}: missing result due at "
                                   f"{self.expected[0][0]}")
                self.expected.popleft()

    def issued(self, item):
        """Called after the driving clock edge has been awaited on the falling edge."""
        self.expected.append((self.cycle + self.latency, item))

    async def drain(self):
        while self.expected:
            await RisingEdge(self.dut.i_clk)
        await ClockCycles(self.dut.i_clk, 2)

    def assert_clean(self, minimum):
        assert not self.errors, "\n".join(self.errors[:20]) + f"\n({len(self.errors)} errors)"
        assert self.checked >= minimum, f"only {self.checked} results checked"


def describe(rp):
    return ", ".join(f"{name}={getattr(rp, name)}" for name, _ in RP_FIELDS)
