"""Unit tests of gv_ctx_miss: a lane stand-in, a context cache and an AXI store model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

PARK_W = 32
CTX_W = 159
CTX_MASK = (1 << CTX_W) - 1
SLOT_BYTES = 32
EVENT_SLOTS = 64
READ_IDS = 72
RESP_OKAY = 0
RESP_SLVERR = 2
CTX_BASE = 0x12_3456_0000


def next_value(value, event_id):
    """Effect of one event on a context: any fixed mixing of old value and event."""
    return ((value * 0x9E3779B97F4A7C15) ^ (event_id * 0x5851F42D4C957F2D + 1)) & CTX_MASK


def slot_address(qpn):
    return CTX_BASE + qpn * SLOT_BYTES


class Event:
    def __init__(self, event_id, qpn, lane, sweep):
        self.event_id = event_id
        self.qpn = qpn
        self.lane = lane
        self.sweep = sweep


class Store:
    """AXI slave with random latency, responses out of order and error injection."""

    def __init__(self, rng, latency, write_latency=None):
        self.rng = rng
        self.latency = latency
        self.write_latency = write_latency or latency
        self.memory = {}
        self.reset()
        self.read_errors = set()
        self.write_errors = set()
        self.reads_seen = 0
        self.writes_seen = 0

    def reset(self):
        self.reads = []          # [id, address, due]
        self.read_ids = set()
        self.aw_queue = []
        self.w_queue = []
        self.writes = []         # [id, address, due, resp]
        self.write_ids = set()
        self.pending_write = {}
        self.r_current = None
        self.b_current = None
        self.max_reads = 0
        self.max_writes = 0
        self.ar_handshakes = 0
        self.aw_handshakes = 0
        # After the first error response: what was presented in that cycle and what may follow
        self.error_cycle = None
        self.ar_allowed = None
        self.aw_allowed = None
        self.w_allowed = 0

    def value(self, address):
        return self.memory.get(address, 0)


class Bench:
    def __init__(self, dut, seed, pool, cache_lines, latency=(5, 60), qp_count=1 << 18,
                 write_latency=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.pool = pool
        self.cache_lines = cache_lines
        self.qp_count = qp_count
        self.store = Store(self.rng, latency, write_latency)
        self.cycle = 0
        self.next_id = 1
        self.events = {}
        self.reset_model()
        for qpn in pool:
            value = self.rng.getrandbits(CTX_W) | 1
            self.store.memory[slot_address(qpn)] = value
            self.expected[qpn] = value
        self.ready_rate = {"ar": 0.8, "aw": 0.8, "w": 0.8, "rpl": 0.8, "fill": 0.8, "retry": 0.5}
        self.fatal_seen = False
        self.fatal_cycle = None
        self.late_replays = [0, 0]
        self.stats = {"hits": 0, "parks": 0, "fills": 0, "evictions": 0, "replays": 0,
                      "miss_behind_write": 0, "retries": 0}

    def reset_model(self):
        self.cache = {}
        self.expected = getattr(self, "expected", {})
        self.created = {}        # qpn -> list of event ids not yet executed
        self.queue = []          # events in acceptance order, not yet looked up
        self.parked = {}         # qpn -> events parked, in order
        self.fetching = {}       # qpn -> fill comes from a sweep slot
        self.evicted = {}
        self.victim = None

    async def start(self):
        # Inputs left over from an earlier test must not meet the first clock edge
        self.idle_inputs()
        self.dut.i_rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        await self.reset(4)

    def idle_inputs(self):
        dut = self.dut
        dut.i_ctx_base.value = CTX_BASE
        dut.i_qp_count.value = self.qp_count
        for name in ("i_cam_qpn0", "i_cam_qpn1", "i_park_valid", "i_park_lane", "i_park_resident",
                     "i_park_sweep", "i_park_qpn", "i_park_ev", "i_fill_ready", "i_evict_valid",
                     "i_evict_qpn", "i_evict_ctx", "i_rpl_ready", "i_scrub_req", "i_axi_awready",
                     "i_axi_wready", "i_axi_bid", "i_axi_bresp", "i_axi_bvalid", "i_axi_arready",
                     "i_axi_rid", "i_axi_rdata", "i_axi_rresp", "i_axi_rlast", "i_axi_rvalid",
                     "i_fill_retry"):
            getattr(dut, name).value = 0

    async def reset(self, cycles):
        # Called at a falling edge: inputs go idle at once, so that no response the store has
        # already retired is seen again at the next rising edge
        dut = self.dut
        self.idle_inputs()
        dut.i_rst_n.value = 0
        for index in range(cycles):
            await FallingEdge(dut.i_clk)
            if index > 0:
                for name in ("o_park_ready", "o_fill_valid", "o_rpl_valid", "o_axi_arvalid",
                             "o_axi_awvalid", "o_axi_wvalid", "o_axi_rready", "o_axi_bready",
                             "o_fatal", "o_scrub_done"):
                    assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        dut.i_rst_n.value = 1
        # The interconnect is reset with the block, so responses in flight are lost
        self.store.reset()
        self.reset_model()
        for qpn in self.pool:
            self.expected[qpn] = self.store.value(slot_address(qpn))

    def create(self, qpn, lane=None, sweep=False):
        if lane is None:
            lane = self.rng.randrange(2)
        if sweep:
            lane = 1
        event = Event(self.next_id, qpn, lane, sweep)
        self.next_id += 1
        self.events[event.event_id] = event
        self.created.setdefault(qpn, []).append(event.event_id)
        self.queue.append(event)

    def execute(self, event):
        qpn = event.qpn
        assert qpn in self.cache, f"event {event.event_id} ran on QPN {qpn} while not resident"
        order = self.created[qpn]
        assert order and order[0] == event.event_id, (
            f"QPN {qpn}: event {event.event_id} ran before {order[0] if order else None}")
        order.pop(0)
        self.cache[qpn] = next_value(self.cache[qpn], event.event_id)
        self.expected[qpn] = self.cache[qpn]

    # AXI store side, driven at the falling edge
    def drive_store(self):
        dut = self.dut
        store = self.store
        rates = self.ready_rate
        dut.i_axi_arready.value = int(self.rng.random() < rates["ar"])
        dut.i_axi_awready.value = int(self.rng.random() < rates["aw"])
        dut.i_axi_wready.value = int(self.rng.random() < rates["w"])
        if store.r_current is None:
            due = [read for read in store.reads if read[2] <= self.cycle]
            if due:
                store.r_current = self.rng.choice(due)
        if store.r_current is not None:
            read_id, address, _ = store.r_current
            dut.i_axi_rvalid.value = 1
            dut.i_axi_rid.value = read_id
            dut.i_axi_rdata.value = store.value(address)
            dut.i_axi_rresp.value = RESP_SLVERR if address in store.read_errors else RESP_OKAY
            dut.i_axi_rlast.value = 1
        else:
            dut.i_axi_rvalid.value = 0
        if store.b_current is None:
            due = [write for write in store.writes if write[2] <= self.cycle]
            if due:
                store.b_current = self.rng.choice(due)
        if store.b_current is not None:
            dut.i_axi_bvalid.value = 1
            dut.i_axi_bid.value = store.b_current[0]
            dut.i_axi_bresp.value = store.b_current[3]
        else:
            dut.i_axi_bvalid.value = 0

    def sample_store(self):
        """Transfers on the AXI channels at this clock edge."""
        dut = self.dut
        store = self.store
        self.check_stop()
        if int(dut.o_axi_arvalid.value) and int(dut.i_axi_arready.value):
            store.ar_handshakes += 1
            read_id = int(dut.o_axi_arid.value)
            address = int(dut.o_axi_araddr.value)
            assert read_id < READ_IDS, f"ARID {read_id}"
            assert read_id not in store.read_ids, f"ARID {read_id} reused while in flight"
            assert int(dut.o_axi_arlen.value) == 0 and int(dut.o_axi_arsize.value) == 5
            assert int(dut.o_axi_arburst.value) == 1
            qpn = (address - CTX_BASE) // SLOT_BYTES
            assert address == slot_address(qpn), f"AR address {address:#x}"
            assert store.pending_write.get(address, 0) == 0, (
                f"read of QPN {qpn} overtook its write-back")
            assert qpn not in self.cache, f"read of resident QPN {qpn}"
            assert qpn in self.fetching, f"read of QPN {qpn} that nobody missed"
            store.read_ids.add(read_id)
            low, high = store.latency
            store.reads.append((read_id, address, self.cycle + self.rng.randint(low, high)))
            store.reads_seen += 1
            store.max_reads = max(store.max_reads, len(store.reads))
        if int(dut.o_axi_rready.value) and int(dut.i_axi_rvalid.value):
            store.reads.remove(store.r_current)
            store.read_ids.discard(store.r_current[0])
            store.r_current = None
        if int(dut.o_axi_awvalid.value) and int(dut.i_axi_awready.value):
            store.aw_handshakes += 1
            write_id = int(dut.o_axi_awid.value)
            assert READ_IDS <= write_id < 128, f"AWID {write_id}"
            assert write_id not in store.write_ids, f"AWID {write_id} reused while in flight"
            assert int(dut.o_axi_awlen.value) == 0 and int(dut.o_axi_awsize.value) == 5
            store.write_ids.add(write_id)
            store.aw_queue.append((write_id, int(dut.o_axi_awaddr.value)))
        if int(dut.o_axi_wvalid.value) and int(dut.i_axi_wready.value):
            assert int(dut.o_axi_wlast.value) == 1
            assert int(dut.o_axi_wstrb.value) == (1 << 32) - 1
            store.w_queue.append(int(dut.o_axi_wdata.value))
        while store.aw_queue and store.w_queue:
            write_id, address = store.aw_queue.pop(0)
            data = store.w_queue.pop(0)
            qpn = (address - CTX_BASE) // SLOT_BYTES
            assert address == slot_address(qpn), f"AW address {address:#x}"
            expected = self.evicted.pop(qpn, 0)
            assert data == expected, f"write-back of QPN {qpn}: {data:#x}, expected {expected:#x}"
            store.memory[address] = data
            store.pending_write[address] = store.pending_write.get(address, 0) + 1
            low, high = store.write_latency
            resp = RESP_SLVERR if address in store.write_errors else RESP_OKAY
            store.writes.append((write_id, address, self.cycle + self.rng.randint(low, high), resp))
            store.writes_seen += 1
            store.max_writes = max(store.max_writes, len(store.writes))
        if int(dut.o_axi_bready.value) and int(dut.i_axi_bvalid.value):
            write_id, address, _, _ = store.b_current
            store.writes.remove(store.b_current)
            store.write_ids.discard(write_id)
            store.pending_write[address] -= 1
            store.b_current = None

    def check_stop(self):
        """From the cycle an error response is taken, only transfers presented in it may complete."""
        dut = self.dut
        store = self.store
        arvalid = int(dut.o_axi_arvalid.value)
        awvalid = int(dut.o_axi_awvalid.value)
        wvalid = int(dut.o_axi_wvalid.value)
        if store.error_cycle is None:
            r_error = (int(dut.i_axi_rvalid.value) and int(dut.o_axi_rready.value)
                       and int(dut.i_axi_rresp.value) != RESP_OKAY)
            b_error = (int(dut.i_axi_bvalid.value) and int(dut.o_axi_bready.value)
                       and int(dut.i_axi_bresp.value) != RESP_OKAY)
            if not (r_error or b_error):
                return
            store.error_cycle = self.cycle
            store.ar_allowed = ((int(dut.o_axi_arid.value), int(dut.o_axi_araddr.value))
                                if arvalid else None)
            store.aw_allowed = ((int(dut.o_axi_awid.value), int(dut.o_axi_awaddr.value))
                                if awvalid else None)
            store.w_allowed = wvalid
            if awvalid != wvalid:
                # One of the pair was taken earlier; the other still has to complete
                assert len(store.aw_queue) + len(store.w_queue) > 0
        if self.cycle > store.error_cycle:
            assert int(dut.o_axi_rready.value) == 1, "RREADY low after an error response"
            assert int(dut.o_axi_bready.value) == 1, "BREADY low after an error response"
        if arvalid:
            assert store.ar_allowed == (int(dut.o_axi_arid.value), int(dut.o_axi_araddr.value)), (
                f"AR {int(dut.o_axi_arid.value)} presented after the error response")
            if int(dut.i_axi_arready.value):
                store.ar_allowed = None
        if awvalid:
            assert store.aw_allowed == (int(dut.o_axi_awid.value), int(dut.o_axi_awaddr.value)), (
                f"AW {int(dut.o_axi_awid.value)} presented after the error response")
            if int(dut.i_axi_awready.value):
                store.aw_allowed = None
        if wvalid:
            assert store.w_allowed, "W beat presented after the error response"
            if int(dut.i_axi_wready.value):
                store.w_allowed = 0

    # Lane side
    async def step(self, create_rate=0.0, sweep_rate=0.0):
        dut = self.dut
        if create_rate and self.rng.random() < create_rate:
            self.create(self.rng.choice(self.pool), sweep=self.rng.random() < sweep_rate)

        self.drive_store()
        head = self.queue[0] if self.queue else None
        dut.i_cam_qpn0.value = head.qpn if head else 0
        pinned = {head.qpn} if head else set()
        candidates = [qpn for qpn in self.cache if qpn not in pinned]
        self.victim = self.rng.choice(candidates) if candidates else None
        dut.i_cam_qpn1.value = self.victim if self.victim is not None else 0
        await Timer(1, unit="ns")

        cam_head = int(dut.o_cam_hit.value) & 1
        cam_victim = (int(dut.o_cam_hit.value) >> 1) & 1

        # Head event: run on a hit, otherwise park. The park is decided again every cycle
        # from this cycle's lookups until it is taken.
        dut.i_park_valid.value = 0
        park = None
        if head is not None:
            resident = head.qpn in self.cache
            if resident and not cam_head:
                self.queue.pop(0)
                self.execute(head)
                self.stats["hits"] += 1
            else:
                park = (head, int(resident), cam_head)
                dut.i_park_valid.value = 1
                dut.i_park_lane.value = head.lane
                dut.i_park_resident.value = int(resident)
                dut.i_park_sweep.value = int(head.sweep)
                dut.i_park_qpn.value = head.qpn
                dut.i_park_ev.value = head.event_id

        # Fill: install, with a victim when the cache is full
        fill_valid = int(dut.o_fill_valid.value)
        take_fill = fill_valid and self.rng.random() < self.ready_rate["fill"]
        evict = None
        retry = False
        if take_fill and len(self.cache) >= self.cache_lines:
            if self.victim is not None and not cam_victim:
                evict = self.victim
            else:
                # A pinned victim: the lanes may give the fill back to the end of the queue
                take_fill = False
                retry = self.rng.random() < self.ready_rate["retry"]
        dut.i_fill_ready.value = int(take_fill)
        dut.i_fill_retry.value = int(retry)
        self.stats["retries"] += int(retry)
        dut.i_evict_valid.value = int(evict is not None)
        dut.i_evict_qpn.value = evict if evict is not None else 0
        dut.i_evict_ctx.value = self.cache[evict] if evict is not None else 0

        rpl_ready = [int(self.rng.random() < self.ready_rate["rpl"]) for _ in range(2)]
        dut.i_rpl_ready.value = rpl_ready[0] | (rpl_ready[1] << 1)

        await ReadOnly()
        self.sample_store()

        if park is not None and int(dut.o_park_ready.value):
            event, resident, cam_hit = park
            self.queue.pop(0)
            self.parked.setdefault(event.qpn, []).append(event)
            if not cam_hit and not resident:
                self.fetching[event.qpn] = event.sweep
                address = slot_address(event.qpn)
                if event.qpn in self.evicted or self.store.pending_write.get(address, 0):
                    self.stats["miss_behind_write"] += 1
            self.stats["parks"] += 1

        if take_fill:
            qpn = int(dut.o_fill_qpn.value)
            assert qpn in self.fetching, f"fill of QPN {qpn} that was not fetched"
            assert qpn not in self.cache, f"fill of resident QPN {qpn}"
            assert int(dut.o_fill_sweep.value) == int(self.fetching.pop(qpn)), (
                f"QPN {qpn} fill from the wrong slot kind")
            value = int(dut.o_fill_ctx.value)
            assert value == self.expected[qpn], (
                f"QPN {qpn} filled with {value:#x}, expected {self.expected[qpn]:#x}")
            if evict is not None:
                self.evicted[evict] = self.cache.pop(evict)
                self.stats["evictions"] += 1
            self.cache[qpn] = value
            self.stats["fills"] += 1

        rpl_valid = int(dut.o_rpl_valid.value)
        for lane in range(2):
            if (rpl_valid >> lane) & 1 and rpl_ready[lane]:
                event_id = int(getattr(dut, f"o_rpl_ev{lane}").value)
                event = self.events[event_id]
                assert event.lane == lane, f"event {event_id} replayed on lane {lane}"
                parked = self.parked.get(event.qpn, [])
                assert parked and parked[0] is event, (
                    f"QPN {event.qpn}: replayed event {event_id} out of parking order")
                parked.pop(0)
                self.execute(event)
                self.stats["replays"] += 1
                if self.store.error_cycle is not None and self.cycle > self.store.error_cycle:
                    self.late_replays[lane] += 1

        if int(dut.o_fatal.value):
            if not self.fatal_seen:
                self.fatal_cycle = self.cycle
            self.fatal_seen = True

        await FallingEdge(dut.i_clk)
        self.cycle += 1

    def quiet(self):
        return not self.queue and not any(self.parked.values())

    async def drain(self, limit):
        for _ in range(limit):
            if self.quiet() and int(self.dut.o_idle.value) and not self.store.writes:
                break
            await self.step()
        assert self.quiet(), (
            f"events left after {limit} cycles: queue {[event.qpn for event in self.queue[:20]]}, "
            f"parked { {qpn: len(events) for qpn, events in self.parked.items()} }, "
            f"fetching {self.fetching}, cache {list(self.cache)}, "
            f"fill {int(self.dut.o_fill_valid.value)}, replay {int(self.dut.o_rpl_valid.value)}, "
            f"reads {self.store.reads}, writes {self.store.writes}")
        for qpn, order in self.created.items():
            assert not order, f"QPN {qpn} events never ran: {order}"
        assert int(self.dut.o_idle.value) == 1, "miss unit not idle after drain"

    def check_store(self):
        """Every QPN holds its expected context, in the cache or in the store."""
        for qpn in self.pool:
            if qpn in self.cache:
                assert self.cache[qpn] == self.expected[qpn]
            else:
                assert self.store.value(slot_address(qpn)) == self.expected[qpn], (
                    f"QPN {qpn} lost an update")


async def random_run(dut, seed, cycles, pool_size, cache_lines, create_rate, sweep_rate=0.05,
                     latency=(5, 60), rates=None):
    rng = random.Random(seed)
    pool = rng.sample(range(1 << 18), pool_size)
    bench = Bench(dut, seed, pool, cache_lines, latency)
    if rates:
        bench.ready_rate.update(rates)
    await bench.start()
    for _ in range(cycles):
        await bench.step(create_rate, sweep_rate)
    await bench.drain(20000)
    bench.check_store()
    dut._log.info("seed %d: %s, reads %d, writes %d, max reads in flight %d, max writes %d",
                  seed, bench.stats, bench.store.reads_seen, bench.store.writes_seen,
                  bench.store.max_reads, bench.store.max_writes)
    return bench


@cocotb.test()
async def test_random_small_cache(dut):
    """A few hot QPNs over a small cache: misses, appends, evictions and refetches."""
    bench = await random_run(dut, seed=5, cycles=8000, pool_size=24, cache_lines=8,
                             create_rate=0.6)
    assert bench.stats["evictions"] > 100 and bench.stats["replays"] > 1000
    assert bench.stats["retries"] > 10, "no fill was given back with its victim pinned"


@cocotb.test()
async def test_random_backpressure(dut):
    """Slow AXI channels and lanes, long latency, sweeps mixed in."""
    await random_run(dut, seed=9, cycles=6000, pool_size=40, cache_lines=12, create_rate=0.5,
                     sweep_rate=0.2, latency=(20, 200),
                     rates={"ar": 0.3, "aw": 0.3, "w": 0.4, "rpl": 0.4, "fill": 0.3})


@cocotb.test()
async def test_refetch_after_writeback(dut):
    """Two QPNs sharing one line: every miss evicts the other, whose refetch must wait for BRESP."""
    bench = await random_run(dut, seed=13, cycles=4000, pool_size=2, cache_lines=1,
                             create_rate=0.05, sweep_rate=0.0, latency=(30, 80))
    assert bench.stats["evictions"] > 20 and bench.stats["miss_behind_write"] > 5


@cocotb.test()
async def test_many_misses(dut):
    """Misses to distinct QPNs with 1 us of latency fill all 64 event MSHRs."""
    rng = random.Random(17)
    pool = rng.sample(range(1 << 18), 400)
    bench = Bench(dut, 17, pool, cache_lines=1000, latency=(600, 620))
    await bench.start()
    for qpn in pool:
        bench.create(qpn)
    for _ in range(3000):
        await bench.step()
    await bench.drain(20000)
    bench.check_store()
    dut._log.info("max reads in flight %d", bench.store.max_reads)
    assert bench.store.max_reads == EVENT_SLOTS, f"only {bench.store.max_reads} reads in flight"


@cocotb.test()
async def test_read_error(dut):
    """An RRESP error is fatal: first error latched, parks and fills stop."""
    rng = random.Random(19)
    pool = rng.sample(range(1 << 18), 30)
    bench = Bench(dut, 19, pool, cache_lines=8)
    await bench.start()
    bad = pool[7]
    bench.store.read_errors.add(slot_address(bad))
    bench.store.write_errors.add(slot_address(pool[8]))
    for _ in range(40):
        await bench.step(0.6)
    bench.create(bad)
    for _ in range(400):
        await bench.step(0.6)
        if bench.fatal_seen:
            break
    assert bench.fatal_seen, "no fatal after a read error"
    dut._log.info("fatal: qpn %d write %d", int(dut.o_fatal_qpn.value), int(dut.o_fatal_write.value))
    for _ in range(100):
        assert int(dut.o_fatal.value) == 1
        assert int(dut.o_park_ready.value) == 0, "park taken after fatal"
        assert int(dut.o_fill_valid.value) == 0, "fill offered after fatal"
        await bench.step(0.6)
    qpn = int(dut.o_fatal_qpn.value)
    write = int(dut.o_fatal_write.value)
    assert (qpn, write) in ((bad, 0), (pool[8], 1)), f"fatal names QPN {qpn} write {write}"
    assert int(dut.o_fatal_addr.value) == slot_address(qpn)
    assert int(dut.o_fatal_resp.value) == RESP_SLVERR


@cocotb.test()
async def test_write_error(dut):
    """A BRESP error on a write-back is fatal and names the written QPN."""
    rng = random.Random(23)
    pool = rng.sample(range(1 << 18), 2)
    bench = Bench(dut, 23, pool, cache_lines=1)
    await bench.start()
    bench.store.write_errors.add(slot_address(pool[0]))
    for _ in range(2000):
        await bench.step(0.3, 0.0)
        if bench.fatal_seen:
            break
    assert bench.fatal_seen, "no fatal after a write error"
    await bench.step()
    assert int(dut.o_fatal_write.value) == 1
    assert int(dut.o_fatal_qpn.value) == pool[0]
    assert int(dut.o_fatal_addr.value) == slot_address(pool[0])
    assert int(dut.o_fatal_resp.value) == RESP_SLVERR
    assert int(dut.o_park_ready.value) == 0


@cocotb.test()
async def test_scrub(dut):
    """Scrub zeroes slots 0 to QP_COUNT-1 with several writes in flight, then reports done."""
    bench = Bench(dut, 29, [], cache_lines=4, latency=(10, 40), qp_count=300)
    await bench.start()
    for qpn in range(400):
        bench.store.memory[slot_address(qpn)] = qpn + 1
    dut.i_scrub_req.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_scrub_req.value = 0
    done_cycle = None
    for cycle in range(5000):
        await bench.step()
        if int(dut.o_scrub_done.value):
            done_cycle = cycle
            assert int(dut.o_scrub_err.value) == 0
            assert not bench.store.writes, "scrub done with writes in flight"
            break
    assert done_cycle is not None, "scrub never finished"
    for qpn in range(400):
        expected = 0 if qpn < 300 else qpn + 1
        assert bench.store.value(slot_address(qpn)) == expected, f"slot {qpn} after scrub"
    dut._log.info("scrub of 300 slots took %d cycles, %d writes in flight at most",
                  done_cycle, bench.store.max_writes)
    assert bench.store.max_writes > 8
    assert int(dut.o_idle.value) == 1


@cocotb.test()
async def test_scrub_error(dut):
    """A write error during scrub ends it with the error flag."""
    bench = Bench(dut, 31, [], cache_lines=4, latency=(10, 40), qp_count=200)
    await bench.start()
    bench.store.write_errors.add(slot_address(57))
    dut.i_scrub_req.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_scrub_req.value = 0
    for _ in range(3000):
        await bench.step()
        if int(dut.o_scrub_done.value):
            break
    assert int(dut.o_scrub_done.value) == 1 and int(dut.o_scrub_err.value) == 1
    assert int(dut.o_fatal.value) == 1 and int(dut.o_fatal_qpn.value) == 57


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with misses, writes and replays in flight, then a park in the first cycle after."""
    rng = random.Random(37)
    pool = rng.sample(range(1 << 18), 24)
    bench = Bench(dut, 37, pool, cache_lines=8, latency=(20, 80))
    await bench.start()
    for _ in range(600):
        await bench.step(0.6, 0.05)
    assert bench.store.reads or bench.store.writes, "nothing in flight at reset"
    await bench.reset(3)
    assert int(dut.o_idle.value) == 1
    bench.create(pool[0])
    for _ in range(3000):
        await bench.step(0.5, 0.05)
    await bench.drain(20000)
    bench.check_store()


async def wait_until(bench, condition, limit, create_rate=0.0):
    for _ in range(limit):
        if condition():
            return
        await bench.step(create_rate, 0.0)
    assert condition(), "condition not reached"


@cocotb.test()
async def test_read_error_stops_reads(dut):
    """Misses wait behind a low ARREADY when an earlier read returns an error: no AR may follow."""
    rng = random.Random(41)
    pool = rng.sample(range(1 << 18), 40)
    bench = Bench(dut, 41, pool, cache_lines=100, latency=(150, 160))
    await bench.start()
    store = bench.store
    bench.ready_rate.update({"ar": 1.0, "rpl": 1.0, "fill": 1.0})
    for qpn in pool[:4]:
        bench.create(qpn)
    await wait_until(bench, lambda: store.ar_handshakes == 4, 100)
    store.read_errors.add(slot_address(pool[0]))

    # Misses pile up behind a stalled read address channel
    bench.ready_rate["ar"] = 0.0
    for qpn in pool[4:24]:
        bench.create(qpn)
    await wait_until(bench, lambda: store.error_cycle is not None, 400)
    waiting = [qpn for qpn in bench.fetching if qpn in pool[4:24]]
    assert len(waiting) >= 10, f"only {len(waiting)} misses allocated at the error"
    assert store.ar_allowed is not None, "no read address presented at the error"
    presented = store.ar_allowed

    # Open every channel and keep offering events: only the presented read may follow
    bench.ready_rate.update({"ar": 1.0, "aw": 1.0, "w": 1.0})
    ar_before = store.ar_handshakes
    for _ in range(600):
        await bench.step(0.3, 0.05)
    assert bench.fatal_cycle == store.error_cycle + 2, "o_fatal not two cycles after the error"
    assert max(bench.late_replays) <= 1, f"replays after the error: {bench.late_replays}"
    assert store.ar_handshakes == ar_before + 1, (
        f"{store.ar_handshakes - ar_before} AR handshakes after the error, presented {presented}")
    assert store.ar_allowed is None and store.aw_handshakes == 0
    assert not store.reads, "read responses left untaken"
    assert int(dut.o_fatal.value) == 1 and int(dut.o_fatal_qpn.value) == pool[0]
    assert int(dut.o_fatal_write.value) == 0
    assert int(dut.o_fatal_addr.value) == slot_address(pool[0])
    assert int(dut.o_park_ready.value) == 0 and int(dut.o_fill_valid.value) == 0


@cocotb.test()
async def test_write_error_stops_writes(dut):
    """A BRESP error with evictions queued and misses waiting: no new AW, W or AR follows."""
    rng = random.Random(43)
    pool = rng.sample(range(1 << 18), 40)
    bench = Bench(dut, 43, pool, cache_lines=4, latency=(10, 20), write_latency=(200, 210))
    await bench.start()
    store = bench.store
    bench.ready_rate.update({"ar": 1.0, "aw": 1.0, "w": 1.0, "rpl": 1.0, "fill": 1.0})
    for qpn in pool:
        store.write_errors.add(slot_address(qpn))

    # The first write-back goes out and will answer with an error
    for qpn in pool[:6]:
        bench.create(qpn)
    await wait_until(bench, lambda: store.aw_handshakes >= 1, 400)
    bench.ready_rate.update({"aw": 0.0})

    # More misses and evictions queue behind a stalled write address channel
    for qpn in pool[6:20]:
        bench.create(qpn)
    await wait_until(bench, lambda: len(bench.evicted) >= 4, 150)
    bench.ready_rate.update({"ar": 0.0})
    for qpn in pool[20:30]:
        bench.create(qpn)
    await wait_until(bench, lambda: store.error_cycle is not None, 300)
    unwritten = len(bench.evicted) - len(store.aw_queue) - (1 if store.aw_allowed else 0)
    waiting = [qpn for qpn in bench.fetching if qpn in pool[20:30]]
    assert unwritten >= 2, f"only {unwritten} write-backs queued at the error"
    assert len(waiting) >= 4, f"only {len(waiting)} misses waiting at the error"
    assert store.aw_allowed is not None, "no write presented at the error"

    bench.ready_rate.update({"ar": 1.0, "aw": 1.0, "w": 1.0})
    ar_before = store.ar_handshakes
    aw_before = store.aw_handshakes
    for _ in range(600):
        await bench.step(0.3, 0.05)
    assert bench.fatal_cycle == store.error_cycle + 2, "o_fatal not two cycles after the error"
    assert max(bench.late_replays) <= 1, f"replays after the error: {bench.late_replays}"
    assert store.aw_handshakes == aw_before + 1, (
        f"{store.aw_handshakes - aw_before} AW handshakes after the error")
    assert store.ar_handshakes - ar_before <= 1, "reads started after the error"
    assert not store.aw_queue and not store.w_queue, "AW and W of a write did not pair up"
    assert not store.writes, "write responses left untaken"
    assert int(dut.o_fatal.value) == 1 and int(dut.o_fatal_write.value) == 1
    assert int(dut.o_fatal_qpn.value) in pool
