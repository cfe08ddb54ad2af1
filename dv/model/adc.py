"""Open-loop ADC samples: channel, slice mismatch, noise and quantization."""

import numpy as np

import channel


class Mismatch:
    def __init__(self, slices, seed, offset_lsb=0.5, gain=0.01, skew_ui=0.004):
        rng = np.random.default_rng(seed)
        self.offset = rng.normal(0, offset_lsb, slices)
        self.gain = rng.normal(0, gain, slices)
        self.skew = rng.normal(0, skew_ui, slices)


def quantize(x, bits=7):
    q = np.sign(x) * np.floor(np.abs(x) + 0.5)
    top = (1 << (bits - 1)) - 1
    return np.clip(q, -top - 1, top).astype(np.int64)


def pulse_at(ch, fraction):
    """UI-spaced pulse samples at a fractional phase, linear interpolation."""
    pulse = ch.pulse
    first = -channel.PRE_UI
    taps = np.arange(first, first + channel.SPAN_UI)
    index = ch.cursor + channel.UI_STEPS * (taps + fraction)
    base = np.floor(index).astype(int)
    weight = index - base
    valid = (base >= 0) & (base + 1 < pulse.size)
    base = np.clip(base, 0, pulse.size - 2)
    h = (1 - weight) * pulse[base] + weight * pulse[base + 1]
    return np.where(valid, h, 0.0), -first


def received(ch, symbols, phase, mismatch=None, slices=48):
    """Noise-free received signal, one value per symbol, in ADC LSBs."""
    levels = ch.levels[symbols]
    x = np.zeros(symbols.size)
    groups = slices if mismatch is not None else 1
    for s in range(groups):
        skew = mismatch.skew[s] if mismatch is not None else 0.0
        h, pre = pulse_at(ch, phase / channel.UI_STEPS - skew)
        full = np.convolve(levels, h)[pre:pre + symbols.size]
        if mismatch is None:
            x = full
        else:
            x[s::slices] = (full[s::slices] * (1 + mismatch.gain[s])
                            + mismatch.offset[s])
    return x


def adc_blocks(ch, blocks, symbols_per_block, snr_db, seed, phase=0.0,
               slices=48, mismatch=True, nrz=False, warmup=64):
    """Returns (samples, symbols), each blocks x symbols_per_block."""
    rng = np.random.default_rng(seed)
    total = blocks * symbols_per_block + warmup
    symbols = rng.integers(0, 4, total)
    if nrz:
        symbols = 3 * (symbols >> 1)
    slip = Mismatch(slices, seed + 1000) if mismatch else None
    x = received(ch, symbols, phase, slip, slices if mismatch else 1)
    sigma = np.sqrt(channel.snr_noise_var(ch.signal_power, snr_db))
    x = x + rng.normal(0, sigma, total)
    samples = quantize(x)
    # Drop the warm-up so the first block sees a full channel memory; the
    # slice of sample i must stay i mod slices, so warmup is a multiple of it.
    keep = slice(warmup, None)
    shape = (blocks, symbols_per_block)
    return samples[keep].reshape(shape), symbols[keep].reshape(shape)
