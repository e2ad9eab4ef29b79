"""Notification point: CE marks, suppression, the CNP queue and receive-event classes."""

import pyuvm

from gv_env import GvTest
from test_incast import one_way_flood


async def read_all(env, qpns):
    for qpn in qpns:
        await env.read_qp(qpn)


@pyuvm.test()
class NpStormOneQp(GvTest):
    """A CE every cycle on one QP gives exactly one request per suppression interval."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16)
        await env.configure(NP_INTERVAL=5)
        await env.create(2)
        env.bench.cnp_ready.set(0.6, burst=4)
        for _ in range(1500):
            env.send_rx(2, ecn=3)
        await env.drain()
        requests = sum(1 for _, qpn in env.bench.cnp_out if qpn == 2)
        # 1,500 cycles at 4 cycles a tick is about 375 ticks, one request per 5 ticks
        assert 60 <= requests <= 80, requests
        await read_all(env, [2])
        await env.check_counters()


@pyuvm.test()
class NpStormManyQps(GvTest):
    """Random CE, CNP and other events over 32 QPs, some invalid, with CNP back-pressure."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=64)
        await env.configure(NP_INTERVAL=24)
        valid = list(range(0, 32))
        for qpn in valid:
            await env.create(qpn, tc=qpn % 8)
        env.bench.cnp_ready.set(0.7, burst=3)
        env.bench.rx.gap = 0.2
        rng = env.random(5)
        for _ in range(4000):
            qpn = rng.choice(valid) if rng.random() < 0.9 else rng.randrange(32, 80)
            kind = rng.random()
            if kind < 0.7:
                env.send_rx(qpn, ecn=3, tc=rng.randrange(8), length=rng.randrange(64, 4096))
            elif kind < 0.75:
                env.send_rx(qpn, cnp=1)
            else:
                env.send_rx(qpn, ecn=rng.randrange(3))
        await env.drain(limit=40000)
        await read_all(env, valid)
        await env.check_counters()
        assert env.model.counters["CE_SUPP_INVALID"] > 0
        assert env.model.counters["RX_RANGE_DROP"] > 0
        assert env.model.counters["CE_SUPP_INTERVAL"] > 0


@pyuvm.test()
class NpQueueFull(GvTest):
    """With i_cnp_ready held low the block holds 64 or 65 requests and suppresses the rest."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16)
        await env.configure(NP_INTERVAL=0)
        for qpn in range(10):
            await env.create(qpn)
        env.bench.cnp_ready.set(0.0)
        env.model.cnp_ready_low = True
        for index in range(100):
            env.send_rx(index % 10, ecn=3)
        await env.cycles(400)

        # Counters while held
        seen = await env.read_counters()
        held = seen["CE_RX"] - seen["CE_SUPP_FULL"]
        if seen["CE_RX"] != 100 or seen["CNP_SENT"] != 0 or held not in (64, 65):
            env.bench.fail(f"full queue: CE_RX {seen['CE_RX']} CE_SUPP_FULL {seen['CE_SUPP_FULL']} "
                           f"CNP_SENT {seen['CNP_SENT']}, expected 100 marks with 64 or 65 held")
        if seen["CE_SUPP_INTERVAL"] or seen["CE_SUPP_INVALID"]:
            env.bench.fail(f"marks suppressed by interval or as invalid: {seen}")
        await read_all(env, range(10))

        # Drain: exactly the held requests come out, none beyond a QP's own marks
        env.model.cnp_ready_low = False
        env.bench.cnp_ready.set(1.0)
        await env.drain()
        sent = len(env.bench.cnp_out)
        if sent != held:
            env.bench.fail(f"{sent} CNP requests after the queue drained, {held} were held")
        for qpn in range(10):
            count = sum(1 for _, out in env.bench.cnp_out if out == qpn)
            if count > 10:
                env.bench.fail(f"QP {qpn} got {count} CNP requests from 10 marks")
        await env.check_counters()
        await read_all(env, range(10))

        # The queue is usable again
        for index in range(20):
            env.send_rx(index % 10, ecn=3)
        await env.drain()
        await env.check_counters()
        if len(env.bench.cnp_out) != sent + 20:
            env.bench.fail(f"{len(env.bench.cnp_out) - sent} requests for 20 marks after the drain")


@pyuvm.test()
class NpTwoMarksBackToBack(GvTest):
    """Two CE marks of one QP in consecutive cycles: the second sees the first's request."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16)
        await env.configure(NP_INTERVAL=3)
        for qpn in range(4):
            await env.create(qpn)
        rng = env.random(9)
        for _ in range(60):
            qpn = rng.randrange(4)
            for _ in range(rng.randint(1, 4)):
                env.send_rx(qpn, ecn=3)
            for _ in range(rng.randint(0, 24)):
                env.send_rx(15, ecn=1)
        await env.drain()
        await read_all(env, range(4))
        await env.check_counters()


@pyuvm.test()
class NpIntervalLimit(GvTest):
    """NP_INTERVAL above 4,096 ticks is refused. At 4,096, with one tick a cycle and a sweep pass of
    24,576 cycles, a second CE mark 4,096 to 69,536 ticks after the first asks for a CNP again, also
    where the age read modulo 2^16 is small or at least 2^15."""

    async def body(self):
        env = self.env
        bench = env.bench
        rng = env.random(140)
        limit = (1 << 15) - 7 * (1 << 12)
        await env.configure(QP_COUNT=64, TB_SHIFT=0, SWEEP_INTERVAL=384)

        # Refused writes leave the register as it was
        before = env.model.regs["NP_INTERVAL"]
        for value in [limit + 1, 36864, 0xFFFF] + [rng.randint(limit + 2, 0xFFFE) for _ in range(5)]:
            record = await env.apb.write("NP_INTERVAL", value)
            seen = await env.apb.read("NP_INTERVAL", check=False)
            if not record["error"] or seen != before:
                bench.fail(f"cycle {record['cycle']}: write of {value} to NP_INTERVAL gave PSLVERR {record['error']} "
                           f"and left {seen}, expected PSLVERR 1 and {before}")
                env.check()
        record = await env.apb.write("NP_INTERVAL", limit)
        if record["error"] or await env.apb.read("NP_INTERVAL", check=False) != limit:
            bench.fail(f"cycle {record['cycle']}: write of {limit} to NP_INTERVAL refused")
        env.check()

        err = await env.scrub()
        if err:
            raise AssertionError(f"scrub failed with {err}")
        await env.configure(CTRL=1)
        qpns = list(range(0, 64, 4))
        for qpn in qpns:
            await env.create(qpn, tc=qpn % 8)

        # First marks, then second marks from the interval to past the tick wrap
        gaps = [limit, limit + 1, 10000, 20000, 32767, 32768, 40000, 50000,
                65535, 65536, 65586, 66500, 67500, 68500, 69000, 69536]
        start = bench.cycle + 20
        for index, qpn in enumerate(qpns):
            env.send_rx(qpn, ecn=3, at=start + 8 * index)
        while bench.rx.busy():
            await env.cycles(1)
        first = {item["qpn"]: cycle for cycle, item in bench.rx_seen if item["qpn"] in qpns}
        for qpn, gap in zip(qpns, gaps):
            env.send_rx(qpn, ecn=3, at=first[qpn] + gap)
        while bench.rx.busy():
            await env.cycles(100)
        await env.cycles(500)

        marks = {}
        for cycle, item in bench.rx_seen:
            marks.setdefault(item["qpn"], []).append(cycle)
        requests = {qpn: sum(1 for _, out in bench.cnp_out if out == qpn) for qpn in qpns}
        ages = {qpn: marks[qpn][1] - marks[qpn][0] for qpn in qpns}
        self.logger.info(f"second marks {min(ages.values())} to {max(ages.values())} ticks after the first, "
                         f"requests {requests}")
        if min(ages.values()) < limit:
            bench.fail(f"a second mark only {min(ages.values())} ticks after the first")
        late = {qpn: (marks[qpn][1], ages[qpn]) for qpn in qpns if requests[qpn] != 2}
        if late:
            bench.fail(f"{sum(requests.values())} CNP requests for 32 marks; without a second request "
                       f"(QP: second mark's cycle, ticks after the first) {late}")
        env.check()
        await env.drain()
        await read_all(env, qpns)
        await env.check_counters()


@pyuvm.test()
class NpOneWayFlood(GvTest):
    """The one-way CE flood of IncastOneWayShift2 in the large build: o_rx_ready never low, requests,
    counters and read-backs exact, np_stale included."""

    async def body(self):
        await one_way_flood(self, 2, 136)
