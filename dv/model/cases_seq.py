"""Stimulus and vectors for hrx_seq."""

import numpy as np

import harness
import pkg
import stim
from seq import Seq


def ports():
    inputs = [("sigdet_async", 1), ("adc_valid", 1), ("csr_lane_cfg", pkg.CFG),
              ("tiadc_seq_side_s1", pkg.SIDE), ("lvl_seq_errors_s5", 8),
              ("lvl_seq_valid_s5", 1)]
    outputs = [("seq_lane_ctrl", pkg.SEQ_CTRL), ("seq_csr_status", pkg.SEQ_STATUS)]
    return inputs, outputs


SMALL = dict(seq=dict(sd_debounce=4, t_freq=6, t_phase=5, t_adapt=3, watchdog=120,
                      lock_window=2, lock_good=2, lock_fail=2, lock_limit=20))


def build(cycles, seed, commits, sigdet, valid, errors):
    rng = np.random.default_rng(seed)
    schedule = stim.Schedule(commits, 0)
    out = []
    for t in range(cycles):
        cfg, _, epoch = schedule.at(t)
        out.append(dict(sigdet_async=sigdet(t), adc_valid=valid(t), csr_lane_cfg=cfg,
                        tiadc_seq_side_s1=pkg.side(valid=valid(t), epoch=epoch),
                        lvl_seq_errors_s5=errors(t, rng), lvl_seq_valid_s5=valid(t)))
    return out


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
    return result


def write(out, symbols):
    inputs, outputs = ports()
    paths = []
    for name, stimulus in cases().items():
        path = harness.case_path(out, "seq", name, symbols)
        harness.run(Seq(), stimulus, inputs, outputs, path,
                    notes=[f"hrx_seq case {name}, SYMBOLS = {symbols}"])
        paths.append(path)
    return paths
