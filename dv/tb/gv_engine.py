"""Transmit engine, MAC pause and bottleneck models that surround the block."""

import random
from collections import deque
from dataclasses import dataclass, field


@dataclass
class EngineQp:
    packet: int = 1024
    pending: int = 0  # packets waiting
    sent_bytes: int = 0
    grants: list = field(default_factory=list)  # (cycle, bytes)


class Engine:
    """Sends whole packets against each grant and answers with a completion.

    The more-work flag is fixed when the grant is served, and work that arrives at
    an empty queue posts a doorbell at once, even while that completion is still
    on its way. So a doorbell can overtake the completion that reported no work.
    """

    def __init__(self, seed, latency=(4, 12), repost_delay=(8, 40)):
        self.rng = random.Random(seed)
        self.latency = latency
        self.repost_delay = repost_delay
        self.qps = {}
        self.doorbells = deque()  # (earliest cycle, qpn)
        self.completions = []  # (ready cycle, order, fields)
        self.order = 0
        self.on_send = None  # callback(cycle, qpn, packet bytes, count) for a line model
        self.after_grant = None  # callback(cycle, qpn) once the completion is queued

    def qp(self, qpn):
        if qpn not in self.qps:
            self.qps[qpn] = EngineQp()
        return self.qps[qpn]

    def configure(self, qpn, packet=1024):
        self.qp(qpn).packet = packet

    def add_work(self, cycle, qpn, packets=1):
        entry = self.qp(qpn)
        was_empty = entry.pending == 0
        entry.pending += packets
        if was_empty:
            self.doorbells.append((cycle, qpn))

    def start_endless(self, cycle, qpn, packet):
        entry = self.qp(qpn)
        entry.packet = packet
        was_empty = entry.pending == 0
        entry.pending = 1 << 40
        if was_empty:
            self.doorbells.append((cycle, qpn))

    def stop(self, qpn):
        self.qp(qpn).pending = 0

    def grant(self, cycle, qpn, tag, incarnation, tc, allow):
        entry = self.qp(qpn)
        packets = max(1, -(-allow // entry.packet))
        count = min(packets, entry.pending)
        entry.pending -= count
        nbytes = count * entry.packet
        entry.sent_bytes += nbytes
        entry.grants.append((cycle, nbytes))
        if self.on_send is not None and count:
            self.on_send(cycle, qpn, entry.packet, count)
        ready = cycle + self.rng.randint(*self.latency)
        fields = {
            "qpn": qpn,
            "tag": tag,
            "incarnation": incarnation,
            "tc": tc,
            "bytes": nbytes,
            "more": 1 if entry.pending > 0 else 0,
        }
        self.completions.append((ready, self.order, fields))
        self.order += 1
        if self.after_grant is not None:
            self.after_grant(cycle, qpn)

    def doorbell_returned(self, cycle, qpn):
        self.doorbells.append((cycle + self.rng.randint(*self.repost_delay), qpn))

    def next_doorbell(self, cycle):
        if self.doorbells and self.doorbells[0][0] <= cycle:
            return self.doorbells.popleft()[1]
        # Re-posted doorbells wait behind their delay, so look past the head
        for index, (ready, qpn) in enumerate(self.doorbells):
            if ready <= cycle:
                del self.doorbells[index]
                return qpn
        return None

    def next_completion(self, cycle):
        best = None
        for index, (ready, order, fields) in enumerate(self.completions):
            if ready <= cycle and (best is None or (ready, order) < best[0]):
                best = ((ready, order), index)
        if best is None:
            return None
        return self.completions.pop(best[1])[2]

    def idle(self):
        return not self.doorbells and not self.completions


class RedBottleneck:
    """One output port with RED marking and a fixed feedback delay.

    Bytes join the queue when the engine sends them and drain at the port rate.
    Each packet is marked CE with the RED probability of the queue it joins, and
    marked packets reach the receiver after the delay.
    """

    def __init__(self, seed, bytes_per_cycle, kmin, kmax, pmax, delay):
        self.rng = random.Random(seed)
        self.rate = bytes_per_cycle
        self.kmin = kmin
        self.kmax = kmax
        self.pmax = pmax
        self.delay = delay
        self.level = 0.0
        self.last = 0
        self.marks = deque()  # (arrival cycle at the receiver, qpn)
        self.delivered = {}  # qpn -> list of (cycle, bytes) leaving the port

    def _drain(self, cycle):
        self.level = max(0.0, self.level - (cycle - self.last) * self.rate)
        self.last = cycle

    def send(self, cycle, qpn, packet, count):
        self._drain(cycle)
        for _ in range(count):
            if self.level <= self.kmin:
                mark = False
            elif self.level >= self.kmax:
                mark = True
            else:
                prob = self.pmax * (self.level - self.kmin) / (self.kmax - self.kmin)
                mark = self.rng.random() < prob
            self.level += packet
            leave = cycle + int(self.level / self.rate)
            self.delivered.setdefault(qpn, []).append((leave, packet))
            if mark:
                self.marks.append((leave + self.delay, qpn))

    def due_marks(self, cycle):
        out = []
        while self.marks and self.marks[0][0] <= cycle:
            out.append(self.marks.popleft()[1])
        return out
