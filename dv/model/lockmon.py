"""Lock-monitor thresholds from the ADC, FFE, early DFE and hrx_lvl chain."""

import numpy as np

import adc
import channel
import ffe
import loop
import lvl
import pkg

MAIN = 4
WINDOW_BLOCKS = 1 << pkg.cfg_default()["seq"]["lock_window"]
MAGNITUDES = np.arange(0, 65)
GRAY_BITS = np.array([0, 1, 3, 2])

# Settling and measured symbols, the same at both block sizes
SETTLE_SYMBOLS = 57600
MEASURE_WINDOWS = {144: 12, 16: 32}

# Correctly locked: the detector's lock point plus the loop's peak tracking error
GOOD = (("long", 21.0), ("short", 30.0), ("mid", 25.0))
TRACKING_UI = (0.0, -0.08, 0.08)
MARGIN = (("long", 20.0),)
MARGIN_UI = (0.0, 0.08)

# Wrong lock points and slips
BAD_SNR = (("short", 30.0), ("mid", 25.0), ("long", 21.0))
OFFSETS_UI = (-0.25, 0.25, -0.375, 0.375, 0.5)
SLIP_PPM = (200.0, 1000.0, 5000.0)

# Earlier and proposed reset values, and the window the reduced build needs
EARLIER = (48, 64)
ERR_MAG = 18
LIMIT = 960
REDUCED_WINDOW = 9


def stream(ch, phase_ui, snr_db, seed, slices):
    """ADC samples and symbols for a per-sample sampling offset in UI."""
    total = phase_ui.size
    rng = np.random.default_rng(seed)
    symbols = rng.integers(0, 4, total)
    levels = ch.levels[symbols]
    mismatch = adc.Mismatch(slices, seed + 1000)
    slice_of = np.arange(total) % slices
    steps = (phase_ui - mismatch.skew[slice_of]) * channel.UI_STEPS
    base = np.floor(steps).astype(int)
    weight = steps - base

    # One convolution per 1/128 UI step in use, then linear interpolation
    x = np.zeros(total)
    for step in np.unique(base):
        for offset in (0, 1):
            h, pre = adc.pulse_at(ch, (step + offset) / channel.UI_STEPS)
            full = np.convolve(levels, h)[pre:pre + total]
            pick = base == step
            share = weight[pick] if offset else 1 - weight[pick]
            x[pick] += share * full[pick]

    x = x * (1 + mismatch.gain[slice_of]) + mismatch.offset[slice_of]
    sigma = np.sqrt(channel.snr_noise_var(ch.signal_power, snr_db))
    x = x + rng.normal(0, sigma, total)
    return adc.quantize(x), symbols


def early_decisions(y, table, carry):
    """Symbols of the early DFE, as mlse.slice_block without the side bits."""
    thr = np.array([pkg.signed(v, pkg.TGT_W) for v in table["thr"]]).reshape(4, 3)
    level = (4 * np.asarray(y)[:, None, None] >= thr[None, :, :]).sum(axis=2).tolist()
    decisions = []
    previous = carry
    for row in level:
        previous = row[previous]
        decisions.append(previous)
    return np.array(decisions)


def chain(samples, taps, symbols):
    """Block loop of the FFE, the early DFE and the hrx_lvl errors and adaptation.

    Returns per block the count of |e| > 4 m for every m in MAGNITUDES, and
    the decisions. The table update lands one block after its sums, as the
    s6 stage does.
    """
    cfg = pkg.cfg_default()
    lane = cfg["lane"]
    adapt = cfg["adapt"]
    integ = [pkg.signed(v, pkg.TGT_W) << lvl.INT_FRAC for v in adapt["target"]]
    table = lvl.make_table(integ, lane)
    history = np.zeros(ffe.HISTORY, dtype=np.int64)
    carry = 0
    pending = None
    bounds = 4 * MAGNITUDES
    blocks = samples.size // symbols
    counts = np.zeros((blocks, MAGNITUDES.size), dtype=np.int64)
    decided = np.zeros(samples.size, dtype=np.int64)
    updater = lvl.Lvl(symbols)
    for b in range(blocks):
        block = samples[b * symbols:(b + 1) * symbols]
        y, _, history = ffe.filter_block(history, block, taps)
        d = early_decisions(y, table, carry)
        q = np.concatenate([[carry], d[:-1]])
        carry = int(d[-1])
        target = np.array([pkg.signed(v, pkg.TGT_W) for v in table["target"]])
        e = 4 * y - target[4 * d + q]
        magnitude = np.abs(e)
        counts[b] = (magnitude[:, None] > bounds[None, :]).sum(axis=0)
        decided[b * symbols:(b + 1) * symbols] = d

        # Sign-error LMS of levels and branch targets, both enabled as when locked
        if pending is not None:
            updater.integ = integ
            integ = updater.update(pending)
        signs = np.bincount(4 * d + q, weights=np.sign(e), minlength=16).astype(int)
        pending = dict(counts=signs.tolist(), level_on=True,
                       branch_on=True,
                       mu_lvl=adapt["mu_lvl"], mu_tgt=adapt["mu_tgt"])
        table = lvl.make_table(integ, lane)
    return counts, decided


def bit_errors(decided, symbols_sent):
    """Gray bit error rate of the decisions, output n against symbol n - MAIN."""
    d = decided[MAIN:]
    a = symbols_sent[:d.size]
    diff = GRAY_BITS[d] ^ GRAY_BITS[a]
    return float(((diff & 1) + (diff >> 1)).mean() / 2)


def run(name, snr_db, symbols, phase_of, seed):
    """Window error counts per magnitude after settling, and the bit error rate."""
    ch = channel.get(name)
    slices = 48 if symbols == 144 else 16
    settle_blocks = SETTLE_SYMBOLS // symbols
    blocks = settle_blocks + MEASURE_WINDOWS[symbols] * WINDOW_BLOCKS
    ui = np.arange(blocks * symbols, dtype=np.float64)
    phase = phase_of(ui)
    samples, sent = stream(ch, phase, snr_db, seed, slices)
    taps, _ = ch.taps(MAIN)
    counts, decided = chain(samples, taps, symbols)
    tail = counts[settle_blocks:]
    windows = tail.reshape(-1, WINDOW_BLOCKS, MAGNITUDES.size).sum(axis=1)
    start = settle_blocks * symbols
    rate = bit_errors(decided[start:], sent[start:])
    return windows, rate


def wrap(phase):
    return (phase + 0.5) % 1.0 - 0.5


def lock_point(name, snr_db):
    return float(loop.s_curve(channel.get(name), snr_db, span=0.125)["lock"])


def cases():
    """Every case as (kind, label, name, snr, phase function)."""
    result = []
    locks = {}
    for name, snr in GOOD + MARGIN + BAD_SNR:
        if (name, snr) not in locks:
            locks[(name, snr)] = lock_point(name, snr)
    for kind, table, offsets in (("good", GOOD, TRACKING_UI), ("margin", MARGIN, MARGIN_UI)):
        for name, snr in table:
            for offset in offsets:
                centre = locks[(name, snr)] + offset
                result.append((kind, f"{offset:+.3f} UI", name, snr,
                               lambda ui, c=centre: np.full(ui.size, c)))
    for name, snr in BAD_SNR:
        for offset in OFFSETS_UI:
            centre = locks[(name, snr)] + offset
            result.append(("offset", f"{offset:+.3f} UI", name, snr,
                           lambda ui, c=centre: np.full(ui.size, wrap(c))))
        for ppm in SLIP_PPM:
            start = locks[(name, snr)]
            result.append(("slip", f"{ppm:.0f} ppm", name, snr,
                           lambda ui, s=start, p=ppm: wrap(s + 0.5 + p * 1e-6 * ui)))
    return result, locks


def analyse():
    table, locks = cases()
    results = []
    for index, (kind, label, name, snr, phase_of) in enumerate(table):
        for symbols in (144, 16):
            windows, rate = run(name, snr, symbols, phase_of, seed=900 + index)
            results.append(dict(kind=kind, label=label, name=name, snr=snr,
                                symbols=symbols, windows=windows, ber=rate))
    return results, locks


def windows_of(result, blocks):
    """Window counts for windows of the given number of blocks."""
    group = blocks // WINDOW_BLOCKS
    counts = result["windows"]
    usable = counts.shape[0] // group * group
    return counts[:usable].reshape(-1, group, MAGNITUDES.size).sum(axis=1)


def extreme(results, keep, blocks, use):
    rows = [windows_of(r, blocks) for r in results if keep(r)]
    return use(np.concatenate(rows), axis=0)


def clean_eye(result):
    """Short channel 0.25 UI early: the eye is still open and the data clean."""
    return result["name"] == "short" and result["label"] == "-0.250 UI"


def report():
    results, locks = analyse()
    lines = []
    for (name, snr), lock in sorted(locks.items()):
        lines.append(f"lockmon lock point {name} {snr:g} dB: {lock:+.3f} UI from the cursor")

    old_mag, old_limit = EARLIER
    reduced_blocks = 1 << REDUCED_WINDOW
    for r in results:
        text = (f"lockmon {r['kind']} {r['name']} {r['snr']:g} dB {r['label']} "
                f"S{r['symbols']}: BER {r['ber']:.2g}")
        sizes = [WINDOW_BLOCKS] + ([reduced_blocks] if r["symbols"] == 16 else [])
        for blocks in sizes:
            counts = windows_of(r, blocks)[:, ERR_MAG]
            text += (f", {blocks}-block windows at err_mag {ERR_MAG} count "
                     f"{counts.min()}..{counts.max()} fail {np.mean(counts > LIMIT):.2f}")
        old = r["windows"][:, old_mag]
        text += f", earlier values ({old_mag}, {old_limit}) fail {np.mean(old > old_limit):.2f}"
        lines.append(text)

    # Margins per magnitude: largest good window against the smallest bad one
    def good(r, symbols):
        return r["kind"] == "good" and r["symbols"] == symbols

    def bad(r, symbols, blocks):
        slow_slip = r["kind"] == "slip" and r["label"] == "200 ppm" and blocks * symbols < 4096
        return (r["kind"] in ("offset", "slip") and r["symbols"] == symbols
                and not clean_eye(r) and not slow_slip)

    for symbols, blocks in ((144, WINDOW_BLOCKS), (16, WINDOW_BLOCKS), (16, reduced_blocks)):
        high = extreme(results, lambda r: good(r, symbols), blocks, np.max)
        low = extreme(results, lambda r: bad(r, symbols, blocks), blocks, np.min)
        cells = []
        for m in range(14, 31, 2):
            ratio = np.sqrt(low[m] / max(high[m], 1))
            cells.append(f"{m}: {high[m]}/{low[m]} ({ratio:.2f})")
        lines.append(f"lockmon S{symbols} {blocks}-block windows, largest good/smallest bad "
                     f"count (best margin) by err_mag: " + ", ".join(cells))

    # One pair for both sizes at the same window: the 144-symbol good case
    # against the 16-symbol bad case
    high = extreme(results, lambda r: good(r, 144), WINDOW_BLOCKS, np.max)
    low = extreme(results, lambda r: bad(r, 16, WINDOW_BLOCKS), WINDOW_BLOCKS, np.min)
    usable = [int(m) for m in MAGNITUDES if low[m] > 1.5 * 1.5 * max(high[m], 1)]
    lines.append(f"lockmon one pair for S144 and S16 at {WINDOW_BLOCKS}-block windows with "
                 f"margin 1.5 both ways: err_mag {usable if usable else 'none'}")

    for symbols in (144, 16):
        counts = np.concatenate([r["windows"][:, old_mag] for r in results
                                 if r["kind"] in ("offset", "slip") and r["symbols"] == symbols])
        lines.append(f"lockmon earlier values ({old_mag}, {old_limit}) S{symbols}: bad windows "
                     f"hold at most {counts.max()} large errors, {np.mean(counts > old_limit):.2f} "
                     f"of them fail")

    margin_case = extreme(results, lambda r: r["kind"] == "margin" and r["symbols"] == 144,
                          WINDOW_BLOCKS, np.max)
    high = extreme(results, lambda r: good(r, 144), WINDOW_BLOCKS, np.max)
    low = extreme(results, lambda r: bad(r, 144, WINDOW_BLOCKS), WINDOW_BLOCKS, np.min)
    lines.append(f"lockmon chosen err_mag {ERR_MAG}, limit {LIMIT}: S144 good max "
                 f"{high[ERR_MAG]} ({LIMIT / max(high[ERR_MAG], 1):.2f} below), bad min "
                 f"{low[ERR_MAG]} ({low[ERR_MAG] / LIMIT:.2f} above), long 20 dB max "
                 f"{margin_case[ERR_MAG]}")
    high = extreme(results, lambda r: good(r, 16), reduced_blocks, np.max)
    low = extreme(results, lambda r: bad(r, 16, reduced_blocks), reduced_blocks, np.min)
    lines.append(f"lockmon chosen err_mag {ERR_MAG}, limit {LIMIT}, window "
                 f"{REDUCED_WINDOW}: S16 good max {high[ERR_MAG]} "
                 f"({LIMIT / max(high[ERR_MAG], 1):.2f} below), bad min {low[ERR_MAG]} "
                 f"({low[ERR_MAG] / LIMIT:.2f} above)")
    return lines
