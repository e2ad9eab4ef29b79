"""gv_rx_intake: classification, strobes, the input ready and the event to lane F, cycle by cycle."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

CFG_LAYOUT = [
    ("enable", 1), ("tb_shift", 4), ("timer", 16), ("timer_recip", 32), ("alpha_gain", 4),
    ("stage_f", 10), ("rate_ai", 20), ("rate_hai", 20), ("rate_min", 20), ("rate_max", 20),
    ("qp_count", 19), ("ctx_base", 40), ("np_interval", 16), ("holdoff", 16),
    ("rate_init", 20), ("alpha_init", 10), ("byte_thresh", 24), ("tpb", 32), ("slack", 16),
    ("grant_bytes", 16), ("allow_min", 16), ("cnp_tc", 3), ("sweep_interval", 24),
    ("quantum", 128), ("node_quota", 104),
]

QP_COUNT = 1000
FEV_CE = 0
FEV_CNP = 1


def pack_cfg(**fields):
    value = 0
    for name, bits in CFG_LAYOUT:
        value = (value << bits) | (fields.get(name, 0) & ((1 << bits) - 1))
    return value


def fev(kind, qpn, stamp, seq):
    """Packed fev_t: kind, QPN, stamp, seq and a zero argument field."""
    return (((kind << 18 | qpn) << 32 | stamp) << 12 | seq) << 25


async def run(dut, rng, cycles, credit_chance, block_chance):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_rx_valid.value = 0
    dut.i_ev_ready.value = 0
    dut.i_init_busy.value = 0
    dut.i_rx_hold.value = 0
    dut.i_order_hold.value = 0
    dut.i_fatal.value = 0
    dut.i_cfg.value = pack_cfg(enable=1, qp_count=QP_COUNT)
    for name in ("i_rx_qpn", "i_rx_ecn", "i_rx_cnp", "i_rx_tc", "i_rx_len", "i_stamp", "i_seq",
                 "i_cpl_valid", "i_cpl_qpn", "i_cpl_ready", "i_db_valid", "i_db_qpn", "i_db_ready"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    ready_r = False
    strobes = (0, 0, 0, 0)
    payload = None
    counts = {"forwarded": 0, "refused": 0, "no_credit": 0, "port_drops": 0}
    for cycle in range(cycles):
        # Inputs for this cycle. A parser event holds until it is taken.
        if payload is None and rng.random() < 0.7:
            qpn = rng.randrange(QP_COUNT + 24) if rng.random() < 0.1 else rng.randrange(QP_COUNT)
            payload = (qpn, rng.randrange(4), int(rng.random() < 0.4))
        dut.i_rx_valid.value = int(payload is not None)
        if payload is not None:
            dut.i_rx_qpn.value, dut.i_rx_ecn.value, dut.i_rx_cnp.value = payload
        stamp = (cycle * 7919) & 0xFFFFFFFF
        seq = cycle % 4096
        dut.i_stamp.value = stamp
        dut.i_seq.value = seq
        # Lane F's credit is a register of its own, drawn here at random
        credit = rng.random() < credit_chance
        # The block is ready unless the cache initialises or the receive path holds
        block_ready = rng.random() < block_chance
        init_busy = not block_ready and rng.random() < 0.5
        rx_hold = not block_ready and not init_busy
        hold = rng.random() < 0.03
        dut.i_ev_ready.value = int(credit)
        dut.i_init_busy.value = int(init_busy)
        dut.i_rx_hold.value = int(rx_hold)
        dut.i_order_hold.value = int(hold)

        # Completion and doorbell ports, with QPNs in and out of range
        ports = {}
        for port in ("cpl", "db"):
            valid = rng.random() < 0.5
            qpn = QP_COUNT + rng.randrange(24) if rng.random() < 0.2 else rng.randrange(QP_COUNT)
            ready = rng.random() < 0.7
            ports[port] = (valid, qpn, ready)
            getattr(dut, f"i_{port}_valid").value = int(valid)
            getattr(dut, f"i_{port}_qpn").value = qpn
            getattr(dut, f"i_{port}_ready").value = int(ready)
        await ReadOnly()

        port_open = not init_busy
        for port, (valid, qpn, ready) in ports.items():
            want = {"valid": valid and port_open and qpn < QP_COUNT,
                    "open": ready and port_open,
                    "drop": valid and ready and port_open and qpn >= QP_COUNT}
            for name, value in want.items():
                got = int(getattr(dut, f"o_{port}_{name}").value)
                assert got == value, f"cycle {cycle}: o_{port}_{name} {got}, expected {value}"
            counts["port_drops"] += int(want["drop"])

        # Outputs against the model
        rx_ready = ready_r and credit and not hold
        assert int(dut.o_rx_ready.value) == rx_ready, f"cycle {cycle}: o_rx_ready"
        assert int(dut.o_rx_accept.value) == (payload is not None and rx_ready), \
            f"cycle {cycle}: o_rx_accept"
        got = tuple(int(getattr(dut, name).value) for name in
                    ("o_cnt_ce_rx", "o_cnt_cnp_rx", "o_cnt_range_drop", "o_cnt_other"))
        assert got == strobes, f"cycle {cycle}: strobes {got}, expected {strobes}"

        # Acceptance and classification
        accept = payload is not None and rx_ready
        in_range = accept and payload[0] < QP_COUNT
        is_cnp = accept and payload[2] == 1
        is_ce = accept and not is_cnp and payload[1] == 3
        strobes = (int(in_range and is_ce), int(in_range and is_cnp), int(accept and not in_range),
                   int(in_range and not is_cnp and not is_ce))
        if payload is not None and not rx_ready:
            counts["refused"] += 1
            counts["no_credit"] += int(ready_r and not hold and not credit)

        # The event reaches lane F in its acceptance cycle, stamped and keyed now
        forward = in_range and (is_cnp or is_ce)
        assert int(dut.o_ev_valid.value) == forward, f"cycle {cycle}: o_ev_valid"
        if forward:
            want = fev(FEV_CNP if is_cnp else FEV_CE, payload[0], stamp, seq)
            assert int(dut.o_ev.value) == want, f"cycle {cycle}: o_ev"
            counts["forwarded"] += 1
        ready_r = block_ready and not hold
        if accept:
            payload = None
        await RisingEdge(dut.i_clk)
    return counts


@cocotb.test()
async def test_credit_scarce(dut):
    """Lane F gives a credit in 40% of cycles, so the port is often closed for it."""
    counts = await run(dut, random.Random(1), 6000, 0.4, 0.95)
    assert counts["forwarded"] > 800 and counts["no_credit"] > 1000, counts
    assert counts["port_drops"] > 100, counts


@cocotb.test()
async def test_credit_open(dut):
    """Lane F gives a credit in 95% of cycles and the port closes mostly on block or hold."""
    counts = await run(dut, random.Random(2), 6000, 0.95, 0.9)
    assert counts["forwarded"] > 1500 and counts["refused"] > 200, counts
