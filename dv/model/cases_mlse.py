"""Stimulus and vectors for hrx_mlse."""

import numpy as np

import harness
import pkg
import stim
from mlse import Mlse


def ports(symbols):
    inputs = [("test_mode", 1), ("ffe_mlse_y_s3", pkg.Array(pkg.Y_W, symbols)),
              ("ffe_mlse_side_s3", pkg.SIDE), ("csr_lane_cfg", pkg.CFG),
              ("lvl_mlse_tbl", pkg.LVL_TBL), ("seq_lane_ctrl", pkg.SEQ_CTRL)]
    outputs = [("mlse_pd_side_s4", pkg.SIDE),
               ("mlse_pd_dec_s4", pkg.Array(pkg.DEC, symbols)),
               ("mlse_lvl_y_s4", pkg.Array(pkg.Y_W, symbols)),
               ("mlse_out_side_s56", pkg.SIDE),
               ("mlse_out_dec_s56", pkg.Array(pkg.DEC, symbols))]
    return inputs, outputs


def table(targets, nrz=False):
    """Table from 16 targets t(a, p) at 4a + p, thresholds as midpoints."""
    thr = []
    for p in range(4):
        for j in range(3):
            if nrz:
                thr.append((targets[p] + targets[12 + p]) // 2)
            else:
                thr.append((targets[4 * j + p] + targets[4 * (j + 1) + p]) // 2)
    return dict(target=list(targets), thr=thr)


def dfe_targets(main=128, post=48, compress=0.96):
    levels = [-3 * compress, -1, 1, 3 * compress]
    return [int(round(main * levels[a] + post * levels[p] / 3)) for a in range(4) for p in range(4)]


def synthetic_y(rng, cycles, symbols, main=32, post=12, noise=5.0, nrz=False):
    total = cycles * symbols + 1
    a = rng.integers(0, 4, total)
    if nrz:
        a = 3 * (a >> 1)
    lv = np.array([-3.0, -1.0, 1.0, 3.0])[a]
    y = main * lv[1:] + post * lv[:-1] / 3 + rng.normal(0, noise, total - 1)
    y = np.clip(np.round(y), -128, 127).astype(int)
    return y.reshape(cycles, symbols)


def build(symbols, cycles, seed, y, tables, commits, lag=1, invalid=(), detect=None):
    schedule = stim.Schedule(commits, lag)
    sides = stim.sidebands(cycles, seed, invalid=invalid, marker_rate=0.1)
    out = []
    for t in range(cycles):
        cfg, _, epoch = schedule.at(t)
        side = dict(sides[t], epoch=epoch)
        if detect is not None:
            side["detect"] = detect(t)
        out.append(dict(test_mode=0, ffe_mlse_y_s3=[int(v) for v in y[t]],
                        ffe_mlse_side_s3=side, csr_lane_cfg=cfg,
                        lvl_mlse_tbl=tables(t), seq_lane_ctrl=pkg.seq_ctrl()))
    return out


def cases(symbols):
    result = {}
    rng = np.random.default_rng(31)
    reset_table = table([pkg.TGT_LVL[i // 4] for i in range(16)])
    y = synthetic_y(rng, 90, symbols, post=0, noise=9.0)
    result["default"] = build(symbols, 90, 31, y, lambda t: reset_table, {})

    # DFE with a post-cursor, a drifting table and margin commits
    rng = np.random.default_rng(32)
    y = synthetic_y(rng, 120, symbols, post=14, noise=4.0)
    drift = [table(dfe_targets(post=48 + (t // 10))) for t in range(120)]
    result["dfe_post"] = build(
        symbols, 120, 32, y, lambda t: drift[t],
        {10: dict(lane=dict(lowconf_margin=0)), 40: dict(lane=dict(lowconf_margin=255)),
         70: dict(lane=dict(lowconf_margin=20))},
        lag=2, invalid=[(50, 53)], detect=lambda t: (t // 25) % 3)

    # Slicer table with nonlinearity, then an NRZ table
    rng = np.random.default_rng(33)
    y_pam = synthetic_y(rng, 60, symbols, post=0, noise=6.0)
    y_nrz = synthetic_y(rng, 60, symbols, post=0, noise=6.0, nrz=True)
    y = np.concatenate([y_pam, y_nrz])
    slicer = table(dfe_targets(post=0))
    nrz = table(dfe_targets(post=0), nrz=True)
    result["slicer_nrz"] = build(
        symbols, 120, 33, y, lambda t: slicer if t < 60 else nrz,
        {58: dict(lane=dict(mode=pkg.MODE_NRZ_26G, detect=pkg.DETECT_SLICER))},
        lag=2, invalid=[(5, 6), (80, 90)],
        detect=lambda t: pkg.DETECT_SLICER)

    # Full-scale samples and extreme tables, including exact threshold hits
    rng = np.random.default_rng(34)
    cycles = 80
    y = rng.choice([-128, 127, -64, 64, 0, -1, 1, 63, -63], size=(cycles, symbols))
    extreme = dict(target=[-512, -512, 511, 511, -256, -200, 100, 0, 0, 64, 128, 256,
                           511, 511, 511, -512],
                   thr=[-512, 0, 511, -256, -256, 256, 0, 4, 252, 508, -512, -508])
    ordered = table(dfe_targets(post=120))
    result["extreme"] = build(
        symbols, cycles, 34, y, lambda t: extreme if (t // 7) % 2 else ordered,
        {3: dict(lane=dict(lowconf_margin=255)), 30: dict(lane=dict(lowconf_margin=1))},
        lag=2)
    return result


def write(out, symbols):
    inputs, outputs = ports(symbols)
    paths = []
    for name, stimulus in cases(symbols).items():
        path = harness.case_path(out, "mlse", name, symbols)
        harness.run(Mlse(symbols), stimulus, inputs, outputs, path,
                    notes=[f"hrx_mlse case {name}, SYMBOLS = {symbols}"])
        paths.append(path)
    return paths
