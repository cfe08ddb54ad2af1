"""hrx_mlse Viterbi engines: bit-exact windowed MLSE, its float twin and the detection figures."""

import os
import re

import numpy as np

import adc
import channel
import pkg


def _package_constants():
    path = os.path.join(os.path.dirname(pkg.PKG_FILE), "hrx_pkg.sv")
    with open(path) as handle:
        text = handle.read()
    values = {}
    for name in ("HRX_MLSE_WARMUP", "HRX_MLSE_LOOKAHEAD", "HRX_BM_DIST_SHIFT",
                 "HRX_BM_DIST_SHIFT_NRZ",
                 "HRX_BM_DIST_MAX", "HRX_BM_SQ_SHIFT", "HRX_BM_W", "HRX_LOWCONF_PM_SHIFT"):
        values[name] = int(re.search(rf"localparam int {name} = (\d+);", text).group(1))
    return values


# Window and metric constants follow the package, so a change there moves the model
_CONST = _package_constants()
WARMUP = _CONST["HRX_MLSE_WARMUP"]
LOOKAHEAD = _CONST["HRX_MLSE_LOOKAHEAD"]
DIST_SHIFT = _CONST["HRX_BM_DIST_SHIFT"]
DIST_SHIFT_NRZ = _CONST["HRX_BM_DIST_SHIFT_NRZ"]
DIST_MAX = _CONST["HRX_BM_DIST_MAX"]
SQ_SHIFT = _CONST["HRX_BM_SQ_SHIFT"]
BM_W = _CONST["HRX_BM_W"]
LOWCONF_SHIFT = _CONST["HRX_LOWCONF_PM_SHIFT"]
PM_W = BM_W + 2
BM_TOP = (DIST_MAX * DIST_MAX) >> SQ_SHIFT

GRAY = np.array([0, 1, 3, 2])
POPCOUNT = np.array([0, 1, 1, 2])
PAM4_STATES = (0, 1, 2, 3)
NRZ_STATES = (0, 3)


def target_matrix(targets):
    """16 targets t(a, p) at 4a + p as a signed (a, p) matrix in quarter LSBs."""
    return np.array([pkg.signed(int(v), pkg.TGT_W) for v in targets], dtype=np.int64).reshape(4, 4)


def branch_metrics(x, targets, dist_shift=None, dist_max=None, sq_shift=None):
    """Quantized branch metrics of samples x against an (a, p) target matrix."""
    dist_shift = DIST_SHIFT if dist_shift is None else dist_shift
    dist_max = DIST_MAX if dist_max is None else dist_max
    sq_shift = SQ_SHIFT if sq_shift is None else sq_shift
    d = 4 * np.asarray(x, dtype=np.int64)[..., None, None] - targets
    u = np.minimum(np.abs(d) >> dist_shift, dist_max)
    return (u * u) >> sq_shift


def float_metrics(x, targets):
    d = np.asarray(x, dtype=np.float64)[..., None, None] - targets
    return d * d


def acs_windows(bm, block, states=PAM4_STATES, margin=0, spread_limit=None):
    """Add-compare-select over windows of precomputed metrics.

    bm is (W, N, 4, 4) with zeros at dead positions. Returns the decisions and
    the low-confidence flags of the block decided positions, (W, block) each.
    Path metrics are kept unwrapped and rebased, which equals the modulo
    compare while the spread bound holds, and the bound is checked here.
    """
    windows, steps = bm.shape[:2]
    considered = np.array(states)
    excluded = np.array([p for p in range(4) if p not in states], dtype=int)
    pm = np.zeros((windows, 4), dtype=bm.dtype)
    back = np.zeros((steps, windows, 4), dtype=np.int8)
    worst = 0
    for j in range(steps):
        candidates = pm[:, None, :] + bm[:, j]
        if excluded.size:
            candidates[:, :, excluded] = np.iinfo(np.int64).max // 4 if bm.dtype == np.int64 \
                else np.inf
        arg = np.argmin(candidates, axis=2)
        pm = np.take_along_axis(candidates, arg[:, :, None], axis=2)[:, :, 0]
        pm = pm - pm[:, considered].min(axis=1, keepdims=True)
        back[j] = arg
        if spread_limit is not None:
            worst = max(worst, int(pm[:, considered].max()))
    if spread_limit is not None and worst > spread_limit:
        raise AssertionError(f"path-metric spread {worst} above {spread_limit}")

    # Best state, ties to the lowest state
    best = considered[np.argmin(pm[:, considered], axis=1)]

    # Survivors of every state at the decided positions
    rows = np.arange(windows)
    survivor = np.zeros((windows, 4, block), dtype=np.int8)
    state = np.tile(np.arange(4, dtype=np.int64), (windows, 1))
    for j in range(steps - 1, -1, -1):
        if WARMUP <= j < WARMUP + block:
            survivor[:, :, j - WARMUP] = state
        state = back[j][rows[:, None], state]
    decision = survivor[rows, best]

    low = np.zeros((windows, block), dtype=bool)
    if margin > 0:
        gap = pm - pm[rows, best][:, None]
        for s in states:
            close = gap[:, s] < margin
            low |= close[:, None] & (survivor[:, s] != decision)
    return decision.astype(np.int64), low, worst


def window_stream(y, valid, epoch, symbols, block):
    """Engine windows of every block of a stream of blocks.

    y is (T, symbols); a neighbour's positions are live when it is valid and
    has the block's epoch. Returns samples and live flags, (T, E, N) each.
    """
    y = np.asarray(y, dtype=np.int64)
    valid = np.asarray(valid, dtype=bool)
    epoch = np.asarray(epoch)
    blocks = y.shape[0]
    before = np.vstack([np.zeros((1, symbols), dtype=np.int64), y[:-1]])[:, symbols - WARMUP:]
    after = np.vstack([y[1:], np.zeros((1, symbols), dtype=np.int64)])[:, :LOOKAHEAD]
    before_live = np.zeros(blocks, dtype=bool)
    before_live[1:] = valid[:-1] & (epoch[:-1] == epoch[1:])
    after_live = np.zeros(blocks, dtype=bool)
    after_live[:-1] = valid[1:] & (epoch[1:] == epoch[:-1])
    extended = np.hstack([before, y, after])
    live = np.hstack([np.repeat(before_live[:, None], WARMUP, axis=1),
                      np.ones((blocks, symbols), dtype=bool),
                      np.repeat(after_live[:, None], LOOKAHEAD, axis=1)])
    engines = symbols // block
    steps = WARMUP + block + LOOKAHEAD
    index = np.arange(engines)[:, None] * block + np.arange(steps)[None, :]
    return extended[:, index], live[:, index]


def detect_blocks(x, live, targets, block, nrz=False, margin=0):
    """Bit-exact engine outputs for windows (..., N): decisions and flags (..., block).
    margin is the block's lowconf_margin."""
    shape = x.shape[:-1]
    steps = x.shape[-1]
    flat_x = x.reshape(-1, steps)
    flat_live = live.reshape(-1, steps)
    shift = DIST_SHIFT_NRZ if nrz else DIST_SHIFT
    bm = branch_metrics(flat_x, targets, dist_shift=shift) * flat_live[:, :, None, None]
    states = NRZ_STATES if nrz else PAM4_STATES
    decision, low, _ = acs_windows(bm, block, states, margin << LOWCONF_SHIFT,
                                   spread_limit=BM_TOP)
    return decision.reshape(shape + (block,)), low.reshape(shape + (block,))


def block_decisions(y_prev, y, y_next, live_prev, live_next, targets, block, nrz, margin):
    """Viterbi decisions and flags of one block, as the unit decides it."""
    symbols = len(y)
    xs, lives = window_stream(np.array([y_prev, y, y_next]), [live_prev, True, live_next],
                              [0, 0, 0], symbols, block)
    # Liveness of the neighbours is given directly rather than by valid and epoch
    lives = lives[1].copy()
    xs = xs[1]
    steps = WARMUP + block + LOOKAHEAD
    for e in range(symbols // block):
        for j in range(steps):
            i = e * block - WARMUP + j
            if i < 0:
                lives[e, j] = live_prev
            elif i >= symbols:
                lives[e, j] = live_next
    decision, low = detect_blocks(xs, lives, target_matrix(targets), block, nrz, margin)
    return decision.reshape(-1).tolist(), low.reshape(-1).astype(int).tolist()


def literal_window(x, live, targets, block, nrz, margin):
    """One window read literally: modulo path metrics, the bit-7 compare and
    register-exchange survivors, to cross-check the vectorized engine."""
    states = NRZ_STATES if nrz else PAM4_STATES
    modulus = 1 << PM_W

    def less(first, second):
        return ((first - second) % modulus) >> (PM_W - 1) == 1

    pm = [0, 0, 0, 0]
    survivor = [[] for _ in range(4)]
    for j, value in enumerate(x):
        new_pm, new_survivor = [0] * 4, [None] * 4
        for a in range(4):
            best = None
            for p in states:
                metric = 0
                if live[j]:
                    shift = DIST_SHIFT_NRZ if nrz else DIST_SHIFT
                    u = min(abs(4 * int(value) - int(targets[a][p])) >> shift, DIST_MAX)
                    metric = (u * u) >> SQ_SHIFT
                candidate = (pm[p] + metric) % modulus
                if best is None or less(candidate, best[0]):
                    best = (candidate, p)
            new_pm[a] = best[0]
            path = list(survivor[best[1]])
            if WARMUP <= j < WARMUP + block:
                path.append(a)
            new_survivor[a] = path
        pm, survivor = new_pm, new_survivor
    best = states[0]
    for s in states[1:]:
        if less(pm[s], pm[best]):
            best = s
    low = [0] * block
    for s in states:
        if (pm[s] - pm[best]) % modulus < (margin << LOWCONF_SHIFT):
            for k in range(block):
                low[k] |= int(survivor[s][k] != survivor[best][k])
    return survivor[best], low


def literal_check(windows=300, seed=61):
    """Random windows, full-scale samples, dead edges, NRZ and margins."""
    rng = np.random.default_rng(seed)
    mismatches = 0
    for trial in range(windows):
        block = 8 if trial % 2 else 24
        steps = WARMUP + block + LOOKAHEAD
        nrz = trial % 5 == 0
        margin = int(rng.choice([0, 1, 8, 20, 31, 32, 33, 255]))
        targets = rng.integers(-512, 512, (4, 4))
        if trial % 3 == 0:
            targets = np.array([[128 * a + 40 * p for p in (-3, -1, 1, 3)] for a in (-3, -1, 1, 3)])
        if trial % 4 == 0:
            x = rng.integers(-128, 128, steps)
        elif trial % 4 == 1:
            x = rng.choice([-128, 127], steps)
        else:
            x = np.clip(np.round(rng.normal(0, 60, steps)), -128, 127).astype(np.int64)
        live = np.ones(steps, dtype=bool)
        if trial % 7 == 1:
            live[:WARMUP] = False
        if trial % 11 == 2:
            live[WARMUP + block:] = False
        expect = literal_window(x.tolist(), live.tolist(), targets.tolist(), block, nrz, margin)
        decision, low = detect_blocks(x[None, :], live[None, :], targets, block, nrz, margin)
        if list(decision[0]) != expect[0] or list(low[0].astype(int)) != expect[1]:
            mismatches += 1
    return mismatches, windows


# Continuous streams, as the detection figures use them

def stream_windows(y, block, symbols=144):
    """Windows of a continuous valid stream cut into blocks of symbols."""
    usable = (y.size // symbols) * symbols
    blocks = y[:usable].reshape(-1, symbols)
    xs, live = window_stream(blocks, np.ones(blocks.shape[0], dtype=bool),
                             np.zeros(blocks.shape[0], dtype=int), symbols, block)
    return xs, live, usable


def mlse_fixed(y, targets, block=24, symbols=144, chunk=20000, **metric):
    """Windowed fixed-point MLSE over a stream; returns decisions of y[:usable]."""
    xs, live, usable = stream_windows(y, block, symbols)
    flat_x = xs.reshape(-1, xs.shape[-1])
    flat_live = live.reshape(-1, xs.shape[-1])
    out = []
    for start in range(0, flat_x.shape[0], chunk):
        bm = branch_metrics(flat_x[start:start + chunk], targets, **metric)
        bm = bm * flat_live[start:start + chunk, :, None, None]
        spread = None if metric else BM_TOP
        decision, _, _ = acs_windows(bm, block, spread_limit=spread)
        out.append(decision.reshape(-1))
    return np.concatenate(out), usable


def mlse_window_float(y, targets_float, block=24, symbols=144, chunk=20000):
    """The same windows with unquantized squared-error metrics."""
    xs, live, usable = stream_windows(y, block, symbols)
    flat_x = xs.reshape(-1, xs.shape[-1]).astype(np.float64)
    flat_live = live.reshape(-1, xs.shape[-1])
    out = []
    for start in range(0, flat_x.shape[0], chunk):
        bm = float_metrics(flat_x[start:start + chunk], targets_float)
        bm = bm * flat_live[start:start + chunk, :, None, None]
        decision, _, _ = acs_windows(bm, block)
        out.append(decision.reshape(-1))
    return np.concatenate(out), usable


def viterbi_float(y, targets_float, chunk=50000):
    """Full-length float Viterbi: squared error, float targets, whole sequence."""
    n = y.size
    back = np.zeros((n, 4), dtype=np.int8)
    pm = [0.0, 0.0, 0.0, 0.0]
    t = targets_float.tolist()
    for start in range(0, n, chunk):
        ys = y[start:start + chunk].astype(np.float64).tolist()
        rows = []
        for k, value in enumerate(ys):
            new = [0.0] * 4
            row = [0] * 4
            for a in range(4):
                ta = t[a]
                best = pm[0] + (value - ta[0]) ** 2
                arg = 0
                for p in (1, 2, 3):
                    c = pm[p] + (value - ta[p]) ** 2
                    if c < best:
                        best, arg = c, p
                new[a] = best
                row[a] = arg
            low = min(new)
            pm = [v - low for v in new]
            rows.append(row)
        back[start:start + len(rows)] = rows
    return traceback(back, pm)


def traceback(back, pm):
    """Decisions of a 4-state trellis, traced back from the best final state."""
    state = int(np.argmin(pm))
    out = np.zeros(back.shape[0], dtype=np.int64)
    for k in range(back.shape[0] - 1, -1, -1):
        out[k] = state
        state = back[k, state]
    return out


def dfe1(y4, thresholds, carry=0):
    """Early DFE decisions of a stream by a doubling scan of the per-symbol maps."""
    level = (y4[:, None, None] >= thresholds[None, :, :]).sum(axis=2)
    maps = level.copy()
    shift = 1
    while shift < maps.shape[0]:
        # F_k = f_k o F_{k - shift}
        earlier = maps[:-shift]
        later = maps[shift:]
        maps[shift:] = np.take_along_axis(later, earlier, axis=1)
        shift *= 2
    return maps[:, carry]


# Detection figures on a channel

# With the first post-cursor left in, 32 LSB per unit level would push the
# outer branch targets past full scale, so the trellis taps aim lower
PR_LEVEL_LSB = 28.0

def dfe_ffe(ch, snr_db, main=4, free_post=True, level_lsb=32.0):
    """MMSE FFE taps for 32 LSB per unit level, the first post-cursor left free
    for the feedback or the trellis when free_post is set."""
    h, cursor = ch.ui_response()
    taps = pkg.FFE_TAPS
    length = h.size + taps - 1
    conv = channel.conv_matrix(h, taps)
    delay = cursor + main
    desired = np.zeros(length)
    desired[delay] = level_lsb / 2
    rows = np.ones(length, dtype=bool)
    if free_post:
        rows[delay + 1] = False
    noise = (channel.snr_noise_var(ch.signal_power, snr_db) + 1 / 12) / np.mean(ch.levels ** 2)
    a = conv[rows]
    coef = np.linalg.solve(a.T @ a + noise * np.eye(taps), a.T @ desired[rows])
    return np.clip(np.round(coef * 128), -256, 255).astype(np.int64)


def equalize(samples, taps, main=4):
    x = samples.ravel().astype(np.int64)
    total = np.convolve(x, taps)[:x.size]
    return np.clip((total + 32) >> pkg.FFE_SHIFT, -128, 127)[main:]


def learned_targets(y, a):
    """Branch targets as the adaptation settles them: the mean of 4y per (a, p)."""
    y4 = 4.0 * y[1:]
    key = 4 * a[1:] + a[:-1]
    sums = np.bincount(key, weights=y4, minlength=16)
    counts = np.maximum(np.bincount(key, minlength=16), 1)
    exact = (sums / counts).reshape(4, 4)
    fixed = np.clip(np.round(exact), -512, 511).astype(np.int64)
    return fixed, exact


def midpoint_thresholds(targets):
    """Per-hypothesis thresholds thr(p, j), as hrx_lvl forms them."""
    thr = np.zeros((4, 3), dtype=np.int64)
    for p in range(4):
        for j in range(3):
            thr[p, j] = (targets[j, p] + targets[j + 1, p]) // 2
    return thr


def bit_errors(decided, sent):
    return int(POPCOUNT[GRAY[decided] ^ GRAY[sent]].sum())


class Trial:
    """One SNR point of the long channel: ADC samples and both equalizers."""

    def __init__(self, name, snr_db, symbols, seed):
        ch = channel.get(name)
        blocks = symbols // 144 + 2
        samples, sent = adc.adc_blocks(ch, blocks, 144, snr_db, seed=seed, mismatch=False,
                                       warmup=192)
        self.sent = sent.ravel()
        self.full_y = equalize(samples, dfe_ffe(ch, snr_db, free_post=False))
        self.dfe_y = equalize(samples, dfe_ffe(ch, snr_db, free_post=True, level_lsb=PR_LEVEL_LSB))
        count = self.dfe_y.size
        self.a = self.sent[:count]
        self.targets, self.targets_exact = learned_targets(self.dfe_y, self.a)

    def slicer_errors(self):
        y = self.full_y
        a = self.a[:y.size]
        levels, _ = learned_targets(y, a)
        level = levels.mean(axis=1)
        thr = (level[:-1] + level[1:]) / 2
        decided = (4 * y[:, None] >= thr[None, :]).sum(axis=1)
        return bit_errors(decided[1:], a[1:]), 2 * (y.size - 1)

    def dfe1_errors(self):
        decided = dfe1(4 * self.dfe_y, midpoint_thresholds(self.targets))
        return bit_errors(decided[1:], self.a[1:]), 2 * (decided.size - 1)

    def mlse_errors(self):
        decided, usable = mlse_fixed(self.dfe_y, self.targets)
        return bit_errors(decided[1:], self.a[1:usable]), 2 * (usable - 1)

    def mlse_float_errors(self):
        decided, usable = mlse_window_float(self.dfe_y, self.targets_exact / 4.0)
        return bit_errors(decided[1:], self.a[1:usable]), 2 * (usable - 1)


def snr_at(snrs, bers, level=1e-4):
    """SNR where log BER crosses level, by linear interpolation between points."""
    for k in range(len(snrs) - 1):
        b0, b1 = bers[k], bers[k + 1]
        if b0 >= level > b1 and b1 > 0:
            f = (np.log10(b0) - np.log10(level)) / (np.log10(b0) - np.log10(b1))
            return snrs[k] + f * (snrs[k + 1] - snrs[k])
    return None


def ber_curves(name="long", snrs=None, symbols=2_000_000):
    snrs = snrs if snrs is not None else [17.5 + 0.5 * k for k in range(8)]
    rows = []
    for k, snr in enumerate(snrs):
        trial = Trial(name, snr, symbols, seed=2100 + k)
        rows.append((snr, trial.slicer_errors(), trial.dfe1_errors(), trial.mlse_errors(),
                     trial.mlse_float_errors()))
    return rows


def report(name="long", symbols=2_000_000, agree_symbols=1_000_000):
    lines = []
    mismatches, windows = literal_check()
    lines.append(f"mlse engine model: {mismatches} of {windows} random windows differ from a "
                 f"literal modulo, register-exchange reading")
    if mismatches:
        raise AssertionError("vectorized engine model disagrees with the literal reading")
    rows = ber_curves(name, symbols=symbols)
    snrs = [r[0] for r in rows]
    curves = {}
    for index, detector in ((1, "slicer"), (2, "dfe1"), (3, "mlse"), (4, "mlse float metrics")):
        curves[detector] = [r[index][0] / r[index][1] for r in rows]
    for r in rows:
        lines.append(f"mlse ber {name} SNR {r[0]:.1f} dB: slicer {r[1][0] / r[1][1]:.2e}, "
                     f"dfe1 {r[2][0] / r[2][1]:.2e}, mlse {r[3][0] / r[3][1]:.2e}, "
                     f"mlse with float metrics {r[4][0] / r[4][1]:.2e} ({r[3][1]} bits)")
    at = {d: snr_at(snrs, curves[d]) for d in curves}
    for detector, value in at.items():
        text = f"{value:.2f} dB" if value is not None else "not bracketed"
        lines.append(f"mlse ber {name}: {detector} reaches 1e-4 at {text}")
    gain = None
    if at["dfe1"] is not None and at["mlse"] is not None:
        gain = at["dfe1"] - at["mlse"]
        lines.append(f"mlse ber {name}: mlse needs {gain:.2f} dB less than dfe1 "
                     f"(target 1.0 dB), {symbols} symbols per point")

    # Windowed fixed point against the full-length float Viterbi at the target SNR
    target_snr = at["mlse"] if at["mlse"] is not None else 20.0
    trial = Trial(name, round(target_snr, 2), agree_symbols, seed=2200)
    fixed, usable = mlse_fixed(trial.dfe_y, trial.targets)
    window_float, _ = mlse_window_float(trial.dfe_y, trial.targets_exact / 4.0)
    full = viterbi_float(trial.dfe_y[:usable], trial.targets_exact / 4.0)
    sent = trial.a[:usable]
    differ = int(np.sum(fixed != full))
    lines.append(f"mlse twin {name} SNR {target_snr:.2f} dB: windowed fixed point differs from "
                 f"the full-length float Viterbi on {differ} of {usable} symbols "
                 f"({differ / usable:.1e}, limit 1e-5)")
    lines.append(f"mlse twin {name}: windowed float metrics differ on "
                 f"{int(np.sum(window_float != full))} symbols (window alone), symbol errors "
                 f"float {int(np.sum(full != sent))}, fixed {int(np.sum(fixed != sent))}")

    # Branch-metric constants: the package's and neighbours
    variants = [(DIST_SHIFT, DIST_MAX, SQ_SHIFT)]
    for other in ((2, 63, 6), (2, 63, 4), (1, 127, 6), (1, 127, 5), (0, 255, 8), (0, 255, 7),
                  (0, 255, 6)):
        if other not in variants:
            variants.append(other)
    for shift, top, sq in variants:
        decided, _ = mlse_fixed(trial.dfe_y, trial.targets, dist_shift=shift, dist_max=top,
                                sq_shift=sq)
        bits = int(np.ceil(np.log2(((top * top) >> sq) + 1)))
        tag = " (package)" if (shift, top, sq) == (DIST_SHIFT, DIST_MAX, SQ_SHIFT) else ""
        lines.append(f"mlse metric {name}: u = min(|d| >> {shift}, {top}), BM = u*u >> {sq}, "
                     f"{bits} bits{tag}: {int(np.sum(decided != full))} differ from float, "
                     f"{bit_errors(decided[1:], sent[1:])} bit errors against "
                     f"{bit_errors(full[1:], sent[1:])} float")
    return lines, dict(snrs=snrs, curves=curves, at=at, gain=gain)


if __name__ == "__main__":
    for line in report()[0]:
        print(line)


# FFE taps and branch targets for closed-loop runs with the trellis

TAPS_SNR_DB = 19.0
TARGETS_KEY = 99
TAPS_RATES = (("", channel.BAUD), ("_26g", channel.BAUD / 2))


def write_taps(out, script):
    """Per channel and symbol rate, trellis taps for every main position and the
    targets the adaptation settles on, in the format of the channel taps files."""
    from vecfile import write_text
    paths = []
    for name, suffix, baud in [(name, suffix, baud) for suffix, baud in TAPS_RATES
                               for name in channel.CHANNELS]:
        ch = channel.get(name, baud)
        rows = [f"# {name} channel at {baud / 1e9:g} GBd: MMSE FFE for {PR_LEVEL_LSB:g} LSB "
                f"per unit level with the first post-cursor left to the detector, designed at "
                f"{TAPS_SNR_DB:g} dB",
                "# fields: main tap0 .. tap23"]
        for main in range(pkg.FFE_TAPS):
            taps = dfe_ffe(ch, TAPS_SNR_DB, main=main, level_lsb=PR_LEVEL_LSB)
            rows.append(f"{main} " + " ".join(str(t) for t in taps))
        samples, sent = adc.adc_blocks(ch, 2000, 144, TAPS_SNR_DB, seed=2300, mismatch=False,
                                       warmup=192)
        y = equalize(samples, dfe_ffe(ch, TAPS_SNR_DB, level_lsb=PR_LEVEL_LSB))
        targets, _ = learned_targets(y, sent.ravel()[:y.size])
        flat = [int(targets[a, p]) for a in range(4) for p in range(4)]
        rows.append(f"# branch targets t(a, p) at i = 4a + p in quarter LSBs, after the key "
                    f"{TARGETS_KEY} and padded to 24 fields for the taps reader")
        rows.append(f"targets {TARGETS_KEY} " + " ".join(str(t) for t in flat + [0] * 8))
        path = os.path.join(out, "mlse", f"{name}{suffix}_trellis_taps.txt")
        write_text(path, script, rows)
        paths.append(path)
    return paths
