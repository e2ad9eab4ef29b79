"""Stepwise reference model of the reaction-point arithmetic.

Firings are applied one at a time, as the arithmetic rules state them. The only
shortcut is for a state that a firing left unchanged: the same firing keeps it
unchanged, so the model skips ahead to the next point where the phase can change.
"""

from dataclasses import dataclass, replace

RATE_MAX_VALUE = (1 << 20) - 1
ALPHA_MAX = 1023
TSTAGE_MAX = 1023
BSTAGE_MAX = 15
TICK_MOD = 1 << 16


@dataclass(frozen=True)
class RpCtx:
    rc: int
    rt: int
    alpha_cut: int
    t_stage: int
    b_stage: int
    byte_count: int
    t_ref: int


@dataclass(frozen=True)
class RpCfg:
    timer: int
    gain: int
    stage_f: int
    rate_ai: int
    rate_hai: int
    rate_min: int
    rate_max: int
    byte_thresh: int = 0x100000


PHASES = ("fast", "additive", "hyper")


def phase_of(rp, cfg):
    return PHASES[(rp.t_stage > cfg.stage_f) + (rp.b_stage > cfg.stage_f)]


def recovery_apply(rp, cfg):
    """One firing after the stage counts have been advanced."""
    t_past = rp.t_stage > cfg.stage_f
    b_past = rp.b_stage > cfg.stage_f
    raised = rp.rt
    if t_past and b_past:
        raised += cfg.rate_hai
    elif t_past or b_past:
        raised += cfg.rate_ai
    raised = min(raised, cfg.rate_max)
    return replace(rp, rt=raised, rc=(rp.rc + raised) // 2)


def timer_firing(rp, cfg):
    return recovery_apply(replace(rp, t_stage=min(TSTAGE_MAX, rp.t_stage + 1)), cfg)


def apply_firings(rp, count, cfg, notes=None):
    """Apply count timer firings one by one. notes, if given, collects cover bins."""
    remaining = count
    previous_phase = None
    while remaining > 0:
        stepped = timer_firing(rp, cfg)
        remaining -= 1
        if notes is not None:
            phase = phase_of(stepped, cfg)
            notes.add(phase)
            if previous_phase is not None and phase != previous_phase:
                notes.add(f"{previous_phase}->{phase}")
            previous_phase = phase
            if rp.rt < cfg.rate_max <= stepped.rt:
                notes.add("cap_last_19" if remaining < 19 else "cap_older")
                if phase != phase_of(replace(stepped, t_stage=min(TSTAGE_MAX, stepped.t_stage
                                                                  + remaining)), cfg):
                    notes.add("cap_before_crossing")
            if stepped.t_stage == TSTAGE_MAX and rp.t_stage < TSTAGE_MAX:
                notes.add("t_stage_saturates")
        if (stepped.rc, stepped.rt) == (rp.rc, rp.rt) and remaining > 0:
            # Fixed point of this phase: skip to where the phase may change
            if stepped.t_stage > cfg.stage_f or cfg.stage_f >= TSTAGE_MAX:
                skip = remaining
            else:
                skip = min(remaining, cfg.stage_f - stepped.t_stage)
            stepped = replace(stepped, t_stage=min(TSTAGE_MAX, stepped.t_stage + skip))
            remaining -= skip
        rp = stepped
    return rp


def byte_step(rp, nbytes, completion, cfg, notes=None):
    """A completion's byte count after its catch-up, with at most one byte firing."""
    if not completion:
        return rp
    total = rp.byte_count + nbytes
    if total < cfg.byte_thresh:
        return replace(rp, byte_count=total)
    stepped = recovery_apply(replace(rp, b_stage=min(BSTAGE_MAX, rp.b_stage + 1)), cfg)
    if notes is not None:
        notes.add(phase_of(stepped, cfg))
        notes.add("byte_count_capped" if total - cfg.byte_thresh >= cfg.byte_thresh
                  else "byte_count_left")
        step = {"fast": 0, "additive": cfg.rate_ai, "hyper": cfg.rate_hai}[phase_of(stepped, cfg)]
        if rp.rt + step > cfg.rate_max:
            notes.add("byte_rt_capped")
    return replace(stepped, byte_count=min(total - cfg.byte_thresh, cfg.byte_thresh - 1))


def firing_count(rp, now, cfg):
    return ((now - rp.t_ref) % TICK_MOD) // cfg.timer


def catch_up(rp, now, cfg, notes=None):
    count = firing_count(rp, now, cfg)
    if notes is not None:
        notes.add("k=0" if count == 0 else "k=1" if count == 1 else
                  "k>=60000" if count >= 60000 else "k>=1024" if count >= 1024 else "k<1024")
        if now % TICK_MOD < rp.t_ref:
            notes.add("age_wraps")
    rp = apply_firings(rp, count, cfg, notes)
    return replace(rp, t_ref=(rp.t_ref + count * cfg.timer) % TICK_MOD)


def alpha_decay_step(alpha, gain):
    return alpha - (-(-alpha // (1 << gain)))


def current_alpha(alpha_cut, t_stage, gain):
    alpha = alpha_cut
    for _ in range(t_stage):
        if alpha == 0:
            break
        alpha = alpha_decay_step(alpha, gain)
    return alpha


def alpha_cut_update(alpha, gain):
    return min(ALPHA_MAX, alpha + ((1024 - alpha) >> gain))


def rp_op(rp, now, cfg, cut, notes=None):
    """Catch up to now and, for a cut, apply it. Returns (context, current alpha)."""
    caught = catch_up(rp, now, cfg, notes)
    alpha = current_alpha(caught.alpha_cut, caught.t_stage, cfg.gain)
    if notes is not None and alpha == 0 and caught.alpha_cut > 0:
        notes.add("alpha_decays_to_zero")
    if not cut:
        return caught, alpha
    rc = max(cfg.rate_min, caught.rc - ((caught.rc * alpha) >> 11))
    if notes is not None and rc == cfg.rate_min and caught.rc - ((caught.rc * alpha) >> 11) < rc:
        notes.add("cut_clamped_at_rmin")
    result = RpCtx(
        rc=rc,
        rt=caught.rc,
        alpha_cut=alpha_cut_update(alpha, cfg.gain),
        t_stage=0,
        b_stage=0,
        byte_count=0,
        t_ref=now % TICK_MOD,
    )
    return result, alpha


def timer_recip(timer):
    """Register format: multiplier m in [16:0], shift l in [21:17].

    l = ceil(log2 TIMER) and m = ceil(2^(16+l) / TIMER).
    """
    shift = (timer - 1).bit_length()
    mul = -(-(1 << (16 + shift)) // timer)
    return (shift << 17) | mul
