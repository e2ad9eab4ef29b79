"""Cycle-level driver and checker for the transmit scheduler harness.

The bench plays lane T (alloc, insert, free, completion), the transmit engine (grant and CNP
ports) and the MAC (XOFF), and checks every grant against the scheduling rules.
"""

import heapq
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

TC_COUNT = 8
MASK32 = (1 << 32) - 1
CFG_LAYOUT = [
    ("enable", 1), ("tb_shift", 4), ("timer", 16), ("timer_recip", 32), ("alpha_gain", 4),
    ("stage_f", 10), ("rate_ai", 20), ("rate_hai", 20), ("rate_min", 20), ("rate_max", 20),
    ("qp_count", 19), ("ctx_base", 40), ("np_interval", 16), ("holdoff", 16),
    ("rate_init", 20), ("alpha_init", 10), ("byte_thresh", 24), ("tpb", 32), ("slack", 16),
    ("grant_bytes", 16), ("allow_min", 16), ("cnp_tc", 3), ("sweep_interval", 24),
    ("quantum", 16 * TC_COUNT), ("node_quota", 13 * TC_COUNT),
]
# Release to grant, light load, output always ready: cursor take, chain walk, ready list,
# head buffer and output register, with margin
GRANT_LATENCY_BOUND = 16
# Acceptance at the insert ports to placement, both FIFOs and the pipeline
INSERT_SKEW = 16
# Fixed path from the cursor reaching a slot to a grant on o_gnt: take, record queue, expiry
# walk, ready list, head buffer and output register. A node placed well ahead of its due cycle
# can never be presented sooner, so a shorter gap means it was released early.
RELEASE_LATENCY = 7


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


def pack_node(qpn, tc, incarnation, allowance, due):
    return (((((qpn << 3) | tc) << 1 | incarnation) << 16 | allowance) << 32) | due


class Qp:
    """One queue pair as lane T sees it."""

    def __init__(self, qpn, tc, interval, allowance=4096, bytes_fn=None, work=None):
        self.qpn = qpn
        self.tc = tc
        self.incarnation = 0
        self.interval = interval
        self.allowance = allowance
        self.bytes_fn = bytes_fn or (lambda qp: qp.allowance)
        self.work = work  # grants still wanted, None = endless
        self.busy = False
        self.tag = None
        self.due_cycle = 0
        self.grants = 0
        self.bytes = 0
        self.destroyed = False


class Bench:
    def __init__(self, dut, nodes=4096, tb_shift=4, quantum=None, quota=None, cnp_tc=7,
                 grant_ready=1.0, cpl_latency=4, seed=None):
        self.dut = dut
        self.nodes = nodes
        self.node_bits = (nodes - 1).bit_length()
        self.tb_shift = tb_shift
        self.quantum = quantum or [4096] * TC_COUNT
        self.quota = quota or [nodes] * TC_COUNT
        self.cnp_tc = cnp_tc
        self.grant_ready = grant_ready
        self.cpl_latency = cpl_latency
        self.rng = random.Random(seed)
        self.cycle = 0
        self.xoff = 0
        self.xoff_since = [None] * TC_COUNT
        self.qps = {}
        self.by_tag = {}
        self.insert_queue = [deque(), deque()]
        self.inserting = [None, None]
        self.alloc_requests = deque()
        self.completions = []
        self.frees = deque()
        self.cpl_stream = deque()
        self.cnp_requests = deque()
        self.cnp_sent = []
        self.grant_log = []
        self.presented = None
        self.outstanding = [dict() for _ in range(TC_COUNT)]
        self.due_heap = [[] for _ in range(TC_COUNT)]
        self.tombstones = set()
        self.discards = 0
        self.errors = []
        self.grant_cycles = []
        self.late = []
        self.check_latency = True
        self.held = 0
        self.class_held = [0] * TC_COUNT
        self.release_quota = deque()
        self.returned = 0
        self.stopped = False
        # Nodes in level 1, and cascade moves placed after their due cycle, which count as due
        # in the slot they are placed in, the cycle after the move
        self.level1 = set()
        self.placed_late = {}
        # Move cycle plus one of every late node and its grant cycle, by QPN, kept for the tests
        self.late_log = {}
        self.late_moves = 0
        self.replaced = 0

    # Setup
    def cfg(self):
        return pack_cfg({"enable": 1, "tb_shift": self.tb_shift, "quantum": self.quantum,
                         "node_quota": self.quota, "cnp_tc": self.cnp_tc, "grant_bytes": 4096,
                         "allow_min": 64, "qp_count": 1 << 18})

    async def start(self, clock=True):
        dut = self.dut
        # Reset is applied before the first clock edge, so no assertion sees random state
        dut.i_rst_n.value = 0
        if clock:
            cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        dut.i_cfg.value = self.cfg()
        dut.i_xoff.value = 0
        for name in ("i_alloc_valid", "i_alloc_tc", "i_ins_valid", "i_ins_node", "i_ins_tag",
                     "i_free_valid", "i_free_tag", "i_cpl_valid", "i_cpl_tc", "i_cpl_tag",
                     "i_cpl_bytes", "i_tomb_ins_valid", "i_tomb_ins_qpn",
                     "i_tomb_ins_incarnation", "i_tomb_query_qpn", "i_tomb_clr_valid",
                     "i_tomb_clr_qpn", "i_tomb_clr_incarnation", "i_cnp_req_valid",
                     "i_cnp_req_qpn", "i_gnt_ready", "i_cnp_ready"):
            getattr(dut, name).value = 0
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.cycle = 0
        cocotb.start_soon(self._run())

    def stamp_of(self, cycle):
        return (cycle << (16 - self.tb_shift)) & MASK32

    def add_qp(self, qp):
        self.qps[qp.qpn] = qp
        return qp

    def doorbell(self, qp, due_cycle=None):
        """Lane T light slot: an IDLE QP takes a node and is inserted."""
        self.alloc_requests.append((qp, due_cycle))

    def set_xoff(self, tc, paused):
        if paused:
            self.xoff |= 1 << tc
            self.xoff_since[tc] = self.cycle
        else:
            self.xoff &= ~(1 << tc)
            self.xoff_since[tc] = None

    def destroy(self, qp):
        """Destroy of a BUSY QP: tombstone {qpn, incarnation}."""
        assert qp.busy
        qp.destroyed = True
        self.tombstones.add((qp.qpn, qp.incarnation))
        self.tomb_insert = (qp.qpn, qp.incarnation)

    # Per-cycle loop
    async def _run(self):
        dut = self.dut
        self.tomb_insert = None
        while not self.stopped:
            await FallingEdge(dut.i_clk)
            self._sample_and_drive()
            await RisingEdge(dut.i_clk)
            self.cycle += 1

    def _error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def _sample_and_drive(self):
        dut = self.dut
        now = self.cycle

        # Stamp agrees with the bench cycle count
        if int(dut.o_stamp.value) != self.stamp_of(now):
            self._error("timebase and bench disagree")

        # Level 1 and the cascade
        if int(dut.o_level1_valid.value):
            self.level1.add(int(dut.o_level1_tag.value))
        moves = int(dut.o_move_valid.value)
        if moves:
            tags = int(dut.o_move_tag.value)
            late = int(dut.o_move_late.value)
            for half in range(2):
                if moves >> half & 1:
                    tag = tags >> (half * self.node_bits) & ((1 << self.node_bits) - 1)
                    self.level1.discard(tag)
                    if late >> half & 1:
                        self.placed_late[tag] = now + 1
                        self.late_moves += 1
        if int(dut.o_replace_valid.value):
            self.placed_late[int(dut.o_replace_tag.value)] = now + 1
            self.replaced += 1

        # Grant port
        if int(dut.o_gnt_valid.value):
            grant = (int(dut.o_gnt_qpn.value), int(dut.o_gnt_tag.value),
                     int(dut.o_gnt_incarnation.value), int(dut.o_gnt_tc.value),
                     int(dut.o_gnt_allowance.value))
            if self.presented is None:
                self.presented = (now, grant)
                self._check_presented(now, grant)
            elif self.presented[1] != grant:
                self._error("grant changed while presented")
            ready = self.rng.random() < self.grant_ready
            dut.i_gnt_ready.value = int(ready)
            if ready:
                self._accept_grant(now, grant)
                self.presented = None
        else:
            if self.presented is not None:
                self._error("grant valid dropped")
            dut.i_gnt_ready.value = int(self.rng.random() < self.grant_ready)

        # CNP port
        if int(dut.o_cnp_valid.value):
            if int(dut.o_gnt_valid.value):
                self._error("grant and CNP presented together")
            ready = self.rng.random() < self.grant_ready
            dut.i_cnp_ready.value = int(ready)
            if ready:
                self.cnp_sent.append((now, int(dut.o_cnp_qpn.value)))
                since = self.xoff_since[self.cnp_tc]
                if since is not None and since < now - 1:
                    self._error("CNP sent while its class is paused")
        else:
            dut.i_cnp_ready.value = int(self.rng.random() < self.grant_ready)

        # CNP queue head (the gv_np side): popped when the arbiter takes it
        if self.cnp_requests and int(dut.i_cnp_req_valid.value) and \
                int(dut.o_cnp_req_ready.value):
            self.cnp_requests.popleft()
        dut.i_cnp_req_valid.value = int(bool(self.cnp_requests))
        dut.i_cnp_req_qpn.value = self.cnp_requests[0] if self.cnp_requests else 0

        # Discards
        if int(dut.o_discard.value):
            self.discards += 1
            key = (int(dut.o_discard_qpn.value), int(dut.o_discard_incarnation.value))
            qp = self.qps.get(key[0])
            if qp is None or not qp.destroyed or key not in self.tombstones or not qp.busy:
                self._error(f"discard of live qpn {key[0]}")
            else:
                self.discarded(qp)

        # Insert ports
        ready = int(dut.o_ins_ready.value)
        valid_bits = 0
        nodes = 0
        tags = 0
        for port in range(2):
            if self.inserting[port] is None and self.insert_queue[port]:
                self.inserting[port] = self.insert_queue[port].popleft()
            if self.inserting[port] is not None:
                qp, due_cycle, due = self.inserting[port]
                valid_bits |= 1 << port
                nodes |= pack_node(qp.qpn, qp.tc, qp.incarnation, qp.allowance, due) << (70 * port)
                tags |= qp.tag << (self._tag_bits() * port)
                if ready >> port & 1:
                    self._accepted(qp, due_cycle, now)
                    self.inserting[port] = None
        dut.i_ins_valid.value = valid_bits
        dut.i_ins_node.value = nodes
        dut.i_ins_tag.value = tags

        # Frees and completions (main slot)
        dut.i_free_valid.value = 0
        dut.i_cpl_valid.value = 0
        dut.i_tomb_clr_valid.value = 0
        while self.completions and self.completions[0][0] <= now and not self.cpl_stream:
            _, _, qp, nbytes = heapq.heappop(self.completions)
            self.cpl_stream.append((qp, nbytes))
        if self.cpl_stream:
            qp, nbytes = self.cpl_stream.popleft()
            self._complete(qp, nbytes, now)

        # A returned node counts against its class until the pool has taken it back
        while self.release_quota and self.release_quota[0][0] <= now:
            self.class_held[self.release_quota.popleft()[1]] -= 1

        # Allocation (light slot): o_alloc_ok follows i_alloc_tc, which was set in an earlier
        # half cycle and is kept through the cycle of the allocation
        dut.i_alloc_valid.value = 0
        if self.alloc_requests:
            qp, due_cycle = self.alloc_requests[0]
            if int(dut.i_alloc_tc.value) != qp.tc:
                dut.i_alloc_tc.value = qp.tc
            elif not int(dut.o_alloc_ok.value):
                # Doorbell handed back: try the next one
                self.alloc_requests.rotate(-1)
                self.returned += 1
            else:
                tag = int(dut.o_alloc_tag.value)
                dut.i_alloc_valid.value = 1
                self.alloc_requests.popleft()
                if tag in self.by_tag:
                    self._error(f"tag {tag} handed out twice")
                self.by_tag[tag] = qp
                self.held += 1
                self.class_held[qp.tc] += 1
                if self.class_held[qp.tc] > self.quota[qp.tc]:
                    self._error(f"class {qp.tc} over its quota")
                qp.tag = tag
                qp.busy = True
                due_cycle = max(qp.due_cycle, now) if due_cycle is None else due_cycle
                self._queue_insert(1, qp, due_cycle)

        # Tombstone insert
        dut.i_tomb_ins_valid.value = 0
        if self.tomb_insert is not None:
            qpn, incarnation = self.tomb_insert
            dut.i_tomb_ins_valid.value = 1
            dut.i_tomb_ins_qpn.value = qpn
            dut.i_tomb_ins_incarnation.value = incarnation
            self.tomb_insert = None
        dut.i_xoff.value = self.xoff

    def _tag_bits(self):
        return (self.nodes - 1).bit_length()

    def _queue_insert(self, port, qp, due_cycle):
        """Due stamp inside cycle due_cycle - 1 or exactly at due_cycle: eligible at due_cycle."""
        fraction = self.rng.getrandbits(16 - self.tb_shift)
        if fraction:
            due = (self.stamp_of(due_cycle - 1) | fraction) & MASK32
        else:
            due = self.stamp_of(due_cycle)
        self.insert_queue[port].append((qp, due_cycle, due))

    def _accepted(self, qp, due_cycle, now):
        qp.due_cycle = due_cycle
        record = (due_cycle, now, qp.qpn, qp.tag)
        self.outstanding[qp.tc][qp.tag] = record
        heapq.heappush(self.due_heap[qp.tc], record)

    def _check_presented(self, now, grant):
        qpn, tag, incarnation, tc, allowance = grant
        qp = self.by_tag.get(tag)
        if qp is None or qp.qpn != qpn:
            self._error(f"grant for unknown tag {tag} qpn {qpn}")
            return
        if qp.destroyed and (qpn, incarnation) in self.tombstones:
            self._error(f"grant for tombstoned qpn {qpn}")
        if tc != qp.tc or incarnation != qp.incarnation or allowance != qp.allowance:
            self._error(f"grant payload mismatch for qpn {qpn}")
        record = self.outstanding[tc].get(tag)
        if record is None:
            self._error(f"grant for qpn {qpn} not in the wheel")
            return
        due_cycle, accepted, _, _ = record
        effective = max(due_cycle, self.placed_late.get(tag, due_cycle))
        # Never before the due cycle
        if now < due_cycle:
            self._error(f"qpn {qpn} granted at {now}, due {due_cycle}")
        if accepted + INSERT_SKEW < due_cycle and now < due_cycle + RELEASE_LATENCY:
            self._error(f"qpn {qpn} released before cycle {due_cycle}")
        if (self.xoff >> tc) & 1 and self.xoff_since[tc] < now - 1:
            self._error(f"grant from paused class {tc}")
        # Order within the class: no waiting node that was inserted well before and is due
        # strictly earlier
        heap = self.due_heap[tc]
        while heap and self.outstanding[tc].get(heap[0][3]) is not heap[0]:
            heapq.heappop(heap)
        for other in heapq.nsmallest(8, heap):
            if other[0] >= effective:
                break
            other_effective = max(other[0], self.placed_late.get(other[3], other[0]))
            if other_effective >= effective or other[3] in self.level1:
                continue
            if self.outstanding[tc].get(other[3]) is other and other[1] + INSERT_SKEW < accepted:
                self._error(f"qpn {qpn} (due {due_cycle}) overtook qpn {other[2]} "
                            f"(due {other[0]})")
                break
        self.late.append(now - max(effective, accepted))
        if tag in self.placed_late:
            self.late_log[qpn] = (self.placed_late[tag], now)
        self.placed_late.pop(tag, None)
        del self.outstanding[tc][tag]

    def _accept_grant(self, now, grant):
        qpn, tag, incarnation, tc, allowance = grant
        qp = self.by_tag.get(tag)
        self.grant_cycles.append(now)
        self.grant_log.append((now, qpn, tc, allowance))
        if qp is None:
            return
        qp.grants += 1
        nbytes = qp.bytes_fn(qp)
        qp.bytes += nbytes
        heapq.heappush(self.completions, (now + self.cpl_latency, self.rng.random(), qp, nbytes))

    def _complete(self, qp, nbytes, now):
        dut = self.dut
        dut.i_cpl_valid.value = 1
        dut.i_cpl_tc.value = qp.tc
        dut.i_cpl_tag.value = qp.tag
        dut.i_cpl_bytes.value = nbytes
        if qp.destroyed:
            # Stray completion: frees the node and clears the tombstone
            self._free(qp)
            dut.i_tomb_clr_valid.value = 1
            dut.i_tomb_clr_qpn.value = qp.qpn
            dut.i_tomb_clr_incarnation.value = qp.incarnation
            self.tombstones.discard((qp.qpn, qp.incarnation))
            return
        more = qp.work is None or qp.grants < qp.work
        base = max(qp.due_cycle, now)
        if more:
            self._queue_insert(0, qp, base + qp.interval)
        else:
            qp.due_cycle = base + qp.interval
            self._free(qp)

    def _free(self, qp):
        dut = self.dut
        dut.i_free_valid.value = 1
        dut.i_free_tag.value = qp.tag
        del self.by_tag[qp.tag]
        self.held -= 1
        self.release_quota.append((self.cycle + 2, qp.tc))
        qp.busy = False
        qp.tag = None

    def discarded(self, qp):
        """A tombstoned node left the wheel without a grant."""
        for tc in range(TC_COUNT):
            self.outstanding[tc].pop(qp.tag, None)
        del self.by_tag[qp.tag]
        self.held -= 1
        self.release_quota.append((self.cycle + 3, qp.tc))
        self.tombstones.discard((qp.qpn, qp.incarnation))
        qp.busy = False
        qp.tag = None

    # Helpers for tests
    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)

    async def wait_until(self, condition, limit):
        for _ in range(limit):
            if condition():
                return True
            await RisingEdge(self.dut.i_clk)
        return condition()

    def outstanding_count(self):
        return sum(len(table) for table in self.outstanding)

    def check(self):
        assert not self.errors, "\n".join(self.errors[:20])
