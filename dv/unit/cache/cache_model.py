"""Reference model of the per-QP context for the cache unit testbench.

Every timer and byte firing is applied one at a time, and events are applied
in acceptance order (seq, then port rank). The pacer's interval is the exact
quotient, so the testbench compares t_next within the pacer's tolerance.
"""

from dataclasses import dataclass, field, replace

MASK16 = 0xFFFF
MASK32 = 0xFFFFFFFF
INVALID, IDLE, BUSY, BUSY_DB = 0, 1, 2, 3
TSTAGE_MAX = 1023
BSTAGE_MAX = 15
ALPHA_MAX = 1023


class Layout:
    """Packed SystemVerilog struct, fields listed from the most significant."""

    def __init__(self, fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            if isinstance(value, Layout):
                raise TypeError(name)
            word = (word << width) | (int(value) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        shift = self.width
        for name, width in self.fields:
            shift -= width
            values[name] = (word >> shift) & ((1 << width) - 1)
        return values


CTX = Layout([
    ("t_last_cnp", 16), ("np_stale", 1),
    ("rc", 20), ("rt", 20), ("alpha_cut", 10), ("t_stage", 10), ("b_stage", 4),
    ("byte_count", 24), ("t_ref", 16),
    ("state", 2), ("incarnation", 1), ("tc", 3), ("t_next", 32),
])
FEV = Layout([("kind", 3), ("qpn", 18), ("stamp", 32), ("seq", 12),
              ("set_tc", 1), ("tc", 3), ("set_rate", 1), ("rate", 20)])
NODE = Layout([("qpn", 18), ("tc", 3), ("incarnation", 1), ("allowance", 16), ("due", 32)])
CMD_RSP = Layout([("err", 4), ("ctx", CTX.width)])
CNT = Layout([(name, 1) for name in (
    "ce_rx", "cnp_sent", "ce_supp_interval", "ce_supp_full", "ce_supp_invalid", "cnp_rx",
    "cnp_handled", "cnp_ign_invalid", "cnp_ign_holdoff", "rx_range_drop", "rx_other",
    "doorbell", "db_merged", "db_returned", "db_invalid", "grant", "completion", "cpl_stray",
    "cache_hit", "cache_miss", "eviction", "sweep_visit")])

FEV_CE, FEV_CNP, FEV_CREATE, FEV_MODIFY, FEV_DESTROY, FEV_READ = range(6)
CMD_OK, CMD_ERR_RANGE, CMD_ERR_INVAL, CMD_ERR_EXISTS, CMD_ERR_ARG, CMD_ERR_STATE = range(6)
RANK = {"rx": 0, "cpl": 1, "db": 2, "sweep": 3, "cmd": 4}


@dataclass
class Config:
    tb_shift: int = 2
    timer: int = 64
    alpha_gain: int = 4
    stage_f: int = 5
    rate_ai: int = 0x400
    rate_hai: int = 0x1000
    rate_min: int = 0x100
    rate_max: int = 0xFFFFF
    qp_count: int = 1 << 14
    np_interval: int = 32
    holdoff: int = 16
    rate_init: int = 0xFFFFF
    alpha_init: int = 1023
    byte_thresh: int = 0x100000
    tpb: int = 0x00030000
    slack: int = 0
    grant_bytes: int = 4096
    allow_min: int = 64

    def recip(self):
        shift = max(0, (self.timer - 1).bit_length())
        mul = -(-(1 << (16 + shift)) // self.timer)
        return mul | (shift << 17)

    def packed(self):
        layout = Layout([
            ("enable", 1), ("tb_shift", 4), ("timer", 16), ("timer_recip", 32),
            ("alpha_gain", 4), ("stage_f", 10), ("rate_ai", 20), ("rate_hai", 20),
            ("rate_min", 20), ("rate_max", 20), ("qp_count", 19), ("ctx_base", 40),
            ("np_interval", 16), ("holdoff", 16), ("rate_init", 20), ("alpha_init", 10),
            ("byte_thresh", 24), ("tpb", 32), ("slack", 16), ("grant_bytes", 16),
            ("allow_min", 16), ("cnp_tc", 3), ("sweep_interval", 24), ("quantum", 128),
            ("node_quota", 104)])
        values = dict(self.__dict__)
        values.update(enable=1, timer_recip=self.recip(), ctx_base=0, cnp_tc=7,
                      sweep_interval=96, quantum=0, node_quota=0)
        return layout.pack(values), layout.width


@dataclass
class Context:
    t_last_cnp: int = 0
    np_stale: int = 0
    rc: int = 0
    rt: int = 0
    alpha_cut: int = 0
    t_stage: int = 0
    b_stage: int = 0
    byte_count: int = 0
    t_ref: int = 0
    state: int = INVALID
    incarnation: int = 0
    tc: int = 0
    t_next: int = 0
    # cache-only hold copy and the pacer tolerance carried in t_next
    t_cut: int = 0
    cut_live: int = 0
    slop: int = 0

    def as_dict(self):
        return {name: getattr(self, name) for name, _ in CTX.fields}


def age(now, then):
    return (now - then) & MASK16


def stamp_before(first, second):
    distance = (second - first) & MASK32
    return distance != 0 and not (distance >> 31)


def recovery(ctx, cfg):
    t_past = ctx.t_stage > cfg.stage_f
    b_past = ctx.b_stage > cfg.stage_f
    raised = ctx.rt
    if t_past and b_past:
        raised = ctx.rt + cfg.rate_hai
    elif t_past or b_past:
        raised = ctx.rt + cfg.rate_ai
    raised = min(raised, cfg.rate_max)
    ctx.rt = raised
    ctx.rc = (ctx.rc + raised) >> 1


def catch_up(ctx, now, cfg):
    firings = age(now, ctx.t_ref) // cfg.timer
    for _ in range(firings):
        ctx.t_stage = min(TSTAGE_MAX, ctx.t_stage + 1)
        recovery(ctx, cfg)
    ctx.t_ref = (ctx.t_ref + firings * cfg.timer) & MASK16


def alpha_now(ctx, cfg):
    alpha = ctx.alpha_cut
    for _ in range(ctx.t_stage):
        if alpha == 0:
            break
        alpha -= (alpha + (1 << cfg.alpha_gain) - 1) >> cfg.alpha_gain
    return alpha


def cut(ctx, now, cfg):
    catch_up(ctx, now, cfg)
    alpha = alpha_now(ctx, cfg)
    ctx.rt = ctx.rc
    ctx.rc = max(cfg.rate_min, ctx.rc - ((ctx.rc * alpha) >> 11))
    ctx.alpha_cut = min(ALPHA_MAX, alpha + ((1024 - alpha) >> cfg.alpha_gain))
    ctx.t_stage = ctx.b_stage = ctx.byte_count = 0
    ctx.t_ref = now


def allowance(rc, cfg):
    return max(cfg.allow_min, (rc * cfg.grant_bytes) >> 20)


def interval(nbytes, rc, cfg):
    # gv_pacer saturates the interval at half the stamp wrap
    return min((nbytes * cfg.tpb << 12) // rc, 0x7FFFFFFF)


@dataclass
class Event:
    key: tuple
    kind: str
    qpn: int
    stamp: int
    args: dict = field(default_factory=dict)


class Model:
    """Applies accepted events in order and lists what each QP should produce."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.ctx = {}
        self.cnp = {}
        self.lane_t = {}
        self.responses = []
        self.counts = {}

    def get(self, qpn):
        return self.ctx.setdefault(qpn, Context())

    def count(self, name):
        self.counts[name] = self.counts.get(name, 0) + 1

    def apply(self, ev):
        getattr(self, "on_" + ev.kind)(ev)

    # Lane F
    def on_ce(self, ev):
        ctx = self.get(ev.qpn)
        now = ev.stamp >> 16
        if ctx.state == INVALID:
            self.count("ce_supp_invalid")
        elif ctx.np_stale or age(now, ctx.t_last_cnp) >= self.cfg.np_interval:
            if ev.args.get("full", 0):
                self.count("ce_supp_full")
            else:
                self.cnp.setdefault(ev.qpn, []).append(ev.key)
                ctx.t_last_cnp = now
                ctx.np_stale = 0
        else:
            self.count("ce_supp_interval")

    def on_cnp(self, ev):
        ctx = self.get(ev.qpn)
        now = ev.stamp >> 16
        if ctx.state == INVALID:
            self.count("cnp_ign_invalid")
        elif ctx.cut_live and age(now, ctx.t_cut) < self.cfg.holdoff:
            self.count("cnp_ign_holdoff")
        else:
            self.count("cnp_handled")
            ctx.t_cut, ctx.cut_live = now, 1
            cut(ctx, now, self.cfg)

    def on_cmd(self, ev):
        ctx = self.get(ev.qpn)
        now = ev.stamp >> 16
        op = ev.args["op"]
        err = CMD_OK
        if op == FEV_CREATE:
            if ctx.state != INVALID:
                err = CMD_ERR_EXISTS
                catch_up(ctx, now, self.cfg)
            else:
                fresh = Context(t_last_cnp=0, np_stale=1, rc=self.cfg.rate_init,
                                rt=self.cfg.rate_init, alpha_cut=self.cfg.alpha_init,
                                t_ref=now, state=IDLE, incarnation=ctx.incarnation ^ 1,
                                tc=ev.args.get("tc", 0), t_next=ev.stamp, t_cut=now,
                                cut_live=1)
                self.ctx[ev.qpn] = ctx = fresh
            shown = replace(ctx)
        elif op == FEV_MODIFY:
            if ctx.state == INVALID:
                err = CMD_ERR_INVAL
            else:
                catch_up(ctx, now, self.cfg)
                if ev.args.get("set_rate"):
                    ctx.rc = ctx.rt = ev.args["rate"]
                if ev.args.get("set_tc"):
                    ctx.tc = ev.args["tc"]
            shown = replace(ctx)
        elif op == FEV_DESTROY:
            if ctx.state == INVALID:
                err = CMD_ERR_INVAL
            else:
                if ctx.state in (BUSY, BUSY_DB):
                    self.lane_t.setdefault(ev.qpn, []).append(("tomb_ins", ctx.incarnation))
                ctx.state = INVALID
            shown = replace(ctx)
        else:
            shown = replace(ctx)
            if ctx.state == INVALID:
                err = CMD_ERR_INVAL
            else:
                catch_up(shown, now, self.cfg)
        self.responses.append((ev.qpn, op, err, shown))

    # Lane T
    def on_cpl(self, ev):
        ctx = self.get(ev.qpn)
        args = ev.args
        out = self.lane_t.setdefault(ev.qpn, [])
        if ctx.state not in (BUSY, BUSY_DB) or ctx.incarnation != args["incarnation"]:
            self.count("cpl_stray")
            out.append(("free", args["tag"]))
            out.append(("tomb_clr", args["incarnation"]))
            return
        cfg = self.cfg
        now = ev.stamp >> 16
        catch_up(ctx, now, cfg)
        total = ctx.byte_count + args["bytes"]
        if total >= cfg.byte_thresh:
            ctx.b_stage = min(BSTAGE_MAX, ctx.b_stage + 1)
            recovery(ctx, cfg)
            total -= cfg.byte_thresh
            total = min(total, cfg.byte_thresh - 1)
        ctx.byte_count = total
        floor_stamp = ((((ev.stamp >> 16) - cfg.slack) & MASK16) << 16) | (ev.stamp & MASK16)
        base = floor_stamp if stamp_before(ctx.t_next, floor_stamp) else ctx.t_next
        step = interval(args["bytes"], ctx.rc, cfg)
        ctx.t_next = (base + step) & MASK32
        ctx.slop += (step >> 10) + 2
        if args["more"] or ctx.state == BUSY_DB:
            ctx.state = BUSY
            out.append(("insert", args["tag"], ctx.tc, ctx.incarnation, allowance(ctx.rc, cfg),
                        ctx.t_next, ctx.slop))
        else:
            ctx.state = IDLE
            out.append(("free", args["tag"]))

    def on_db(self, ev):
        ctx = self.get(ev.qpn)
        out = self.lane_t.setdefault(ev.qpn, [])
        if ctx.state == INVALID:
            self.count("db_invalid")
        elif ctx.state == IDLE:
            if ev.args.get("no_node"):
                self.count("db_returned")
                out.append(("return",))
            else:
                ctx.state = BUSY
                due = ctx.t_next if stamp_before(ev.stamp, ctx.t_next) else ev.stamp
                out.append(("insert_db", ctx.tc, ctx.incarnation, allowance(ctx.rc, self.cfg),
                            due, ctx.slop))
        else:
            self.count("db_merged")
            if ctx.state == BUSY:
                ctx.state = BUSY_DB

    def on_sweep(self, ev):
        ctx = self.get(ev.qpn)
        if ctx.state == INVALID:
            return
        cfg = self.cfg
        now = ev.stamp >> 16
        catch_up(ctx, now, cfg)
        floor_stamp = (((now - cfg.slack) & MASK16) << 16) | (ev.stamp & MASK16)
        if stamp_before(ctx.t_next, floor_stamp):
            ctx.t_next = floor_stamp
            ctx.slop = 0
        if ctx.cut_live and age(now, ctx.t_cut) >= cfg.holdoff:
            ctx.cut_live = 0
        if not ctx.np_stale and age(now, ctx.t_last_cnp) >= cfg.np_interval:
            ctx.np_stale = 1
