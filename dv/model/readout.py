"""CDR_PPM readout error in the loop model: window means of freq against single blocks."""

import multiprocessing

import numpy as np

import channel
import loop
from cdr import FRAC_W, PHASE_W, Lf

# Reset gains of the full build, lowered by 3 at 16 symbols as software does
GAINS = {144: (8, 16), 16: (5, 13)}
CASES = {16: (("short", 21.0), ("mid", 21.0), ("long", 21.0), ("mid", 30.0)),
         144: (("short", 30.0), ("mid", 30.0), ("long", 21.0))}
BLOCKS = {16: 40000, 144: 20000}


def curve_for(ch, snr_db, nrz, symbols):
    """Detector mean and spread near the lock point, at the build's block size."""
    step = 1 / 128
    phases = np.arange(-0.25, 0.25 + step / 2, step)
    means, stds = [], []
    for phase in phases:
        totals = loop.pd_totals(ch, phase, snr_db, blocks=60 * 144 // symbols, symbols=symbols,
                                nrz=nrz)
        means.append(totals.mean())
        stds.append(totals.std())
    means = np.array(means)
    stds = np.array(stds)
    lock, lo, hi = loop.falling_lock(phases, means, step)
    return dict(phases=phases, means=means, step=step, lock=lock,
                noise=float(np.mean(stds[lo:hi])))


def run(curve, symbols, baud, ppm=0.0, sj_uipp=0.0, blocks=20000, settle=4000, seed=5,
        step_ui=0.0, noise=True, slew=8, step_ppm=0.0):
    """The loop of loop.simulate, returning freq of every block in ppm.

    step_ui moves the input phase and step_ppm its frequency by that much
    100 blocks after the start.
    """
    kp, ki = GAINS[symbols]
    rng = np.random.default_rng(seed)
    total_blocks = settle + blocks
    first = curve["phases"][0] - curve["lock"]
    means = curve["means"]
    last = means.size - 1
    spread = rng.normal(0, curve["noise"], total_blocks) if noise else np.zeros(total_blocks)
    n = np.arange(total_blocks * symbols)
    theta = ppm * 1e-6 * n + sj_uipp / 2 * np.sin(2 * np.pi * 2e6 * n / baud + rng.uniform(0, 6.3))
    theta += step_ppm * 1e-6 * np.maximum(n - 100 * symbols, 0)
    theta = theta.reshape(total_blocks, symbols).mean(axis=1)
    theta[100:] += step_ui
    phase = 0
    freq = int(round(ppm * 1e-6 * symbols * 128 * (1 << FRAC_W)))
    code = 0
    unwrapped = 0
    codes = np.zeros(total_blocks + 1, dtype=np.int64)
    freqs = np.zeros(total_blocks, dtype=np.int64)
    pending = [0] * 5
    limit = 6 * symbols
    for c in range(total_blocks):
        effective = codes[c - 2] if c >= 2 else 0
        position = (effective / 128.0 - theta[c] - first) / curve["step"]
        mean = loop.curve_mean(means, position, last)
        total = max(-limit, min(limit, int(round(mean + spread[c]))))
        pending.append(total)
        e = pending.pop(0)
        code, move = loop.code_step(phase, code, slew)
        unwrapped += move
        phase = (phase + freq + e * (1 << (FRAC_W - kp))) % (1 << PHASE_W)
        freq = max(-(1 << 23), min((1 << 23) - 1, freq + e * (1 << (FRAC_W - ki))))
        codes[c + 1] = unwrapped
        freqs[c] = freq
    return freqs * 1e6 / (symbols * 128 * 2 ** FRAC_W)


def case_lines(case):
    symbols, name, snr_db = case
    window = 1 << Lf(symbols).window_shift
    lines = []
    for mode, baud, nrz in loop.MODES:
        curve = curve_for(channel.get(name, baud), snr_db, nrz, symbols)
        for ppm, sj_uipp in ((0.0, 0.0), (200.0, 0.0), (-200.0, 0.0), (200.0, 0.2), (-200.0, 0.2)):
            error = run(curve, symbols, baud, ppm, sj_uipp, BLOCKS[symbols])[4000:] - ppm
            sums = np.cumsum(np.concatenate([[0.0], error]))
            windows = (sums[window:] - sums[:-window]) / window
            lines.append(f"readout {symbols} symbols {mode} {name} {snr_db:g} dB {ppm:+g} ppm "
                         f"jitter {sj_uipp:g} UIpp: single block {np.max(np.abs(error)):.2f} ppm, "
                         f"window of {window} {np.max(np.abs(windows)):.2f} ppm")
    return lines


def step_lines(symbols):
    """Noise-free answer of freq to a 0.1 UI move of the lock point."""
    lines = []
    for mode, baud, nrz in loop.MODES:
        curve = curve_for(channel.get("mid", baud), 30.0, nrz, symbols)
        freq = run(curve, symbols, baud, blocks=6000, settle=0, step_ui=0.1, noise=False)
        peak = freq[np.argmax(np.abs(freq))]
        lines.append(f"readout {symbols} symbols {mode} mid 30 dB, lock point moved 0.1 UI: "
                     f"freq peaks at {peak:.2f} ppm, more than 1 ppm off for "
                     f"{int(np.sum(np.abs(freq) > 1))} blocks, sum {freq.sum() * symbols * 1e-6:.4f} UI")
    return lines


def freq_step_lines(symbols):
    """Noise-free window means after a step of -40 ppm, by where the window starts."""
    window = 1 << Lf(symbols).window_shift
    lines = []
    for mode, baud, nrz in loop.MODES:
        curve = curve_for(channel.get("mid", baud), 30.0, nrz, symbols)
        freq = run(curve, symbols, baud, ppm=200.0, blocks=100 + 2 * window, settle=0, noise=False,
                   step_ppm=-40.0)
        sums = np.cumsum(np.concatenate([[0.0], freq[100:] - 160.0]))
        means = (sums[window:] - sums[:-window]) / window
        late = np.nonzero(np.abs(means) > 1.0)[0]
        start = int(late.max()) + 1 if late.size else 0
        lines.append(f"readout {symbols} symbols {mode} mid 30 dB, step from +200 to +160 ppm: "
                     f"window from the step {means[0]:+.2f} ppm off, from 256 blocks after it "
                     f"{means[256]:+.2f} ppm, within 1 ppm from {start} blocks after it")
    return lines


if __name__ == "__main__":
    cases = [(symbols, name, snr) for symbols in (16, 144) for name, snr in CASES[symbols]]
    with multiprocessing.Pool(2) as pool:
        for lines in pool.imap(case_lines, cases):
            for text in lines:
                print(text, flush=True)
    for symbols in (16, 144):
        for text in step_lines(symbols) + freq_step_lines(symbols):
            print(text, flush=True)
