"""Stimulus and vectors for hrx_out."""

import numpy as np

import harness
import pkg
from out import Out


def ports(symbols):
    inputs = [("adc_valid", 1), ("csr_out_ts_arm", 1), ("csr_lane_epoch", 1),
              ("csr_lane_cfg", pkg.CFG), ("pi_code", pkg.PI_W),
              ("lf_out_eye_offset_s7", 1), ("seq_lane_ctrl", pkg.SEQ_CTRL),
              ("mlse_out_side_s56", pkg.SIDE), ("mlse_out_dec_s56", pkg.Array(pkg.DEC, symbols))]
    outputs = [("out_tiadc_marker_s0", 1), ("adc_rate", 1),
               ("pcs_data", 2 * symbols), ("pcs_lowconf", symbols),
               ("pcs_marker", 1), ("pcs_valid", 1), ("out_csr_epoch", 1),
               ("out_csr_ts", pkg.TS_STATUS)]
    return inputs, outputs


def stimulus(symbols, cycles, seed, commits, lock_drops, valid_gaps,
             arm_every, pi_step, wrap_every, arms=(), eye_runs=(), eye_rate=0.0,
             side_gaps=()):
    """commits: {cycle: (lane/ffe/ts changes, epoch delay to s56)}.
    eye_runs are the cycles [a, b) of the eye-scan offset flag, side_gaps
    those [a, b) with valid low at s56."""
    rng = np.random.default_rng(seed)
    eye_rng = np.random.default_rng(seed + 1000)
    cfg = pkg.cfg_default()
    epoch = 0
    s56_epoch_changes = {}
    code = int(rng.integers(0, 128))
    stim = []
    for t in range(cycles):
        if t in commits:
            changes, lag = commits[t]
            cfg = {k: dict(v) for k, v in cfg.items()}
            for group, fields in changes.items():
                cfg[group].update(fields)
            epoch ^= 1
            s56_epoch_changes[t + lag] = epoch
        s56_epoch = 0
        for when in sorted(s56_epoch_changes):
            if when <= t:
                s56_epoch = s56_epoch_changes[when]
        valid = 0 if any(a <= t < b for a, b in valid_gaps) else 1
        lock = 0 if t < 6 or any(a <= t < b for a, b in lock_drops) else 1
        step = int(rng.integers(-pi_step, pi_step + 1))
        if wrap_every and t % wrap_every == wrap_every - 1:
            step = int(rng.choice([-63, 63, -40, 40]))
        code = (code + step) % 128
        arm = 1 if (arm_every and t % arm_every == 2 % arm_every) or t in arms else 0
        marker = int(rng.random() < 0.1)
        eye = int(any(a <= t < b for a, b in eye_runs))
        if eye_rate:
            eye |= int(eye_rng.random() < eye_rate)
        dec = [dict(sym=int(rng.integers(0, 4)), esign=int(rng.integers(0, 2)),
                    lowconf=int(rng.random() < 0.2)) for _ in range(symbols)]
        if cfg["lane"]["mode"] == pkg.MODE_NRZ_26G:
            for d in dec:
                d["sym"] = 3 * (d["sym"] >> 1)
        side_valid = int(rng.random() > 0.1)
        if any(a <= t < b for a, b in side_gaps):
            side_valid = 0
        stim.append(dict(
            adc_valid=valid, csr_out_ts_arm=arm, csr_lane_epoch=epoch,
            csr_lane_cfg=cfg, pi_code=code, lf_out_eye_offset_s7=eye,
            seq_lane_ctrl=pkg.seq_ctrl(lock=lock),
            mlse_out_side_s56=pkg.side(valid=side_valid, epoch=s56_epoch, marker=marker),
            mlse_out_dec_s56=dec))
    return stim


CASES = {
    "default": dict(cycles=120, seed=11, commits={}, lock_drops=[], valid_gaps=[],
                    arm_every=17, pi_step=6, wrap_every=0),
    "precode_gray": dict(
        cycles=160, seed=12,
        commits={20: (dict(lane=dict(precode=1)), 7),
                 50: (dict(lane=dict(gray=0)), 5),
                 80: (dict(lane=dict(precode=1, gray=1)), 3),
                 110: (dict(lane=dict(precode=0, gray=0)), 9)},
        lock_drops=[(60, 64)], valid_gaps=[(30, 33)], arm_every=23, pi_step=5,
        wrap_every=0),
    "mode_switch": dict(
        cycles=180, seed=13,
        commits={15: (dict(lane=dict(mode=pkg.MODE_NRZ_26G)), 10),
                 60: (dict(lane=dict(mode=pkg.MODE_PAM4_26G, precode=1), ffe=dict(main_pos=0)), 4),
                 100: (dict(lane=dict(mode=pkg.MODE_PAM4_53G), ffe=dict(main_pos=23),
                            ts=dict(ts_pi_delay=5)), 6),
                 140: (dict(ts=dict(ts_pi_delay=0), ffe=dict(main_pos=1)), 2)},
        lock_drops=[(90, 92)], valid_gaps=[(40, 44), (120, 121)], arm_every=9,
        pi_step=8, wrap_every=0),
    "ts_wrap": dict(
        cycles=200, seed=14,
        commits={70: (dict(lane=dict(mode=pkg.MODE_PAM4_26G), ts=dict(ts_pi_delay=3)), 5),
                 140: (dict(lane=dict(mode=pkg.MODE_PAM4_53G), ts=dict(ts_pi_delay=7)), 5)},
        lock_drops=[], valid_gaps=[(10, 14), (100, 103)], arm_every=4, pi_step=12,
        wrap_every=7),
    "ts_rearm": dict(
        cycles=90, seed=15,
        commits={30: (dict(ffe=dict(main_pos=0)), 3), 60: (dict(ts=dict(ts_pi_delay=1)), 2)},
        lock_drops=[], valid_gaps=[(20, 22), (50, 51)], arm_every=3, pi_step=20,
        wrap_every=5),
    "ts_every": dict(
        cycles=60, seed=16, commits={}, lock_drops=[], valid_gaps=[(10, 12), (40, 41)],
        arm_every=1, pi_step=30, wrap_every=3),
    "ts_collide": dict(
        cycles=190, seed=17, commits={}, lock_drops=[],
        valid_gaps=[(10, 16), (74, 76)] + [(t, t + 1) for t in range(110, 124, 2)],
        arm_every=0, pi_step=10, wrap_every=0,
        arms=[3, 10, 13, 30, 31, 50, 52, 70, 73, 90, 94] + list(range(110, 122))),
    # Eye mark: flags just after reset, a 20-cycle run, single cycles four
    # apart, a run whose marked blocks start and end beside blocks with valid
    # low at s56, and one under a lock drop, all with precoding on so the
    # block after each gap shows its history
    "eye_mark": dict(
        cycles=260, seed=18,
        commits={2: (dict(lane=dict(precode=1)), 3), 150: (dict(lane=dict(gray=0)), 4)},
        lock_drops=[(222, 226)], valid_gaps=[(70, 72)], arm_every=11, pi_step=6,
        wrap_every=0,
        eye_runs=[(0, 2), (20, 40), (60, 61), (64, 65), (90, 91), (130, 136), (160, 163)],
        side_gaps=[(185, 189), (194, 197)]),
    "eye_random": dict(
        cycles=240, seed=19,
        commits={40: (dict(lane=dict(mode=pkg.MODE_NRZ_26G)), 6),
                 120: (dict(lane=dict(mode=pkg.MODE_PAM4_26G, precode=1)), 5)},
        lock_drops=[(150, 153)], valid_gaps=[(30, 32)], arm_every=13, pi_step=8,
        wrap_every=0, eye_rate=0.06),
}

# Cases whose s56 markers are the model's own s0 markers, one block later
# (main position 4) and 56 cycles on, so every marked block reaches the PCS
MARKER_LOOP = {"ts_collide"}


def loop_markers(symbols, stim):
    model = Out(symbols)
    marked = [model.step(inp)["out_tiadc_marker_s0"] for inp in stim]
    lag = pkg.DET_LAT + 4 + 1
    for t, inp in enumerate(stim):
        marker = marked[t - lag] if t >= lag else 0
        side = dict(inp["mlse_out_side_s56"])
        side["marker"] = marker
        if marker:
            side["valid"] = 1
        inp["mlse_out_side_s56"] = side


def write(out, symbols):
    inputs, outputs = ports(symbols)
    written = []
    for name, params in CASES.items():
        stim = stimulus(symbols, **params)
        if name in MARKER_LOOP:
            loop_markers(symbols, stim)
        path = harness.case_path(out, "out", name, symbols)
        harness.run(Out(symbols), stim, inputs, outputs, path,
                    notes=[f"hrx_out case {name}, SYMBOLS = {symbols}"])
        written.append(path)
    return written
