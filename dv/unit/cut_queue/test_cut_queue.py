"""gv_cut_queue against a model of the window, backlog, release and move rules and of the chain
flags, with random pushes of a few QPs and random issues from the window."""

import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

DEPTH = 16
LOOKAHEAD = 4
KIND_CNP = 1
KIND_MODIFY = 3
# fev_t from its low end: arg (25 bits), seq (12), stamp (32), qpn (18), kind (3)
SEQ_LSB = 25
SEQ_MASK = (1 << 12) - 1
QPN_LSB = 69
KIND_LSB = 87
FIRINGS_MAX = 8
DISTANCE_MAX = 7
SINCE_NONE = 15
TAKE_DISTANCE = 8


# Smallest chain distance per firing count, as the specification lists it
MIN_DISTANCE = {0: 1, 1: 1, 2: 2, 3: 3, 4: 3, 5: 4, 6: 4, 7: 5, 8: 5}


def min_distance(firings):
    return MIN_DISTANCE[firings]


def pack_event(kind, qpn, seq):
    return (kind << KIND_LSB) | (qpn << QPN_LSB) | ((seq & SEQ_MASK) << SEQ_LSB)


class Entry:
    def __init__(self, line, seq, firings, kind, since=SINCE_NONE, pred_cut=False):
        self.line, self.seq, self.firings, self.kind = line, seq, firings, kind
        self.since, self.pred_cut = since, pred_cut
        self.follower = False

    def chain(self):
        """May issue as a chained cut: a CNP behind a cut issued within its distance window."""
        return (self.kind == KIND_CNP and self.pred_cut and self.firings <= FIRINGS_MAX
                and min_distance(self.firings) <= self.since <= DISTANCE_MAX)

    def late(self):
        """In its last cycle to chain, when the cut path marks its predecessor for it."""
        return self.chain() and self.since == DISTANCE_MAX

    def take(self):
        """May issue in its predecessor's write cycle and take that cut's result."""
        return self.kind == KIND_CNP and self.pred_cut and self.since == TAKE_DISTANCE

    def __repr__(self):
        return f"(line {self.line}, seq {self.seq}{', follower' if self.follower else ''})"


class QueueModel:
    """The rules of the cache page in every cycle: issue, release, move, push, then count."""

    def __init__(self):
        self.window = []
        self.backlog = []
        self.released = None

    def free(self):
        return DEPTH - len(self.backlog)

    def step(self, push, pop_slot):
        room = len(self.window) < LOOKAHEAD or pop_slot is not None
        leaders = [entry for entry in self.backlog if not entry.follower]
        popped = self.window.pop(pop_slot) if pop_slot is not None else None
        queued_lines = {entry.line for entry in self.window + self.backlog}
        self.released = None
        if popped is not None:
            for entry in self.backlog:
                if entry.follower and entry.line == popped.line:
                    entry.follower = False
                    entry.since = 0
                    entry.pred_cut = popped.kind == KIND_CNP
                    self.released = entry
                    break
        if leaders and room:
            self.backlog.remove(leaders[0])
            self.window.append(leaders[0])
        elif self.released is not None and not leaders:
            self.backlog.remove(self.released)
            self.window.append(self.released)
        if push is not None:
            push.follower = push.line in queued_lines
            if push.follower:
                push.since, push.pred_cut = SINCE_NONE, False
            elif popped is not None and popped.line == push.line:
                push.since, push.pred_cut = 0, popped.kind == KIND_CNP
            if not push.follower and not leaders and len(self.window) < LOOKAHEAD:
                self.window.append(push)
            else:
                self.backlog.append(push)
        for entry in self.window + self.backlog:
            entry.since = min(SINCE_NONE, entry.since + 1)
        assert len(self.window) <= LOOKAHEAD and len(self.backlog) <= DEPTH
        return popped


class QueueBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = QueueModel()
        self.seq = 0
        self.issued = {}
        self.pops = 0
        self.pushes = 0
        self.followers = 0
        self.beside = 0
        self.full_windows = 0
        self.chain_flags = Counter()
        self.now = 0
        self.last_issue = {}
        self.late_marks = Counter()
        self.late_after_edge = None

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_push.value = 0
        dut.i_pop.value = 0
        dut.i_pop_pick.value = 0
        dut.i_push_ev.value = 0
        dut.i_push_line.value = 0
        dut.i_push_firings.value = 0
        dut.i_push_since.value = SINCE_NONE
        dut.i_push_pred_cut.value = 0
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def check(self):
        dut = self.dut
        model = self.model
        assert int(dut.o_free.value) == model.free(), \
            f"o_free {int(dut.o_free.value)}, model {model.free()}"
        valid = int(dut.o_window_valid.value)
        assert valid == (1 << len(model.window)) - 1, f"window valid {valid:04b}, model {model.window}"
        lines = int(dut.o_window_line.value)
        seqs = int(dut.o_window_seq.value)
        qpns = int(dut.o_window_qpn.value)
        chain = int(dut.o_window_chain.value)
        take = int(dut.o_window_take.value)
        since = int(dut.o_window_since.value)
        firings = int(dut.o_window_firings.value)
        cmd = int(dut.o_window_cmd.value)
        line_w = len(dut.i_push_line)
        qpn_w = len(dut.o_window_qpn) // LOOKAHEAD
        for slot, want in enumerate(model.window):
            line = (lines >> (slot * line_w)) & ((1 << line_w) - 1)
            seq = (seqs >> (slot * 12)) & SEQ_MASK
            qpn = (qpns >> (slot * qpn_w)) & ((1 << qpn_w) - 1)
            assert (line, seq, qpn) == (want.line, want.seq & SEQ_MASK, want.line), \
                f"window slot {slot}: line {line} seq {seq} QPN {qpn}, model {model.window}"
            assert (cmd >> slot) & 1 == int(want.kind != KIND_CNP)
            assert (chain >> slot) & 1 == want.chain(), \
                f"window slot {slot}: chain flag {(chain >> slot) & 1}, model {want.chain()} " \
                f"(since {want.since}, firings {want.firings}, after a cut {want.pred_cut})"
            assert (take >> slot) & 1 == want.take(), \
                f"window slot {slot}: take flag {(take >> slot) & 1}, model {want.take()}"
            if want.chain() or want.take():
                assert (since >> (4 * slot)) & 15 == want.since
                assert (firings >> (4 * slot)) & 15 == want.firings
                self.chain_flags[(want.firings, want.since)] += 1
        late = [entry for entry in model.window if entry.late()]
        assert len(late) <= 1, f"several window entries in their last cycle to chain: {late}"
        mark = (int(dut.o_late_mark.value), int(dut.o_late_firings.value))
        want_mark = (1, late[0].firings) if late else (0, 0)
        assert mark == want_mark, f"late mark {mark}, model {want_mark} (window {model.window})"
        if late:
            self.late_marks[late[0].firings] += 1
        self.late_after_edge = mark
        if len(model.window) == LOOKAHEAD:
            self.full_windows += 1

    def pipe_predecessor(self, line):
        """The distance and kind of the line's youngest cut issued one to seven cycles ago, as
        gv_cut_path finds it in its pipe for a push."""
        issue = self.last_issue.get(line)
        if issue is None or not 1 <= self.now - issue[0] <= DISTANCE_MAX:
            return SINCE_NONE, False
        return self.now - issue[0], issue[1]

    async def cycle(self, push_line=None, pop_slot=None, kind=KIND_CNP, firings=None,
                    since=SINCE_NONE, pred_cut=False):
        """Drive one cycle's push and issue, advance the model, and check after the edge. since
        and pred_cut describe the push's predecessor in the cut pipe, as gv_cut_path finds it,
        or with since None the bench finds them in its own record of issues."""
        if since is None:
            since, pred_cut = self.pipe_predecessor(push_line)
        dut = self.dut
        push = None
        if firings is None:
            firings = self.rng.choice([0, 1, 2, 3, 4, 5, 6, 7, 8, 9, self.rng.randint(0, 9)])
        if push_line is not None and self.model.free() > 0:
            push = Entry(push_line, self.seq, firings, kind, since, pred_cut)
            self.seq += 1
            self.pushes += 1
        if pop_slot is not None and pop_slot >= len(self.model.window):
            pop_slot = None
        dut.i_push.value = int(push is not None)
        if push is not None:
            dut.i_push_ev.value = pack_event(push.kind, push.line, push.seq)
            dut.i_push_line.value = push.line
            dut.i_push_firings.value = push.firings
            dut.i_push_since.value = push.since
            dut.i_push_pred_cut.value = int(push.pred_cut)
        dut.i_pop.value = int(pop_slot is not None)
        dut.i_pop_pick.value = 0 if pop_slot is None else 1 << pop_slot
        # The late mark comes from flops, so this cycle's push and issue leave it alone
        await Timer(100, unit="ps")
        mark = (int(dut.o_late_mark.value), int(dut.o_late_firings.value))
        assert self.late_after_edge is None or mark == self.late_after_edge, \
            f"late mark {mark} moved with the push and issue, {self.late_after_edge} after the edge"
        popped = self.model.step(push, pop_slot)
        if push is not None and push.follower:
            self.followers += 1
        if push is not None and popped is not None and push.line == popped.line and not push.follower:
            self.beside += 1
        if popped is not None:
            self.pops += 1
            last = self.issued.get(popped.line)
            assert last is None or last < popped.seq, f"line {popped.line}: seq {popped.seq} after {last}"
            self.issued[popped.line] = popped.seq
            self.last_issue[popped.line] = (self.now, popped.kind == KIND_CNP)
        self.now += 1
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        self.check()
        await FallingEdge(dut.i_clk)
        dut.i_push.value = 0
        dut.i_pop.value = 0

    async def drain(self):
        while self.model.window or self.model.backlog:
            await self.cycle(pop_slot=0)


def window_lines(bench):
    return [entry.line for entry in bench.model.window]


def dut_field(dut, name, slot, width):
    return (int(getattr(dut, name).value) >> (slot * width)) & ((1 << width) - 1)


@cocotb.test()
async def test_release_beside_push(dut):
    """Window {A1, X, Y, Z} and follower A2. A1 issues and A2 takes its window entry in the same
    cycle, so a leader B1 pushed then or a cycle later waits in the backlog. With three entries in
    the window, A2 and a B1 pushed in A1's issue cycle both enter, A2 first."""
    bench = QueueBench(dut, 1)
    await bench.reset()
    a, x, y, z, b = 10, 11, 12, 13, 14
    for line in (a, x, y, z, a):
        await bench.cycle(push_line=line)
    assert window_lines(bench) == [a, x, y, z]
    await bench.cycle(pop_slot=0)
    assert window_lines(bench) == [x, y, z, a]
    await bench.cycle(push_line=b)
    assert [entry.line for entry in bench.model.backlog] == [b]
    await bench.drain()

    for line in (a, x, y, z, a):
        await bench.cycle(push_line=line)
    await bench.cycle(pop_slot=0, push_line=b)
    assert window_lines(bench) == [x, y, z, a]
    assert [entry.line for entry in bench.model.backlog] == [b]
    await bench.drain()

    for line in (a, x, y, a):
        await bench.cycle(push_line=line)
    await bench.cycle(pop_slot=0, push_line=b)
    assert window_lines(bench) == [x, y, a, b]
    assert not bench.model.backlog
    await bench.drain()
    assert bench.pops == bench.pushes == 17


@cocotb.test()
async def test_release_in_issue_cycle(dut):
    """A follower is released in its predecessor's issue cycle and is in the window a cycle later
    with distance 1, where it may chain only for up to one firing."""
    bench = QueueBench(dut, 4)
    await bench.reset()
    for firings in range(10):
        await bench.cycle(push_line=10, firings=0)
        await bench.cycle(push_line=10, firings=firings)
        assert window_lines(bench) == [10] and len(bench.model.backlog) == 1
        await bench.cycle(pop_slot=0)
        assert window_lines(bench) == [10] and not bench.model.backlog
        assert dut_field(dut, "o_window_since", 0, 4) == 1
        assert dut_field(dut, "o_window_chain", 0, 1) == int(firings <= 1), f"{firings} firings"
        await bench.cycle(pop_slot=0)


@cocotb.test()
async def test_push_beside_issue(dut):
    """A CNP pushed in the cycle its line's only entry issues leads at once with distance 1, and
    chains then for up to one firing behind a cut, never behind a command. With a backlog leader
    waiting behind a full window, that leader takes the free entry, and the new leader follows
    with its distance counted from the issue."""
    bench = QueueBench(dut, 5)
    await bench.reset()
    for firings in (0, 1, 2):
        await bench.cycle(push_line=40)
        await bench.cycle(pop_slot=0, push_line=40, firings=firings)
        assert window_lines(bench) == [40] and not bench.model.backlog
        assert dut_field(dut, "o_window_since", 0, 4) == 1
        assert dut_field(dut, "o_window_chain", 0, 1) == int(firings <= 1)
        await bench.cycle()
        assert dut_field(dut, "o_window_chain", 0, 1) == 1
        await bench.drain()

    await bench.cycle(push_line=41, kind=KIND_MODIFY)
    await bench.cycle(pop_slot=0, push_line=41, firings=0)
    for _ in range(7):
        assert dut_field(dut, "o_window_chain", 0, 1) == 0, "chained behind a command"
        await bench.cycle()
    await bench.drain()

    # Window {A1, X, Y, Z} and leader W waiting
    a, x, y, z, w = 50, 51, 52, 53, 54
    for line in (a, x, y, z, w):
        await bench.cycle(push_line=line)
    await bench.cycle(pop_slot=0, push_line=a, firings=0)
    assert window_lines(bench) == [x, y, z, w]
    assert [entry.line for entry in bench.model.backlog] == [a]
    await bench.cycle(pop_slot=0)
    assert window_lines(bench) == [y, z, w, a]
    assert dut_field(dut, "o_window_since", 3, 4) == 2
    assert dut_field(dut, "o_window_chain", 3, 1) == 1
    await bench.drain()


@cocotb.test()
async def test_window_order_kept(dut):
    """A released follower goes to the end of the window, behind older leaders of other QPs, and a
    follower released while a backlog leader waits behind a full window lets that leader in first."""
    bench = QueueBench(dut, 6)
    await bench.reset()
    a, x, y, z, w = 60, 61, 62, 63, 64
    for line in (x, a, y, a):
        await bench.cycle(push_line=line)
    await bench.cycle(pop_slot=1)
    assert window_lines(bench) == [x, y, a]
    await bench.drain()

    for line in (x, a, y, z, a, w):
        await bench.cycle(push_line=line)
    assert window_lines(bench) == [x, a, y, z]
    await bench.cycle(pop_slot=1)
    assert window_lines(bench) == [x, y, z, w]
    assert [(entry.line, entry.follower) for entry in bench.model.backlog] == [(a, False)]
    await bench.cycle()
    await bench.cycle(pop_slot=0)
    assert window_lines(bench) == [y, z, w, a]
    assert dut_field(dut, "o_window_since", 3, 4) == 3
    await bench.drain()


@cocotb.test()
async def test_chain_flags(dut):
    """A follower released behind a cut chains from its smallest distance to distance 7 and may take
    the cut's result at distance 8, one behind a command does neither, a leader pushed behind a cut
    in the pipe counts from that cut's issue, and nine firings or more chain only at distance 8."""
    bench = QueueBench(dut, 3)
    await bench.reset()

    def flags():
        return [(entry.line, entry.since, entry.chain()) for entry in bench.model.window]

    for firings in (0, 1, 2, 3, 5, 8, 9):
        await bench.cycle(push_line=10, firings=0)
        await bench.cycle(push_line=10, firings=firings)
        seen = []
        for cycle in range(9):
            await bench.cycle(pop_slot=0 if cycle == 0 else None)
            entry = bench.model.window[0]
            seen.append(entry.chain() or entry.take())
        want = [(firings <= FIRINGS_MAX and min_distance(firings) <= distance <= DISTANCE_MAX)
                or distance == TAKE_DISTANCE for distance in range(1, 10)]
        assert seen == want, f"{firings} firings: chain flags {seen}, want {want}"
        await bench.drain()

    await bench.cycle(push_line=20, kind=KIND_MODIFY)
    await bench.cycle(push_line=20, firings=0)
    await bench.cycle(pop_slot=0)
    for _ in range(6):
        await bench.cycle()
        assert not any(chain for _, _, chain in flags()), "chained behind a command"
    await bench.drain()

    await bench.cycle(push_line=30, firings=2, since=3, pred_cut=True)
    assert flags() == [(30, 4, True)]
    await bench.cycle()
    await bench.cycle()
    await bench.cycle()
    assert flags() == [(30, 7, True)]
    await bench.cycle()
    assert flags() == [(30, 8, False)]
    assert bench.model.window[0].take()
    await bench.cycle()
    assert not bench.model.window[0].take()
    await bench.drain()
    assert bench.chain_flags[(0, 1)] and bench.chain_flags[(1, 1)] and bench.chain_flags[(8, 5)]
    assert not bench.chain_flags[(2, 1)]


@cocotb.test()
async def test_random(dut):
    """Random pushes of four to twelve QPs, some in bursts of one QP, and random issues."""
    bench = QueueBench(dut, 2)
    await bench.reset()
    for phase in range(12):
        lines = list(range(100, 100 + bench.rng.choice([4, 6, 12])))
        push_chance = bench.rng.choice([0.3, 0.6, 0.9])
        pop_chance = bench.rng.choice([0.2, 0.5, 0.9])
        burst = None
        for _ in range(1500):
            if burst is None and bench.rng.random() < 0.02:
                burst = [bench.rng.choice(lines), bench.rng.randint(3, 12)]
            line = None
            if bench.rng.random() < push_chance:
                if burst is not None:
                    line = burst[0]
                    burst[1] -= 1
                    if burst[1] == 0:
                        burst = None
                else:
                    line = bench.rng.choice(lines)
            slot = bench.rng.randrange(LOOKAHEAD) if bench.rng.random() < pop_chance else None
            kind = KIND_MODIFY if bench.rng.random() < 0.02 else KIND_CNP
            await bench.cycle(push_line=line, pop_slot=slot, kind=kind, since=None)
        await bench.drain()
    dut._log.info("%d pushes, %d of them followers and %d beside their predecessor's issue, "
                  "%d cycles with a full window",
                  bench.pushes, bench.followers, bench.beside, bench.full_windows)
    assert bench.pops == bench.pushes
    assert bench.followers > 1000 and bench.full_windows > 1000, "the backlog was not exercised"
    assert bench.beside > 50, "too few pushes beside their predecessor's issue"
    for firings in range(FIRINGS_MAX + 1):
        for since in range(min_distance(firings), DISTANCE_MAX + 1):
            assert bench.chain_flags[(firings, since)], f"no chain flag at {firings} firings, {since}"
    assert any(since == TAKE_DISTANCE for _, since in bench.chain_flags), "no entry took a result"
    assert all(bench.late_marks[firings] for firings in range(FIRINGS_MAX + 1)), \
        f"late marks by firing count: {dict(bench.late_marks)}"


@cocotb.test()
async def test_late_mark(dut):
    """The window entry seven cycles behind a cut raises the late mark with its firing count in
    that cycle, whether it issues then or not, for up to eight firings and never behind a command.
    A CNP pushed while its predecessor is in pipe stage 6 is in the window with distance 7 a cycle
    later and raises the mark, and the same push waiting in the backlog behind a full window
    raises nothing."""
    bench = QueueBench(dut, 7)
    await bench.reset()

    def mark():
        return int(dut.o_late_mark.value), int(dut.o_late_firings.value)

    for firings in range(10):
        for issue_at_last in (False, True):
            await bench.cycle(push_line=70, firings=0)
            await bench.cycle(push_line=70, firings=firings)
            await bench.cycle(pop_slot=0)
            seen = []
            for distance in range(1, 10):
                seen.append(mark())
                pop = 0 if issue_at_last and distance == DISTANCE_MAX else None
                await bench.cycle(pop_slot=pop)
                if pop is not None:
                    break
            want = [(1, firings) if distance == DISTANCE_MAX and firings <= FIRINGS_MAX else (0, 0)
                    for distance in range(1, len(seen) + 1)]
            assert seen == want, f"{firings} firings: late marks {seen}, want {want}"
            await bench.drain()

    await bench.cycle(push_line=71, kind=KIND_MODIFY)
    await bench.cycle(push_line=71, firings=0)
    await bench.cycle(pop_slot=0)
    for _ in range(9):
        assert mark() == (0, 0), "late mark behind a command"
        await bench.cycle()
    await bench.drain()

    for firings in (0, 4, 8):
        await bench.cycle(push_line=72, firings=firings, since=6, pred_cut=True)
        assert bench.model.window[0].since == DISTANCE_MAX and mark() == (1, firings)
        await bench.cycle()
        assert mark() == (0, 0)
        await bench.drain()

    a, x, y, z = 73, 74, 75, 76
    for line in (x, y, z, a):
        await bench.cycle(push_line=line)
    await bench.cycle(push_line=77, firings=2, since=6, pred_cut=True)
    assert [entry.line for entry in bench.model.backlog] == [77]
    assert bench.model.backlog[0].since == DISTANCE_MAX and mark() == (0, 0)
    await bench.cycle(pop_slot=0)
    assert window_lines(bench)[-1] == 77 and mark() == (0, 0)
    await bench.drain()
    assert sum(bench.late_marks.values()) == 2 * (FIRINGS_MAX + 1) + 3
