"""Float twin of the FFE and its comparison with the fixed-point model."""

import numpy as np

import adc
import channel
import ffe
import pkg


def compare(name, snr_db, main=4, blocks=400, symbols=144):
    ch = channel.get(name)
    samples, _ = adc.adc_blocks(ch, blocks, symbols, snr_db, seed=9, warmup=192)
    taps, coef = ch.taps(main)
    history = np.zeros(ffe.HISTORY, dtype=np.int64)
    fixed, exact = [], []
    for block in samples:
        y, total, history = ffe.filter_block(history, block, taps)
        fixed.append(y)
        exact.append(total)
    fixed = np.concatenate(fixed)
    exact = np.concatenate(exact)
    inside = np.abs(exact) < 127.5
    same_taps = np.max(np.abs(fixed[inside] - exact[inside]))

    # Unquantized coefficients on the same samples
    x = samples.ravel().astype(float)
    floating = np.convolve(x, coef * 128)[:x.size] / 64
    start = pkg.FFE_TAPS
    keep = inside[start:]
    float_taps = np.max(np.abs(fixed[start:][keep] - floating[start:][keep]))
    return same_taps, float_taps, float(np.mean(~inside))


def report(names, snr_db):
    lines = []
    for name in names:
        same, unq, sat = compare(name, snr_db)
        lines.append(f"twin {name} SNR {snr_db:g}: max |fixed - float| {same:.3f} LSB "
                     f"(same taps), {unq:.3f} LSB (unquantized taps), saturated {sat:.1e}")
    return lines
