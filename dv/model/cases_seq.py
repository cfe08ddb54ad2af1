"""Stimulus and vectors for hrx_seq."""

import numpy as np

import harness
import pkg
import stim
from cdr import Lf
from seq import Seq

# Blocks reach hrx_lf at s5 four cycles after the sequencer sees them at s1
LF_LAG = 4


def ports():
    inputs = [("sigdet_async", 1), ("adc_valid", 1), ("csr_lane_cfg", pkg.CFG),
              ("tiadc_seq_side_s1", pkg.SIDE), ("lvl_seq_errors_s5", 8),
              ("lvl_seq_valid_s5", 1), ("lvl_seq_levels_s5", pkg.Array(8, 4)),
              ("lvl_seq_spacing_ok", 1), ("lvl_seq_near_s5", 8), ("lf_seq_eye_hold_s7", 1)]
    outputs = [("seq_lane_ctrl", pkg.SEQ_CTRL), ("seq_lane_reload", 1),
               ("seq_csr_status", pkg.SEQ_STATUS)]
    return inputs, outputs


SMALL = dict(seq=dict(sd_debounce=4, t_freq=6, t_phase=5, t_adapt=3, watchdog=120,
                      lock_window=2, lock_good=2, lock_fail=2, lock_limit=20))


# Decisions per level of a 16-symbol block with every level in use
BALANCED = [4, 4, 4, 4]


def build(cycles, seed, commits, sigdet, valid, errors, hold=lambda t: 0,
          levels=lambda t: BALANCED, spacing=lambda t: 1, block_valid=None, near=lambda t: 0):
    rng = np.random.default_rng(seed)
    schedule = stim.Schedule(commits, 0)
    out = []
    for t in range(cycles):
        cfg, _, epoch = schedule.at(t)
        out.append(dict(sigdet_async=sigdet(t), adc_valid=valid(t), csr_lane_cfg=cfg,
                        tiadc_seq_side_s1=pkg.side(valid=valid(t), epoch=epoch),
                        lvl_seq_errors_s5=errors(t, rng),
                        lvl_seq_valid_s5=(block_valid or valid)(t),
                        lvl_seq_levels_s5=list(levels(t)), lvl_seq_spacing_ok=spacing(t),
                        lvl_seq_near_s5=near(t), lf_seq_eye_hold_s7=hold(t)))
    return out


def eye_loop(symbols, cycles, seed, commits):
    """hrx_seq and hrx_lf run together on clean signal, the loop filter on
    small random detector sums, each unit seeing the commits at its own stage.
    Returns the stimulus of each unit."""
    rng = np.random.default_rng(seed)
    seq_schedule = stim.Schedule(commits, 0)
    lf_schedule = stim.Schedule(commits, LF_LAG)
    seq_model = Seq()
    lf_model = Lf(symbols)
    seq_stimulus = []
    lf_stimulus = []
    for t in range(cycles):
        cfg, _, seq_epoch = seq_schedule.at(t)
        _, _, lf_epoch = lf_schedule.at(t)
        total = 2 * int(rng.integers(-12, 13))
        part = int(rng.integers(0, 1 << pkg.PD_W)) & ~1
        cs = dict(side=pkg.side(epoch=lf_epoch), term_sum=part,
                  term_carry=(total - part) & ((1 << pkg.PD_W) - 1),
                  count_sum=symbols // 2, count_carry=0)
        lf_inp = dict(pd_lf_cs_s5=cs, csr_lane_cfg=cfg,
                      seq_lane_ctrl=seq_model.outputs()["seq_lane_ctrl"])
        hold = lf_model.step(lf_inp)["lf_seq_eye_hold_s7"]
        seq_inp = dict(sigdet_async=1, adc_valid=1, csr_lane_cfg=cfg,
                       tiadc_seq_side_s1=pkg.side(epoch=seq_epoch), lvl_seq_errors_s5=0,
                       lvl_seq_valid_s5=1, lvl_seq_levels_s5=list(BALANCED),
                       lvl_seq_spacing_ok=1, lvl_seq_near_s5=0, lf_seq_eye_hold_s7=hold)
        seq_model.step(seq_inp)
        seq_stimulus.append(seq_inp)
        lf_stimulus.append(lf_inp)
    return seq_stimulus, lf_stimulus


def one_commit_scans():
    """Scans whose offsets go in with eye_en: one-block and two-block bursts,
    and the reset burst of 16 at offsets whose return holds the loop past it."""
    def scan(burst, dwell, offset):
        return dict(mon=dict(eye_en=1, burst=burst, dwell=dwell, pi_offset=offset))

    off = dict(mon=dict(eye_en=0))
    short = {0: merge(SMALL, dict(seq=dict(watchdog=400), cdr=dict(slew=8))),
             60: scan(1, 3, 20), 140: off, 142: scan(2, 5, -12), 240: off,
             242: scan(1, 2, -64), 360: off, 362: scan(2, 2, 5)}
    long = {0: merge(SMALL, dict(seq=dict(watchdog=400), cdr=dict(slew=8))),
            60: scan(16, 48, -64), 260: off, 262: scan(16, 32, 56), 400: off,
            402: scan(16, 32, 8), 500: off, 502: dict(cdr=dict(slew=3)),
            504: scan(16, 20, 63)}
    return dict(eye_short=(440, 86, short), eye_long_return=(680, 87, long))


def merge(*groups):
    result = {}
    for group in groups:
        for key, fields in group.items():
            result.setdefault(key, {}).update(fields)
    return result


def cases():
    result = {}
    result["default"] = build(
        300, 81, {}, lambda t: int(t >= 5), lambda t: 1, lambda t, rng: 0)

    # Clean climb, eye scan, then loss of lock and reacquisition
    eye = dict(mon=dict(eye_en=1, burst=3, dwell=7))
    result["climb_eye"] = build(
        260, 82,
        {0: SMALL, 60: eye, 100: dict(mon=dict(eye_en=0)), 110: eye,
         115: dict(mon=dict(eye_en=0))},
        lambda t: 1, lambda t: 1,
        lambda t, rng: int(rng.integers(30, 80)) if 150 <= t < 175 else int(rng.integers(0, 3)))

    # Signal detect flapping, adc_valid drops, restarts and the watchdog
    result["flap_restart"] = build(
        300, 83,
        {0: SMALL, 40: dict(lane=dict(mode=pkg.MODE_NRZ_26G)),
         70: dict(ffe=dict(main_pos=9)), 200: dict(seq=dict(watchdog=0)),
         230: dict(seq=dict(watchdog=300))},
        lambda t: 0 if (t % 29) in (27, 28) else 1,
        lambda t: 0 if t in (55, 56, 130) else 1,
        lambda t, rng: int(rng.integers(0, 10)))

    # DETECT runs out of windows, the sticky timeout clears on the next lock
    result["detect_timeout"] = build(
        300, 84,
        {0: merge(SMALL, dict(seq=dict(watchdog=2000, lock_window=1, lock_limit=5))),
         150: dict(seq=dict(lock_limit=400))},
        lambda t: 1, lambda t: 1,
        lambda t, rng: int(rng.integers(4, 255)))

    # Bad windows in DETECT hold off the lock until TA blocks after the last
    # one, here longer than the good run the lock needs
    result["detect_settle"] = build(
        200, 90,
        {0: merge(SMALL, dict(seq=dict(t_adapt=12, watchdog=400)))},
        lambda t: 1, lambda t: 1,
        lambda t, rng: int(rng.integers(30, 80)) if 62 <= t < 75 or 120 <= t < 124 else 0)

    # Scan edges: dwell and burst of 0, one-block bursts and gaps, commits
    # that change the burst and the dwell mid-scan, and a clear in the
    # leading gap
    def scan(burst, dwell):
        return dict(mon=dict(eye_en=1, burst=burst, dwell=dwell))

    off = dict(mon=dict(eye_en=0))
    result["eye_schedule"] = build(
        220, 85,
        {0: SMALL, 50: scan(0, 0), 58: off, 60: scan(5, 1), 76: off, 78: scan(1, 4),
         90: off, 92: scan(4, 10), 101: dict(mon=dict(burst=2)), 110: dict(mon=dict(dwell=3)),
         130: off, 132: scan(3, 6), 134: off, 140: scan(2, 2), 150: off, 152: scan(6, 3),
         154: dict(mon=dict(burst=1))},
        lambda t: 1, lambda t: 1, lambda t, rng: 0)

    # A hold from hrx_lf that outlasts the gaps, a hold in the leading gap,
    # and loads in the leading gap that delay the first burst
    hold_marks = set(range(71, 80)) | set(range(84, 96)) | set(range(121, 125))
    result["eye_hold"] = build(
        200, 88,
        {0: SMALL, 60: scan(2, 4), 110: off, 112: scan(3, 3), 113: dict(mon=dict(dwell=4)),
         114: dict(mon=dict(dwell=3)), 150: off, 152: scan(1, 1)},
        lambda t: 1, lambda t: 1, lambda t, rng: 0,
        hold=lambda t: int(t in hold_marks or 155 <= t < 160))

    # Reloads after a loss of lock (with a restart in its FREQ), after a loss
    # of signal in a climb and one while locked (with a restart in WAIT_SD),
    # and none after reset or after a restart from LOCKED
    result["fall_reload"] = build(
        300, 89,
        {0: SMALL, 61: dict(lane=dict(mode=pkg.MODE_PAM4_26G)),
         170: dict(ffe=dict(main_pos=9)), 222: dict(lane=dict(mode=pkg.MODE_NRZ_26G))},
        lambda t: 0 if 215 <= t < 220 else 1,
        lambda t: 0 if t in (100, 101) else 1,
        lambda t, rng: int(rng.integers(30, 80)) if 50 <= t < 70 else 0)

    # The level check with no large errors: a lone spacing drop costs one
    # window, a longer one loses the lock, a missing level keeps DETECT from
    # locking until the watchdog, and the use rule at its bound and one over
    # it in PAM4 and in NRZ, where invalid blocks do not count
    def level_use(t):
        if 110 <= t < 200:
            return [6, 5, 0, 5]
        if 200 <= t < 260:
            return [1, 5, 5, 5]
        if 260 <= t < 300:
            return [1, 5, 5, 6]
        if 300 <= t < 380:
            return [2, 0, 0, 14]
        if 380 <= t < 420:
            return [2, 0, 0, 15] if t % 2 else [0, 0, 0, 16]
        if 420 <= t:
            return [3, 0, 0, 13] if t % 3 else [0, 0, 0, 16]
        return BALANCED

    result["level_check"] = build(
        480, 91,
        {0: merge(SMALL, dict(seq=dict(watchdog=90))), 300: dict(lane=dict(mode=pkg.MODE_NRZ_26G))},
        lambda t: 1, lambda t: 1, lambda t, rng: 0,
        levels=level_use, spacing=lambda t: int(t not in (60, 61) and not 80 <= t < 95),
        block_valid=lambda t: 0 if 420 <= t and t % 3 == 0 else 1)

    # The margin check with no large errors and the levels in use. A window
    # of four blocks holds 64 decisions, so two near ones pass and three fail.
    # Near decisions on every second block sit at the bound, one more costs
    # one window, a run of three a window loses the lock, and the same run
    # in DETECT holds off the lock. Invalid blocks with many near decisions
    # do not count. Then the same in NRZ.
    def margin_near(t):
        if 130 <= t < 175 or 290 <= t < 340:
            return 1 if t % 4 else 0
        if t in (90, 250):
            return 2
        if 360 <= t:
            return 16 if t % 5 == 0 else int(t % 8 == 1)
        return 1 - t % 2

    def margin_levels(t):
        return [8, 0, 0, 8] if t >= 200 else BALANCED

    result["margin_check"] = build(
        460, 92,
        {0: merge(SMALL, dict(seq=dict(watchdog=90))), 200: dict(lane=dict(mode=pkg.MODE_NRZ_26G))},
        lambda t: 1, lambda t: 1, lambda t, rng: 0,
        levels=margin_levels, near=margin_near,
        block_valid=lambda t: 0 if 360 <= t and t % 5 == 0 else 1)

    # The margin limit from LOCK_CTRL.margin. With K = 0 every decision
    # of a block may be near and the lane still locks. With K = 3 a window
    # of 64 decisions passes 8 near ones and fails 9, so a ninth in every
    # second window costs single windows and three per block lose the lock.
    # Committing K = 0 lets the next climb lock with every decision near,
    # and K = 5 then loses that lock.
    def shift_near(t):
        if t < 120:
            return 16
        if t < 200:
            return 2
        if t < 240:
            return 2 + int(t % 8 == 1)
        if t < 270:
            return 3
        return 16

    result["margin_shift"] = build(
        420, 93,
        {0: merge(SMALL, dict(seq=dict(watchdog=90, lock_margin=0))),
         130: dict(seq=dict(lock_margin=3)), 280: dict(seq=dict(lock_margin=0)),
         380: dict(seq=dict(lock_margin=5))},
        lambda t: 1, lambda t: 1, lambda t, rng: 0, near=shift_near)
    return result


def write(out, symbols):
    inputs, outputs = ports()
    paths = []
    stimuli = dict(cases())
    for name, (cycles, seed, commits) in one_commit_scans().items():
        stimuli[name] = eye_loop(symbols, cycles, seed, commits)[0]
    for name, stimulus in stimuli.items():
        path = harness.case_path(out, "seq", name, symbols)
        harness.run(Seq(), stimulus, inputs, outputs, path,
                    notes=[f"hrx_seq case {name}, SYMBOLS = {symbols}"])
        paths.append(path)
    return paths
