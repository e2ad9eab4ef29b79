"""Transaction-level reference model of Gavotte-CC.

We apply every event in port acceptance order with its own stamp and step every
recovery-timer and byte firing one at a time. Time is kept in absolute ticks
since the end of reset, so the model needs neither the 16-bit wrap nor the
sweeper, and the block must agree with it as long as the sweeper does its job.
Events of a QP that meet one of its commands are held until the command's stamp
is known and then applied on the right side of it.
"""

import copy
from collections import deque
from dataclasses import dataclass
from fractions import Fraction

from gv_regmap import (
    BUILDS,
    CNP_QUEUE_DEPTH,
    COUNTERS,
    ERR_ARG,
    ERR_EXISTS,
    ERR_FATAL,
    ERR_INVAL,
    ERR_OK,
    ERR_RANGE,
    ERR_STATE,
    OP_CREATE,
    OP_DESTROY,
    OP_MODIFY,
    OP_READ,
    OP_SCRUB,
    RULE_INPUTS,
    TC_COUNT,
    RegisterMap,
    rule_violations,
)

TICK_MOD = 1 << 16
STAMP_MOD = 1 << 32
TSTAGE_MAX = 1023
BSTAGE_MAX = 15
ALPHA_MAX = 1023

STATE_INVALID = 0
STATE_IDLE = 1
STATE_BUSY = 2
STATE_BUSY_DB = 3

# Pacer accuracy: relative error of one interval and its rounding step, in ticks
PACE_REL_ERR = Fraction(1, 1 << 10)
PACE_ROUND = Fraction(1, 1 << 16)

# Cycles after acceptance until a doorbell or completion has scheduled its node, and until a
# cut has written its rate. A doorbell or completion starts no earlier than the finish of the
# QP's previous event still in the block.
DOORBELL_FINISH = 8
COMPLETION_FINISH = 24
CUT_FINISH = 20

# Context layout, least significant field first
CTX_FIELDS = [
    ("t_next", 32),
    ("tc", 3),
    ("incarnation", 1),
    ("state", 2),
    ("t_ref", 16),
    ("byte_count", 24),
    ("b_stage", 4),
    ("t_stage", 10),
    ("alpha_cut", 10),
    ("rt", 20),
    ("rc", 20),
    ("np_stale", 1),
    ("t_last_cnp", 16),
]
CTX_BITS = sum(width for _, width in CTX_FIELDS)


def ctx_pack(fields):
    value = 0
    shift = 0
    for name, width in CTX_FIELDS:
        value |= (fields[name] & ((1 << width) - 1)) << shift
        shift += width
    return value


def ctx_unpack(value):
    fields = {}
    shift = 0
    for name, width in CTX_FIELDS:
        fields[name] = (value >> shift) & ((1 << width) - 1)
        shift += width
    return fields


class Ambiguous(Exception):
    """The test left an observable outcome open; the test, not the block, is wrong."""


# Single-step arithmetic, written from the specification's formulas


def alpha_decay(alpha, gain):
    return alpha - ((alpha + (1 << gain) - 1) >> gain)


def alpha_after_cut(alpha, gain):
    return min(ALPHA_MAX, alpha + ((1024 - alpha) >> gain))


def rate_after_cut(rc, alpha, rate_min):
    return max(rate_min, rc - ((rc * alpha) >> 11))


def allowance(rc, cfg):
    return min(0xFFFF, max(cfg["ALLOW_MIN"], (rc * cfg["GRANT_BYTES"]) >> 20))


def interval_ticks(nbytes, rc, cfg):
    return Fraction(nbytes * cfg["TPB"] * (1 << 20), rc * (1 << 24))


@dataclass
class Ctx:
    """Context of a valid QP, times in absolute ticks."""

    rc: int
    rt: int
    alpha_cut: int
    alpha: int  # current alpha, decayed one firing at a time
    t_stage: int
    b_stage: int
    byte_count: int
    t_ref: int
    np_last: object  # tick of the last CNP request, None before the first
    np_stale: bool
    t_next: Fraction
    t_next_err: Fraction  # the block's t_next lies within this of ours
    rc_written: int  # rc at the last write we know of; the stored rc is between it and rc
    np_alt: object = None  # (np_last, np_stale) if a mark with an open outcome was suppressed
    np_cycle: object = None  # cycle of the last CE mark that wrote the NP fields
    np_open: bool = False  # a tracked sweeper visit may have set np_stale, or may not
    visit: object = None  # (first, last) cycle in which the latest tracked visit can have been taken


@dataclass
class Node:
    qpn: int
    tc: int
    incarnation: int
    due: Fraction
    due_err: Fraction
    allow_lo: int
    allow_hi: int
    granted: bool = False
    tag: object = None
    destroy_cycle: object = None  # set when its QP was destroyed (a tombstone)
    since: int = 0  # cycle of the doorbell or completion that scheduled it


class Qp:
    def __init__(self, qpn):
        self.qpn = qpn
        self.state = STATE_INVALID
        self.incarnation = 0
        self.tc = 0
        self.ctx = None
        self.created = False  # created since the last scrub
        self.node = None
        self.deferred = None  # doorbell whose outcome (node or hand-back) is still open
        self.returns_due = 0
        self.cnp_due = 0
        self.finish = None  # cycle by which the QP's latest doorbell, completion or cut is done


class Command:
    def __init__(self, op, qpn, arg, rate, start):
        self.op = op
        self.qpn = qpn
        self.arg = arg
        self.rate = rate
        self.start = start
        self.err = None
        self.held = []  # events of its QP seen while it was open


class GvModel:
    """Registers, counters and per-QP state, fed with the transfers seen at the ports."""

    def __init__(self, build="large", log=None):
        self.build = build
        self.figures = BUILDS[build]
        self.regmap = RegisterMap(build)
        self.log = log
        self.errors = []
        self.cnp_capacity = CNP_QUEUE_DEPTH
        # The arbiter's output stage may hold one request more than the queue
        self.cnp_spare = 1
        self.cnp_ready_low = False  # the testbench holds i_cnp_ready low
        self.node_free_lag = 64  # cycles after which a freed node is surely reusable
        # Set where doorbells may be applied long after their acceptance, behind slow fills, so
        # that doorbells and completions of other QPs can take or free nodes of the class first
        self.doorbell_outcome_open = False
        self.presentation_bound = None  # set by tests where no other node competes
        # Set by tests that follow the sweeper through SWEEP_VISITS and report every visit, which
        # makes np_stale exact in read-backs
        self.visits_tracked = False
        self.store_dirty = False
        self.reset()

    # Reset and configuration

    def reset(self):
        self.regs = {}
        for reg in self.regmap.regs:
            if reg.access in ("RW", "W1C"):
                self.regs[reg.name] = reg.reset
        self.counters = {name: 0 for name in COUNTERS}
        self.qps = {}
        self.ghosts = []
        self.cnp_pushed = 0
        self.cnp_popped = 0
        self.cnp_open = None  # QPN of the mark that may have taken the spare place
        self.freed_at = deque()
        self.command = None
        self.command_cycle_last = None
        self.fatal = False

    def after_reset(self):
        """A reset in operation: the backing store keeps its slots until a scrub."""
        dirty = self.store_dirty or any(q.created for q in self.qps.values())
        self.reset()
        self.store_dirty = dirty

    def tick(self, cycle):
        return cycle >> self.regs["TB_SHIFT"]

    def now(self, cycle):
        return Fraction(cycle, 1 << self.regs["TB_SHIFT"])

    def stamp_of(self, cycle):
        return (cycle << (16 - self.regs["TB_SHIFT"])) % STAMP_MOD

    def qp(self, qpn):
        if qpn not in self.qps:
            self.qps[qpn] = Qp(qpn)
        return self.qps[qpn]

    def valid_any(self):
        return any(q.state != STATE_INVALID for q in self.qps.values())

    def fail(self, message):
        self.errors.append(message)
        if self.log:
            self.log.error(message)

    # Register writes and reads

    def apb_write(self, addr, data, strobe=0xF):
        """Apply a write; returns (PSLVERR expected, reason)."""
        addr &= 0xFFC
        reg = self.regmap.by_addr.get(addr)
        if reg is None:
            return True, "unmapped"
        if reg.access == "RO":
            return True, "read-only"
        lanes = 0
        for lane in range(4):
            if strobe >> lane & 1:
                lanes |= 0xFF << (8 * lane)
        if reg.name == "CMD":
            if self.command is not None:
                return True, "command busy"
            if (data & lanes & 0x7) not in (OP_CREATE, OP_MODIFY, OP_DESTROY, OP_READ, OP_SCRUB):
                return True, "bad opcode"
            return False, "command"
        if reg.access == "W1C":
            self.regs[reg.name] &= ~(data & lanes) & reg.mask
            return False, "w1c"
        value = ((self.regs[reg.name] & ~lanes) | (data & lanes)) & reg.mask
        if reg.static and (self.valid_any() or self.command is not None):
            return True, "static while a QP is valid or a command is busy"
        trial = dict(self.regs)
        trial[reg.name] = value
        broken = [
            rule
            for rule in rule_violations(trial, self.build)
            if reg.name in RULE_INPUTS.get(rule, {rule})
        ]
        if broken:
            return True, "rule " + ",".join(broken)
        self.regs[reg.name] = value
        return False, "ok"

    def expected_read(self, addr):
        """Expected read data, or None where the model does not fix it."""
        reg = self.regmap.by_addr.get(addr & 0xFFC)
        if reg is None:
            return None
        if reg.name == "IRQ_STATUS":
            return None
        if reg.name in self.regs:
            return self.regs[reg.name]
        if reg.access == "WO":
            return 0
        if reg.name in ("ID", "BUILD"):
            return reg.reset
        return None

    # CNP queue

    def cnp_queue_full(self):
        """True or False, or None when the mark may or may not take the spare place."""
        level = self.cnp_pushed - self.cnp_popped
        if self.cnp_ready_low:
            if level < self.cnp_capacity:
                return False
            if self.cnp_open is not None or level >= self.cnp_capacity + self.cnp_spare:
                return True
            return None
        if level < self.cnp_capacity - 8:
            return False
        raise Ambiguous(f"CNP queue near full ({level}) while it drains; outcome is timing")

    # Recovery, one firing at a time

    def _recovery(self, ctx):
        cfg = self.regs
        t_past = ctx.t_stage > cfg["STAGE_F"]
        b_past = ctx.b_stage > cfg["STAGE_F"]
        if t_past and b_past:
            ctx.rt = min(cfg["RATE_MAX"], ctx.rt + cfg["RATE_HAI"])
        elif t_past or b_past:
            ctx.rt = min(cfg["RATE_MAX"], ctx.rt + cfg["RATE_AI"])
        ctx.rc = (ctx.rc + ctx.rt) >> 1

    def _timer_firing(self, ctx):
        ctx.t_stage = min(TSTAGE_MAX, ctx.t_stage + 1)
        ctx.alpha = alpha_decay(ctx.alpha, self.regs["ALPHA_GAIN"])
        self._recovery(ctx)

    def _byte_firing(self, ctx):
        ctx.b_stage = min(BSTAGE_MAX, ctx.b_stage + 1)
        self._recovery(ctx)

    def catch_up(self, ctx, tick):
        """Apply every timer firing due by the absolute tick, one at a time."""
        timer = self.regs["TIMER"]
        while tick - ctx.t_ref >= timer:
            before = (ctx.rc, ctx.rt, ctx.alpha, ctx.t_stage)
            self._timer_firing(ctx)
            ctx.t_ref += timer
            if (ctx.rc, ctx.rt, ctx.alpha, ctx.t_stage) == before:
                # Every later firing repeats this no-op, so only t_ref moves on.
                ctx.t_ref += ((tick - ctx.t_ref) // timer) * timer
                break
        self._check_bounds(ctx)

    def _check_bounds(self, ctx):
        cfg = self.regs
        if not cfg["RATE_MIN"] <= ctx.rc <= ctx.rt <= cfg["RATE_MAX"]:
            raise AssertionError(f"model broke the rate bounds: rc {ctx.rc} rt {ctx.rt}")

    # Event entry points. Events of the QP of an open command are held.

    def _hold(self, qpn, name, args):
        cmd = self.command
        if cmd is not None and cmd.op != OP_SCRUB and cmd.qpn == qpn:
            cmd.held.append((args[0], name, args))
            return True
        return False

    def rx_event(self, cycle, qpn, ecn, cnp, tc, length):
        if qpn >= self.regs["QP_COUNT"]:
            self.counters["RX_RANGE_DROP"] += 1
            return
        if self._hold(qpn, "rx_event", (cycle, qpn, ecn, cnp, tc, length)):
            return
        if cnp:
            self.counters["CNP_RX"] += 1
            self._cnp(cycle, qpn)
        elif ecn == 3:
            self.counters["CE_RX"] += 1
            self._ce(cycle, qpn)
        else:
            self.counters["RX_OTHER"] += 1

    def _ce(self, cycle, qpn):
        q = self.qp(qpn)
        if q.state == STATE_INVALID:
            self.counters["CE_SUPP_INVALID"] += 1
            return
        c = q.ctx
        tick = self.tick(cycle)
        interval = self.regs["NP_INTERVAL"]

        def asks(np_last, np_stale):
            return np_stale or np_last is None or tick - np_last >= interval

        ask = asks(c.np_last, c.np_stale)
        if c.np_alt is not None and asks(*c.np_alt) != ask:
            raise Ambiguous(f"CE mark for QP {qpn} depends on a CNP queue outcome still open")
        if c.np_open and not ask:
            raise Ambiguous(f"CE mark for QP {qpn} at cycle {cycle} depends on whether a sweeper visit "
                            f"in cycles {c.visit} came before it")
        if not ask:
            self.counters["CE_SUPP_INTERVAL"] += 1
            return
        full = self.cnp_queue_full()
        if full:
            self.counters["CE_SUPP_FULL"] += 1
        elif full is None:
            self.cnp_open = qpn
            c.np_alt = (c.np_last, c.np_stale)
            c.np_last = tick
            c.np_stale = False
            self._np_written(c, cycle)
        else:
            self.cnp_pushed += 1
            q.cnp_due += 1
            c.np_last = tick
            c.np_stale = False
            self._np_written(c, cycle)

    # Sweeper visits, as far as tests report them. A visit sets np_stale when the age of
    # t_last_cnp, read modulo 2^16 at the visit's stamp, is at least NP_INTERVAL and below 2^15.
    # Only the order of a visit against the QP's marks matters: marks that write the NP fields
    # after it undo it, and the rest of the visit has no effect a read-back can tell apart.

    def _visit_sets(self, c, cycle):
        if c.np_last is None:
            return True
        age = (self.tick(cycle) - c.np_last) % TICK_MOD
        return self.regs["NP_INTERVAL"] <= age < 1 << 15

    def _visit_outcome(self, c, first, last, later=False):
        """Apply a visit taken in cycles first to last, or after them if later is set."""
        outcomes = set()
        if later or (c.np_cycle is not None and c.np_cycle > first):
            outcomes.add(False)
        start = first if c.np_cycle is None else max(first, c.np_cycle)
        for cycle in range(start, last + 1):
            outcomes.add(self._visit_sets(c, cycle))
        if c.np_stale or True not in outcomes:
            return
        if outcomes == {True}:
            c.np_stale = True
            c.np_open = False
        else:
            c.np_open = True

    def _np_written(self, c, cycle):
        """A mark wrote the NP fields; a visit reported earlier may still come at or after it."""
        c.np_cycle = cycle
        c.np_open = False
        if c.visit is not None and c.visit[1] >= cycle:
            self._visit_outcome(c, *c.visit)

    def sweep_visit(self, cycle, qpn, last):
        """The visit of qpn was taken at an edge from cycle to last."""
        if self._hold(qpn, "sweep_visit_held", (cycle, qpn, last)):
            return
        self.sweep_visit_held(cycle, qpn, last)

    def sweep_visit_held(self, cycle, qpn, last, before=None):
        q = self.qps.get(qpn)
        if q is None or q.state == STATE_INVALID or self.fatal:
            return
        c = q.ctx
        c.visit = (cycle, last)
        if before is not None and last > before:
            self._visit_outcome(c, cycle, before, later=True)
        else:
            self._visit_outcome(c, cycle, last)

    def np_expected(self, qpn):
        """np_stale a read-back must show now, or None where a visit leaves it open."""
        q = self.qps.get(qpn)
        if q is None or q.ctx is None or q.ctx.np_open or q.ctx.np_alt is not None:
            return None
        return q.ctx.np_stale

    def settle_cnp(self):
        """At quiescence with the queue drained, a mark still open was suppressed."""
        if self.cnp_open is None:
            return
        if self.cnp_ready_low or self.cnp_pushed != self.cnp_popped:
            raise Ambiguous("CNP queue outcome asked for while requests are still held")
        c = self.qps[self.cnp_open].ctx
        if c is not None and c.np_alt is not None:
            c.np_last, c.np_stale = c.np_alt
            c.np_alt = None
        self.counters["CE_SUPP_FULL"] += 1
        self.cnp_open = None

    def _cnp(self, cycle, qpn):
        q = self.qp(qpn)
        if q.state == STATE_INVALID:
            self.counters["CNP_IGN_INVALID"] += 1
            return
        c = q.ctx
        tick = self.tick(cycle)
        self.catch_up(c, tick)
        if c.t_stage == 0 and tick - c.t_ref < self.regs["HOLDOFF"]:
            self.counters["CNP_IGN_HOLDOFF"] += 1
            return
        self.counters["CNP_HANDLED"] += 1
        # A cut writes its rate at most CUT_FINISH cycles after the CNP's acceptance
        q.finish = max(q.finish or 0, cycle + CUT_FINISH)
        cfg = self.regs
        alpha = c.alpha
        c.rt = c.rc
        c.rc = rate_after_cut(c.rc, alpha, cfg["RATE_MIN"])
        c.alpha_cut = alpha_after_cut(alpha, cfg["ALPHA_GAIN"])
        c.alpha = c.alpha_cut
        c.t_stage = 0
        c.b_stage = 0
        c.byte_count = 0
        c.t_ref = tick
        c.rc_written = c.rc
        self._check_bounds(c)

    def cnp_request_out(self, cycle, qpn):
        if self._hold(qpn, "cnp_request_out", (cycle, qpn)):
            return
        q = self.qps.get(qpn)
        self.cnp_popped += 1
        self.counters["CNP_SENT"] += 1
        if q is not None and q.cnp_due == 0 and self.cnp_open == qpn:
            # The open mark took the spare place
            self.cnp_open = None
            self.cnp_pushed += 1
            if q.ctx is not None:
                q.ctx.np_alt = None
            return
        if q is None or q.cnp_due == 0:
            self.fail(f"cycle {cycle}: CNP request for QP {qpn} that no CE asked for")
            return
        q.cnp_due -= 1

    # Transmit side

    def _node_counts(self, tc, cycle):
        """Nodes surely and possibly held, by the class and by the pool."""
        sure = [0] * TC_COUNT
        maybe = [0] * TC_COUNT
        for q in self.qps.values():
            if q.node is not None:
                sure[q.node.tc] += 1
            if q.deferred is not None:
                maybe[q.deferred.tc] += 1
        for ghost in self.ghosts:
            if ghost.granted:
                sure[ghost.tc] += 1
            else:
                maybe[ghost.tc] += 1
        while self.freed_at and cycle - self.freed_at[0][0] > self.node_free_lag:
            self.freed_at.popleft()
        for _, freed_tc in self.freed_at:
            maybe[freed_tc] += 1
        return sure[tc], maybe[tc], sum(sure), sum(maybe)

    def doorbell(self, cycle, qpn):
        self.counters["DOORBELLS"] += 1
        if qpn >= self.regs["QP_COUNT"]:
            self.counters["DB_INVALID"] += 1
            return
        if self._hold(qpn, "doorbell_held", (cycle, qpn)):
            return
        self.doorbell_held(cycle, qpn)

    def doorbell_held(self, cycle, qpn):
        q = self.qp(qpn)
        if q.deferred is not None:
            raise Ambiguous(f"doorbell for QP {qpn} while an earlier one is unresolved")
        since = self._finish(q, cycle, DOORBELL_FINISH)
        if q.state == STATE_INVALID:
            self.counters["DB_INVALID"] += 1
            return
        if q.state in (STATE_BUSY, STATE_BUSY_DB):
            self.counters["DB_MERGED"] += 1
            q.state = STATE_BUSY_DB
            return
        c = q.ctx
        now = self.now(cycle)
        probe = copy.deepcopy(c)
        self.catch_up(probe, self.tick(cycle))
        if c.t_next >= now:
            due, err = c.t_next, c.t_next_err
        else:
            due, err = now, Fraction(0)
        node = Node(
            qpn,
            q.tc,
            q.incarnation,
            due,
            err,
            allowance(c.rc_written, self.regs),
            allowance(probe.rc, self.regs),
            since=since,
        )
        sure, maybe, pool_sure, pool_maybe = self._node_counts(q.tc, cycle)
        quota = self.regs[f"NODE_QUOTA{q.tc}"]
        pool = self.figures["nodes"]
        if self.doorbell_outcome_open:
            q.deferred = node
        elif sure + maybe < quota and pool_sure + pool_maybe < pool:
            q.node = node
            q.state = STATE_BUSY
        elif sure >= quota or pool_sure >= pool:
            self.counters["DB_RETURNED"] += 1
            q.returns_due += 1
        else:
            q.deferred = node

    def _finish(self, q, cycle, length):
        """Finish cycle of an event of q accepted at cycle, after the QP's previous one."""
        start = cycle if q.finish is None else max(cycle, q.finish)
        q.finish = start + length
        return q.finish

    def doorbell_returned(self, cycle, qpn):
        if self._hold(qpn, "doorbell_returned", (cycle, qpn)):
            return
        q = self.qps.get(qpn)
        if q is not None and q.deferred is not None:
            q.deferred = None
            self.counters["DB_RETURNED"] += 1
            return
        if q is None or q.returns_due == 0:
            self.fail(f"cycle {cycle}: doorbell for QP {qpn} handed back unexpectedly")
            return
        q.returns_due -= 1

    def grant(self, cycle, first_valid, qpn, tag, incarnation, tc, allow, paused=None):
        self.counters["GRANTS"] += 1
        args = (cycle, first_valid, qpn, tag, incarnation, tc, allow, paused)
        if self._hold(qpn, "grant_held", args):
            return
        self.grant_held(*args)

    def grant_held(self, cycle, first_valid, qpn, tag, incarnation, tc, allow, paused):
        q = self.qps.get(qpn)
        where = f"cycle {cycle}: grant QP {qpn} tag {tag} inc {incarnation} tc {tc}"
        if q is not None and q.deferred is not None and q.deferred.incarnation == incarnation:
            q.node = q.deferred
            q.deferred = None
            q.state = STATE_BUSY
        node = None
        if q is not None and q.node is not None and q.node.incarnation == incarnation:
            node = q.node
        else:
            for ghost in self.ghosts:
                if ghost.qpn == qpn and ghost.incarnation == incarnation and not ghost.granted:
                    if first_valid > ghost.destroy_cycle:
                        self.fail(f"{where}: presented at cycle {first_valid}, after its QP's destroy "
                                  f"took effect at cycle {ghost.destroy_cycle}")
                    node = ghost
                    break
        if node is None:
            self.fail(f"{where}: no scheduled node for this QP and incarnation")
            return
        if node.granted:
            self.fail(f"{where}: second grant while one is outstanding")
            return
        node.granted = True
        node.tag = tag
        if tc != node.tc:
            self.fail(f"{where}: class {tc}, node scheduled in class {node.tc}")
        if not node.allow_lo <= allow <= node.allow_hi:
            self.fail(f"{where}: allowance {allow} outside [{node.allow_lo}, {node.allow_hi}]")
        scale = 1 << self.regs["TB_SHIFT"]
        earliest = (node.due - node.due_err) * scale
        if first_valid < -(-earliest.numerator // earliest.denominator) - 1:
            self.fail(
                f"{where}: presented at cycle {first_valid}, due at cycle {float(node.due * scale):.1f}"
            )
        if paused is not None and paused(tc, first_valid):
            self.fail(f"{where}: presented while class {tc} was paused")
        if self.presentation_bound is not None:
            latest = (node.due + node.due_err) * scale
            latest = max(node.since, -(-latest.numerator // latest.denominator))
            latest += self.presentation_bound
            if first_valid > latest:
                self.fail(f"{where}: presented at cycle {first_valid}, more than "
                          f"{self.presentation_bound} cycles after it became eligible")

    def waiting_since(self, cycle, bound):
        """Classes with a node that has been eligible, and not granted, for at least bound cycles."""
        scale = 1 << self.regs["TB_SHIFT"]
        classes = set()
        for q in self.qps.values():
            node = q.node
            if node is None or node.granted or q.deferred is not None:
                continue
            latest = (node.due + node.due_err) * scale
            eligible = max(node.since, -(-latest.numerator // latest.denominator))
            if cycle - eligible >= bound:
                classes.add(node.tc)
        return classes

    def completion(self, cycle, qpn, tag, incarnation, tc, nbytes, more):
        self.counters["COMPLETIONS"] += 1
        if qpn >= self.regs["QP_COUNT"]:
            self.counters["CPL_STRAY"] += 1
            return
        args = (cycle, qpn, tag, incarnation, tc, nbytes, more)
        if self._hold(qpn, "completion_held", args):
            return
        self.completion_held(*args)

    def completion_held(self, cycle, qpn, tag, incarnation, tc, nbytes, more):
        q = self.qp(qpn)
        since = self._finish(q, cycle, COMPLETION_FINISH)
        where = f"cycle {cycle}: completion QP {qpn} tag {tag} inc {incarnation}"
        if q.state not in (STATE_BUSY, STATE_BUSY_DB) or q.incarnation != incarnation:
            self.counters["CPL_STRAY"] += 1
            for ghost in self.ghosts:
                if ghost.qpn == qpn and ghost.incarnation == incarnation and ghost.granted:
                    self.ghosts.remove(ghost)
                    self.freed_at.append((cycle, ghost.tc))
                    return
            self.fail(f"{where}: stray completion without an outstanding grant")
            return
        if q.node is None or not q.node.granted:
            self.fail(f"{where}: completion without an outstanding grant")
            return
        if q.node.tag != tag:
            self.fail(f"{where}: tag differs from the grant's {q.node.tag}")
        cfg = self.regs
        c = q.ctx
        now = self.now(cycle)
        self.catch_up(c, self.tick(cycle))
        c.byte_count += nbytes
        if c.byte_count >= cfg["BYTE_THRESH"]:
            self._byte_firing(c)
            c.byte_count = min(c.byte_count - cfg["BYTE_THRESH"], cfg["BYTE_THRESH"] - 1)
        self._check_bounds(c)
        c.rc_written = c.rc
        floor_time = now - cfg["SLACK"]
        if c.t_next - c.t_next_err >= floor_time:
            base, err = c.t_next, c.t_next_err
        elif c.t_next + c.t_next_err <= floor_time:
            base, err = floor_time, Fraction(0)
        else:
            base = max(c.t_next, floor_time)
            err = c.t_next_err
        step = interval_ticks(nbytes, c.rc, cfg)
        c.t_next = base + step
        c.t_next_err = err + step * PACE_REL_ERR + PACE_ROUND
        if more or q.state == STATE_BUSY_DB:
            q.state = STATE_BUSY
            rate_allow = allowance(c.rc, cfg)
            q.node = Node(qpn, q.tc, q.incarnation, c.t_next, c.t_next_err, rate_allow, rate_allow,
                          since=since)
        else:
            q.state = STATE_IDLE
            self.freed_at.append((cycle, q.node.tc))
            q.node = None

    # Commands

    def command_start(self, cycle, op, qpn, arg, rate):
        cmd = Command(op, qpn, arg, rate, cycle)
        self.command = cmd
        if self.fatal:
            cmd.err = ERR_FATAL
            return cmd
        if op == OP_SCRUB:
            cmd.err = ERR_OK if not self.valid_any() and not self.regs["CTRL"] & 1 else ERR_STATE
            return cmd
        if qpn >= self.regs["QP_COUNT"]:
            cmd.err = ERR_RANGE
            return cmd
        valid = self.qp(qpn).state != STATE_INVALID
        if op == OP_CREATE:
            cmd.err = ERR_EXISTS if valid else ERR_OK
        elif op == OP_MODIFY:
            set_rate = arg >> 9 & 1
            if not valid:
                cmd.err = ERR_INVAL
            elif set_rate and not self.regs["RATE_MIN"] <= rate <= self.regs["RATE_MAX"]:
                cmd.err = ERR_ARG
            else:
                cmd.err = ERR_OK
        else:
            cmd.err = ERR_OK if valid else ERR_INVAL
        return cmd

    def command_cycle(self, cmd, done, stamp):
        """The cycle in the command's window whose stamp is CMD_STAMP, or None."""
        for cycle in range(cmd.start, done + 1):
            if self.stamp_of(cycle) == stamp:
                return cycle
        return None

    def command_done(self, done, err, stamp, words=None):
        """Finish the open command: done is a cycle after DONE was seen set."""
        cmd = self.command
        if cmd is None:
            self.fail(f"cycle {done}: command done without a command")
            return
        where = f"command {cmd.op} QP {cmd.qpn} (cycles {cmd.start}..{done})"
        if err != cmd.err:
            self.fail(f"{where}: error code {err}, expected {cmd.err}")
        at = done
        if cmd.op != OP_SCRUB and cmd.err not in (ERR_RANGE, ERR_FATAL):
            at = self.command_cycle(cmd, done, stamp)
            if at is None:
                self.fail(f"{where}: CMD_STAMP {stamp:#010x} lies outside the command's window")
                at = done
        self.command = None
        self.command_cycle_last = at
        held = sorted(cmd.held, key=lambda item: item[0])
        for cycle, name, args in held:
            if name == "sweep_visit_held" and cycle <= at < args[2]:
                # The visit may come after the command, so the read-back may show either
                self.sweep_visit_held(*args, before=at)
            elif cycle <= at:
                getattr(self, name)(*args)
        self._apply_command(cmd, at, words)
        if cmd.op == OP_DESTROY:
            # A destroy that waited for a fill takes effect after the events replayed ahead of it,
            # so a node scheduled by them may be granted until DONE
            for ghost in self.ghosts:
                if ghost.qpn == cmd.qpn and ghost.destroy_cycle == at and not ghost.granted:
                    ghost.destroy_cycle = done
        for cycle, name, args in held:
            if cycle > at:
                getattr(self, name)(*args)

    def _apply_command(self, cmd, at, words):
        if self.fatal:
            return
        if cmd.op == OP_SCRUB:
            if cmd.err == ERR_OK:
                for q in self.qps.values():
                    q.incarnation = 0
                    q.created = False
                self.store_dirty = False
            return
        if cmd.err == ERR_RANGE:
            return
        q = self.qp(cmd.qpn)
        if cmd.op == OP_READ:
            self._check_read(q, at, words)
            return
        if cmd.err != ERR_OK:
            return
        if cmd.op == OP_CREATE:
            self._create(q, cmd, at)
        elif cmd.op == OP_MODIFY:
            self._modify(q, cmd, at)
        elif cmd.op == OP_DESTROY:
            self._destroy(q, at)

    def _create(self, q, cmd, at):
        if self.store_dirty:
            raise Ambiguous("create after a reset without a scrub: the stored slot is unknown")
        scale = 1 << self.regs["TB_SHIFT"]
        for ghost in [g for g in self.ghosts if g.qpn == q.qpn]:
            if ghost.granted:
                self.fail(f"create of QP {q.qpn} at cycle {at} while its old grant is outstanding")
            earliest = (ghost.due - ghost.due_err) * scale
            if at < -(-earliest.numerator // earliest.denominator) - 1:
                self.fail(f"create of QP {q.qpn} at cycle {at} before its destroyed node fell due "
                          f"at cycle {float(ghost.due * scale):.1f}")
            self.ghosts.remove(ghost)
        cfg = self.regs
        q.state = STATE_IDLE
        q.incarnation ^= 1
        q.tc = cmd.arg & 0x7
        q.created = True
        q.node = None
        q.ctx = Ctx(
            rc=cfg["RATE_INIT"],
            rt=cfg["RATE_INIT"],
            alpha_cut=cfg["ALPHA_INIT"],
            alpha=cfg["ALPHA_INIT"],
            t_stage=0,
            b_stage=0,
            byte_count=0,
            t_ref=self.tick(at),
            np_last=None,
            np_stale=True,
            t_next=self.now(at),
            t_next_err=Fraction(0),
            rc_written=cfg["RATE_INIT"],
        )

    def _modify(self, q, cmd, at):
        self.catch_up(q.ctx, self.tick(at))
        if cmd.arg >> 8 & 1:
            q.tc = cmd.arg & 0x7
        if cmd.arg >> 9 & 1:
            q.ctx.rc = cmd.rate
            q.ctx.rt = cmd.rate
            q.ctx.rc_written = cmd.rate

    def _destroy(self, q, at):
        if q.deferred is not None:
            raise Ambiguous(f"destroy of QP {q.qpn} while a doorbell outcome is open")
        if q.node is not None:
            q.node.destroy_cycle = at
            self.ghosts.append(q.node)
        q.node = None
        q.state = STATE_INVALID

    def _check_read(self, q, at, words):
        value = 0
        for index, word in enumerate(words):
            value |= (word & 0xFFFFFFFF) << (32 * index)
        seen = ctx_unpack(value)
        where = f"read QP {q.qpn} at cycle {at}"
        if value >> CTX_BITS:
            self.fail(f"{where}: bits above the context are set")
        if q.state == STATE_INVALID:
            if not q.created and value != 0:
                self.fail(f"{where}: never created since the scrub, read {value:#x}, expected 0")
            elif seen["state"] != STATE_INVALID or seen["incarnation"] != q.incarnation:
                self.fail(
                    f"{where}: state {seen['state']} inc {seen['incarnation']}, "
                    f"expected INVALID inc {q.incarnation}"
                )
            return
        probe = copy.deepcopy(q.ctx)
        tick = self.tick(at)
        self.catch_up(probe, tick)
        why = self.compare(seen, q, probe, at)
        if why and probe.np_alt is not None:
            probe.np_last, probe.np_stale = probe.np_alt
            why = self.compare(seen, q, probe, at)
        if why:
            self.fail(f"{where}: {why}")

    def compare(self, seen, q, c, at):
        """Why a read-back differs from the caught-up model context, or None."""
        tick = self.tick(at)
        expect = {
            "state": q.state,
            "incarnation": q.incarnation,
            "tc": q.tc,
            "rc": c.rc,
            "rt": c.rt,
            "alpha_cut": c.alpha_cut,
            "t_stage": c.t_stage,
            "b_stage": c.b_stage,
            "byte_count": c.byte_count,
            "t_ref": c.t_ref % TICK_MOD,
            "t_last_cnp": 0 if c.np_last is None else c.np_last % TICK_MOD,
        }
        for name, value in expect.items():
            if seen[name] != value:
                return f"{name} is {seen[name]:#x}, expected {value:#x}"
        if not seen["rc"] or not self.regs["RATE_MIN"] <= seen["rc"] <= seen["rt"] <= self.regs["RATE_MAX"]:
            return "rate bounds broken"
        # The sweeper may set np_stale once the age reaches the interval
        age = None if c.np_last is None else tick - c.np_last
        if self.visits_tracked and not c.np_open and seen["np_stale"] != c.np_stale:
            return (f"np_stale is {seen['np_stale']}, expected {int(c.np_stale)} (last CNP request at "
                    f"cycle {c.np_cycle}, last visit in cycles {c.visit})")
        if c.np_stale and not seen["np_stale"]:
            return "np_stale is 0, expected 1"
        if not c.np_stale and seen["np_stale"] and age < self.regs["NP_INTERVAL"]:
            return f"np_stale is 1 while the CNP age {age} is below the interval"
        # The sweeper may raise an old t_next up to now - SLACK
        unit = 1 << 16
        low = (c.t_next - c.t_next_err) * unit - 1
        high = (c.t_next + c.t_next_err) * unit + 1
        high = max(high, (self.now(at) - self.regs["SLACK"]) * unit)
        offset = (seen["t_next"] - int(low)) % STAMP_MOD
        if offset > high - int(low):
            return (
                f"t_next is {seen['t_next']:#010x}, expected {int(c.t_next * unit) % STAMP_MOD:#010x} "
                f"(window {int(low) % STAMP_MOD:#010x}..{int(high) % STAMP_MOD:#010x})"
            )
        return None

    # Quiescence checks

    def check_counters(self, seen):
        """Compare counters read at quiescence and check the two equations."""
        self.settle_cnp()
        for name in COUNTERS:
            if name in ("CACHE_HITS", "CACHE_MISSES", "EVICTIONS", "SWEEP_VISITS"):
                continue
            if seen[name] != self.counters[name] & 0xFFFFFFFF:
                self.fail(f"counter {name} is {seen[name]}, expected {self.counters[name]}")
        queued = self.cnp_pushed - self.cnp_popped
        suppressed = seen["CE_SUPP_INTERVAL"] + seen["CE_SUPP_FULL"] + seen["CE_SUPP_INVALID"]
        if seen["CE_RX"] != seen["CNP_SENT"] + suppressed + queued:
            self.fail(f"CE_RX {seen['CE_RX']} != CNP_SENT + suppressed {suppressed} + queued {queued}")
        handled = seen["CNP_HANDLED"] + seen["CNP_IGN_INVALID"] + seen["CNP_IGN_HOLDOFF"]
        if seen["CNP_RX"] != handled:
            self.fail(f"CNP_RX {seen['CNP_RX']} != handled + ignored {handled}")

    def outstanding(self):
        """Expectations not yet met, as (QP, what) pairs."""
        left = []
        for q in self.qps.values():
            if q.cnp_due:
                left.append((q.qpn, f"{q.cnp_due} CNP requests"))
            if q.returns_due:
                left.append((q.qpn, f"{q.returns_due} doorbell hand-backs"))
            if q.deferred is not None:
                left.append((q.qpn, "doorbell neither scheduled nor handed back"))
            if q.node is not None:
                left.append((q.qpn, "grant outstanding" if q.node.granted else "node not granted"))
        for ghost in self.ghosts:
            if ghost.granted:
                left.append((ghost.qpn, "stray completion of a destroyed QP"))
        return left
