"""Self-checks of the reference model against worked examples of the specification (pytest)."""

import copy
from fractions import Fraction

import pytest

from gv_model import (
    STATE_BUSY,
    STATE_BUSY_DB,
    STATE_IDLE,
    GvModel,
    alpha_after_cut,
    alpha_decay,
    allowance,
    ctx_pack,
    ctx_unpack,
    rate_after_cut,
)
from gv_regmap import ERR_EXISTS, ERR_OK, OP_CREATE, OP_DESTROY, OP_READ


def test_cut_example():
    # rc half the line, alpha 512, gain 4
    assert rate_after_cut(0x80000, 512, 0x100) == 0x60000
    assert alpha_after_cut(512, 4) == 544
    assert alpha_after_cut(1023, 0) == 1023
    assert rate_after_cut(0x200, 1023, 0x180) == 0x180


def test_alpha_decay_reaches_zero():
    for gain in range(11):
        alpha = 1023
        for _ in range(1023):
            alpha = alpha_decay(alpha, gain)
        assert alpha == 0
    assert alpha_decay(1, 10) == 0
    assert alpha_decay(1023, 4) == 1023 - 64


def test_pack_round_trip():
    fields = {
        "t_next": 0x12345678,
        "tc": 5,
        "incarnation": 1,
        "state": 3,
        "t_ref": 0xBEEF,
        "byte_count": 0xABCDEF,
        "b_stage": 9,
        "t_stage": 0x3FF,
        "alpha_cut": 0x2AA,
        "rt": 0xFFFFF,
        "rc": 0x12345,
        "np_stale": 1,
        "t_last_cnp": 0xCAFE,
    }
    value = ctx_pack(fields)
    assert value >> 159 == 0
    assert value >> 143 == 0xCAFE
    assert (value >> 36) & 3 == 3
    assert ctx_unpack(value) == fields


def bring_up(model, cycle=0):
    for name, value in (("QP_COUNT", 64), ("TB_SHIFT", 2), ("HOLDOFF", 4), ("TIMER", 8)):
        assert model.apb_write(model.regmap.addr(name), value) == (False, "ok")
    model.store_dirty = False


def run_command(model, cycle, op, qpn, arg=0, rate=0):
    model.command_start(cycle, op, qpn, arg, rate)
    model.command_done(cycle + 10, model.command.err, model.stamp_of(cycle + 5))


def test_register_rules():
    model = GvModel("large")
    addr = model.regmap.addr
    assert model.apb_write(addr("TB_SHIFT"), 11)[0]
    # The reset QP_COUNT already breaks the sweep rule, so raising the interval fails
    assert model.apb_write(addr("SWEEP_INTERVAL"), 200) == (True, "rule SWEEP_RATE")
    assert model.apb_write(addr("QP_COUNT"), 1024) == (False, "ok")
    assert model.apb_write(addr("SWEEP_INTERVAL"), 200) == (False, "ok")
    assert model.apb_write(addr("ID"), 1) == (True, "read-only")
    assert model.apb_write(0x024, 1) == (True, "unmapped")
    # Strobes keep unselected bytes
    model.apb_write(addr("CMD_RATE"), 0x12345)
    model.apb_write(addr("CMD_RATE"), 0xFFFFFFAA, strobe=0x1)
    assert model.regs["CMD_RATE"] == 0x123AA


def test_catch_up_phases_and_saturation():
    model = GvModel("large")
    bring_up(model)
    model.apb_write(model.regmap.addr("STAGE_F"), 2)
    run_command(model, 0, OP_CREATE, 3)
    q = model.qps[3]
    ctx = q.ctx
    ctx.rc = 0x40000
    ctx.rt = 0x80000
    model.catch_up(ctx, ctx.t_ref + 8 * 3)
    assert ctx.t_stage == 3 and ctx.rt == 0x80000 + 0x400
    model.catch_up(ctx, ctx.t_ref + 8 * 5000)
    assert ctx.t_stage == 1023 and ctx.alpha == 0 and ctx.rt == 0xFFFFF
    assert ctx.rc == 0xFFFFE


def test_transmit_state_machine():
    model = GvModel("large")
    bring_up(model)
    run_command(model, 0, OP_CREATE, 4, arg=2)
    assert model.qps[4].tc == 2
    model.doorbell(40, 4)
    q = model.qps[4]
    assert q.state == STATE_BUSY and q.node.due == Fraction(40, 4)
    model.grant(44, 44, 4, tag=17, incarnation=1, tc=2, allow=allowance(q.ctx.rc, model.regs))
    assert not model.errors, model.errors
    model.doorbell(46, 4)
    assert q.state == STATE_BUSY_DB
    model.completion(50, 4, 17, 1, 2, 1024, 0)
    assert q.state == STATE_BUSY and not model.errors
    model.grant(400, 400, 4, 18, 1, 2, allowance(q.ctx.rc, model.regs))
    model.completion(410, 4, 18, 1, 2, 0, 0)
    assert q.state == STATE_IDLE and not model.errors
    # A grant with no node is an error
    model.grant(500, 500, 4, 19, 1, 2, 64)
    assert model.errors
    model.errors.clear()
    # Destroy between grant and completion: the completion is stray
    model.doorbell(600, 4)
    model.grant(700, 700, 4, 20, 1, 2, allowance(q.ctx.rc, model.regs))
    run_command(model, 710, OP_DESTROY, 4)
    model.completion(800, 4, 20, 1, 2, 512, 1)
    assert model.counters["CPL_STRAY"] == 1 and not model.ghosts and not model.errors
    run_command(model, 900, OP_CREATE, 4)
    assert model.qps[4].incarnation == 0


def test_command_orders_held_events():
    model = GvModel("large")
    bring_up(model)
    model.apb_write(model.regmap.addr("HOLDOFF"), 0)
    run_command(model, 0, OP_CREATE, 1)
    model.command_start(100, OP_READ, 1, 0, 0)
    model.rx_event(103, 1, 0, 1, 0, 64)
    model.rx_event(112, 1, 0, 1, 0, 64)
    assert model.counters["CNP_HANDLED"] == 0
    before = model.qps[1].ctx.rc

    # Stamp at cycle 105: the first CNP goes before the read, the second after
    def read_words(ctx_value):
        return [(ctx_value >> (32 * i)) & 0xFFFFFFFF for i in range(5)]

    model.command_done(120, ERR_OK, model.stamp_of(105), read_words(0))
    assert model.counters["CNP_HANDLED"] == 2
    assert model.errors and "read QP 1" in model.errors[0]
    assert model.qps[1].ctx.rc < before


def test_create_existing_is_refused():
    model = GvModel("small")
    bring_up(model)
    run_command(model, 0, OP_CREATE, 2)
    model.command_start(50, OP_CREATE, 2, 0, 0)
    assert model.command.err == ERR_EXISTS
    model.command_done(60, ERR_EXISTS, model.stamp_of(55))
    assert not model.errors


def fill_queue(model, marks):
    model.apb_write(model.regmap.addr("NP_INTERVAL"), 0)
    for qpn in range(4):
        run_command(model, 20 * qpn, OP_CREATE, qpn)
    model.cnp_ready_low = True
    for index in range(marks):
        model.rx_event(200 + index, index % 4, 3, 0, 0, 64)


def test_cnp_queue_spare_place_taken():
    model = GvModel("large")
    bring_up(model)
    fill_queue(model, 70)
    # 64 queued, the 65th open, the rest full
    assert model.cnp_pushed == 64 and model.cnp_open == 64 % 4
    assert model.counters["CE_SUPP_FULL"] == 5
    model.cnp_ready_low = False
    for index in range(65):
        model.cnp_request_out(400 + index, index % 4)
    assert not model.errors, model.errors
    model.settle_cnp()
    assert model.counters["CE_SUPP_FULL"] == 5 and model.counters["CNP_SENT"] == 65
    assert model.qps[0].ctx.np_last == model.tick(200 + 64)


def test_cnp_queue_spare_place_unused():
    model = GvModel("large")
    bring_up(model)
    fill_queue(model, 70)
    model.cnp_ready_low = False
    for index in range(64):
        model.cnp_request_out(400 + index, index % 4)
    model.settle_cnp()
    assert not model.errors, model.errors
    assert model.counters["CE_SUPP_FULL"] == 6
    assert model.qps[0].ctx.np_last == model.tick(200 + 60)
    # A request beyond the 65 places is an error
    model.cnp_request_out(500, 0)
    assert model.errors


def read_back(model, cycle, qpn, np_stale):
    """A read at cycle whose words are the model's own context with np_stale forced."""
    probe = copy.deepcopy(model.qps[qpn].ctx)
    model.catch_up(probe, model.tick(cycle + 2))
    fields = {
        "t_next": int(probe.t_next * (1 << 16)) % (1 << 32), "tc": 0, "incarnation": 1, "state": STATE_IDLE,
        "t_ref": probe.t_ref % (1 << 16), "byte_count": 0, "b_stage": 0, "t_stage": probe.t_stage,
        "alpha_cut": probe.alpha_cut, "rt": probe.rt, "rc": probe.rc, "np_stale": np_stale,
        "t_last_cnp": 0 if probe.np_last is None else probe.np_last % (1 << 16),
    }
    value = ctx_pack(fields)
    model.command_start(cycle, OP_READ, qpn, 0, 0)
    model.command_done(cycle + 4, ERR_OK, model.stamp_of(cycle + 2),
                       [(value >> (32 * i)) & 0xFFFFFFFF for i in range(5)])


def test_tracked_visits_make_np_stale_exact():
    model = GvModel("small")
    bring_up(model)
    model.apb_write(model.regmap.addr("NP_INTERVAL"), 10)
    model.visits_tracked = True
    run_command(model, 0, OP_CREATE, 5)
    model.rx_event(100, 5, 3, 0, 0, 64)
    assert model.np_expected(5) is False

    # A visit well after the interval sets np_stale, and the read must show it
    model.sweep_visit(200, 5, 204)
    assert model.np_expected(5) is True
    read_back(model, 300, 5, 0)
    assert model.errors and "np_stale is 0" in model.errors[0]
    model.errors.clear()
    read_back(model, 320, 5, 1)
    assert not model.errors, model.errors

    # A mark inside the visit's window: the visit after it is too young to set np_stale
    model.rx_event(402, 5, 3, 0, 0, 64)
    model.sweep_visit(400, 5, 404)
    assert model.np_expected(5) is False
    read_back(model, 420, 5, 1)
    assert model.errors and "np_stale is 1" in model.errors[0]
    model.errors.clear()

    # With a zero interval the same meeting is open, and the next mark settles it
    model.apb_write(model.regmap.addr("NP_INTERVAL"), 0)
    model.rx_event(502, 5, 3, 0, 0, 64)
    model.sweep_visit(500, 5, 504)
    assert model.np_expected(5) is None
    model.rx_event(600, 5, 3, 0, 0, 64)
    assert model.np_expected(5) is False
    model.sweep_visit(604, 5, 608)
    assert model.np_expected(5) is True


def test_visit_held_by_a_read():
    model = GvModel("small")
    bring_up(model)
    model.visits_tracked = True
    run_command(model, 0, OP_CREATE, 6)
    model.rx_event(100, 6, 3, 0, 0, 64)

    # The visit's window spans the read's stamp, so either value passes
    model.command_start(200, OP_READ, 6, 0, 0)
    model.sweep_visit(196, 6, 230)
    value = ctx_pack({"t_next": 0, "tc": 0, "incarnation": 1, "state": STATE_IDLE, "t_ref": 0,
                      "byte_count": 0, "b_stage": 0, "t_stage": 0, "alpha_cut": 1023, "rt": 0xFFFFF,
                      "rc": 0xFFFFF, "np_stale": 0, "t_last_cnp": model.tick(100)})
    model.command_done(240, ERR_OK, model.stamp_of(210), [(value >> (32 * i)) & 0xFFFFFFFF for i in range(5)])
    assert not [error for error in model.errors if "np_stale" in error], model.errors


if __name__ == "__main__":
    raise SystemExit(pytest.main([__file__, "-q"]))
