"""Reaction point: cuts, alpha, hold-off and lazy catch-up checked bit for bit by read-back."""

import pyuvm

from gv_env import GvTest


class CutTest(GvTest):
    """CNPs at random gaps over four QPs, with a read-back after each."""

    gain = 4

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=8, ALPHA_GAIN=self.gain, STAGE_F=3)
        await env.configure(HOLDOFF=6, RATE_INIT=0xC0000, ALPHA_INIT=600)
        for qpn in range(4):
            await env.create(qpn)
        rng = env.random(20 + self.gain)
        for _ in range(40):
            qpn = rng.randrange(4)
            await env.cycles(rng.choice((0, 3, 10, 30, 90, 250)))
            env.send_rx(qpn, cnp=1)
            if rng.random() < 0.3:
                env.send_rx(qpn, cnp=1)
            await env.cycles(4)
            await env.read_qp(qpn)
        await env.drain()
        await env.check_counters()
        counters = env.model.counters
        assert counters["CNP_HANDLED"] > 10 and counters["CNP_IGN_HOLDOFF"] > 0, counters


@pyuvm.test()
class RpCutGain4(CutTest):
    gain = 4


@pyuvm.test()
class RpCutGain0(CutTest):
    gain = 0


@pyuvm.test()
class RpCutGain10(CutTest):
    gain = 10


@pyuvm.test()
class RpHoldoffZero(GvTest):
    """HOLDOFF 0: CNPs of one QP one and two cycles apart both cut, the second from the first."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=8)
        await env.configure(HOLDOFF=0, RATE_INIT=0xFFFFF)
        await env.create(1)
        await env.create(2)
        env.send_rx(1, cnp=1)
        env.send_rx(1, cnp=1)
        env.send_rx(2, cnp=1)
        env.send_rx(15, ecn=1)
        env.send_rx(2, cnp=1)
        await env.drain()
        await env.read_qp(1)
        await env.read_qp(2)
        await env.check_counters()
        assert env.model.counters["CNP_HANDLED"] == 4


@pyuvm.test()
class RpRateFloor(GvTest):
    """Repeated cuts stop at RATE_MIN and recovery stops at RATE_MAX."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=4, STAGE_F=1, RATE_AI=0x8000,
                                  RATE_HAI=0x10000, RATE_MIN=0x4000)
        await env.configure(HOLDOFF=0, RATE_INIT=0x90000, ALPHA_INIT=1023)
        await env.create(3)
        for _ in range(40):
            env.send_rx(3, cnp=1)
        await env.drain()
        await env.read_qp(3)
        await env.cycles(2000)
        await env.read_qp(3)


@pyuvm.test()
class RpCatchUpFastToAdditive(GvTest):
    """One catch-up runs fast recovery, additive increase and the RATE_MAX cap."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=4, STAGE_F=3, RATE_AI=0x6000,
                                  RATE_INIT=0xC0000, RATE_MAX=0xD0000)
        await env.configure(ALPHA_INIT=800, HOLDOFF=2)
        for qpn in range(4):
            await env.create(qpn)
        await env.cycles(40)
        for qpn in range(4):
            env.send_rx(qpn, cnp=1)
        # Reads at growing distances: each one covers more firings in one catch-up
        for qpn, wait in ((0, 30), (1, 120), (2, 400), (3, 1500)):
            await env.cycles(wait)
            await env.read_qp(qpn)
        # t_stage saturates at 1,023 and alpha reaches zero
        await env.cycles(17000)
        await env.read_qp(0)
        env.send_rx(0, cnp=1)
        await env.drain()
        await env.read_qp(0)
        await env.check_counters()


@pyuvm.test()
class RpCatchUpAdditiveToHyper(GvTest):
    """Byte firings lift b_stage past F, then one catch-up runs additive, hyper and the cap."""

    async def body(self):
        env = self.env
        await self.standard_setup(qp_count=16, timer=16, STAGE_F=2, RATE_AI=0x2000,
                                  RATE_HAI=0x9000, RATE_INIT=0x80000, RATE_MAX=0xF8000)
        await env.configure(HOLDOFF=2, BYTE_THRESH=2048, SLACK=64)
        await env.create(5, tc=1)
        await env.cycles(20)
        env.send_rx(5, cnp=1)
        await env.cycles(8)
        env.engine.configure(5, packet=1024)
        env.engine.add_work(env.bench.cycle, 5, packets=40)
        await env.drain(limit=30000)
        await env.read_qp(5)
        for wait in (100, 300, 3000):
            await env.cycles(wait)
            await env.read_qp(5)
        await env.check_counters()
