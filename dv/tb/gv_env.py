"""pyuvm environment around gv_top: drivers, port monitor, engine, store and scoreboard.

One coroutine runs the clock cycle: it drives every stream input after the edge,
then samples every handshake in the read-only phase and hands the transfers to
the reference model in the port order (outputs, then receive, completion and
doorbell). The APB transfers come from cocotbext-apb and the backing store is a
cocotbext-axi memory, both watched by the same coroutine.
"""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time
from cocotb_bus.bus import Bus
from cocotbext.apb import Apb4Bus, ApbHost
from cocotbext.axi import AxiBus, AxiResp
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory
from pyuvm import uvm_component, uvm_env, uvm_test

from gv_engine import Engine
from gv_model import Ambiguous, GvModel
from gv_regmap import (
    COUNTERS,
    ERR_OK,
    OP_CREATE,
    OP_DESTROY,
    OP_MODIFY,
    OP_READ,
    OP_SCRUB,
    STATUS_INIT_BUSY,
)

CLOCK_PS = 1666
SLOT_BYTES = 32
# A paused class gets no new grant offer from this cycle after its i_xoff bit is sampled high
XOFF_LATENCY = 4
# Count of the first edge that samples i_rst_n high. The units leave reset two edges later, at
# count 0, where the time base starts and in_reset clears.
STAMP_OFFSET = -2


def read_int(handle):
    """Integer value of a signal, or None while it holds X or Z."""
    try:
        return int(handle.value)
    except ValueError:
        return None


# Ready patterns for the block's output streams


class ReadyPattern:
    def __init__(self, seed, probability=1.0, burst=1):
        self.rng = random.Random(seed)
        self.probability = probability
        self.burst = burst
        self.hold = 0
        self.state = True

    def set(self, probability, burst=1):
        self.probability = probability
        self.burst = burst

    def next(self):
        if self.hold > 0:
            self.hold -= 1
            return self.state
        self.state = self.rng.random() < self.probability
        self.hold = self.rng.randint(0, self.burst - 1) if self.burst > 1 else 0
        return self.state


class InStream:
    """A valid/ready input of the block, fed from a queue or a callback."""

    def __init__(self, name, valid, ready, fields, seed):
        self.name = name
        self.valid = valid
        self.ready = ready
        self.fields = fields
        self.queue = deque()
        self.source = None  # callable(cycle) -> item or None
        self.current = None
        self.gap = 0.0
        self.rng = random.Random(seed)
        self.accepted = 0
        self.stalls = 0

    def clear(self):
        self.queue.clear()
        self.current = None

    def drive(self, cycle):
        if self.current is None:
            if self.gap and self.rng.random() < self.gap:
                self.valid.value = 0
                return
            item = None
            if self.queue and self.queue[0].get("at", 0) <= cycle:
                item = self.queue.popleft()
            elif self.source is not None:
                item = self.source(cycle)
            if item is None:
                self.valid.value = 0
                return
            self.current = item
            for key, handle in self.fields.items():
                handle.value = item.get(key, 0)
        self.valid.value = 1

    def sample(self):
        if self.current is None:
            return None
        ready = read_int(self.ready)
        if ready is None:
            raise AssertionError(f"{self.name} ready is X after reset")
        if not ready:
            self.stalls += 1
        if ready:
            item = self.current
            self.current = None
            self.accepted += 1
            return item
        return None

    def busy(self):
        return self.current is not None or bool(self.queue)


class OutStream:
    """A valid/ready output of the block; checks that an offer holds until taken."""

    def __init__(self, name, valid, ready, fields, pattern):
        self.name = name
        self.valid = valid
        self.ready = ready
        self.fields = fields
        self.pattern = pattern
        self.ready_now = 0
        self.offer = None
        self.first_valid = None
        self.fresh = False
        self.valid_now = False
        self.count = 0

    def drive(self):
        self.ready_now = 1 if self.pattern.next() else 0
        self.ready.value = self.ready_now

    def sample(self, cycle, fail):
        valid = read_int(self.valid)
        self.valid_now = bool(valid)
        if valid is None:
            fail(f"cycle {cycle}: {self.name} valid is X after reset")
            return None
        self.fresh = False
        if not valid:
            if self.offer is not None:
                fail(f"cycle {cycle}: {self.name} offer withdrawn before it was taken")
            self.offer = None
            return None
        payload = {}
        for key, handle in self.fields.items():
            value = read_int(handle)
            if value is None:
                fail(f"cycle {cycle}: {self.name}.{key} is X while valid")
                value = 0
            payload[key] = value
        self.fresh = self.offer is None
        if self.fresh:
            self.first_valid = cycle
        elif payload != self.offer:
            fail(f"cycle {cycle}: {self.name} payload changed while waiting: {self.offer} -> {payload}")
        self.offer = payload
        if self.ready_now:
            self.offer = None
            self.count += 1
            return dict(payload, first_valid=self.first_valid)
        return None


class GvStore(Memory):
    """Backing store on AXI, with latency and error injection per slot address."""

    def __init__(self, bus, clock, reset, size, seed):
        self.write_if = None
        self.read_if = None
        super().__init__(size)
        store = self
        self.rng = random.Random(seed)
        self.latency = (0, 0)
        self.fail_read = set()
        self.fail_write = set()
        # Pipelined reads: (low, high) cycles from AR to R, drawn per read; None keeps the
        # one-read-at-a-time latency above
        self.read_latency = None
        # Pipelined read latency of single slots, by slot address, ahead of read_latency
        self.slot_latency = {}
        self.id_order = {}
        self.due = []
        self.sending = False
        self.generation = 0

        class _Write(AxiRamWrite):
            async def _write(self, address, data):
                if (address & ~(SLOT_BYTES - 1)) in store.fail_write:
                    raise OSError("injected write error")
                self.write(address % self.size, data)

        class _Read(AxiRamRead):
            async def _read(self, address, length):
                low, high = store.latency
                for _ in range(store.rng.randint(low, high)):
                    await RisingEdge(clock)
                return self._lookup(address, length)

            def _lookup(self, address, length):
                if (address & ~(SLOT_BYTES - 1)) in store.fail_read:
                    raise OSError("injected read error")
                return self.read(address % self.size, length)

            async def _process_read(self):
                while True:
                    ar = await self.ar_channel.recv()
                    if store.read_latency is None:
                        try:
                            data = await self._read(int(ar.araddr), self.byte_lanes)
                        except OSError:
                            data = None
                        await self._answer(ar, data)
                        continue
                    low, high = store.read_latency
                    delay = store.rng.randint(low, high)
                    delay = store.slot_latency.get(int(ar.araddr) & ~(SLOT_BYTES - 1), delay)
                    store.id_order.setdefault(int(ar.arid), deque()).append(ar)
                    cocotb.start_soon(self._delayed(ar, store.generation, delay))

            def _handle_reset(self, state):
                if state:
                    store.generation += 1
                    store.id_order.clear()
                    store.due.clear()
                    store.sending = False
                super()._handle_reset(state)

            async def _delayed(self, ar, generation, delay):
                if delay:
                    await ClockCycles(clock, delay)
                if generation != store.generation:
                    return
                store.due.append(ar)
                if store.sending:
                    return

                # One sender at a time. Reads of one ID leave in issue order, reads of
                # different IDs in due order.
                store.sending = True
                while generation == store.generation:
                    ready = [item for item in store.due if store.id_order[int(item.arid)][0] is item]
                    if not ready:
                        break
                    item = ready[0]
                    store.due.remove(item)
                    store.id_order[int(item.arid)].popleft()
                    try:
                        data = self._lookup(int(item.araddr), self.byte_lanes)
                    except OSError:
                        data = None
                    await self._answer(item, data)
                if generation == store.generation:
                    store.sending = False

            async def _answer(self, ar, data):
                beat = self.r_channel._transaction_obj()
                beat.rid = int(ar.arid)
                beat.rlast = 1
                beat.rresp = AxiResp.OKAY if data is not None else AxiResp.SLVERR
                beat.rdata = int.from_bytes(data or bytes(self.byte_lanes), "little")
                await self.r_channel.send(beat)

        self.write_if = _Write(bus.write, clock, reset, reset_active_level=False, mem=self.mem)
        self.read_if = _Read(bus.read, clock, reset, reset_active_level=False, mem=self.mem)
        for channel in (self.write_if.aw_channel, self.write_if.w_channel, self.read_if.ar_channel):
            channel.log.setLevel("WARNING")
        self.write_if.log.setLevel("WARNING")
        self.read_if.log.setLevel("WARNING")

    def reads_in_latency(self):
        """True while a pipelined read still waits out its latency here."""
        return sum(len(queue) for queue in self.id_order.values()) > len(self.due)

    def hold_reads(self, hold):
        """Hold i_axi_arready low (from the next edge) or release it."""
        self.read_if.ar_channel.pause = hold

    def slot(self, address):
        return int.from_bytes(self.read(address % self.size, SLOT_BYTES), "little")


def axi_bus(dut):
    """AXI bus object for the block's i_/o_ port names."""
    outputs = {
        "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot",
        "awvalid", "wdata", "wstrb", "wlast", "wvalid", "bready", "arid", "araddr",
        "arlen", "arsize", "arburst", "arlock", "arcache", "arprot", "arvalid", "rready",
    }

    def channel(names):
        bus = Bus(dut, None, {n: ("o_axi_" if n in outputs else "i_axi_") + n for n in names})
        bus._optional_signals = []
        return bus

    aw = channel(["awid", "awaddr", "awlen", "awsize", "awburst", "awvalid", "awready",
                  "awlock", "awcache", "awprot"])
    w = channel(["wdata", "wlast", "wvalid", "wready", "wstrb"])
    b = channel(["bid", "bvalid", "bready", "bresp"])
    ar = channel(["arid", "araddr", "arlen", "arsize", "arburst", "arvalid", "arready",
                  "arlock", "arcache", "arprot"])
    r = channel(["rid", "rdata", "rlast", "rvalid", "rready", "rresp"])
    return AxiBus.from_channels(aw, w, b, ar, r)


class ApbAgent(uvm_component):
    """Register access through cocotbext-apb, checked against the model."""

    def __init__(self, name, parent, bench):
        super().__init__(name, parent)
        self.bench = bench

    async def write(self, target, data, expect_error=None):
        addr = self.bench.addr(target)
        await self.bench.host.write(addr, data)
        record = self.bench.apb_done.popleft()
        if record["addr"] != addr or not record["write"]:
            raise AssertionError(f"APB monitor out of step: {record}")
        predicted = record["expected_error"]
        if expect_error is not None and expect_error != predicted:
            raise AssertionError(
                f"test expects PSLVERR={expect_error} on {target}, model says {predicted}"
            )
        if record["error"] != predicted:
            self.bench.fail(
                f"cycle {record['cycle']}: write {target}={data:#x} PSLVERR {record['error']}, "
                f"expected {int(predicted)} ({record['note']})"
            )
        return record

    async def read(self, target, check=True):
        addr = self.bench.addr(target)
        await self.bench.host.read(addr)
        record = self.bench.apb_done.popleft()
        if record["addr"] != addr or record["write"]:
            raise AssertionError(f"APB monitor out of step: {record}")
        reg = self.bench.model.regmap.by_addr.get(addr)
        if reg is None:
            if not record["error"]:
                self.bench.fail(f"read of unmapped {addr:#05x} gave no PSLVERR")
        elif record["error"]:
            self.bench.fail(f"read of {reg.name} gave PSLVERR")
        if check and record["expected"] is not None and record["data"] != record["expected"]:
            self.bench.fail(
                f"cycle {record['cycle']}: read {target} = {record['data']:#x}, "
                f"expected {record['expected']:#x}"
            )
        return record["data"]


class Bench(uvm_component):
    """Clock, reset, streams and the per-cycle monitor; feeds the model."""

    def __init__(self, name, parent, build, seed):
        super().__init__(name, parent)
        self.dut = cocotb.top
        self.build = build
        self.seed = seed
        self.model = GvModel(build, log=self.logger)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.in_reset = True
        self.reset_left = 0
        self.errors = self.model.errors
        self.stop_on_error = True
        self.engine = Engine(seed + 1)
        self.xoff = 0
        self.xoff_driven = 0
        self.xoff_log = [(0, 0)]
        self.apb_done = deque()
        self.grants = []
        self.cnp_out = []
        self.rx_seen = []
        self.axi_writes = []
        self.axi_reads = []
        self.axi_errors = []
        self.axi_responses = 0
        self.listeners = []
        self.check_reset_outputs = True
        self.cycle_hooks = []
        self.ctrl_changed = 0
        self.init_busy_seen = -1
        self.enable_lag = 4
        self.drive_hooks = []
        self.trace = os.environ.get("GV_TRACE", "0") == "1"

    def fail(self, message):
        self.model.fail(message)

    def addr(self, target):
        if isinstance(target, int):
            return target
        return self.model.regmap.addr(target)

    # Construction of the port objects

    def connect_ports(self):
        dut = self.dut
        s = self.seed
        self.rx = InStream(
            "rx",
            dut.i_rx_valid,
            dut.o_rx_ready,
            {"qpn": dut.i_rx_qpn, "ecn": dut.i_rx_ecn, "cnp": dut.i_rx_cnp,
             "tc": dut.i_rx_tc, "len": dut.i_rx_len},
            s + 11,
        )
        self.db = InStream("doorbell", dut.i_db_valid, dut.o_db_ready, {"qpn": dut.i_db_qpn}, s + 12)
        self.cpl = InStream(
            "completion",
            dut.i_cpl_valid,
            dut.o_cpl_ready,
            {"qpn": dut.i_cpl_qpn, "tag": dut.i_cpl_tag, "incarnation": dut.i_cpl_incarnation,
             "tc": dut.i_cpl_tc, "bytes": dut.i_cpl_bytes, "more": dut.i_cpl_more},
            s + 13,
        )
        self.db.source = self._engine_doorbell
        self.cpl.source = self._engine_completion
        self.gnt_ready = ReadyPattern(s + 21)
        self.cnp_ready = ReadyPattern(s + 22)
        self.dbr_ready = ReadyPattern(s + 23)
        self.gnt = OutStream(
            "grant", dut.o_gnt_valid, dut.i_gnt_ready,
            {"qpn": dut.o_gnt_qpn, "tag": dut.o_gnt_tag, "incarnation": dut.o_gnt_incarnation,
             "tc": dut.o_gnt_tc, "allow": dut.o_gnt_allowance},
            self.gnt_ready,
        )
        self.cnp = OutStream("cnp", dut.o_cnp_valid, dut.i_cnp_ready, {"qpn": dut.o_cnp_qpn}, self.cnp_ready)
        self.dbr = OutStream("dbr", dut.o_dbr_valid, dut.i_dbr_ready, {"qpn": dut.o_dbr_qpn}, self.dbr_ready)
        self.inputs = [self.rx, self.cpl, self.db]
        self.outputs = [self.gnt, self.cnp, self.dbr]
        bus = Apb4Bus(
            dut,
            None,
            signals={"psel": "i_psel", "pwrite": "i_pwrite", "paddr": "i_paddr",
                     "pwdata": "i_pwdata", "pready": "o_pready", "prdata": "o_prdata"},
            optional_signals={"penable": "i_penable", "pstrb": "i_pstrb", "pprot": "i_pprot",
                              "pslverr": "o_pslverr"},
        )
        self.host = ApbHost(bus, dut.i_clk, seednum=s + 31)
        self.host.log.setLevel("WARNING")
        # The monitor below checks PSLVERR against the model instead of the host.
        self.host.pslverr_present = False
        qpn_bits = self.model.figures["qpn_bits"]
        self.store = GvStore(axi_bus(dut), dut.i_clk, dut.i_rst_n, 1 << (qpn_bits + 6), s + 41)

    def _engine_doorbell(self, cycle):
        qpn = self.engine.next_doorbell(cycle)
        return None if qpn is None else {"qpn": qpn}

    def _engine_completion(self, cycle):
        return self.engine.next_completion(cycle)

    # Cycle loop

    async def start(self, reset_cycles=8):
        dut = self.dut
        self.connect_ports()
        dut.i_rst_n.value = 0
        for handle in (dut.i_rx_valid, dut.i_db_valid, dut.i_cpl_valid, dut.i_gnt_ready,
                       dut.i_cnp_ready, dut.i_dbr_ready):
            handle.value = 0
        dut.i_xoff.value = 0
        # Start the clock low, so that its first rising edge comes after the reset and the inputs
        # are set. An event-driven gate-level simulation would otherwise race them at time 0.
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start(start_high=False))
        self.reset_left = reset_cycles
        cocotb.start_soon(self._loop())

    def assert_reset(self, cycles=8):
        self.reset_left = cycles

    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            resetting = self.reset_left > 0
            if resetting:
                self.reset_left -= 1
                dut.i_rst_n.value = 0
                for stream in self.inputs:
                    stream.clear()
                    stream.valid.value = 0
                if not self.in_reset:
                    self._enter_reset()
            else:
                dut.i_rst_n.value = 1
                for stream in self.inputs:
                    stream.drive(self.cycle)
                for hook in self.drive_hooks:
                    hook(self.cycle)
            for stream in self.outputs:
                stream.drive()
            if self.xoff != self.xoff_driven:
                self.xoff_driven = self.xoff
                self.xoff_log.append((self.cycle, self.xoff))
            dut.i_xoff.value = self.xoff
            await ReadOnly()
            if resetting:
                # Outputs change on the edge that samples i_rst_n low, so the first
                # cycle of a reset still shows the state from before it.
                if self.in_reset:
                    self._check_reset_outputs()
                self.in_reset = True
                self.cycle = STAMP_OFFSET
                continue
            # The block is in reset until count 0, so tests start their traffic there
            if self.in_reset and self.cycle == 0:
                self.logger.info(f"cycle 0 is the edge at {get_sim_time('ns') + CLOCK_PS / 1000:.2f} ns")
            self.in_reset = self.cycle < 0
            try:
                self._sample()
            except Ambiguous as exc:
                self.fail(f"test defect: {exc}")
            for hook in self.cycle_hooks:
                hook(self.cycle)
            self.cycle += 1

    def _enter_reset(self):
        self.model.after_reset()
        self.engine.doorbells.clear()
        self.engine.completions.clear()
        self.engine.qps.clear()
        self.ctrl_changed = 0
        self.xoff_log = [(0, self.xoff)]
        self.xoff_driven = self.xoff
        for stream in self.outputs:
            stream.offer = None

    def _check_reset_outputs(self):
        if not self.check_reset_outputs:
            return
        dut = self.dut
        for handle in (dut.o_rx_ready, dut.o_db_ready, dut.o_cpl_ready, dut.o_gnt_valid,
                       dut.o_cnp_valid, dut.o_dbr_valid, dut.o_axi_awvalid, dut.o_axi_wvalid,
                       dut.o_axi_arvalid):
            if read_int(handle) != 0:
                self.fail(f"{handle._name} is {handle.value} while i_rst_n is low")
                self.check_reset_outputs = False

    def _sample(self):
        cycle = self.cycle
        model = self.model
        dut = self.dut

        # Outputs first: they come from state built in earlier cycles
        grant = self.gnt.sample(cycle, self.fail)
        if grant is not None:
            self.grants.append((cycle, grant))
            model.grant(cycle, grant["first_valid"], grant["qpn"], grant["tag"],
                        grant["incarnation"], grant["tc"], grant["allow"], self.paused)
            self.engine.grant(cycle, grant["qpn"], grant["tag"], grant["incarnation"],
                              grant["tc"], grant["allow"])
        request = self.cnp.sample(cycle, self.fail)
        if request is not None:
            self.cnp_out.append((cycle, request["qpn"]))
            model.cnp_request_out(cycle, request["qpn"])
            if self.xoff >> model.regs["CNP_TC"] & 1 and self.paused(model.regs["CNP_TC"], request["first_valid"]):
                self.fail(f"cycle {cycle}: CNP request offered while its class is paused")
        handback = self.dbr.sample(cycle, self.fail)
        if handback is not None:
            model.doorbell_returned(cycle, handback["qpn"])
            self.engine.doorbell_returned(cycle, handback["qpn"])
        if self.trace:
            for name, item in (("grant", grant), ("cnp", request), ("dbr", handback)):
                if item is not None:
                    self.logger.info(f"cycle {cycle}: {name} {item}")
        if self.gnt.valid_now and self.cnp.valid_now:
            self.fail(f"cycle {cycle}: o_gnt_valid and o_cnp_valid both high")

        # Inputs in port order: receive, completion, doorbell
        if not model.regs["CTRL"] & 1 and cycle - self.ctrl_changed > self.enable_lag:
            for stream in self.inputs:
                if read_int(stream.ready):
                    self.fail(f"cycle {cycle}: {stream.name} ready high while CTRL.ENABLE is 0")
        accepted = [(stream.name, stream.sample()) for stream in self.inputs]
        if self.trace:
            for name, item in accepted:
                if item is not None:
                    self.logger.info(f"cycle {cycle}: {name} {item}")
        item = accepted[0][1]
        if item is not None:
            self.rx_seen.append((cycle, item))
            model.rx_event(cycle, item["qpn"], item["ecn"], item["cnp"], item["tc"], item["len"])
        item = accepted[1][1]
        if item is not None:
            model.completion(cycle, item["qpn"], item["tag"], item["incarnation"], item["tc"],
                             item["bytes"], item["more"])
        item = accepted[2][1]
        if item is not None:
            model.doorbell(cycle, item["qpn"])

        self._sample_apb(cycle)
        self._sample_axi(cycle)
        for listener in self.listeners:
            listener(cycle)
        if self.errors and self.stop_on_error:
            raise AssertionError(self.errors[0])

    def _sample_apb(self, cycle):
        dut = self.dut
        if not (read_int(dut.i_psel) and read_int(dut.i_penable)):
            return
        pready = read_int(dut.o_pready)
        if pready is None:
            self.fail(f"cycle {cycle}: PREADY is X")
            return
        if not pready:
            return
        addr = read_int(dut.i_paddr) & 0xFFC
        write = read_int(dut.i_pwrite)
        error = read_int(dut.o_pslverr)
        record = {"cycle": cycle, "addr": addr, "write": write, "error": error, "expected": None}
        model = self.model
        if write:
            data = read_int(dut.i_pwdata)
            record["data"] = data
            reg = model.regmap.by_addr.get(addr)
            predicted, note = model.apb_write(addr, data, read_int(dut.i_pstrb))
            record["expected_error"] = predicted
            record["note"] = note
            if reg is not None and reg.name == "CMD" and not predicted:
                regs = model.regs
                self.logger.info(f"cycle {cycle}: command {data & 0x7} QP {regs['CMD_QPN']}")
                model.command_start(cycle, data & 0x7, regs["CMD_QPN"], regs["CMD_ARG"], regs["CMD_RATE"])
            if reg is not None and reg.name == "CTRL":
                self.ctrl_changed = cycle
        else:
            record["data"] = read_int(dut.o_prdata)
            record["expected"] = model.expected_read(addr)
            if addr == self.addr("STATUS") and record["data"] is not None:
                if record["data"] & STATUS_INIT_BUSY:
                    self.init_busy_seen = cycle
        self.apb_done.append(record)

    def _sample_axi(self, cycle):
        dut = self.dut
        regs = self.model.regs
        base = regs["CTX_BASE_LO"] | (regs["CTX_BASE_HI"] << 32)
        limit = base + regs["QP_COUNT"] * SLOT_BYTES
        for kind, valid, ready, addr, length, size, burst in (
            ("write", dut.o_axi_awvalid, dut.i_axi_awready, dut.o_axi_awaddr, dut.o_axi_awlen,
             dut.o_axi_awsize, dut.o_axi_awburst),
            ("read", dut.o_axi_arvalid, dut.i_axi_arready, dut.o_axi_araddr, dut.o_axi_arlen,
             dut.o_axi_arsize, dut.o_axi_arburst),
        ):
            if not (read_int(valid) and read_int(ready)):
                continue
            address = read_int(addr)
            shape = (read_int(length), read_int(size), read_int(burst))
            if shape != (0, 5, 1):
                self.fail(f"cycle {cycle}: AXI {kind} len/size/burst {shape}, expected one 32-byte INCR beat")
            if address is None or address % SLOT_BYTES or not base <= address < limit:
                self.fail(f"cycle {cycle}: AXI {kind} address {address} outside the context slots")
            (self.axi_writes if kind == "write" else self.axi_reads).append((cycle, address))
        for kind, valid, ready, resp in (
            ("read", dut.i_axi_rvalid, dut.o_axi_rready, dut.i_axi_rresp),
            ("write", dut.i_axi_bvalid, dut.o_axi_bready, dut.i_axi_bresp),
        ):
            if read_int(valid) and read_int(ready):
                self.axi_responses += 1
                if read_int(resp):
                    self.axi_errors.append((cycle, kind))
        if read_int(dut.o_axi_wvalid) and read_int(dut.i_axi_wready):
            if read_int(dut.o_axi_wlast) != 1 or read_int(dut.o_axi_wstrb) != (1 << 32) - 1:
                self.fail(f"cycle {cycle}: AXI write beat without WLAST or with a partial strobe")

    def progress(self):
        """Transfers so far at every port, to tell a stalled block from a busy one."""
        streams = [stream.accepted for stream in self.inputs] + [stream.count for stream in self.outputs]
        return (*streams, len(self.axi_reads), len(self.axi_writes), self.axi_responses)

    def paused(self, tc, cycle):
        """True if class tc was paused from XOFF_LATENCY cycles before cycle until cycle.

        The log holds the edge at which the block first samples each new i_xoff value, and
        cycle is the first cycle in which an offer is valid.
        """
        start = cycle - XOFF_LATENCY
        value = 0
        for when, xoff in self.xoff_log:
            if when > start:
                break
            value = xoff
        if not value >> tc & 1:
            return False
        for when, xoff in self.xoff_log:
            if start < when <= cycle and not xoff >> tc & 1:
                return False
        return True

    def set_xoff(self, value):
        self.xoff = value


class GvEnv(uvm_env):
    def build_phase(self):
        build = os.environ.get("GV_BUILD", "large")
        seed = int(os.environ.get("GV_SEED", "1"))
        self.bench = Bench("bench", self, build, seed)
        self.apb = ApbAgent("apb", self, self.bench)

    @property
    def model(self):
        return self.bench.model

    def random(self, base):
        """Stimulus generator of a test. Seed 1 keeps the test's own stream, other seeds move it."""
        seed = self.bench.seed
        return random.Random(base if seed == 1 else base * 1000003 + seed)

    @property
    def engine(self):
        return self.bench.engine

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.bench.dut.i_clk)

    # Register and command helpers

    async def wait_ready(self, limit=20000):
        """Wait until reset and the post-reset initialisation are over."""
        while self.bench.in_reset:
            await RisingEdge(self.bench.dut.i_clk)
        for _ in range(limit):
            status = await self.apb.read("STATUS", check=False)
            if not status & STATUS_INIT_BUSY:
                return
        raise AssertionError("STATUS.INIT_BUSY did not clear")

    async def configure(self, **values):
        """Write registers in the order given; each write must be accepted."""
        for name, value in values.items():
            record = await self.apb.write(name, value)
            if record["expected_error"]:
                raise AssertionError(f"configure {name}={value:#x} is rejected by the rules ({record['note']})")

    async def start_command(self, op, qpn=0, tc=0, set_tc=0, set_rate=0, rate=0):
        await self.apb.write("CMD_QPN", qpn)
        await self.apb.write("CMD_ARG", (tc & 7) | (set_tc << 8) | (set_rate << 9))
        await self.apb.write("CMD_RATE", rate)
        record = await self.apb.write("CMD", op)
        if record["expected_error"]:
            raise AssertionError(f"command {op} refused: {record['note']}")

    async def finish_command(self, op, limit=5000):
        """Poll until DONE, then hand the result to the model; returns (error, data words)."""
        for _ in range(limit):
            status = await self.apb.read("CMD_STATUS", check=False)
            if not status & 1 and status & 2:
                break
        else:
            self.bench.fail(f"command {op} did not finish within {limit} polls")
            raise AssertionError(self.bench.errors[-1])
        done_cycle = self.bench.cycle
        err = (status >> 4) & 0xF
        stamp = await self.apb.read("CMD_STAMP", check=False)
        words = None
        if op == OP_READ:
            words = [await self.apb.read(f"CMD_DATA{i}", check=False) for i in range(5)]
        try:
            self.model.command_done(done_cycle, err, stamp, words)
        except Ambiguous as exc:
            self.bench.fail(f"test defect: {exc}")
        self.check()
        return err, words

    async def command(self, op, qpn=0, tc=0, set_tc=0, set_rate=0, rate=0, limit=5000):
        await self.start_command(op, qpn, tc, set_tc, set_rate, rate)
        return await self.finish_command(op, limit)

    async def create(self, qpn, tc=0):
        err, _ = await self.command(OP_CREATE, qpn, tc=tc)
        await self.read_qp(qpn)
        return err

    async def read_qp(self, qpn):
        return await self.command(OP_READ, qpn)

    async def modify(self, qpn, tc=None, rate=None):
        err, _ = await self.command(
            OP_MODIFY, qpn, tc=tc or 0, set_tc=int(tc is not None),
            set_rate=int(rate is not None), rate=rate or 0,
        )
        await self.read_qp(qpn)
        return err

    async def destroy(self, qpn):
        err, _ = await self.command(OP_DESTROY, qpn)
        return err

    async def scrub(self):
        err, _ = await self.command(OP_SCRUB, limit=200000)
        return err

    async def read_counters(self):
        return {name: await self.apb.read(name, check=False) for name in COUNTERS}

    # Traffic helpers

    def send_rx(self, qpn, ecn=0, cnp=0, tc=0, length=1024, at=0):
        self.bench.rx.queue.append({"qpn": qpn, "ecn": ecn, "cnp": cnp, "tc": tc, "len": length, "at": at})

    async def drain(self, limit=20000, settle=64, stall=20000):
        """Run until every stream is idle and the model expects nothing more.

        With work pending, a run in which nothing moves at any port for stall cycles, while no
        read waits out its latency in the store and no node waits for its due time, fails at once
        rather than at the limit.
        """
        bench = self.bench
        quiet = 0
        still = 0
        last = None
        for _ in range(limit):
            await RisingEdge(bench.dut.i_clk)
            busy = bench.rx.busy() or bench.cpl.busy() or bench.db.busy()
            busy = busy or not self.engine.idle() or bool(self.model.outstanding())
            quiet = 0 if busy else quiet + 1
            if quiet >= settle:
                return
            progress = bench.progress()
            still = 0 if progress != last or bench.store.reads_in_latency() else still + 1
            last = progress
            if busy and still >= stall:
                if self._node_ahead():
                    still = 0
                else:
                    left = self.model.outstanding()[:8]
                    bench.fail(f"no transfer at any port for {stall} cycles with work pending: {left}")
            self.check()
        left = self.model.outstanding()[:8]
        self.bench.fail(f"not quiescent after {limit} cycles: {left}")
        self.check()

    def _node_ahead(self):
        """True while a node that the model expects to be granted is not yet due."""
        model = self.model
        scale = 1 << model.regs["TB_SHIFT"]
        nodes = [q.node for q in model.qps.values() if q.node is not None] + model.ghosts
        return any(not node.granted and (node.due + node.due_err) * scale > self.bench.cycle for node in nodes)

    async def check_counters(self):
        seen = await self.read_counters()
        self.model.check_counters(seen)
        self.check()
        return seen

    def check(self):
        if self.bench.errors:
            raise AssertionError(self.bench.errors[0])


class GvTest(uvm_test):
    """Base test: builds the environment, brings the block up and runs body()."""

    timeout_cycles = 200000

    def build_phase(self):
        self.env = GvEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        await env.bench.start()
        await env.wait_ready()
        await self.body()
        env.check()
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

    async def standard_setup(self, qp_count=64, tb_shift=2, timer=8, **extra):
        """Short time base so that recovery loops close in a few thousand cycles."""
        env = self.env
        await env.configure(QP_COUNT=qp_count, SWEEP_INTERVAL=96, TB_SHIFT=tb_shift,
                            HOLDOFF=min(4, timer), TIMER=timer)
        if extra:
            await env.configure(**extra)
        err = await env.scrub()
        if err != ERR_OK:
            raise AssertionError(f"scrub failed with {err}")
        await env.configure(CTRL=1)
