"""Stimulus helpers for misses, evictions and held completions."""

from cocotb.triggers import ClockCycles

from gv_env import SLOT_BYTES, read_int
from gv_model import Ambiguous
from gv_regmap import OP_READ

HELD = 1 << 30


def set_bits(env):
    """Bits of the set index: the cache has four ways."""
    return (env.model.figures["lines"] // 4).bit_length() - 1


def same_set(env, qpn, count, limit=None):
    """QPNs that share the cache set of qpn, assuming the set folds the upper QPN bits onto the lower.

    The fold is only a guess used to reach a set quickly. Tests that need an eviction watch the
    write-back of the slot and fall back on a walk over many QPNs.
    """
    bits = set_bits(env)
    mask = (1 << bits) - 1
    index = (qpn & mask) ^ (qpn >> bits)
    limit = env.model.regs["QP_COUNT"] if limit is None else limit
    found = []
    high = 0
    while len(found) < count:
        candidate = (high << bits) | ((index ^ high) & mask)
        if candidate >= limit:
            break
        if candidate != qpn:
            found.append(candidate)
        high += 1
    return found


def slot_writes(env, qpn, since=0):
    address = env.model.regs["CTX_BASE_LO"] + qpn * SLOT_BYTES
    return [cycle for cycle, addr in env.bench.axi_writes if addr == address and cycle >= since]


def slot_reads(env, qpn, since=0):
    address = env.model.regs["CTX_BASE_LO"] + qpn * SLOT_BYTES
    return [cycle for cycle, addr in env.bench.axi_reads if addr == address and cycle >= since]


async def evict(env, victim, others, rounds=3):
    """Push victim out of the cache with CE marks to QPs that are not valid.

    The marks go to QPNs of the victim's set first, then to every QPN in others. Returns the cycle
    of the victim's write-back.
    """
    start = env.bench.cycle
    limit = env.model.regs["QP_COUNT"]
    reads = slot_reads(env, victim)
    writes = slot_writes(env, victim)
    if reads and writes and writes[-1] > reads[-1]:
        return writes[-1]
    candidates = [qpn for qpn in same_set(env, victim, 8) if env.model.qp(qpn).state == 0]
    for attempt in range(2 * rounds):
        # A line can stay pinned for hundreds of cycles after its last event, and a read of
        # the QP releases it
        if attempt == rounds:
            await env.read_qp(victim)
        for qpn in candidates:
            env.send_rx(qpn, ecn=3)
        while env.bench.rx.busy():
            await env.cycles(1)
        await env.cycles(200)
        if slot_writes(env, victim, start):
            return slot_writes(env, victim, start)[0]

    # Walk
    for qpn in others:
        if qpn >= limit or env.model.qp(qpn).state != 0:
            continue
        env.send_rx(qpn, ecn=3)
        while len(env.bench.rx.queue) > 4:
            await env.cycles(1)
        if slot_writes(env, victim, start):
            break
    while env.bench.rx.busy():
        await env.cycles(1)
    for _ in range(2000):
        if slot_writes(env, victim, start):
            return slot_writes(env, victim, start)[0]
        await env.cycles(1)
    seen = {qpn: (slot_reads(env, qpn, start), slot_writes(env, qpn, start)) for qpn in [victim] + candidates}
    env.bench.fail(f"QP {victim} was never written back after misses to other QPs (reads, writes: {seen})")
    env.check()


async def push_out(env, victim, peers):
    """Evict the victim with CE marks to valid QPs of its set.

    Misses of QPs that are not valid may pass a valid line over for thousands of cycles. The
    block may also fetch the context again soon after the write-back, so we go on until it
    stays out.
    """
    bench = env.bench
    for _ in range(6):
        for qpn in peers:
            env.send_rx(qpn, ecn=3)
        while bench.rx.busy():
            await env.cycles(1)
        await env.cycles(300)
        reads = slot_reads(env, victim)
        writes = slot_writes(env, victim)
        if writes and (not reads or writes[-1] > reads[-1]):
            return
    bench.fail(f"QP {victim} stayed resident through six rounds of misses of {peers}")
    env.check()


def watch_read_returns(env):
    """Cycles of every R handshake, with the slot it answered (by the order of ARs per ID)."""
    bench = env.bench
    dut = bench.dut
    returns = []
    issued = {}

    def listener(cycle):
        if read_int(dut.o_axi_arvalid) and read_int(dut.i_axi_arready):
            issued.setdefault(read_int(dut.o_axi_arid), []).append(read_int(dut.o_axi_araddr))
        if read_int(dut.i_axi_rvalid) and read_int(dut.o_axi_rready):
            pending = issued.get(read_int(dut.i_axi_rid))
            if pending:
                returns.append((cycle, pending.pop(0) // SLOT_BYTES))

    bench.listeners.append(listener)
    return returns


def hold_completions(env):
    """Completions wait in the engine until released."""
    env.engine.latency = (HELD, HELD)


def release_completion(env, qpn, cycle):
    """Offer the held completion of qpn from cycle on; returns False if there is none."""
    for index, (_, order, fields) in enumerate(env.engine.completions):
        if fields["qpn"] == qpn:
            env.engine.completions[index] = (cycle, order, fields)
            return True
    return False


def record_completions(env):
    """Wrap the model's completion entry so the test sees each acceptance cycle."""
    model = env.model
    accepted = []
    original = model.completion

    def completion(cycle, qpn, *rest):
        accepted.append((cycle, qpn))
        original(cycle, qpn, *rest)

    model.completion = completion
    return accepted


async def grant_out(env, qpn, packet=1024, packets=3):
    """Give qpn work and wait for its first grant, with the completion held."""
    hold_completions(env)
    before = len(env.bench.grants)
    env.engine.configure(qpn, packet=packet)
    env.engine.add_work(env.bench.cycle, qpn, packets=packets)
    for _ in range(5000):
        if any(grant["qpn"] == qpn for _, grant in env.bench.grants[before:]):
            return
        await env.cycles(1)
    env.bench.fail(f"QP {qpn} got no grant")
    env.check()


def failing_write(env, qpn, delay):
    """The write of qpn's slot waits delay cycles and then gets SLVERR."""
    writer = env.bench.store.write_if
    clock = env.bench.dut.i_clk
    original = writer._write
    slot = env.model.regs["CTX_BASE_LO"] + qpn * SLOT_BYTES

    async def write(address, data):
        if address & ~(SLOT_BYTES - 1) == slot:
            await ClockCycles(clock, delay)
            raise OSError("injected write error")
        await original(address, data)

    writer._write = write


def watch_ar(env):
    """Per cycle, the AR and AW offers: (cycle, ARVALID, ARADDR, AWVALID, AWADDR)."""
    offers = []

    def listener(cycle):
        dut = env.bench.dut
        offers.append((cycle, read_int(dut.o_axi_arvalid), read_int(dut.o_axi_araddr),
                       read_int(dut.o_axi_awvalid), read_int(dut.o_axi_awaddr)))

    env.bench.listeners.append(listener)
    return offers


def store_sending(env):
    return env.bench.store.sending


def port_summary(env):
    """Where traffic stands: last acceptance per input, offers waiting, AXI reads outstanding."""
    bench = env.bench
    dut = bench.dut
    parts = []
    for stream in bench.inputs:
        parts.append(f"{stream.name} accepted {stream.accepted} stalls {stream.stalls} "
                     f"waiting {stream.current is not None} ready {read_int(stream.ready)}")
    last_read = bench.axi_reads[-1][0] if bench.axi_reads else None
    parts.append(f"AR {len(bench.axi_reads)} (last at {last_read}) AW {len(bench.axi_writes)} reads due {len(bench.store.due)} "
                 f"ids waiting {sum(len(queue) for queue in bench.store.id_order.values())}")
    parts.append(f"engine completions {len(env.engine.completions)} doorbells {len(env.engine.doorbells)}")
    parts.append(f"o_gnt_valid {read_int(dut.o_gnt_valid)} o_cnp_valid {read_int(dut.o_cnp_valid)}")
    parts.append(f"RVALID {read_int(dut.i_axi_rvalid)} RREADY {read_int(dut.o_axi_rready)} "
                 f"ARVALID {read_int(dut.o_axi_arvalid)} AWVALID {read_int(dut.o_axi_awvalid)} "
                 f"BVALID {read_int(dut.i_axi_bvalid)} sending {store_sending(env)}")
    return ", ".join(parts)


async def quiesce(env, step=500, limit=60000):
    """Wait until every CE mark and CNP accepted so far is accounted for in the counters.

    Events parked behind a fill leave no expectation in the model when they only bump a
    counter, so the model's idea of quiescence can come before the block's. Lost events
    never balance, and check_counters reports them after the limit.
    """
    model = env.model
    for _ in range(0, limit, step):
        seen = await env.read_counters()
        queued = model.cnp_pushed - model.cnp_popped
        marks = seen["CNP_SENT"] + seen["CE_SUPP_INTERVAL"] + seen["CE_SUPP_FULL"] + seen["CE_SUPP_INVALID"]
        cnps = seen["CNP_HANDLED"] + seen["CNP_IGN_INVALID"] + seen["CNP_IGN_HOLDOFF"]
        if seen["CE_RX"] == marks + queued and seen["CNP_RX"] == cnps:
            return
        await env.cycles(step)


class VisitTracker:
    """Sweeper visits found by reading SWEEP_VISITS, each handed to the model with the cycles in
    which it can have been taken. The first poll must come while CTRL.ENABLE is clear, because the
    sweeper starts again at QPN 0 when enabled."""

    def __init__(self, env):
        self.env = env
        self.bench = env.bench
        self.model = env.model
        self.base = None
        self.found = 0
        self.since = None
        self.polls = 0
        self.widest = 0
        self.windows = []
        self.enable = None
        env.model.visits_tracked = True

    async def poll(self):
        bench = self.bench
        await bench.host.read(bench.addr("SWEEP_VISITS"))
        record = bench.apb_done.popleft()
        if record["write"] or record["addr"] != bench.addr("SWEEP_VISITS"):
            raise AssertionError(f"APB monitor out of step: {record}")
        self.polls += 1

        # A visit taken at edge e shows to a read whose access phase starts at e + 2, the cycle
        # before PREADY. We allow two cycles either side of that.
        counted_by = record["cycle"] - 1
        count = record["data"]
        if self.base is None:
            if self.model.regs["CTRL"] & 1:
                raise AssertionError("the first poll of the sweeper must come before CTRL.ENABLE")
            self.base = count
            self.since = counted_by
            return
        if self.enable is None:
            self.enable = self.bench.ctrl_changed + 1
        visits = count - self.base
        if visits < self.found:
            bench.fail(f"cycle {record['cycle']}: SWEEP_VISITS went back from {self.base + self.found} "
                       f"to {count}")
            return
        qp_count = self.model.regs["QP_COUNT"]
        first = self.since - 3
        last = counted_by
        for index in range(self.found, visits):
            self.windows.append((first, last))
            self.model.sweep_visit(first, index % qp_count, last)
        if visits > self.found:
            self.widest = max(self.widest, last - first)
        self.found = visits
        self.since = counted_by

    def due(self, index):
        """Due cycle of visit index. The visits fall due SWEEP_INTERVAL apart on a grid that starts
        in the cycle after the write of CTRL.ENABLE, and the visits found so far tell whether the
        first is due there or one interval later."""
        interval = self.model.regs["SWEEP_INTERVAL"]
        lag = min(last - self.enable - number * interval for number, (_, last) in enumerate(self.windows))
        return self.enable + (index + lag // interval) * interval

    async def run(self, until):
        """Poll back to back until the cycle."""
        while self.bench.cycle < until:
            await self.poll()

    async def read_qp(self, qpn, limit=5000):
        """A read command whose read-back the model checks after the visits up to its DONE.
        Returns the np_stale the model held certain before the command, or None, and the words."""
        env = self.env
        await self.poll()
        expected = self.model.np_expected(qpn)
        await env.start_command(OP_READ, qpn)
        for _ in range(limit):
            status = await env.apb.read("CMD_STATUS", check=False)
            if not status & 1 and status & 2:
                break
        else:
            self.bench.fail(f"read of QP {qpn} did not finish within {limit} polls")
            env.check()
        done = self.bench.cycle
        await self.poll()
        stamp = await env.apb.read("CMD_STAMP", check=False)
        words = [await env.apb.read(f"CMD_DATA{index}", check=False) for index in range(5)]
        try:
            self.model.command_done(done, (status >> 4) & 0xF, stamp, words)
        except Ambiguous as exc:
            self.bench.fail(f"test defect: {exc}")
        env.check()
        return expected, words
