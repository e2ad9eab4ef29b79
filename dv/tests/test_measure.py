"""Long measurement runs of the targets (make measure), outside the regression suite."""

import random

import pyuvm

from gv_env import GvTest
from gv_measure import (GrantSlots, check_grant_slots, create_many, create_paced, drain_paced,
                        line_bytes_per_cycle, one_slot_grants, pacing_accuracy, rate_for_interval,
                        rx_cut_throughput, watch_grant_slots)
from gv_regmap import NP_INTERVAL_MAX

PACKETS = 2000
SLACK_CYCLES = 2 * 64 << 2


@pyuvm.test()
class MeasureSinglePacketMessages(GvTest):
    """Single-packet messages over 4,096 QPs: a doorbell and a completion per packet."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=4096, tb_shift=4, timer=64, SLACK=256)
        await env.configure(GRANT_BYTES=64, ALLOW_MIN=64)
        await create_many(self, range(4096))
        env.engine.latency = (8, 16)
        rng = random.Random(83)
        for qpn in range(4096):
            env.engine.configure(qpn, packet=64)
        first = len(env.bench.grants)
        start = env.bench.cycle
        slots = GrantSlots(env.bench)
        env.bench.listeners.append(slots)
        for _ in range(200):
            for qpn in rng.sample(range(4096), 64):
                env.engine.add_work(env.bench.cycle, qpn, packets=1)
            await env.cycles(50)
        env.bench.listeners.remove(slots)
        rate = (len(env.bench.grants) - first) / (env.bench.cycle - start)
        env.bench.logger.info(f"grant rate with single-packet messages: {rate:.3f} per cycle")
        check_grant_slots(env, "single-packet messages over 4,096 QPs", slots)
        await env.drain(limit=100000)
        await env.check_counters()
        # 64 messages every 50 cycles is more than the one grant a cycle the port can carry
        if rate < 0.95 * min(1.0, 64 / 50):
            env.bench.fail(f"grant rate {rate:.3f} per cycle is below the offered load")


@pyuvm.test()
class MeasureGrantRateManyQps(GvTest):
    """4,096 QPs of eight classes: 3,072 paced 1,024 to 262,144 cycles apart and 1,024 with random
    bursts at the line rate, then the same under a CNP flood. No lost grant slot."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=4096, tb_shift=4, timer=64, RATE_AI=0, RATE_HAI=0, RATE_MIN=1)
        await env.configure(GRANT_BYTES=64, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF, SLACK=256, HOLDOFF=64)
        rng = env.random(87)
        paced = range(1024, 4096)
        rates = {qpn: rate_for_interval(env.model, 64, round(2 ** rng.uniform(10, 18))) for qpn in paced}
        await create_paced(self, range(4096), lambda qpn: rates.get(qpn, 0xFFFFF), tc_of=lambda qpn: qpn % 8)
        env.engine.latency = (4, 16)
        for qpn in range(4096):
            env.engine.configure(qpn, packet=64)
        for qpn in paced:
            env.engine.add_work(bench.cycle, qpn, packets=1 << 20)

        def bursts(cycle):
            if rng.random() < 0.02:
                env.engine.add_work(cycle, rng.randrange(1024), packets=rng.randint(1, 40))

        await env.cycles(5000)
        quiet = await watch_grant_slots(env, 40000, bursts)
        for _ in range(20000):
            env.send_rx(rng.randrange(4096), cnp=1)
        flood = await watch_grant_slots(env, 20000, bursts)
        check_grant_slots(env, "4,096 QPs", quiet)
        check_grant_slots(env, "4,096 QPs, CNP flood", flood)
        for qpn in range(4096):
            env.engine.stop(qpn)
        await drain_paced(env, 600000)
        await env.check_counters()


@pyuvm.test()
class MeasureGrantRateOneSlot(GvTest):
    """Every node of the build falls due in one level-1 slot of the wheel: no lost grant slot while
    they drain through the grant port."""

    async def body(self):
        await one_slot_grants(self, self.env.model.figures["nodes"], tb_shift=4)


class MeasureRxCuts(GvTest):
    """Receive events every cycle with back-to-back cuts on different QPs, never refused."""

    qp_count = 4

    async def body(self):
        env = self.env
        stalls, handled, cnps = await rx_cut_throughput(self, self.qp_count, 20000, seed=81)
        env.bench.logger.info(f"receive stalls over {self.qp_count} QPs: {stalls}, "
                              f"{handled} of {cnps} CNPs handled")
        if handled != cnps:
            env.bench.fail(f"{cnps - handled} of {cnps} CNPs were not handled, so cuts did not run back to back")
        if stalls:
            env.bench.fail(f"o_rx_ready low for {stalls} cycles with {self.qp_count} resident QPs")


@pyuvm.test()
class MeasureRxCutsFourQps(MeasureRxCuts):
    qp_count = 4


@pyuvm.test()
class MeasureRxCutsManyQps(MeasureRxCuts):
    qp_count = 4096


class MeasurePacing(GvTest):
    """Achieved rate within 1% of rc over 2,000 packets."""

    rate = 0xFFFFF
    packet = 1024
    tpb_divisor = 1

    async def body(self):
        env = self.env
        line = line_bytes_per_cycle(env.model.build) * self.tpb_divisor
        # Packets of the catch-up window, which may go at up to twice the rate, and of the last
        # grant are not measured, so they come on top
        per_grant = -(-max(self.packet, self.rate * 4096 >> 20) // self.packet)
        skipped = int(2 * SLACK_CYCLES * line * self.rate / (1 << 20) / self.packet) + 2 * per_grant + 8
        ratio, sent = await pacing_accuracy(self, self.rate, self.packet, PACKETS + skipped,
                                            tpb_divisor=self.tpb_divisor)
        env.bench.logger.info(f"pacing rc {self.rate:#x} {self.packet} B, TPB divided by {self.tpb_divisor}: "
                              f"achieved/expected {ratio:.5f} over {sent} packets")
        if sent < PACKETS:
            env.bench.fail(f"pacing at rc {self.rate:#x} with {self.packet} B measured only {sent} packets")
        if abs(ratio - 1) > 0.01:
            env.bench.fail(f"pacing at rc {self.rate:#x} with {self.packet} B: ratio {ratio:.4f}")


# Rates of 1%, 10%, 50% and 100% of the line
@pyuvm.test()
class MeasurePacingOne64(MeasurePacing):
    rate, packet = 0x028F6, 64


# At the build's TPB this point needs 2.5 million cycles, so it also runs against a line 16
# times faster. The reciprocal and the remainder carry see the same rc.
@pyuvm.test()
class MeasurePacingOne1K(MeasurePacing):
    rate, packet, tpb_divisor = 0x028F6, 1024, 16


@pyuvm.test()
class MeasurePacingOne1KLine(MeasurePacing):
    rate, packet = 0x028F6, 1024


@pyuvm.test()
class MeasurePacingTen64(MeasurePacing):
    rate, packet = 0x1999A, 64


@pyuvm.test()
class MeasurePacingTen1K(MeasurePacing):
    rate, packet = 0x1999A, 1024


@pyuvm.test()
class MeasurePacingHalf64(MeasurePacing):
    rate, packet = 0x80000, 64


@pyuvm.test()
class MeasurePacingHalf1K(MeasurePacing):
    rate, packet = 0x80000, 1024


@pyuvm.test()
class MeasurePacingLine64(MeasurePacing):
    rate, packet = 0xFFFFF, 64


@pyuvm.test()
class MeasurePacingLine1K(MeasurePacing):
    rate, packet = 0xFFFFF, 1024


@pyuvm.test()
class MeasureWheelSlotCascade(GvTest):
    """3,000 resident QPs fall due within a few thousand cycles, 50,000 cycles after their
    doorbells, while 4 QPs run at the line rate and a receive event comes every cycle. The
    receive port is never held, no grant slot is lost and every node is granted."""

    async def body(self):
        env = self.env
        bench = env.bench
        await self.standard_setup(qp_count=4096, tb_shift=4, timer=64, RATE_AI=0, RATE_HAI=0, RATE_MIN=1)
        await env.configure(GRANT_BYTES=64, ALLOW_MIN=64, BYTE_THRESH=0xFFFFFF, SLACK=0,
                            NP_INTERVAL=NP_INTERVAL_MAX, HOLDOFF=64)
        slow = range(8, 3008)
        fast = range(4)
        slow_rate = rate_for_interval(env.model, 64, 50000)
        await create_paced(self, [*fast, *slow], lambda qpn: slow_rate if qpn in slow else 0xFFFFF,
                           tc_of=lambda qpn: qpn % 8)
        env.engine.latency = (4, 12)
        for qpn in [*fast, *slow]:
            env.engine.configure(qpn, packet=64)

        # One packet each, so every slow QP goes idle with t_next 50,000 cycles ahead, then a
        # doorbell each at once, so all their nodes fall due together
        for qpn in slow:
            env.engine.add_work(bench.cycle, qpn, packets=1)
        while not env.engine.idle() or any(env.model.qps[qpn].node is not None for qpn in slow):
            await env.cycles(100)
        first = bench.cycle
        for qpn in slow:
            env.engine.add_work(bench.cycle, qpn, packets=1)
        for _ in range(100):
            if sum(1 for qpn in slow if env.model.qps[qpn].node is not None) == len(slow):
                break
            await env.cycles(100)
        else:
            bench.fail("the slow QPs' doorbells were not all taken within 10,000 cycles")
        bench.logger.info(f"{len(slow)} doorbells taken in {bench.cycle - first} cycles at most")
        dues = sorted(int(env.model.qps[qpn].node.due * 16) for qpn in slow)
        bench.logger.info(f"slow nodes due from cycle {dues[0]} to {dues[-1]}, doorbells from cycle {first}")
        await env.cycles(max(0, dues[0] - bench.cycle - 3000))

        rng = env.random(89)
        window = dues[-1] - bench.cycle + 3000
        for qpn in fast:
            env.engine.add_work(bench.cycle, qpn, packets=1 << 20)
        valid = [*fast, *slow]
        for _ in range(window):
            env.send_rx(rng.choice(valid), ecn=rng.choice((1, 3)))
        stalls = bench.rx.stalls
        slots = await watch_grant_slots(env, window)
        stalls = bench.rx.stalls - stalls
        check_grant_slots(env, "3,000 nodes falling due together beside 4 line-rate QPs", slots)
        if stalls:
            bench.fail(f"o_rx_ready low for {stalls} cycles with every context resident")
        left = [qpn for qpn in slow if env.model.qps[qpn].node is not None]
        if left:
            bench.fail(f"{len(left)} slow QPs not granted {window} cycles later, first {left[0]}")
        for qpn in fast:
            env.engine.stop(qpn)
        await env.drain(limit=40000)
        await env.check_counters()
