"""Stimulus and vectors for hrx_mlse."""

import numpy as np

import adc
import channel
import harness
import pkg
import stim
import viterbi
from mlse import Mlse


def ports(symbols):
    inputs = [("test_mode", 1), ("ffe_mlse_y_s3", pkg.Array(pkg.Y_W, symbols)),
              ("ffe_mlse_side_s3", pkg.SIDE), ("ffe_mlse_side_s2", pkg.SIDE),
              ("csr_lane_cfg", pkg.CFG),
              ("lvl_mlse_tbl", pkg.Array(pkg.LVL_TBL, 4)), ("seq_lane_ctrl", pkg.SEQ_CTRL)]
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


def forms(targets):
    """The four table forms of hrx_lvl from 16 per-branch targets."""
    levels = []
    for a in range(4):
        levels += [sum(targets[4 * a:4 * a + 4]) // 4] * 4
    return [table(targets), table(targets, nrz=True), table(levels), table(levels, nrz=True)]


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
        if detect == "epoch":
            side["detect"] = schedule.at(t - lag)[0]["lane"]["detect"]
        elif detect is not None:
            side["detect"] = detect(t)
        out.append(dict(test_mode=0, ffe_mlse_y_s3=[int(v) for v in y[t]],
                        ffe_mlse_side_s3=side, csr_lane_cfg=cfg,
                        lvl_mlse_tbl=tables(t), seq_lane_ctrl=pkg.seq_ctrl()))
    # The FFE gives the sideband of the next block one cycle ahead, at s2
    for t in range(cycles):
        out[t]["ffe_mlse_side_s2"] = dict(out[min(t + 1, cycles - 1)]["ffe_mlse_side_s3"])
    return out


def cases(symbols):
    result = {}
    rng = np.random.default_rng(31)
    reset_table = forms([pkg.TGT_LVL[i // 4] for i in range(16)])
    y = synthetic_y(rng, 90, symbols, post=0, noise=9.0)
    result["default"] = build(symbols, 90, 31, y, lambda t: reset_table, {})

    # DFE with a post-cursor, a drifting table and margin commits
    rng = np.random.default_rng(32)
    y = synthetic_y(rng, 120, symbols, post=14, noise=4.0)
    drift = [forms(dfe_targets(post=48 + (t // 10))) for t in range(120)]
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
    shaped = forms(dfe_targets(post=0))
    result["slicer_nrz"] = build(
        symbols, 120, 33, y, lambda t: shaped,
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
    ordered = forms(dfe_targets(post=120))
    mixed = [extreme, ordered[1], ordered[2], extreme]
    result["extreme"] = build(
        symbols, cycles, 34, y, lambda t: mixed if (t // 7) % 2 else ordered,
        {3: dict(lane=dict(lowconf_margin=255)), 30: dict(lane=dict(lowconf_margin=1))},
        lag=2)

    # Commits of DETECT and MODE under traffic, each block in its own form
    rng = np.random.default_rng(35)
    cycles = 150
    y = synthetic_y(rng, cycles, symbols, post=12, noise=5.0)
    y[90:] = synthetic_y(rng, cycles - 90, symbols, post=12, noise=5.0, nrz=True)
    drift = [forms(dfe_targets(post=40 + (t // 15))) for t in range(cycles)]
    result["tables_commits"] = build(
        symbols, cycles, 35, y, lambda t: drift[t],
        {10: dict(lane=dict(detect=pkg.DETECT_SLICER)),
         25: dict(lane=dict(detect=pkg.DETECT_MLSE)),
         40: dict(lane=dict(detect=pkg.DETECT_DFE1)),
         45: dict(lane=dict(detect=pkg.DETECT_SLICER)),
         60: dict(lane=dict(lowconf_margin=30)),
         75: dict(lane=dict(mode=pkg.MODE_PAM4_26G, detect=pkg.DETECT_DFE1)),
         88: dict(lane=dict(mode=pkg.MODE_NRZ_26G)),
         100: dict(lane=dict(detect=pkg.DETECT_SLICER)),
         112: dict(lane=dict(detect=pkg.DETECT_MLSE, mode=pkg.MODE_PAM4_53G)),
         126: dict(lane=dict(mode=pkg.MODE_NRZ_26G, detect=pkg.DETECT_SLICER)),
         140: dict(lane=dict(detect=pkg.DETECT_DFE1))},
        lag=2, invalid=[(50, 52), (113, 115)], detect="epoch")
    result.update(viterbi_cases(symbols))
    return result


def write(out, symbols):
    inputs, outputs = ports(symbols)
    paths = []
    for name, stimulus in cases(symbols).items():
        path = harness.case_path(out, "mlse", name, symbols)
        harness.run(Mlse(symbols), stimulus, inputs, outputs, path,
                    notes=[f"hrx_mlse case {name}, SYMBOLS = {symbols}"])
        if name.startswith("vit_"):
            compress_inputs(path, inputs)
        paths.append(path)
    return paths


# Viterbi cases: long-channel traffic, epoch edges, gaps, NRZ, full scale

def long_traffic(cycles, symbols, snr_db, seed, nrz=False):
    """FFE output blocks of the long channel through the trellis taps, and the
    per-branch targets the adaptation would settle on."""
    ch = channel.get("long")
    samples, sent = adc.adc_blocks(ch, cycles + 1, symbols, snr_db, seed=seed, mismatch=False,
                                   warmup=192, nrz=nrz)
    taps = viterbi.dfe_ffe(ch, snr_db, level_lsb=viterbi.PR_LEVEL_LSB)
    y = viterbi.equalize(samples, taps)
    a = sent.ravel()[:y.size]
    targets, _ = viterbi.learned_targets(y, a)
    if nrz:
        # Inner branches are never visited in NRZ, so keep them between the outer ones
        for p in (1, 2):
            targets[:, p] = (targets[:, 0] + targets[:, 3]) // 2
        for a_level in (1, 2):
            targets[a_level] = (targets[0] * (3 - a_level) + targets[3] * a_level) // 3
    flat = [int(targets[a_level, p]) for a_level in range(4) for p in range(4)]
    return y[:cycles * symbols].reshape(cycles, symbols), flat


def drifting(base, cycles, seed):
    """Branch targets that move by a quarter LSB somewhere in every cycle, so a
    window that took the table of the wrong cycle shows."""
    rng = np.random.default_rng(seed)
    current = list(base)
    out = []
    for _ in range(cycles):
        index = int(rng.integers(0, 16))
        current[index] = int(np.clip(current[index] + rng.choice([-1, 1]) * 3, -512, 511))
        out.append(forms(current))
    return out


def compress_inputs(path, inputs):
    """Write '-' for an input token equal to the line above, to keep long files small."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    previous = None
    out = []
    for line in lines:
        if line.startswith("#"):
            out.append(line)
            continue
        tokens = line.split()
        shown = list(tokens)
        if previous is not None:
            for c in range(len(inputs)):
                if tokens[c] == previous[c]:
                    shown[c] = "-"
        previous = tokens
        out.append(" ".join(shown))
    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")


def fullscale_y(cycles, symbols, seed):
    """Held rails, alternating extremes and rail-heavy noise, in stretches."""
    rng = np.random.default_rng(seed)
    stretch = cycles // 5
    total = cycles * symbols
    y = np.empty(total, dtype=np.int64)
    n = stretch * symbols
    y[:n] = 127
    y[n:2 * n] = -128
    y[2 * n:3 * n] = np.where(np.arange(n) % 2 == 0, 127, -128)
    y[3 * n:4 * n] = np.where((np.arange(n) // 2) % 2 == 0, -128, 127)
    rest = total - 4 * n
    y[4 * n:] = rng.choice([-128, 127, 126, -127, 0, 64, -64], size=rest,
                           p=[0.3, 0.3, 0.1, 0.1, 0.1, 0.05, 0.05])
    return y.reshape(cycles, symbols)


def viterbi_cases(symbols):
    result = {}
    mlse_only = lambda t: pkg.DETECT_MLSE  # noqa: E731

    # Random data through the long channel, drifting targets, gaps
    cycles = 160 if symbols == 144 else 400
    y, targets = long_traffic(cycles, symbols, 16.0, seed=41 + symbols)
    tables = drifting(targets, cycles, seed=42)
    gap = cycles // 2
    result["vit_long"] = build(
        symbols, cycles, 41, y, lambda t: tables[t], {}, lag=1,
        invalid=[(gap, gap + 1), (gap + 20, gap + 23)], detect=mlse_only)

    # Epoch edges under traffic: margins 0, 8 and 255, DETECT between dfe1 and mlse
    cycles = 200 if symbols == 144 else 480
    y, targets = long_traffic(cycles, symbols, 18.0, seed=43 + symbols)
    tables = drifting(targets, cycles, seed=44)
    step = cycles // 10
    commits = {
        2: dict(lane=dict(detect=pkg.DETECT_MLSE, lowconf_margin=0)),
        step: dict(lane=dict(lowconf_margin=8)),
        2 * step: dict(lane=dict(detect=pkg.DETECT_DFE1)),
        2 * step + 3: dict(lane=dict(detect=pkg.DETECT_MLSE, lowconf_margin=255)),
        4 * step: dict(lane=dict(lowconf_margin=20)),
        5 * step: dict(lane=dict(detect=pkg.DETECT_DFE1, lowconf_margin=8)),
        6 * step: dict(lane=dict(detect=pkg.DETECT_MLSE)),
        6 * step + 1: dict(lane=dict(lowconf_margin=62)),
        7 * step: dict(lane=dict(lowconf_margin=63)),
        8 * step: dict(lane=dict(lowconf_margin=1)),
        9 * step: dict(lane=dict(detect=pkg.DETECT_SLICER)),
    }
    result["vit_epochs"] = build(
        symbols, cycles, 43, y, lambda t: tables[t], commits, lag=2,
        invalid=[(3 * step, 3 * step + 2), (6 * step + 5, 6 * step + 6)], detect="epoch")

    # NRZ: only states 0 and 3, with the clock gate held open by test_mode
    cycles = 120 if symbols == 144 else 300
    y, targets = long_traffic(cycles, symbols, 6.0, seed=45 + symbols, nrz=True)
    nrz_tables = forms(targets)
    stimulus = build(
        symbols, cycles, 45, y, lambda t: nrz_tables,
        {0: dict(lane=dict(mode=pkg.MODE_NRZ_26G, detect=pkg.DETECT_MLSE, lowconf_margin=255)),
         cycles // 2: dict(lane=dict(lowconf_margin=0))},
        lag=1, invalid=[(cycles // 3, cycles // 3 + 2)], detect="epoch")
    for t in range(cycles // 4, cycles // 2):
        stimulus[t]["test_mode"] = 1
    result["vit_nrz"] = stimulus

    # NRZ samples near the midpoint, which the PAM4 metric scale would saturate
    cycles = 40 if symbols == 144 else 120
    rng = np.random.default_rng(49)
    sign = rng.choice([-1, 1], size=(cycles, symbols))
    near = rng.random((cycles, symbols)) < 0.2
    y = np.where(near, sign * rng.integers(5, 45, size=(cycles, symbols)), sign * 96)
    reset_nrz = forms([pkg.TGT_LVL[i // 4] for i in range(16)])
    result["vit_nrz_mid"] = build(
        symbols, cycles, 49, y, lambda t: reset_nrz,
        {0: dict(lane=dict(mode=pkg.MODE_NRZ_26G, detect=pkg.DETECT_MLSE, lowconf_margin=8))},
        lag=1, detect="epoch")

    # A strong post-cursor in heavy noise, where the trellis and the DFE differ often
    cycles = 80 if symbols == 144 else 300
    rng = np.random.default_rng(48)
    y = synthetic_y(rng, cycles, symbols, main=28, post=60, noise=9.0)
    heavy = forms(dfe_targets(main=112, post=240))
    result["vit_heavy"] = build(
        symbols, cycles, 48, y, lambda t: heavy,
        {cycles // 2: dict(lane=dict(lowconf_margin=3))}, lag=1, detect=mlse_only)

    # Full scale: rails held, alternating extremes, reset and trellis tables
    cycles = 1000 if symbols == 144 else 10000
    y = fullscale_y(cycles, symbols, seed=46)
    _, targets = long_traffic(40, symbols, 19.0, seed=47)
    reset_table = forms([pkg.TGT_LVL[i // 4] for i in range(16)])
    trellis_table = forms(targets)
    result["vit_fullscale"] = build(
        symbols, cycles, 46, y, lambda t: trellis_table if (t // 50) % 2 else reset_table,
        {cycles // 3: dict(lane=dict(lowconf_margin=255)),
         2 * cycles // 3: dict(lane=dict(lowconf_margin=0))},
        lag=1, invalid=[(cycles // 2, cycles // 2 + 3)], detect=mlse_only)
    return result
