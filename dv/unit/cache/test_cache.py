"""Context cache unit tests: resident and missing contexts, both lanes, commands.

The testbench plays the intake, gv_cmd, the wheel and the transmit engine, keeps
the backing store in a cocotbext-axi RAM, and checks every QP's outputs and
final context against cache_model.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiRam

from cache_model import (CMD_OK, CMD_RSP, CNT, CTX, FEV, FEV_CE, FEV_CNP, FEV_CREATE,
                         FEV_DESTROY, FEV_MODIFY, FEV_READ, NODE, RANK, Config, Event, Model,
                         stamp_before)

SLOT_BYTES = 32

# Build figures, set from the DUT's port widths in setup()
BUILD = {"qpn_bits": 14, "set_bits": 8, "node_bits": 10}


def use_build(dut):
    large = len(dut.i_cpl_tag) == 12
    BUILD.update(qpn_bits=18 if large else 14, set_bits=10 if large else 8,
                 node_bits=len(dut.i_cpl_tag))


def qpn_in_set(set_index, upper):
    """QPN whose fold lands in the given set (set = low ^ upper)."""
    return (upper << BUILD["set_bits"]) | (set_index ^ upper)


def field(signal, index, width):
    return (int(signal.value) >> (index * width)) & ((1 << width) - 1)


class CacheTb:
    def __init__(self, dut, cfg, seed=1):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(seed)
        self.cycle = 0
        self.events = []
        self.rx_queue = []
        self.rx_head = None
        self.rx_intake = False
        self.rx_ready_low = 0
        self.cmd_queue = []
        self.cmd_head = None
        self.cpl_queue = []
        self.db_queue = []
        self.sweep_queue = []
        self.cnp_out = {}
        self.lane_t_out = {}
        self.responses = []
        self.counts = {name: 0 for name, _ in CNT.fields}
        self.free_tags = list(range(1 << BUILD["node_bits"]))
        self.node_of_tag = {}
        self.grantable = []
        self.granted = set()
        self.cnp_full = 0
        self.alloc_ok = 1
        self.ins_ready_prob = 1.0
        self.dbr_ready_prob = 1.0
        self.hold_seen = 0
        self.max_rx_wait = 0
        self.order_hold_cycles = 0
        self.read_latency = None
        self.ar_times = []
        self.read_waits = []
        trace = os.environ.get("CACHE_TRACE")
        self.trace_qpn = int(trace, 0) if trace else None

    # Set-up
    async def start(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        self.ram = AxiRam(AxiBus.from_prefix(dut, "axi"), dut.i_clk, dut.i_rst_n,
                          reset_active_level=False, size=(1 << BUILD["qpn_bits"]) * SLOT_BYTES)
        for interface in (self.ram.write_if, self.ram.read_if):
            interface.log.setLevel("WARNING")
        packed, width = self.cfg.packed()
        assert width == len(dut.i_cfg), f"cfg width {width} != {len(dut.i_cfg)}"
        dut.i_cfg.value = packed
        for name in ("i_rx_ev_valid", "i_rx_accept", "i_cmd_ev_valid", "i_cpl_valid", "i_db_valid",
                     "i_sweep_valid", "i_cnp_full", "i_tomb_full", "i_scrub_req", "i_rebuild",
                     "i_rx_ev", "i_cmd_ev", "i_cpl_qpn", "i_cpl_tag", "i_cpl_incarnation",
                     "i_cpl_tc", "i_cpl_bytes", "i_cpl_more", "i_db_qpn", "i_sweep_qpn",
                     "i_alloc_tag"):
            getattr(dut, name).value = 0
        dut.i_alloc_ok.value = 1
        dut.i_ins_ready.value = 3
        dut.i_dbr_ready.value = 1
        self.drive_time()
        dut.i_rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            self.drive_time()
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.run())
        while True:
            await RisingEdge(dut.i_clk)
            if not int(dut.o_init_busy.value):
                break

    def stamp(self, cycle=None):
        cycle = self.cycle if cycle is None else cycle
        shift = self.cfg.tb_shift
        tick = (cycle >> shift) & 0xFFFF
        frac = ((cycle & ((1 << shift) - 1)) << (16 - shift)) & 0xFFFF
        return (tick << 16) | frac

    def key(self, rank, cycle=None):
        cycle = self.cycle if cycle is None else cycle
        return (cycle, RANK[rank])

    def drive_time(self):
        self.dut.i_stamp.value = self.stamp()

    # Per-cycle driver and monitor
    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            # The sequence and the hold are registers: read them once the edge has settled
            await Timer(1, unit="ps")
            self.drive_time()
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        rng = self.rng
        # The intake hands an event to lane F in the cycle the port takes it, stamped and
        # keyed with the block's sequence. The port follows the cache's registered credit, and
        # it takes nothing during an order hold or in the cycle after a command raised its hold.
        seq = int(dut.o_seq.value)
        order_hold = int(dut.o_order_hold.value)
        self.order_hold_cycles += order_hold
        ready = int(dut.o_rx_ev_ready.value) and not self.hold_seen and not order_hold
        if self.rx_intake and not self.hold_seen and not order_hold:
            self.rx_ready_low += int(not ready)
        dut.i_rx_accept.value = 0
        self.rx_head = None
        if ready and self.rx_queue:
            kind, qpn = self.rx_queue.pop(0)
            self.rx_head = (kind, qpn, self.cycle, seq)
            dut.i_rx_accept.value = 1
            dut.i_rx_ev.value = FEV.pack({"kind": kind, "qpn": qpn, "stamp": self.stamp(),
                                          "seq": seq})
        dut.i_rx_ev_valid.value = int(self.rx_head is not None)

        # Commands are stamped in the cycle they are taken
        if self.cmd_head is None and self.cmd_queue:
            self.cmd_head = self.cmd_queue.pop(0)
        if self.cmd_head is not None:
            op, qpn, args = self.cmd_head
            dut.i_cmd_ev.value = FEV.pack({"kind": op, "qpn": qpn, "stamp": self.stamp(),
                                           "seq": seq, **args})
        dut.i_cmd_ev_valid.value = int(self.cmd_head is not None)

        if self.cpl_queue:
            qpn, tag, inc, tc, nbytes, more = self.cpl_queue[0]
            dut.i_cpl_qpn.value = qpn
            dut.i_cpl_tag.value = tag
            dut.i_cpl_incarnation.value = inc
            dut.i_cpl_tc.value = tc
            dut.i_cpl_bytes.value = nbytes
            dut.i_cpl_more.value = more
        dut.i_cpl_valid.value = int(bool(self.cpl_queue))
        if self.db_queue:
            dut.i_db_qpn.value = self.db_queue[0]
        dut.i_db_valid.value = int(bool(self.db_queue))
        if self.sweep_queue:
            dut.i_sweep_qpn.value = self.sweep_queue[0]
        dut.i_sweep_valid.value = int(bool(self.sweep_queue))

        dut.i_cnp_full.value = self.cnp_full
        dut.i_alloc_ok.value = int(self.alloc_ok and bool(self.free_tags))
        dut.i_alloc_tag.value = self.free_tags[0] if self.free_tags else 0
        ins_ready = 0
        for port in range(2):
            if rng.random() < self.ins_ready_prob:
                ins_ready |= 1 << port
        dut.i_ins_ready.value = ins_ready
        dut.i_dbr_ready.value = int(rng.random() < self.dbr_ready_prob)

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        self.hold_seen = int(dut.o_rx_hold.value)
        if int(dut.i_rx_ev_valid.value) and int(dut.o_rx_ev_ready.value):
            kind, qpn, first, _ = self.rx_head
            self.max_rx_wait = max(self.max_rx_wait, cycle - first)
            name = "ce" if kind == FEV_CE else "cnp"
            self.events.append(Event((first, RANK["rx"]), name, qpn, self.stamp(first),
                                     {"full": 0}))
            self.rx_head = None
        if int(dut.i_cmd_ev_valid.value) and int(dut.o_cmd_ev_ready.value):
            op, qpn, args = self.cmd_head
            self.events.append(Event(self.key("cmd"), "cmd", qpn, self.stamp(),
                                     {"op": op, **args}))
            self.cmd_head = None
        if int(dut.i_cpl_valid.value) and int(dut.o_cpl_ready.value):
            qpn, tag, inc, tc, nbytes, more = self.cpl_queue.pop(0)
            self.events.append(Event(self.key("cpl"), "cpl", qpn, self.stamp(),
                                     {"tag": tag, "incarnation": inc, "bytes": nbytes,
                                      "more": more}))
        if int(dut.i_db_valid.value) and int(dut.o_db_ready.value):
            qpn = self.db_queue.pop(0)
            self.events.append(Event(self.key("db"), "db", qpn, self.stamp(),
                                     {"no_node": int(not self.alloc_ok)}))
        if int(dut.i_sweep_valid.value) and int(dut.o_sweep_ready.value):
            qpn = self.sweep_queue.pop(0)
            self.events.append(Event(self.key("sweep"), "sweep", qpn, self.stamp()))

        # Context reads, for the slow store
        if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
            self.ar_times.append(cycle)
        if int(dut.axi_rvalid.value) and int(dut.axi_rready.value) and self.ar_times:
            self.read_waits.append(cycle - self.ar_times.pop(0))

        # Outputs
        if int(dut.o_cnp_push.value):
            self.cnp_out.setdefault(int(dut.o_cnp_qpn.value), []).append(cycle)
        if int(dut.o_alloc_valid.value) and int(dut.i_alloc_ok.value):
            self.free_tags.pop(0)
        for port in range(2):
            if (int(dut.o_ins_valid.value) >> port) & 1 and (int(dut.i_ins_ready.value) >> port) & 1:
                node = NODE.unpack(field(dut.o_ins_node, port, NODE.width))
                tag = field(dut.o_ins_tag, port, BUILD["node_bits"])
                self.node_of_tag[tag] = node
                self.grantable.append(tag)
                entry = ("insert", tag, node) if port == 0 else ("insert_db", tag, node)
                self.lane_t_out.setdefault(node["qpn"], []).append(entry)
        if int(dut.o_free_valid.value):
            tag = int(dut.o_free_tag.value)
            node = self.node_of_tag.pop(tag)
            self.granted.discard(tag)
            self.free_tags.append(tag)
            self.lane_t_out.setdefault(node["qpn"], []).append(("free", tag))
        if int(dut.o_tomb_clr_valid.value):
            self.lane_t_out.setdefault(int(dut.o_tomb_clr_qpn.value), []).append(
                ("tomb_clr", int(dut.o_tomb_clr_inc.value)))
        if int(dut.o_tomb_ins_valid.value):
            self.lane_t_out.setdefault(int(dut.o_tomb_ins_qpn.value), []).append(
                ("tomb_ins", int(dut.o_tomb_ins_inc.value)))
        if int(dut.o_dbr_valid.value) and int(dut.i_dbr_ready.value):
            self.lane_t_out.setdefault(int(dut.o_dbr_qpn.value), []).append(("return",))
        if int(dut.o_cmd_rsp_valid.value):
            rsp = CMD_RSP.unpack(int(dut.o_cmd_rsp.value))
            self.responses.append((rsp["err"], CTX.unpack(rsp["ctx"])))
        for port in ("o_cnt_f", "o_cnt_t", "o_cnt_l"):
            value = CNT.unpack(int(getattr(dut, port).value))
            for name, bit in value.items():
                self.counts[name] += bit
        assert not int(dut.o_fatal.value), "fatal error in the miss unit"
        if self.trace_qpn is not None:
            self.trace_internal(cycle)

    # Transmit engine: grant inserted nodes and answer with completions
    def grant_some(self, more_prob=0.5, prob=0.3):
        if self.grantable and self.rng.random() < prob:
            tag = self.grantable.pop(self.rng.randrange(len(self.grantable)))
            node = self.node_of_tag[tag]
            nbytes = self.rng.randint(0, node["allowance"])
            more = int(self.rng.random() < more_prob)
            self.granted.add(tag)
            self.cpl_queue.append((node["qpn"], tag, node["incarnation"], node["tc"], nbytes,
                                   more))

    def stall_memory(self, busy=0.3):
        """Random pauses on every AXI channel of the backing store."""
        def pauses():
            while True:
                yield self.rng.random() < busy
        for channel in (self.ram.read_if.ar_channel, self.ram.read_if.r_channel,
                        self.ram.write_if.aw_channel, self.ram.write_if.w_channel,
                        self.ram.write_if.b_channel):
            channel.set_pause_generator(pauses())

    def slow_reads(self, latency):
        """Every context read answers no earlier than latency cycles after its AR."""
        self.read_latency = latency

        def pauses():
            while True:
                yield not (self.ar_times and self.cycle - self.ar_times[0] >= self.read_latency)
        self.ram.read_if.r_channel.set_pause_generator(pauses())

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)

    async def command(self, op, qpn, **args):
        before = len(self.responses)
        self.cmd_queue.append((op, qpn, args))
        for _ in range(5000):
            await RisingEdge(self.dut.i_clk)
            if len(self.responses) > before:
                return self.responses[before]
        raise AssertionError(f"command {op} on QPN {qpn:#x} got no response")

    async def drain(self, limit=20000):
        """Finish every grant with no more work and wait for quiet lanes."""
        for _ in range(limit):
            await RisingEdge(self.dut.i_clk)
            while self.grantable:
                tag = self.grantable.pop(0)
                node = self.node_of_tag[tag]
                self.granted.add(tag)
                self.cpl_queue.append((node["qpn"], tag, node["incarnation"], node["tc"],
                                       self.rng.randint(0, node["allowance"]), 0))
            busy = (self.rx_queue or self.rx_head
                    or self.cpl_queue or self.db_queue
                    or self.sweep_queue or self.cmd_queue or self.cmd_head or self.node_of_tag)
            if not busy:
                await self.cycles(60)
                if not self.grantable and not self.node_of_tag:
                    return
        cache = self.dut.u_cache
        state = {
            "rx": (len(self.rx_queue), self.rx_head), "cpl": self.cpl_queue[:3],
            "db": self.db_queue[:3], "sweep": self.sweep_queue[:3],
            "cmd": (self.cmd_queue[:2], self.cmd_head), "nodes": len(self.node_of_tag),
            "f_compare": int(cache.u_lane_f.compare_valid_r.value),
            "cmd_block": int(cache.u_lane_f.cmd_block_r.value),
            "cmd_parked": int(cache.u_lane_f.cmd_parked_r.value),
            "cut_count": int(cache.u_cut_path.count_r.value),
            "main_compare": int(cache.u_main.u_lane_t.compare_valid_r.value),
            "main_window": int(cache.u_main.u_lane_t.window_valid_r.value),
            "light_compare": int(cache.u_lane_light.compare_valid_r.value),
            "light_issue": int(cache.u_lane_light.issue_valid_r.value),
            "fill_state": int(cache.u_lane_light.fill_state_r.value),
            "fill_valid": int(cache.fill_valid.value),
            "park_valid": int(cache.park_valid.value), "park_ready": int(cache.park_ready.value),
            "rpl_valid": int(cache.rpl_valid.value), "rpl_ready": int(cache.rpl_ready.value),
            "mem_idle": int(self.dut.o_mem_idle.value),
        }
        self.dut._log.error(f"drain timeout: {state}")
        raise AssertionError("lanes did not drain")

    # Checking
    def check(self, qpns):
        model = Model(self.cfg)
        errors = []
        cursor = {}
        for ev in sorted(self.events, key=lambda event: event.key):
            model.apply(ev)
            self.compare_lane_t(model, ev.qpn, cursor, errors)
        for qpn in set(model.cnp) | set(self.cnp_out):
            expected = len(model.cnp.get(qpn, []))
            seen = len(self.cnp_out.get(qpn, []))
            if expected != seen:
                errors.append(f"QPN {qpn:#x}: {seen} CNP requests, model {expected}")
        for qpn in set(self.lane_t_out) | set(model.lane_t):
            if len(self.lane_t_out.get(qpn, [])) != cursor.get(qpn, 0):
                errors.append(f"QPN {qpn:#x}: {len(self.lane_t_out.get(qpn, []))} lane T "
                              f"outputs, model {cursor.get(qpn, 0)}")
        if len(model.responses) != len(self.responses):
            errors.append(f"{len(self.responses)} responses, model {len(model.responses)}")
        for (qpn, op, err, ctx), (got_err, got) in zip(model.responses, self.responses):
            if err != got_err:
                errors.append(f"QPN {qpn:#x} op {op}: error {got_err}, model {err}")
                continue
            want = ctx.as_dict()
            for name in want:
                if name == "t_next":
                    diff = (got[name] - want[name]) & 0xFFFFFFFF
                    diff = min(diff, 0x100000000 - diff)
                    if diff > ctx.slop:
                        errors.append(f"QPN {qpn:#x} op {op}: t_next {got[name]:#x}, "
                                      f"model {want[name]:#x}")
                elif got[name] != want[name]:
                    errors.append(f"QPN {qpn:#x} op {op}: {name} {got[name]:#x}, model "
                                  f"{want[name]:#x}")
        for name, value in model.counts.items():
            if self.counts[name] != value:
                errors.append(f"counter {name}: {self.counts[name]}, model {value}")
        lookups = sum(1 for ev in self.events if ev.kind in ("ce", "cnp", "cmd", "cpl", "db",
                                                              "sweep"))
        if self.counts["cache_hit"] + self.counts["cache_miss"] != lookups:
            errors.append(f"hits {self.counts['cache_hit']} + misses "
                          f"{self.counts['cache_miss']} != {lookups} events")
        # Every accepted event has left its quarter count
        counts = int(self.dut.u_cache.u_dispatch.u_order.count_r.value)
        if counts:
            errors.append(f"order counts not empty after the drain: {counts:#x}")
        for error in errors[:40]:
            self.dut._log.error(error)
        if errors and os.environ.get("CACHE_TRACE"):
            self.trace(int(os.environ["CACHE_TRACE"], 0))
        assert not errors, f"{len(errors)} mismatches"

    def compare_lane_t(self, model, qpn, cursor, errors):
        expected = model.lane_t.get(qpn, [])
        seen = self.lane_t_out.get(qpn, [])
        position = cursor.get(qpn, 0)
        while position < len(expected):
            want = expected[position]
            if position >= len(seen):
                errors.append(f"QPN {qpn:#x}: missing lane T output {want[0]}")
                position += 1
                continue
            got = seen[position]
            ctx = model.get(qpn)
            if want[0] != got[0]:
                errors.append(f"QPN {qpn:#x}: lane T output {got[0]}, model {want[0]}")
            elif want[0] == "insert":
                _, tag, tc, inc, allow, t_next, slop = want
                node = got[2]
                if (got[1], node["tc"], node["incarnation"], node["allowance"]) != (tag, tc, inc,
                                                                                   allow):
                    errors.append(f"QPN {qpn:#x}: insert {got[1]} {node}, model {want}")
                if not self.near(node["due"], t_next, slop):
                    errors.append(f"QPN {qpn:#x}: due {node['due']:#x}, model {t_next:#x}")
                ctx.t_next, ctx.slop = node["due"], 0
            elif want[0] == "insert_db":
                _, tc, inc, allow, due, slop = want
                node = got[2]
                if (node["tc"], node["incarnation"], node["allowance"]) != (tc, inc, allow):
                    errors.append(f"QPN {qpn:#x}: doorbell insert {node}, model {want}")
                if not self.near(node["due"], due, slop):
                    errors.append(f"QPN {qpn:#x}: doorbell due {node['due']:#x}, model {due:#x}")
                if stamp_before(due, ctx.t_next) or due == ctx.t_next:
                    ctx.t_next, ctx.slop = node["due"], 0
            elif want != got:
                errors.append(f"QPN {qpn:#x}: lane T output {got}, model {want}")
            position += 1
        cursor[qpn] = position

    def trace_internal(self, cycle):
        cache = self.dut.u_cache
        if int(cache.evict_valid.value) and int(cache.evict_qpn.value) == self.trace_qpn:
            ctx = CTX.unpack(int(cache.evict_ctx.value))
            self.dut._log.info(f"cycle {cycle} evict {ctx}")
        if int(cache.fill_ready.value) and int(cache.fill_qpn.value) == self.trace_qpn:
            ctx = CTX.unpack(int(cache.fill_ctx.value))
            self.dut._log.info(f"cycle {cycle} fill {ctx}")

    def trace(self, qpn):
        """Print one QP's accepted events and lane T outputs for debugging."""
        for ev in sorted(self.events, key=lambda event: event.key):
            if ev.qpn == qpn:
                self.dut._log.info(f"event {ev.key} {ev.kind} {ev.args}")
        for entry in self.lane_t_out.get(qpn, []):
            self.dut._log.info(f"output {entry}")
        self.dut._log.info(f"cnp pushes at {self.cnp_out.get(qpn, [])}")

    @staticmethod
    def near(got, want, slop):
        diff = (got - want) & 0xFFFFFFFF
        return min(diff, 0x100000000 - diff) <= slop


async def setup(dut, cfg=None, seed=1):
    seed += int(os.environ.get("CACHE_SEED", "0")) * 1000
    use_build(dut)
    dut._log.info(f"build: {BUILD}")
    cfg = cfg or Config()
    cfg.qp_count = 1 << BUILD["qpn_bits"]
    tb = CacheTb(dut, cfg, seed)
    await tb.start()
    return tb


@cocotb.test()
async def test_create_read(dut):
    """Create QPs that miss, read them back, destroy one, and check the errors."""
    tb = await setup(dut)
    qpns = [3, 0x155, 0x2AA, qpn_in_set(7, 1), qpn_in_set(7, 2)]
    for qpn in qpns:
        err, _ = await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
        assert err == CMD_OK
    await tb.command(FEV_CREATE, qpns[0], tc=1)
    await tb.cycles(40)
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    await tb.command(FEV_DESTROY, qpns[1])
    await tb.command(FEV_READ, qpns[1])
    await tb.command(FEV_MODIFY, qpns[2], set_rate=1, rate=0x8000, set_tc=1, tc=5)
    await tb.command(FEV_READ, qpns[2])
    await tb.command(FEV_READ, (1 << BUILD["qpn_bits"]) - 1)
    tb.check(qpns)


@cocotb.test()
async def test_notification_point(dut):
    """CE and CNP streams on a few resident QPs, back to back on one QP as well."""
    tb = await setup(dut, seed=2)
    qpns = [5, 9, 0x101, 0x1234]
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=2)
    for _ in range(600):
        qpn = tb.rng.choice(qpns + [0x777])
        kind = FEV_CNP if tb.rng.random() < 0.3 else FEV_CE
        tb.rx_queue.append((kind, qpn))
    tb.rx_queue.extend([(FEV_CE, 5)] * 40 + [(FEV_CNP, 9)] * 40)
    await tb.drain()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)
    assert tb.max_rx_wait <= 3, f"receive events waited {tb.max_rx_wait} cycles"


@cocotb.test()
async def test_transmit_loop(dut):
    """Doorbells, grants and completions in a closed loop with sweeps and CNPs."""
    tb = await setup(dut, Config(byte_thresh=6000, slack=4), seed=3)
    qpns = [qpn_in_set(set_index, 3) for set_index in range(6)] + [11, 12]
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    for step in range(3000):
        if tb.rng.random() < 0.2:
            tb.db_queue.append(tb.rng.choice(qpns))
        if tb.rng.random() < 0.05:
            tb.rx_queue.append((FEV_CNP, tb.rng.choice(qpns)))
        if step % 97 == 0:
            tb.sweep_queue.append(tb.rng.choice(qpns))
        tb.grant_some()
        await RisingEdge(dut.i_clk)
    await tb.drain()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)


@cocotb.test()
async def test_misses_and_evictions(dut):
    """Twenty QPs over three sets: every lane misses, fills evict, replays keep order."""
    tb = await setup(dut, Config(byte_thresh=5000, holdoff=4), seed=4)
    qpns = [qpn_in_set(set_index, upper) for set_index in (1, 2, 3)
            for upper in range(1, 8)][:20]
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    for step in range(4000):
        roll = tb.rng.random()
        if roll < 0.25:
            kind = FEV_CNP if tb.rng.random() < 0.3 else FEV_CE
            tb.rx_queue.append((kind, tb.rng.choice(qpns)))
        elif roll < 0.35:
            tb.db_queue.append(tb.rng.choice(qpns))
        elif roll < 0.37:
            tb.sweep_queue.append(tb.rng.choice(qpns))
        if step % 500 == 250:
            qpn = tb.rng.choice(qpns)
            tb.cmd_queue.append((FEV_MODIFY, qpn, {"set_rate": 1, "rate": 0x20000}))
        tb.grant_some(more_prob=0.4)
        await RisingEdge(dut.i_clk)
    await tb.drain()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)
    assert tb.counts["eviction"] > 0, "no eviction happened"


@cocotb.test()
async def test_destroy_busy(dut):
    """Destroy a QP with a grant out: tombstone, stray completion, create again."""
    tb = await setup(dut, seed=5)
    qpn = 0x42
    await tb.command(FEV_CREATE, qpn, tc=4)
    tb.db_queue.append(qpn)
    await tb.cycles(60)
    assert tb.grantable, "doorbell did not schedule the QP"
    tag = tb.grantable.pop(0)
    node = tb.node_of_tag[tag]
    await tb.command(FEV_DESTROY, qpn)
    tb.cpl_queue.append((qpn, tag, node["incarnation"], node["tc"], 100, 1))
    await tb.cycles(60)
    await tb.command(FEV_CREATE, qpn, tc=4)
    tb.db_queue.append(qpn)
    tb.rx_queue.append((FEV_CE, qpn))
    await tb.drain()
    await tb.command(FEV_READ, qpn)
    tb.check([qpn])


@cocotb.test()
async def test_backpressure(dut):
    """Full CNP queue, no free nodes and a slow wheel."""
    tb = await setup(dut, seed=6)
    qpns = [21, 22, 23]
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn)
    tb.cnp_full = 1
    tb.alloc_ok = 0
    for qpn in qpns:
        tb.rx_queue.append((FEV_CE, qpn))
        tb.db_queue.append(qpn)
    await tb.cycles(100)
    for ev in tb.events:
        if ev.kind == "ce":
            ev.args["full"] = 1
    tb.cnp_full = 0
    tb.alloc_ok = 1
    tb.ins_ready_prob = 0.3
    tb.dbr_ready_prob = 0.3
    for step in range(1500):
        if tb.rng.random() < 0.3:
            tb.db_queue.append(tb.rng.choice(qpns))
        tb.grant_some(more_prob=0.6, prob=0.5)
        await RisingEdge(dut.i_clk)
    tb.ins_ready_prob = 1.0
    tb.dbr_ready_prob = 1.0
    await tb.drain()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)


@cocotb.test()
async def test_resident_throughput(dut):
    """Resident contexts: receive events every cycle and completions at full rate."""
    tb = await setup(dut, Config(byte_thresh=20000, holdoff=16), seed=7)
    cnp_share = float(os.environ.get("CACHE_CNP_SHARE", "0.02"))
    qpns = list(range(1, 65))
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    for qpn in qpns:
        tb.db_queue.append(qpn)
    await tb.cycles(200)

    # One idle-line CNP: cycles from lane F acceptance to the RP write
    cut_path = dut.u_cache.u_cut_path
    tb.rx_queue.append((FEV_CNP, 64))
    start = None
    latency = None
    for _ in range(100):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if start is None and tb.events and tb.events[-1].kind == "cnp":
            start = tb.events[-1].key[0]
        if start is not None and int(cut_path.o_rp_we.value):
            latency = tb.cycle - start
            break
    assert latency is not None, "cut never written"
    dut._log.info(f"CNP acceptance to RP write: {latency} cycles")

    # The receive intake adds up to two cycles in front of lane F
    assert latency + 2 <= 20, f"CNP to new rate takes {latency + 2} cycles, target 20"

    window = 2000
    first = len(tb.events)
    blocked = 0
    stalls = {}
    for _ in range(window):
        if len(tb.rx_queue) < 2:
            kind = FEV_CNP if tb.rng.random() < cnp_share else FEV_CE
            tb.rx_queue.append((kind, tb.rng.choice(qpns)))
        while len(tb.cpl_queue) < 2 and tb.grantable:
            tb.grant_some(more_prob=0.98, prob=1.0)
        if tb.rng.random() < 0.2:
            tb.db_queue.append(tb.rng.choice(qpns))
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if int(dut.i_rx_ev_valid.value) and not int(dut.o_rx_ev_ready.value):
            blocked += 1
        if os.environ.get("CACHE_STALLS"):
            lane_f = dut.u_cache.u_lane_f
            lane_t = dut.u_cache.u_main.u_lane_t
            waiting = int(lane_t.window_valid_r.value) != 0
            for name, value in (("no_cut_room", not int(lane_f.cut_room.value)),
                                ("main_idle", waiting and not int(lane_t.issue.value)),
                                ("cut_idle", int(dut.u_cache.u_cut_path.count_r.value) != 0
                                 and not int(dut.u_cache.u_cut_path.pop.value))):
                if value:
                    stalls[name] = stalls.get(name, 0) + 1
    assert tb.order_hold_cycles == 0, "order hold with every context resident"
    taken = tb.events[first:]
    receive = sum(1 for ev in taken if ev.kind in ("ce", "cnp"))
    completions = sum(1 for ev in taken if ev.kind == "cpl")
    dut._log.info(f"{window} cycles: {receive} receive events, {completions} completions, "
                  f"receive blocked {blocked} cycles")
    if stalls:
        dut._log.info(f"stall cycles {stalls}")
    await tb.drain()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)
    assert blocked == 0, f"receive events back-pressured for {blocked} cycles"
    assert completions >= 0.9 * window, f"only {completions} completions in {window} cycles"


@cocotb.test()
async def test_set_thrash(dut):
    """Sixteen QPs in one set and eight in another, slow memory, destroy and create."""
    tb = await setup(dut, Config(byte_thresh=4000, holdoff=2, np_interval=8), seed=8)
    tb.stall_memory(0.4)
    qpns = [qpn_in_set(9, upper) for upper in range(1, 17)]
    qpns += [qpn_in_set(10, upper) for upper in range(1, 9)]
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    for step in range(5000):
        roll = tb.rng.random()
        if roll < 0.3:
            kind = FEV_CNP if tb.rng.random() < 0.3 else FEV_CE
            tb.rx_queue.append((kind, tb.rng.choice(qpns)))
        elif roll < 0.45:
            tb.db_queue.append(tb.rng.choice(qpns))
        elif roll < 0.48:
            tb.sweep_queue.append(tb.rng.choice(qpns))
        if step % 400 == 200:
            qpn = tb.rng.choice(qpns)
            tb.cmd_queue.append((FEV_DESTROY, qpn, {}))
            tb.cmd_queue.append((FEV_CREATE, qpn, {"tc": 3}))
        if step % 700 == 100:
            tb.cmd_queue.append((FEV_READ, tb.rng.choice(qpns), {}))
        tb.grant_some(more_prob=0.5)
        await RisingEdge(dut.i_clk)
    await tb.drain(limit=40000)
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)
    assert tb.counts["eviction"] > 50, "too few evictions"


@cocotb.test()
async def test_back_to_back_cuts(dut):
    """HOLDOFF 0: every CNP of one QP cuts, back to back and between its completions."""
    tb = await setup(dut, Config(holdoff=0, byte_thresh=3000, rate_min=0x10), seed=9)
    qpn = 0x33
    await tb.command(FEV_CREATE, qpn, tc=1)
    tb.db_queue.append(qpn)
    await tb.cycles(40)
    tb.rx_queue.extend([(FEV_CNP, qpn)] * 24)
    for step in range(600):
        if step % 50 == 0:
            tb.rx_queue.extend([(FEV_CNP, qpn)] * 4)
        tb.grant_some(more_prob=0.9, prob=0.5)
        await RisingEdge(dut.i_clk)
    await tb.drain()
    await tb.command(FEV_READ, qpn)
    tb.check([qpn])
    assert tb.counts["cnp_handled"] >= 70, f"only {tb.counts['cnp_handled']} cuts"


# Lane F pushes a CNP three cycles after it takes it, the cut issues a cycle later, and its cut
# stage presents the RP write eight cycles after the issue
CUT_WRITE_IDLE = 4 + 8
# A follower issued in its predecessor's write cycle takes that result
FORWARD_DISTANCE = 8


async def cut_runs(tb, qpn, other, gap, lengths, reads=None, taken=None):
    """Runs of CNPs of one QP every gap cycles, the cycles between filled with CE marks of another
    QP. Returns the lane F to RP write latencies of each run's cuts, by run length. The cut path's
    RP reads and the cycles lane F took the CNPs in go to reads and taken, by run length."""
    cut_path = tb.dut.u_cache.u_cut_path
    latencies = {}
    for length in lengths:
        for _ in range(length):
            tb.rx_queue.append((FEV_CNP, qpn))
            tb.rx_queue.extend([(FEV_CE, other)] * (gap - 1))
        first = len(tb.events)
        writes = []
        read_count = 0
        for _ in range(length * gap + 40):
            await RisingEdge(tb.dut.i_clk)
            await ReadOnly()
            if int(cut_path.o_rp_we.value) and not int(cut_path.o_tx_we.value):
                writes.append(tb.cycle)
            read_count += int(cut_path.o_rp_re.value)
        if reads is not None:
            reads[length] = read_count
        cnps = [ev.key[0] for ev in tb.events[first:] if ev.kind == "cnp"]
        if taken is not None:
            taken[length] = cnps
        assert len(cnps) == len(writes) == length, \
            f"gap {gap}, run of {length}: {len(cnps)} CNPs, {len(writes)} cuts"
        assert all(later - earlier == gap for earlier, later in zip(cnps, cnps[1:])), \
            f"gap {gap}, run of {length}: CNPs taken in cycles {cnps}"
        latencies[length] = [write - taken for taken, write in zip(cnps, writes)]
    return latencies


@cocotb.test()
async def test_cut_chain_spacing(dut):
    """TB_SHIFT 0, TIMER 1, HOLDOFF 0: runs of 16 CNPs of one QP every g cycles (g = 2 to 10), the
    cycles between filled with CE marks of another QP, so that g timer firings lie between two cuts,
    and runs of 1 to 24 CNPs in consecutive cycles (one firing). Every cut must be written 12 cycles
    after lane F takes its CNP, as on an idle line, and the contexts must match the model. A
    follower chains up to g = 7 and takes its predecessor's result at g = 8, and neither reads RP,
    so a run reads RP once for its first cut up to g = 8 and once per cut beyond."""
    tb = await setup(dut, Config(tb_shift=0, timer=1, holdoff=0, stage_f=1, rate_ai=0x2000,
                                 rate_min=0x10, np_interval=0), seed=18)
    qpn, other = 0x21, 0x22
    for number in (qpn, other):
        await tb.command(FEV_CREATE, number, tc=1)
    await tb.cycles(20)
    latencies = {}
    reads = {}
    for gap in (2, 3, 4, 5, 6, 7, 8, 9, 10):
        run_reads = {}
        runs = await cut_runs(tb, qpn, other, gap, [16], reads=run_reads)
        latencies[gap] = sorted(set(runs[16]))
        reads[gap] = run_reads[16]
    consecutive_reads = {}
    consecutive = await cut_runs(tb, qpn, other, 1, range(1, 25), reads=consecutive_reads)
    await tb.drain()
    for number in (qpn, other):
        await tb.command(FEV_READ, number)
    tb.check([qpn, other])
    dut._log.info(f"cut latencies from lane F by CNP spacing: {latencies}, RP reads: {reads}")
    assert all(set(values) == {CUT_WRITE_IDLE} for values in latencies.values()), \
        f"late cuts: {latencies}"
    late = {length: values for length, values in consecutive.items()
            if set(values) != {CUT_WRITE_IDLE}}
    assert not late, f"late cuts of CNPs in consecutive cycles, by run length: {late}"
    want_reads = {gap: 1 if gap <= FORWARD_DISTANCE else 16 for gap in reads}
    assert reads == want_reads, f"RP reads per run of 16 cuts {reads}, want {want_reads}"
    assert set(consecutive_reads.values()) == {1}, \
        f"RP reads per run of consecutive cuts: {consecutive_reads}"


@cocotb.test()
async def test_cut_chain_consecutive(dut):
    """TB_SHIFT 4, TIMER 64, HOLDOFF 0: runs of 1 to 24 CNPs of one QP in consecutive cycles, so
    no timer firing lies between two cuts. Every cut must be written 12 cycles after lane F takes
    its CNP, and the contexts must match the model."""
    tb = await setup(dut, Config(tb_shift=4, timer=64, holdoff=0, stage_f=1, rate_ai=0x2000,
                                 rate_min=0x10, np_interval=0), seed=19)
    qpn, other = 0x21, 0x22
    for number in (qpn, other):
        await tb.command(FEV_CREATE, number, tc=1)
    await tb.cycles(20)
    reads = {}
    consecutive = await cut_runs(tb, qpn, other, 1, range(1, 25), reads=reads)
    await tb.drain()
    for number in (qpn, other):
        await tb.command(FEV_READ, number)
    tb.check([qpn, other])
    late = {length: values for length, values in consecutive.items()
            if set(values) != {CUT_WRITE_IDLE}}
    assert not late, f"late cuts of CNPs in consecutive cycles, by run length: {late}"
    assert set(reads.values()) == {1}, f"RP reads per run of chained cuts: {reads}"


async def distance_seven(dut, tb_shift, timer, firings, seed):
    """Pairs of CNPs of one QP exactly seven cycles apart, each pair well clear of the one
    before, with a CE mark of another QP ahead of every other pair so that both phases of the
    tick occur. The second cut is pushed while the first is in pipe stage 6 and may chain seven
    cycles behind it. Both cuts of every pair must be written 12 cycles after lane F takes their
    CNPs, and the firing counts between the stamps must cover the list given."""
    tb = await setup(dut, Config(tb_shift=tb_shift, timer=timer, holdoff=0, stage_f=1,
                                 rate_ai=0x2000, rate_min=0x10, np_interval=0), seed=seed)
    qpn, other = 0x21, 0x22
    for number in (qpn, other):
        await tb.command(FEV_CREATE, number, tc=1)
    await tb.cycles(20)
    cut_path = dut.u_cache.u_cut_path
    seen = set()
    for pair in range(8):
        if pair % 2:
            tb.rx_queue.append((FEV_CE, other))
        taken = {}
        runs = await cut_runs(tb, qpn, other, 7, [2], taken=taken)
        first, second = taken[2]
        age = ((second >> tb_shift) - (first >> tb_shift)) & 0xFFFF
        seen.add(age // timer)
        assert runs[2] == [CUT_WRITE_IDLE, CUT_WRITE_IDLE], \
            f"TB_SHIFT {tb_shift}, TIMER {timer}, {age // timer} firings: CNPs taken in " \
            f"cycles {taken[2]} written {runs[2]} cycles later"
    await tb.drain()
    for number in (qpn, other):
        await tb.command(FEV_READ, number)
    tb.check([qpn, other])
    dut._log.info(f"TB_SHIFT {tb_shift}, TIMER {timer}: firings between the stamps {sorted(seen)}")
    assert seen == set(firings), f"firings between the stamps {sorted(seen)}, want {firings}"


# Seven cycles hold seven ticks at TB_SHIFT 0 and three or four at TB_SHIFT 1, so with TIMER at
# least 1 the firings between the stamps are 7, 3, 2, 1 or 0 at TB_SHIFT 0 and 3 or 4 at TB_SHIFT
# 1. Five and six firings cannot lie between CNPs seven cycles apart.
@cocotb.test()
async def test_cut_distance_seven_timer_1(dut):
    """TB_SHIFT 0, TIMER 1: seven firings."""
    await distance_seven(dut, 0, 1, [7], seed=31)


@cocotb.test()
async def test_cut_distance_seven_timer_2(dut):
    """TB_SHIFT 0, TIMER 2: three firings."""
    await distance_seven(dut, 0, 2, [3], seed=32)


@cocotb.test()
async def test_cut_distance_seven_timer_3(dut):
    """TB_SHIFT 0, TIMER 3: two firings."""
    await distance_seven(dut, 0, 3, [2], seed=33)


@cocotb.test()
async def test_cut_distance_seven_timer_4(dut):
    """TB_SHIFT 0, TIMER 4: one firing."""
    await distance_seven(dut, 0, 4, [1], seed=34)


@cocotb.test()
async def test_cut_distance_seven_timer_8(dut):
    """TB_SHIFT 0, TIMER 8: no firing."""
    await distance_seven(dut, 0, 8, [0], seed=35)


@cocotb.test()
async def test_cut_distance_seven_half_tick(dut):
    """TB_SHIFT 1, TIMER 1: three or four firings, by the phase of the first CNP."""
    await distance_seven(dut, 1, 1, [3, 4], seed=36)


async def way_groups(tb, qpns):
    """QPs by the cache way of their line, from the RP write of one cut of each."""
    cut_path = tb.dut.u_cache.u_cut_path
    set_bits = len(cut_path.o_rp_wline) - 2
    groups = {}
    for qpn in qpns:
        tb.rx_queue.append((FEV_CNP, qpn))
        way = None
        for _ in range(30):
            await RisingEdge(tb.dut.i_clk)
            await ReadOnly()
            if int(cut_path.o_rp_we.value) and not int(cut_path.o_tx_we.value):
                way = int(cut_path.o_rp_wline.value) >> set_bits
        assert way is not None, f"no cut written for QP {qpn:#x}"
        groups.setdefault(way, []).append(qpn)
    return groups


@cocotb.test()
async def test_cut_stream_oldest_first(dut):
    """TB_SHIFT 0, TIMER 1, HOLDOFF 0: a handled CNP in every cycle for 3,000 cycles, each of one of
    four QPs that share a cache way, picked at random. Sweeper visits of a fifth, idle QP of that way
    now and then book an RP write that keeps the cut path off the bank for a cycle (two when the
    visit's RP read wins the bank), so cuts queue up behind each other. A follower's k is at most the
    cycles between its CNP and its predecessor's, and dmin(k) <= max(1, k), so in acceptance order
    every cut is ready by its turn. With the oldest ready cut first, the cuts must issue in
    acceptance order, no issue cycle may be lost with a cut queued apart from the visits' cycles,
    o_rx_ready must stay high and the contexts must match the model."""
    tb = await setup(dut, Config(tb_shift=0, timer=1, holdoff=0, stage_f=1, rate_ai=0x2000,
                                 rate_min=0x10, np_interval=0), seed=41)
    created = list(range(0x40, 0x51))
    for qpn in created:
        await tb.command(FEV_CREATE, qpn, tc=1)
    await tb.cycles(20)
    groups = await way_groups(tb, created)
    way, members = max(groups.items(), key=lambda item: len(item[1]))
    assert len(members) >= 5, f"no cache way holds five of the QPs: {groups}"
    qpns, idle = members[:4], members[4]
    await tb.cycles(40)

    cut_path = dut.u_cache.u_cut_path
    seq_mask = (1 << len(cut_path.o_leave_seq)) - 1
    handled = tb.counts["cnp_handled"]
    first = len(tb.events)
    visits = 0
    lost = 0
    order_breaks = []
    last_seq = None
    tb.rx_intake = True
    for step in range(3000):
        if len(tb.rx_queue) < 2:
            tb.rx_queue.append((FEV_CNP, tb.rng.choice(qpns)))
        if step % 200 == 100 and step < 2500:
            tb.sweep_queue.append(idle)
            visits += 1
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if int(cut_path.o_leave_valid.value):
            seq = int(cut_path.o_leave_seq.value)
            if last_seq is not None and not 0 < ((seq - last_seq) & seq_mask) <= seq_mask >> 1:
                order_breaks.append((tb.cycle, last_seq, seq))
            last_seq = seq
        elif int(cut_path.window_valid.value):
            lost += 1
    tb.rx_intake = False
    await tb.drain()
    sent = sum(1 for ev in tb.events[first:] if ev.kind == "cnp")
    for qpn in qpns + [idle]:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns + [idle])
    dut._log.info(f"way {way}, QPs {[hex(qpn) for qpn in qpns]}, idle {idle:#x}: {visits} visits, "
                  f"{lost} issue cycles lost with a cut queued, o_rx_ready low in "
                  f"{tb.rx_ready_low} cycles, {len(order_breaks)} cuts out of acceptance order")
    assert not order_breaks, f"cuts out of acceptance order (cycle, last, next): {order_breaks[:5]}"
    assert lost <= 2 * visits, f"{lost} issue cycles lost with a cut queued, {visits} visits"
    assert tb.rx_ready_low == 0, f"o_rx_ready low in {tb.rx_ready_low} cycles"
    assert tb.counts["cnp_handled"] == handled + sent, \
        f"{tb.counts['cnp_handled'] - handled} of {sent} CNPs handled"


@cocotb.test()
async def test_cnp_latency_busy(dut):
    """CNP to the RP write when a completion of the same QP is still in lane T."""
    tb = await setup(dut, Config(byte_thresh=20000, holdoff=16), seed=7)
    qpns = list(range(1, 65))
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    for qpn in qpns:
        tb.db_queue.append(qpn)
    await tb.cycles(200)
    cut_path = dut.u_cache.u_cut_path

    # Busy line: a completion of the same QP is in lane T when the CNP arrives
    for _ in range(200):
        if tb.grantable:
            break
        await tb.cycles(1)
    assert tb.grantable, "no node to grant for the busy-line measurement"
    tag = tb.grantable.pop(0)
    node = tb.node_of_tag[tag]
    busy_qpn = node["qpn"]
    tb.granted.add(tag)
    mark = len(tb.events)
    tb.cpl_queue.append((busy_qpn, tag, node["incarnation"], node["tc"], 64, 1))
    for _ in range(50):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if any(ev.kind == "cpl" and ev.qpn == busy_qpn for ev in tb.events[mark:]):
            break
    tb.rx_queue.append((FEV_CNP, busy_qpn))
    start = None
    busy_latency = None
    for _ in range(200):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if start is None and tb.events and tb.events[-1].kind == "cnp":
            start = tb.events[-1].key[0]
        if start is not None and int(cut_path.o_rp_we.value):
            busy_latency = tb.cycle - start
            break
    assert busy_latency is not None, "busy-line cut never written"
    dut._log.info(f"CNP acceptance to RP write, line busy in lane T: {busy_latency} cycles")
    assert busy_latency + 2 <= 20, f"CNP to new rate on a busy line takes {busy_latency + 2} cycles, target 20"
    await tb.drain()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)


async def slow_memory_order(dut, latency, seed):
    """One QP waits for a slow read while resident traffic runs on every cycle."""
    tb = await setup(dut, Config(byte_thresh=3000, holdoff=4), seed=seed)
    target = qpn_in_set(5, 1)
    neighbours = [qpn_in_set(5, upper) for upper in range(2, 10)]
    resident = [qpn_in_set(set_index, 1) for set_index in (20, 21, 22, 23)]
    qpns = [target] + neighbours + resident
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    for qpn in resident:
        tb.db_queue.append(qpn)
    await tb.cycles(200)
    tb.slow_reads(latency)

    # Events of the waiting QP, spread over the read and beyond half the sequence wrap
    plan = {0: ("rx", FEV_CNP), 150: ("rx", FEV_CE), 400: ("db", None), 700: ("sweep", None),
            2300: ("rx", FEV_CNP), 2600: ("rx", FEV_CE), 3100: ("db", None),
            4200: ("cmd", None), latency + 200: ("rx", FEV_CNP), latency + 400: ("rx", FEV_CE)}
    for step in range(latency + 3000):
        if step in plan:
            port, kind = plan[step]
            if port == "rx":
                tb.rx_queue.append((kind, target))
            elif port == "db":
                tb.db_queue.append(target)
            elif port == "sweep":
                tb.sweep_queue.append(target)
            else:
                tb.cmd_queue.append((FEV_MODIFY, target, {"set_rate": 1, "rate": 0x30000}))
        if len(tb.rx_queue) < 2:
            kind = FEV_CNP if tb.rng.random() < 0.1 else FEV_CE
            tb.rx_queue.append((kind, tb.rng.choice(resident)))
        tb.grant_some(more_prob=0.7, prob=0.5)
        await RisingEdge(dut.i_clk)
    await tb.drain(limit=latency + 20000)
    tb.read_latency = 0
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)
    dut._log.info(f"read waits up to {max(tb.read_waits)} cycles, order hold for "
                  f"{tb.order_hold_cycles} cycles")
    assert max(tb.read_waits) >= latency, "no read was as slow as asked"
    assert tb.order_hold_cycles > 0, "the sequence never reached the waiting event"


@cocotb.test()
async def test_slow_memory_5k(dut):
    """Reads of 5,000 cycles: per-QP order across the sequence wrap, with order holds."""
    await slow_memory_order(dut, 5000, seed=11)


@cocotb.test()
async def test_slow_memory_40k(dut):
    """Reads of 40,000 cycles: a hold lasts until the read returns, nothing is lost."""
    await slow_memory_order(dut, 40000, seed=12)


@cocotb.test()
async def test_command_beside_receive(dut):
    """A receive event of the QP taken at the port in the cycle lane F takes a command."""
    tb = await setup(dut, Config(holdoff=2, np_interval=1), seed=13)
    qpn = qpn_in_set(9, 2)
    await tb.command(FEV_CREATE, qpn, tc=2)
    ops = [FEV_DESTROY, FEV_CREATE, FEV_MODIFY, FEV_DESTROY, FEV_CREATE, FEV_READ]
    for op in ops:
        before = len(tb.responses)
        args = {"set_rate": 1, "rate": 0x40000} if op == FEV_MODIFY else {}
        tb.cmd_queue.append((op, qpn, args))
        for _ in range(400):
            if not tb.rx_queue:
                tb.rx_queue.append((FEV_CE if tb.rng.random() < 0.6 else FEV_CNP, qpn))
            await RisingEdge(dut.i_clk)
            if len(tb.responses) > before:
                break
        assert len(tb.responses) > before, f"command {op} got no response"
    tb.rx_queue.clear()
    await tb.drain()
    await tb.command(FEV_READ, qpn)
    tb.check([qpn])


@cocotb.test()
async def test_transmit_beside_ce_mark(dut):
    """A completion or doorbell taken in the cycle of a CE mark of its QP, then a CNP and a CE.

    The completion or doorbell passes the mark, so the CNP behind them never waits at the
    intake head and the receive port stays ready.
    """
    tb = await setup(dut, Config(byte_thresh=20000, holdoff=16), seed=15)
    qpns = list(range(1, 17))
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    for qpn in qpns:
        tb.db_queue.append(qpn)
    await tb.cycles(200)
    tb.rx_intake = True
    tb.rx_ready_low = 0

    for round_index in range(40):
        for _ in range(200):
            if tb.grantable:
                break
            await tb.cycles(1)
        assert tb.grantable, "no node to complete"
        if round_index % 2 == 0:
            tag = tb.grantable.pop(tb.rng.randrange(len(tb.grantable)))
            node = tb.node_of_tag[tag]
            qpn = node["qpn"]
            tb.granted.add(tag)
            tb.cpl_queue.append((qpn, tag, node["incarnation"], node["tc"], 64, 1))
        else:
            qpn = tb.rng.choice(qpns)
            tb.db_queue.append(qpn)
        other = tb.rng.choice([other for other in qpns if other != qpn])
        tb.rx_queue.extend([(FEV_CE, qpn), (FEV_CNP, qpn), (FEV_CE, qpn), (FEV_CE, other)])
        await tb.cycles(tb.rng.randrange(30, 50))
    await tb.drain()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)

    # Both kinds were taken at their port in the cycle of the CE mark
    marks = {(ev.key[0], ev.qpn) for ev in tb.events if ev.kind == "ce"}
    beside = {kind: sum(1 for ev in tb.events if ev.kind == kind and (ev.key[0], ev.qpn) in marks)
              for kind in ("cpl", "db")}
    dut._log.info(f"beside a CE mark: {beside}, receive port low for {tb.rx_ready_low} cycles")
    assert beside["cpl"] >= 15 and beside["db"] >= 15, f"too few events beside a mark: {beside}"
    assert tb.rx_ready_low == 0, f"receive port low for {tb.rx_ready_low} cycles"


def order_views(signal):
    """(QPN, sequence) of the valid entries of a packed array of order views."""
    width = 1 + 18 + 12 + 3
    value = int(signal.value)
    entries = []
    for index in range(len(signal) // width):
        view = (value >> (index * width)) & ((1 << width) - 1)
        if view >> (width - 1):
            entries.append(((view >> 15) & ((1 << 18) - 1), (view >> 3) & 0xFFF))
    return entries


@cocotb.test()
async def test_command_passes_waiting_cut(dut):
    """A command issues past an older cut that waits for a completion of its own QP.

    The cut leaves the queue while the command is still on its way through the cut path, so
    the command must answer with the context it read, not with the one the cut read.
    """
    tb = await setup(dut, Config(holdoff=0, byte_thresh=3000), seed=14)
    qpns = [qpn_in_set(set_index, 1) for set_index in range(30, 42)]
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    for qpn in qpns:
        tb.db_queue.append(qpn)
    await tb.cycles(100)

    # Every issue of the cut path, to count the cuts issued behind a command
    cut_path = dut.u_cache.u_cut_path
    issues = []

    async def watch():
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if int(cut_path.pop.value):
                # Lane F admits one command at a time, so an issuing command is the last one taken
                command = int(cut_path.head_cmd.value)
                op = [ev for ev in tb.events if ev.kind == "cmd"][-1].args["op"] if command else None
                issues.append((tb.cycle, op))

    watcher = cocotb.start_soon(watch())
    for _ in range(80):
        for _ in range(200):
            if tb.grantable:
                break
            await tb.cycles(1)
        assert tb.grantable, "no node to complete"
        tag = tb.grantable.pop(tb.rng.randrange(len(tb.grantable)))
        node = tb.node_of_tag[tag]
        waiting = node["qpn"]
        tb.granted.add(tag)
        # The completion fires a byte stage, so the cut behind it waits for its RP write
        tb.cpl_queue.append((waiting, tag, node["incarnation"], node["tc"], 3000, 1))
        await tb.cycles(tb.rng.randrange(0, 3))
        tb.rx_queue.append((FEV_CNP, waiting))
        await tb.cycles(tb.rng.randrange(0, 3))
        target = tb.rng.choice([qpn for qpn in qpns if qpn != waiting])
        tb.cmd_queue.append((FEV_DESTROY, target, {}))
        tb.cmd_queue.append((FEV_CREATE, target, {"tc": 2}))
        tb.db_queue.append(target)
        await tb.cycles(tb.rng.randrange(20, 40))
    await tb.drain()
    watcher.kill()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)
    destroys = [cycle for cycle, op in issues if op == FEV_DESTROY]
    behind = sum(1 for cycle, op in issues if op is None
                 and any(0 < cycle - issued < 8 for issued in destroys))
    dut._log.info(f"{len(destroys)} destroys issued, {behind} cuts issued while one was in the pipe")
    assert behind >= 10, f"only {behind} cuts issued behind a destroy"


@cocotb.test()
async def test_visit_at_full_window(dut):
    """Sweeper visits offered in every cycle while the main window is full.

    Every completion follows a CNP of its QP at HOLDOFF 0, so it waits in the window for the
    cut's RP write, and the wheel stalls its inserts in bursts. The visit port must stay closed
    until the window has room again.
    """
    tb = await setup(dut, Config(holdoff=0, byte_thresh=3000, rate_min=0x10), seed=16)
    qpns = [qpn_in_set(set_index, 1) for set_index in range(50, 58)]
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    for qpn in qpns:
        tb.db_queue.append(qpn)
    await tb.cycles(100)

    lane_t = dut.u_cache.u_main.u_lane_t
    window = len(lane_t.u_window.o_valid)
    full_offered = 0
    cut_next = None
    for step in range(2000):
        while len(tb.sweep_queue) < 2:
            tb.sweep_queue.append(tb.rng.choice(qpns))
        tb.ins_ready_prob = 0.1 if (step // 150) % 2 else 1.0

        # CNP one cycle ahead of the completion of its QP
        if cut_next is not None:
            tb.cpl_queue.append(cut_next)
            cut_next = None
        elif tb.grantable and len(tb.cpl_queue) < 2:
            tag = tb.grantable.pop(tb.rng.randrange(len(tb.grantable)))
            node = tb.node_of_tag[tag]
            tb.granted.add(tag)
            tb.rx_queue.append((FEV_CNP, node["qpn"]))
            cut_next = (node["qpn"], tag, node["incarnation"], node["tc"],
                        tb.rng.randint(0, node["allowance"]), int(tb.rng.random() < 0.9))
        if tb.rng.random() < 0.1:
            tb.db_queue.append(tb.rng.choice(qpns))

        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if int(lane_t.window_count.value) == window and int(dut.i_sweep_valid.value):
            full_offered += 1
    if cut_next is not None:
        tb.cpl_queue.append(cut_next)
    tb.ins_ready_prob = 1.0
    await tb.drain()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)
    visits = sum(1 for ev in tb.events if ev.kind == "sweep")
    dut._log.info(f"visit offered at a full window in {full_offered} cycles, {visits} visits, "
                  f"{tb.counts['cnp_handled']} cuts")
    assert full_offered >= 200, f"visit offered at a full window in only {full_offered} cycles"


@cocotb.test()
async def test_np_bank_flood(dut):
    """A CE mark that asks for a CNP in every cycle for one QP, while other QPs thrash three sets.

    Every mark writes the hot QP's NP bank, so a fill in that bank must claim a receive cycle to
    land. Each cycle with the receive credit low must follow at least 7 NP writes in the 8
    cycles that end five cycles before it. The doorbell port closes while a fill starves, and a
    fill waits for the NP bank no longer than the 24 cycles of the specification's bound, so we
    allow the port 128 closed cycles in a row (the whole flood without the bound).
    """
    tb = await setup(dut, Config(np_interval=0, byte_thresh=4000), seed=17)
    hot = qpn_in_set(20, 1)
    qpns = [qpn_in_set(set_index, upper) for set_index in (60, 61, 62) for upper in range(1, 9)]
    for qpn in qpns + [hot]:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    await tb.cycles(50)

    flood = 3000
    start = tb.cycle
    low = []
    db_closed = 0
    db_closed_most = 0
    for _ in range(flood):
        if not tb.rx_queue:
            tb.rx_queue.append((FEV_CE, hot))
        if tb.rng.random() < 0.05:
            tb.db_queue.append(tb.rng.choice(qpns))
        tb.grant_some(more_prob=0.5)
        await RisingEdge(dut.i_clk)
        await Timer(2, unit="ps")
        await ReadOnly()
        if not int(dut.o_rx_ev_ready.value) and not int(dut.o_order_hold.value):
            low.append(tb.cycle)
        if tb.db_queue and not int(dut.o_db_ready.value):
            db_closed += 1
            db_closed_most = max(db_closed_most, db_closed)
        else:
            db_closed = 0
    end = tb.cycle
    await tb.drain()
    for qpn in qpns + [hot]:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns + [hot])

    # Every accepted mark of the hot QP asks for a CNP, so it writes the NP array
    writes = {ev.key[0] for ev in tb.events if ev.kind == "ce" and ev.qpn == hot}
    early = [cycle for cycle in low
             if sum(1 for back in range(cycle - 12, cycle - 4) if back in writes) < 7]
    evictions = tb.counts["eviction"]
    dut._log.info(f"receive credit low in {len(low)} of {end - start} flood cycles, doorbell port "
                  f"closed for at most {db_closed_most} cycles in a row, {evictions} evictions")
    assert db_closed_most <= 128, f"doorbell port closed for {db_closed_most} cycles in a row"
    assert not early, f"receive credit low without the NP writes that allow it, at {early[:8]}"
    assert low, "test defect: no side entry claimed a cycle"
    assert evictions >= 50, f"test defect: only {evictions} evictions"


@cocotb.test()
async def test_np_way_flood_visits(dut):
    """A CE mark in every cycle on the QPs of one way while visits age every QP.

    Sixty-four QPs are resident, and QPN n sits in way n mod 4. Every mark asks for a CNP, so
    lane F writes the NP bank of way 0 in every cycle, while visits set np_stale and clear
    cut_live on the QPs of that way and of the others. The receive credit must never be low.
    """
    tb = await setup(dut, Config(np_interval=0, holdoff=4, byte_thresh=4000), seed=19)
    qpns = list(range(64))
    for qpn in qpns:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    await tb.cycles(50)

    hot = [qpn for qpn in qpns if qpn % 8 == 0]
    cold = [qpn for qpn in qpns if qpn % 8 == 4]
    np_write = dut.u_cache.u_arrays.np_write
    line_w = 2 + 10
    entry_w = len(np_write) - 1 - line_w
    flood = 4000
    low = 0
    bank_writes = [0] * 4
    for step in range(flood):
        if not tb.rx_queue:
            roll = tb.rng.random()
            if roll < 0.01:
                tb.rx_queue.append((FEV_CNP, tb.rng.choice(hot + cold)))
            elif roll < 0.97:
                tb.rx_queue.append((FEV_CE, tb.rng.choice(hot)))
            else:
                tb.rx_queue.append((FEV_CE, tb.rng.choice(cold)))
        if step % 12 == 0:
            tb.sweep_queue.append(qpns[(step // 12) % len(qpns)])
        await RisingEdge(dut.i_clk)
        await Timer(2, unit="ps")
        await ReadOnly()
        if not int(dut.o_rx_ev_ready.value) and not int(dut.o_order_hold.value):
            low += 1
        value = int(np_write.value)
        if value >> (line_w + entry_w):
            bank_writes[(value >> (entry_w + 10)) & 3] += 1
    await tb.drain()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)

    visits = sum(1 for ev in tb.events if ev.kind == "sweep")
    dut._log.info(f"receive credit low in {low} of {flood} flood cycles, NP writes per bank "
                  f"{bank_writes}, {visits} visits, {tb.counts['cnp_handled']} cuts")
    assert bank_writes[0] >= 0.95 * flood, f"test defect: bank 0 written in {bank_writes[0]} cycles"
    assert visits >= flood // 12 - 8, f"test defect: only {visits} visits"
    assert low == 0, f"receive credit low in {low} cycles with every context resident"


@cocotb.test()
async def test_visit_beside_receive_event(dut):
    """A visit and a receive event of one QP, accepted at every offset from -6 to 6 cycles.

    Each visit finds both ages past their limits, so it sets np_stale and clears cut_live, while
    the CE mark or handled CNP beside it writes the same NP line. A READ after each round shows
    np_stale, and a second CNP four cycles after a handled one must fall in its hold-off, which
    shows that the visit's cut_live change did not outlive the CNP. In the rounds with a lead, an
    older receive event of the other kind, one cycle ahead of the visit or beside it, holds the
    visit's issue, so that lane F writes the line in the visit's read cycle or in the cycle the
    visit makes its request.
    """
    tb = await setup(dut, Config(np_interval=8, holdoff=8), seed=20)
    qpn = qpn_in_set(44, 2)
    await tb.command(FEV_CREATE, qpn, tc=1)
    lane_f_write = dut.u_cache.np_f_write
    visit_read = dut.u_cache.main_np2_re
    rounds = []
    for kind, other in ((FEV_CE, FEV_CNP), (FEV_CNP, FEV_CE)):
        for offset in range(-6, 7):
            rounds.append([(0, "sweep", None), (offset, "rx", kind)])
        for lead in (-1, 0):
            for offset in range(1, 5):
                rounds.append([(lead, "rx", other), (0, "sweep", None), (offset, "rx", kind)])
    # A lead CNP inside the hold-off of a cut 19 cycles earlier is ignored, so it holds the visit
    # without a cut, and the visit still sets np_stale for the CE mark behind it
    for offset in range(1, 5):
        rounds.append([(-20, "rx", FEV_CNP), (-1, "rx", FEV_CNP), (0, "sweep", None),
                       (offset, "rx", FEV_CE)])
    gaps = set()
    for plan in rounds:
        await tb.cycles(80)
        first = min(step for step, _, _ in plan)
        last = max(step for step, _, _ in plan)
        if any(kind == FEV_CNP for _, _, kind in plan):
            plan = plan + [(last + 4, "rx", FEV_CNP)]
        visit_cycle = None
        for step in range(first, last + 24):
            for when, port, kind in plan:
                if when != step:
                    continue
                if port == "sweep":
                    tb.sweep_queue.append(qpn)
                else:
                    tb.rx_queue.append((kind, qpn))
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if int(visit_read.value):
                visit_cycle = tb.cycle
            if int(lane_f_write.value) >> (len(lane_f_write) - 1) and visit_cycle is not None:
                gaps.add(tb.cycle - visit_cycle)
        await tb.command(FEV_READ, qpn)
    await tb.drain()
    tb.check([qpn])
    dut._log.info(f"lane F writes at {sorted(gaps)} cycles from the visit's read")
    assert {0, 1, 2} <= gaps, f"test defect: lane F writes only at {sorted(gaps)} from the visit"


@cocotb.test()
async def test_pending_request_commands(dut):
    """READ, eviction, DESTROY and CREATE of lines whose visit left a pending request.

    Five QPs share one set. Visits set np_stale and clear cut_live on the four resident ones, and
    nothing writes their NP words before the READs and the fifth QP's fill evict them. A QP
    destroyed over a pending request and created again must take the new hold copy, so a CNP a
    few ticks after the create falls in its hold-off.
    """
    tb = await setup(dut, Config(np_interval=8, holdoff=12), seed=21)
    qpns = [qpn_in_set(90, upper) for upper in range(1, 6)]
    for qpn in qpns[:4]:
        await tb.command(FEV_CREATE, qpn, tc=qpn & 7)
    await tb.cycles(80)
    for qpn in qpns[:4]:
        tb.sweep_queue.append(qpn)
    await tb.drain()
    for qpn in qpns[:2]:
        await tb.command(FEV_READ, qpn)
    await tb.command(FEV_MODIFY, qpns[2], set_rate=1, rate=0x8000)
    await tb.command(FEV_CREATE, qpns[4], tc=4)
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    evictions = tb.counts["eviction"]

    for qpn in qpns[:4]:
        tb.sweep_queue.append(qpn)
    await tb.cycles(80)
    for qpn in qpns[:4]:
        tb.sweep_queue.append(qpn)
    await tb.drain()
    victim = qpns[1]
    await tb.command(FEV_READ, victim)
    await tb.command(FEV_DESTROY, victim)
    await tb.command(FEV_READ, victim)
    await tb.command(FEV_CREATE, victim, tc=2)
    await tb.cycles(8)
    tb.rx_queue.extend([(FEV_CNP, victim), (FEV_CE, victim)])
    await tb.drain()
    for qpn in qpns:
        await tb.command(FEV_READ, qpn)
    tb.check(qpns)
    assert evictions >= 1, "test defect: no eviction"
    assert tb.counts["cnp_ign_holdoff"] >= 1, "test defect: the CNP after the create was handled"
