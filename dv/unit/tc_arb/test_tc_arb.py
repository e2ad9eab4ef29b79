"""gv_tc_arb alone: every decision and every deficit against a cycle model of the arbiter rules."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

TC_COUNT = 8
QPN_BITS = 18
TAG_BITS = 12
DEBT_BITS = 20
CORR_BITS = 25
DEFICIT_MAX = 1 << (DEBT_BITS - 1)
DEFICIT_MIN = -((1 << (DEBT_BITS - 1)) - 1)
CFG_LAYOUT = [
    ("enable", 1), ("tb_shift", 4), ("timer", 16), ("timer_recip", 32), ("alpha_gain", 4),
    ("stage_f", 10), ("rate_ai", 20), ("rate_hai", 20), ("rate_min", 20), ("rate_max", 20),
    ("qp_count", 19), ("ctx_base", 40), ("np_interval", 16), ("holdoff", 16),
    ("rate_init", 20), ("alpha_init", 10), ("byte_thresh", 24), ("tpb", 32), ("slack", 16),
    ("grant_bytes", 16), ("allow_min", 16), ("cnp_tc", 3), ("sweep_interval", 24),
    ("quantum", 16 * TC_COUNT), ("node_quota", 13 * TC_COUNT),
]


def pack_cfg(fields):
    value = 0
    for name, bits in CFG_LAYOUT:
        field = fields.get(name, 0)
        if isinstance(field, (list, tuple)):
            packed = 0
            for element in reversed(field):
                packed = (packed << (bits // TC_COUNT)) | element
            field = packed
        value = (value << bits) | (field & ((1 << bits) - 1))
    return value


def pack(values, bits):
    packed = 0
    for value in reversed(values):
        packed = (packed << bits) | (value & ((1 << bits) - 1))
    return packed


def first_from(bits, start):
    for step in range(TC_COUNT):
        tc = (start + step) % TC_COUNT
        if bits >> tc & 1:
            return tc
    return None


class Model:
    """The arbiter rules of the unit page, cycle by cycle.

    A grant goes to the first eligible class with credit, searching from the class granted
    last. A class is active when it is eligible, or when it is unpaused and was backlogged in
    the cycle before, shown head or not. Without an eligible class with credit, and with no
    active class holding credit, every active class earns its quantum and the grant goes to the
    first eligible class with credit after the round. While an active class without a shown head
    holds credit, there is no round, and the grant goes to the first eligible class that would
    have credit after one. The flag for a second round in a row is the
    deficit's own sign after a class earned. A grant's allowance counts in the flags of the next
    cycle and enters the stored deficit in that cycle's update. A correction counts one cycle
    after its input. After a fatal error nothing is loaded, and a transfer already presented waits
    to be taken.

    Quanta are taken one cycle after they are driven. The class charged in a cycle uses the
    quantum captured with its grant, unless a correction of that class lands in the same cycle.
    """

    def __init__(self, quantum, cnp_tc):
        self.quantum = list(quantum)
        self.cnp_tc = cnp_tc
        self.deficit = [0] * TC_COUNT
        self.positive = [False] * TC_COUNT
        self.after_round = [q != 0 for q in quantum]
        self.charge = None
        self.turn = 0
        self.out = None
        self.ready = False
        self.correction = None
        self.backlog = 0

    def flags(self):
        """Flags of this cycle. The class charged in the last cycle has them from its deficit less
        the allowance, the others from the last update."""
        positive = list(self.positive)
        after_round = list(self.after_round)
        if self.charge is not None:
            tc, allowance, earned, quantum = self.charge
            value = self.deficit[tc] - allowance
            positive[tc] = value > 0
            after_round[tc] = value > 0 if earned else value + quantum > 0
        return positive, after_round

    def step(self, inputs):
        """Decisions of this cycle from the inputs, then the state for the next cycle."""
        heads = inputs["heads"]
        xoff = inputs["xoff"]
        valid = sum(1 << tc for tc in range(TC_COUNT) if heads[tc])
        dead = sum(1 << tc for tc in range(TC_COUNT) if heads[tc] and heads[tc]["dead"])
        eligible = valid & ~xoff & ~dead
        out_taken = self.out is not None and (
            inputs["cnp_ready"] if self.out[0] == "cnp" else inputs["gnt_ready"])
        load_free = self.ready and not inputs["fatal"] and (self.out is None or out_taken)
        send_cnp = load_free and inputs["cnp_req"] is not None and not (xoff >> self.cnp_tc & 1)
        flags = self.flags()
        positive = sum(1 << tc for tc in range(TC_COUNT) if flags[0][tc])
        after_round = sum(1 << tc for tc in range(TC_COUNT) if flags[1][tc])
        active = eligible | (self.backlog & ~xoff)
        credit = first_from(eligible & positive, self.turn)
        held = (active & positive) != 0
        round_pick = first_from(eligible & after_round, self.turn)
        round_ = load_free and not send_cnp and eligible != 0 and credit is None and not held
        grant_tc = credit if credit is not None else round_pick
        grant = load_free and not send_cnp and grant_tc is not None
        discard_tc = first_from(dead, 0)
        discard = self.ready and discard_tc is not None and inputs["discard_ready"]
        decision = {"cnp": send_cnp, "grant": grant, "grant_tc": grant_tc if grant else None,
                    "discard": discard, "discard_tc": discard_tc if discard else None}

        # Output register
        if send_cnp:
            self.out = ("cnp", inputs["cnp_req"])
        elif grant:
            head = heads[grant_tc]
            self.out = ("gnt", (head["qpn"], head["tag"], head["incarnation"], grant_tc,
                                head["allowance"]))
        elif out_taken:
            self.out = None
        if grant:
            self.turn = grant_tc

        # Deficits: last cycle's charge, this cycle's earn and the registered correction
        correction = self.correction
        self.correction = inputs["corr"]
        charge = self.charge
        if grant:
            self.charge = (grant_tc, heads[grant_tc]["allowance"], round_, self.quantum[grant_tc])
        else:
            self.charge = None
        for tc in range(TC_COUNT):
            earned = round_ and bool(active >> tc & 1)
            value = self.deficit[tc]
            quantum = self.quantum[tc]
            if charge is not None and charge[0] == tc and not (correction and correction[0] == tc):
                quantum = charge[3]
            if earned:
                value += quantum
            if charge is not None and charge[0] == tc:
                value -= charge[1]
            if correction is not None and correction[0] == tc:
                value += correction[1]
            if not inputs["backlog"] >> tc & 1:
                self.deficit[tc] = 0
                self.positive[tc] = False
                self.after_round[tc] = self.quantum[tc] != 0
                continue
            self.positive[tc] = value > 0
            self.after_round[tc] = value > 0 if earned else value + quantum > 0
            self.deficit[tc] = min(DEFICIT_MAX, max(DEFICIT_MIN, value))
        self.quantum = list(inputs["quantum"])
        self.backlog = inputs["backlog"]
        self.ready = True
        return decision


class Bench:
    def __init__(self, dut, seed, quantum, cnp_tc=7, big_corrections=False, dead_chance=0.02,
                 allowance=None):
        self.dut = dut
        self.dead_chance = dead_chance
        self.allowance = allowance
        self.rng = random.Random(seed)
        self.quantum = list(quantum)
        self.cnp_tc = cnp_tc
        self.big = big_corrections
        self.model = Model(quantum, cnp_tc)
        self.queues = [deque() for _ in range(TC_COUNT)]
        self.cnp_queue = deque()
        self.xoff = 0
        self.next_tag = 0
        self.granted_bytes = [0] * TC_COUNT
        self.grants = 0
        self.idle_eligible = 0
        self.presented = None
        self.outstanding = deque()
        self.lowest = 0
        self.highest = 0
        self.fatal = False
        self.fatal_before = False
        self.free_before = True
        self.presented_at_fatal = None
        self.offers = 0
        self.offers_after_fatal = 0
        self.taken_after_fatal = 0
        self.dead_with_top = 0
        self.dead_paused = 0
        self.next_write = 0
        self.hidden_until = [0] * TC_COUNT
        self.trace = []
        self.quantum_writes = 0

    def node(self, tc):
        self.next_tag = (self.next_tag + 1) % (1 << TAG_BITS)
        return {"qpn": self.rng.getrandbits(QPN_BITS), "incarnation": self.rng.getrandbits(1),
                "tag": self.next_tag, "allowance": self.allowance(self.rng) if self.allowance
                else self.rng.choice([64, 1500, 4096, 9000, 65535, self.rng.randrange(64, 65536)]),
                "dead": self.rng.random() < self.dead_chance, "tc": tc}

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_cfg.value = pack_cfg({"enable": 1, "quantum": self.quantum, "cnp_tc": self.cnp_tc})
        for name in ("i_xoff", "i_fatal", "i_cnp_req_valid", "i_cnp_req_qpn", "i_head_valid", "i_head_qpn",
                     "i_head_incarnation", "i_head_allowance", "i_head_tag", "i_class_backlog",
                     "i_head_dead", "i_discard_ready", "i_corr_valid", "i_corr_tc",
                     "i_corr_delta", "i_gnt_ready", "i_cnp_ready"):
            getattr(dut, name).value = 0
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def correction(self):
        if not self.outstanding or self.rng.random() < 0.3:
            return None
        tc, allowance = self.outstanding.popleft()
        if self.big and self.rng.random() < 0.15:
            # Past what a transmit engine returns, to reach the top of the deficit range
            return (tc, self.rng.randrange(0, 1 << (CORR_BITS - 1)))
        if self.big and self.rng.random() < 0.3:
            sent = self.rng.randrange(0, 1 << (CORR_BITS - 1))
        else:
            sent = max(0, allowance + self.rng.randrange(-2000, 2000))
        delta = max(-(1 << (CORR_BITS - 1)), allowance - sent)
        return (tc, delta)

    async def run(self, cycles, fill, xoff_chance=0.0, cnp_chance=0.0, ready_chance=1.0,
                  fatal_at=None, quantum_writes=None, refill_gap=None, hide=None):
        """A head is hidden while its class stays backlogged, as while the ready lists refill its
        buffer, for refill_gap cycles after each pop of its class, or while hide(cycle, tc)."""
        dut = self.dut
        for cycle in range(cycles):
            await FallingEdge(dut.i_clk)

            # Traffic
            for tc in range(TC_COUNT):
                if self.rng.random() < fill[tc]:
                    self.queues[tc].append(self.node(tc))
            if self.rng.random() < cnp_chance:
                self.cnp_queue.append(self.rng.getrandbits(QPN_BITS))
            if self.rng.random() < xoff_chance:
                self.xoff ^= 1 << self.rng.randrange(TC_COUNT)
            if quantum_writes and cycle >= self.next_write:
                self.quantum[self.rng.randrange(TC_COUNT)] = self.rng.randrange(1, 1 << 16)
                self.next_write = cycle + self.rng.randint(*quantum_writes)
                self.quantum_writes += 1
                dut.i_cfg.value = pack_cfg({"enable": 1, "quantum": self.quantum,
                                            "cnp_tc": self.cnp_tc})
            heads = [queue[0] if queue and cycle >= self.hidden_until[tc]
                     and not (hide and hide(cycle, tc)) else None
                     for tc, queue in enumerate(self.queues)]
            backlog = sum(1 << tc for tc in range(TC_COUNT) if self.queues[tc])
            dead = [tc for tc in range(TC_COUNT) if heads[tc] and heads[tc]["dead"]]
            if len(dead) > 1 and TC_COUNT - 1 in dead:
                self.dead_with_top += 1
            if len(dead) > 1 and any(self.xoff >> tc & 1 for tc in dead):
                self.dead_paused += 1
            corr = self.correction()
            if fatal_at is not None and cycle >= fatal_at:
                self.fatal = True
            inputs = {"fatal": self.fatal, "heads": heads, "xoff": self.xoff, "backlog": backlog,
                      "cnp_req": self.cnp_queue[0] if self.cnp_queue else None,
                      "discard_ready": self.rng.random() < 0.8,
                      "gnt_ready": self.rng.random() < ready_chance,
                      "cnp_ready": self.rng.random() < ready_chance, "corr": corr,
                      "quantum": list(self.quantum)}

            # Drive
            dut.i_xoff.value = self.xoff
            dut.i_fatal.value = int(self.fatal)
            dut.i_head_valid.value = sum(1 << tc for tc in range(TC_COUNT) if heads[tc])
            dut.i_head_dead.value = sum(1 << tc for tc in range(TC_COUNT)
                                        if heads[tc] and heads[tc]["dead"])
            dut.i_head_qpn.value = pack([h["qpn"] if h else 0 for h in heads], QPN_BITS)
            dut.i_head_incarnation.value = pack([h["incarnation"] if h else 0 for h in heads], 1)
            dut.i_head_allowance.value = pack([h["allowance"] if h else 0 for h in heads], 16)
            dut.i_head_tag.value = pack([h["tag"] if h else 0 for h in heads], TAG_BITS)
            dut.i_class_backlog.value = backlog
            dut.i_cnp_req_valid.value = int(inputs["cnp_req"] is not None)
            dut.i_cnp_req_qpn.value = inputs["cnp_req"] or 0
            dut.i_discard_ready.value = int(inputs["discard_ready"])
            dut.i_gnt_ready.value = int(inputs["gnt_ready"])
            dut.i_cnp_ready.value = int(inputs["cnp_ready"])
            dut.i_corr_valid.value = int(corr is not None)
            dut.i_corr_tc.value = corr[0] if corr else 0
            dut.i_corr_delta.value = (corr[1] if corr else 0) & ((1 << CORR_BITS) - 1)

            # Presented transfer against the model's output register
            out = self.model.out
            await ReadOnly()
            gnt_valid = int(dut.o_gnt_valid.value)
            cnp_valid = int(dut.o_cnp_valid.value)
            assert not (gnt_valid and cnp_valid), f"cycle {cycle}: two transfers presented"
            if out is None:
                assert not gnt_valid and not cnp_valid, f"cycle {cycle}: transfer from nowhere"
            elif out[0] == "cnp":
                assert cnp_valid and int(dut.o_cnp_qpn.value) == out[1], f"cycle {cycle}: CNP"
            else:
                seen = (int(dut.o_gnt_qpn.value), int(dut.o_gnt_tag.value),
                        int(dut.o_gnt_incarnation.value), int(dut.o_gnt_tc.value),
                        int(dut.o_gnt_allowance.value))
                assert gnt_valid and seen == out[1], f"cycle {cycle}: grant {seen} != {out[1]}"

            # Offers at the ports: a valid that rises or follows a taken transfer
            valid = gnt_valid or cnp_valid
            taken = gnt_valid and inputs["gnt_ready"] or cnp_valid and inputs["cnp_ready"]
            if valid and self.free_before:
                self.offers += 1
                if self.fatal_before:
                    self.offers_after_fatal += 1
            if self.fatal and not self.fatal_before:
                self.presented_at_fatal = valid
            if self.fatal and taken:
                self.taken_after_fatal += 1
            self.free_before = not valid or taken
            self.fatal_before = self.fatal

            # Decisions of this cycle
            was_ready = self.model.ready
            expected = self.model.step(inputs)
            actual = {"cnp": bool(int(dut.o_cnp_req_ready.value)),
                      "grant": bool(int(dut.o_grant_pop.value)),
                      "discard": bool(int(dut.o_discard_pop.value))}
            actual["grant_tc"] = int(dut.o_grant_tc.value) if actual["grant"] else None
            actual["discard_tc"] = int(dut.o_discard_tc.value) if actual["discard"] else None
            assert actual == expected, f"cycle {cycle}: {actual} != {expected}"
            if actual["discard"]:
                head = self.queues[actual["discard_tc"]][0]
                assert int(dut.o_tomb_clr_valid.value)
                assert int(dut.o_tomb_clr_qpn.value) == head["qpn"]
                assert int(dut.o_tomb_clr_incarnation.value) == head["incarnation"]

            # Pops
            if expected["cnp"]:
                self.cnp_queue.popleft()
            if expected["grant"]:
                node = self.queues[expected["grant_tc"]].popleft()
                if refill_gap:
                    self.hidden_until[node["tc"]] = cycle + 1 + self.rng.randint(*refill_gap)
                self.granted_bytes[node["tc"]] += node["allowance"]
                self.grants += 1
                self.outstanding.append((node["tc"], node["allowance"]))
            elif was_ready and not expected["cnp"] and any(
                    heads[tc] and not heads[tc]["dead"] and not self.xoff >> tc & 1
                    for tc in range(TC_COUNT)):
                self.idle_eligible += 1
            if expected["discard"]:
                self.queues[expected["discard_tc"]].popleft()

            # Deficits after the edge
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            debts = int(dut.debt_r.value)
            deficits = []
            for tc in range(TC_COUNT):
                raw = debts >> (DEBT_BITS * tc) & ((1 << DEBT_BITS) - 1)
                debt = raw - (1 << DEBT_BITS) if raw >> (DEBT_BITS - 1) else raw
                self.lowest = min(self.lowest, -debt)
                self.highest = max(self.highest, -debt)
                deficits.append(-debt)
                assert -debt == self.model.deficit[tc], (
                    f"cycle {cycle}: class {tc} deficit {-debt} != {self.model.deficit[tc]}")
            self.trace.append((actual["grant_tc"], deficits))


@cocotb.test()
async def test_model_random(dut):
    """Random heads, pauses, CNP requests, tombstones and corrections, decision by decision."""
    bench = Bench(dut, 11, [1500, 4096, 9000, 300, 65535, 2048, 1, 20000])
    await bench.start()
    await bench.run(6000, [0.3, 0.2, 0.1, 0.15, 0.05, 0.2, 0.1, 0.1], xoff_chance=0.02,
                    cnp_chance=0.05, ready_chance=0.8)
    assert bench.grants > 1500, bench.grants


@cocotb.test()
async def test_model_saturation(dut):
    """Corrections of up to 2^24 bytes either way drive deficits into saturation and back."""
    bench = Bench(dut, 12, [65535] * 4 + [3000] * 4, big_corrections=True)
    await bench.start()
    await bench.run(5000, [0.4] * TC_COUNT)
    assert bench.lowest == DEFICIT_MIN, bench.lowest
    assert bench.highest == DEFICIT_MAX, bench.highest


def check_shares(bench, quantum, largest_allowance):
    """Granted bytes are rounds times the quantum less the deficit, which stays within one
    quantum and one allowance."""
    whole = sum(bench.granted_bytes)
    spread = sum(q + largest_allowance for q in quantum)
    for tc in range(TC_COUNT):
        share = bench.granted_bytes[tc] / whole
        expected = quantum[tc] / sum(quantum)
        bound = (quantum[tc] + largest_allowance + expected * spread) / whole
        assert abs(share - expected) <= bound, f"class {tc}: {share:.4f} vs {expected:.4f}"


@cocotb.test()
async def test_shares(dut):
    """Backlogged unpaused classes share bytes by their quanta, one grant in every cycle."""
    quantum = [1000, 2000, 3000, 4000, 5000, 6000, 7000, 8000]
    # Allowances up to the smallest quantum, so one round always gives some class credit
    bench = Bench(dut, 13, quantum, dead_chance=0.0, allowance=lambda rng: rng.randrange(64, 1001))
    await bench.start()
    # Corrections of exactly the allowance keep the bytes equal to the charges
    bench.correction = lambda: None
    await bench.run(40000, [1.0] * TC_COUNT)
    check_shares(bench, quantum, 1000)
    assert bench.idle_eligible == 0, f"{bench.idle_eligible} cycles without a grant"


@cocotb.test()
async def test_shares_refilling(dut):
    """The same shares while every class's head disappears for up to 3 cycles after each of its
    grants, as while its buffer refills, and the classes stay backlogged."""
    quantum = [1000, 2000, 3000, 4000, 5000, 6000, 7000, 8000]
    bench = Bench(dut, 19, quantum, dead_chance=0.0, allowance=lambda rng: rng.randrange(64, 1001))
    await bench.start()
    bench.correction = lambda: None
    await bench.run(40000, [1.0] * TC_COUNT, refill_gap=(0, 3))
    check_shares(bench, quantum, 1000)
    assert bench.grants > 30000, bench.grants


@cocotb.test()
async def test_fatal(dut):
    """After a fatal error no transfer is loaded, and one already presented waits to be taken."""
    bench = Bench(dut, 14, [1500, 4096, 9000, 300, 65535, 2048, 1, 20000])
    await bench.start()
    await bench.run(3000, [0.3] * TC_COUNT, cnp_chance=0.1, ready_chance=0.3, fatal_at=2000)
    assert bench.offers > 500, bench.offers
    assert bench.presented_at_fatal, "nothing was presented when the flag rose"
    # The cycle in which the flag rises may still show a transfer loaded in the cycle before
    assert bench.offers_after_fatal == 0, f"{bench.offers_after_fatal} transfers offered after the flag"
    assert bench.taken_after_fatal == 1, f"{bench.taken_after_fatal} transfers taken after the flag"


@cocotb.test()
async def test_dead_heads_together(dut):
    """Dead heads in several classes at once, the top class and paused classes among them."""
    bench = Bench(dut, 15, [1500, 4096, 9000, 300, 65535, 2048, 1, 20000], dead_chance=0.5)
    await bench.start()
    await bench.run(8000, [0.5] * TC_COUNT, xoff_chance=0.2, cnp_chance=0.05, ready_chance=0.8)
    assert bench.dead_with_top > 100, f"{bench.dead_with_top} cycles with the top class among dead heads"
    assert bench.dead_paused > 100, f"{bench.dead_paused} cycles with a paused class among dead heads"


@cocotb.test()
async def test_quantum_writes(dut):
    """A random quantum is written every 1 to 60 cycles under endless work in every class."""
    bench = Bench(dut, 16, [1500, 4096, 9000, 300, 65535, 2048, 1, 20000])
    await bench.start()
    await bench.run(8000, [0.5] * TC_COUNT, xoff_chance=0.01, cnp_chance=0.02, ready_chance=0.9,
                    quantum_writes=(1, 60))
    assert bench.quantum_writes > 200, bench.quantum_writes
    assert bench.grants > 3000, bench.grants


@cocotb.test()
async def test_model_refilling(dut):
    """Random traffic whose heads disappear for up to 3 cycles after each grant of their class, as
    while the ready lists refill a buffer, against the model."""
    bench = Bench(dut, 17, [1500, 4096, 9000, 300, 65535, 2048, 1, 20000])
    await bench.start()
    await bench.run(6000, [0.3, 0.2, 0.1, 0.15, 0.05, 0.2, 0.1, 0.1], xoff_chance=0.02,
                    cnp_chance=0.05, ready_chance=0.8, refill_gap=(0, 3))
    assert bench.grants > 1500, bench.grants


@cocotb.test()
async def test_refilling_head(dut):
    """Two backlogged classes, quanta 1,000 and allowances 600. The head of class 1 is hidden
    for its first 40 cycles. It earns its quantum in the first round all the same, and while it
    holds that credit no round starts. Class 0 is granted ahead of the next round only while it
    would have credit after it."""
    bench = Bench(dut, 18, [1000] * TC_COUNT, dead_chance=0.0, allowance=lambda rng: 600)
    await bench.start()
    bench.correction = lambda: None
    hidden = 40
    await bench.run(80, [1.0, 1.0] + [0.0] * (TC_COUNT - 2),
                    hide=lambda cycle, tc: tc == 1 and cycle < hidden)
    grants = [grant for grant, _ in bench.trace]
    class_one = [deficits[1] for _, deficits in bench.trace]
    class_zero = [deficits[0] for _, deficits in bench.trace]

    # Cycle 0 decides nothing. The round of cycle 1 gives both classes 1,000, and class 0 spends
    # it in two grants of 600. No round follows while class 1 holds its quantum. Class 0 takes two
    # more grants against its next quantum (-200 + 1,000 and -800 + 1,000 are positive) and then
    # waits at -1,400.
    assert grants[:5] == [None, 0, 0, 0, 0], grants[:5]
    assert all(grant is None for grant in grants[5:hidden]), grants[5:hidden]
    assert class_one[1:hidden] == [1000] * (hidden - 1), class_one[:hidden]
    assert class_zero[5:hidden] == [-1400] * (hidden - 5), class_zero[:hidden]

    # Shown again, class 1 is granted twice on its credit before the next round
    assert grants[hidden:hidden + 2] == [1, 1], grants[hidden:hidden + 4]
    assert grants.count(1) >= 10 and grants.count(0) >= 10, grants
