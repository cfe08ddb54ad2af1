"""Stage-precision analysis: the width each stage needs against hrx_pkg."""

import numpy as np

import adc
import channel
import pkg
from viterbi import traceback


def signed_bits(low, high):
    """Smallest two's-complement width holding low..high."""
    bits = 1
    while -(1 << (bits - 1)) > low or (1 << (bits - 1)) - 1 < high:
        bits += 1
    return bits


def tiadc_acc():
    x = np.array([-64, 63])[:, None, None]
    rg = np.array([-512, 527])[None, :, None]
    ro = np.array([-512, 527])[None, None, :]
    acc = x * 4096 - x * rg - ro * 64 + 2048
    return signed_bits(acc.min(), acc.max())


def ffe_sum_bounds():
    x = (-64, 63)
    c = (-256, 255)
    products = [a * b for a in x for b in c]
    low, high = min(products), max(products)
    return signed_bits(low, high), signed_bits(24 * low + 32, 24 * high + 32)


def equalize(ch, samples, symbols, taps, main=4):
    x = samples.ravel().astype(np.int64)
    total = np.convolve(x, taps)[:x.size]
    y = total[main:]
    a = symbols.ravel()[:x.size - main]
    return y, a


def slicer_snr_db(y, a, levels):
    ideal = levels[a]
    gain = np.dot(y, ideal) / np.dot(ideal, ideal)
    error = y - gain * ideal
    return 10 * np.log10(np.mean((gain * ideal) ** 2) / np.mean(error ** 2))


def tap_width_sweep(name="long", snr_db=25.0, widths=(7, 8, 9, 10, 12)):
    ch = channel.get(name)
    samples, symbols = adc.adc_blocks(ch, 200, 144, snr_db, seed=13, mismatch=False, warmup=192)
    _, coef = ch.taps(4)
    x = samples.ravel().astype(float)
    reference = np.convolve(x, coef)[:x.size][4:]
    a = symbols.ravel()[:x.size - 4]
    base = slicer_snr_db(reference, a, ch.levels)
    result = {}
    for bits in widths:
        scale = 1 << (bits - 2)
        top = (1 << (bits - 1)) - 1
        q = np.clip(np.round(coef * scale), -top - 1, top) / scale
        y = np.convolve(x, q)[:x.size][4:]
        result[bits] = base - slicer_snr_db(y, a, ch.levels)
    return base, result


def output_rounding(name="long", snr_db=21.0):
    ch = channel.get(name)
    samples, symbols = adc.adc_blocks(ch, 200, 144, snr_db, seed=14, warmup=192)
    taps, _ = ch.taps(4)
    x = samples.ravel().astype(np.int64)
    total = np.convolve(x, taps)[:x.size][4:]
    a = symbols.ravel()[:x.size - 4]
    exact = total / 64.0
    fixed = np.clip((total + 32) >> 6, -128, 127)
    loss = slicer_snr_db(exact, a, ch.levels) - slicer_snr_db(fixed.astype(float), a, ch.levels)
    return loss, float(np.mean(np.abs(exact) > 127.5)), float(np.max(np.abs(exact)))


def viterbi(y4, targets, metric):
    """4-state 1-tap Viterbi over Q.2 samples; metric maps errors to costs."""
    n = y4.size
    cost = metric(y4[:, None, None] - targets[None, :, :])
    pm = [0, 0, 0, 0]
    back = np.zeros((n, 4), dtype=np.int8)
    cost_list = cost.tolist()
    for k in range(n):
        c = cost_list[k]
        new = []
        row = back[k]
        for a in range(4):
            best = None
            for p in range(4):
                v = pm[p] + c[a][p]
                if best is None or v < best:
                    best, arg = v, p
            new.append(best)
            row[a] = arg
        low = min(new)
        pm = [v - low for v in new]
    return traceback(back, pm)


def metric_study(name="long", snr_db=21.0, post=0.5, symbols=40000):
    """Quantized branch metrics against a float Viterbi on a 1 + post*D target."""
    ch = channel.get(name)
    blocks = symbols // 144 + 1
    samples, syms = adc.adc_blocks(ch, blocks, 144, snr_db, seed=15, mismatch=False, warmup=192)
    h, cursor = ch.ui_response()
    length = h.size + 23
    conv = channel.conv_matrix(h, 24)
    desired = np.zeros(length)
    desired[cursor + 4] = 16.0
    desired[cursor + 5] = 16.0 * post
    noise = channel.snr_noise_var(ch.signal_power, snr_db) / np.mean(ch.levels ** 2)
    coef = np.linalg.solve(conv.T @ conv + noise * np.eye(24), conv.T @ desired)
    taps = np.clip(np.round(coef * 128), -256, 255).astype(np.int64)
    x = samples.ravel().astype(np.int64)
    y = np.clip((np.convolve(x, taps)[:x.size] + 32) >> 6, -128, 127)[4:]
    a = syms.ravel()[:y.size]
    lv = ch.levels
    targets = np.array([[4 * 32 * (lv[s] + post * lv[p]) for p in range(4)] for s in range(4)])
    targets = np.clip(np.round(targets), -512, 511)
    y4 = 4 * y
    float_out = viterbi(y4.astype(float), targets, lambda e: e * e)
    rows = []
    for shift, magnitude_bits in ((4, 3), (5, 3), (4, 4), (3, 4), (3, 5)):
        top = (1 << magnitude_bits) - 1
        out = viterbi(y4, targets.astype(np.int64),
                      lambda e, s=shift, t=top: np.minimum(np.abs(e) >> s, t) ** 2)
        bm_bits = int(np.ceil(np.log2(top * top + 1)))
        rows.append((bm_bits, shift, top, int(np.sum(out != float_out)), bm_bits + 1))
    ser_float = float(np.mean(float_out != a))
    return rows, ser_float, y.size


def report():
    lines = []
    lines.append(f"tiadc acc: {tiadc_acc()} bits signed needed, 21 documented")
    product, total = ffe_sum_bounds()
    lines.append(f"ffe product: {product} bits, sum of 24 with rounding: {total} bits, "
                 f"HRX_FFE_SUM_W = {pkg.FFE_SUM_W}")
    base, sweep = tap_width_sweep()
    lines.append(f"ffe taps (long, 25 dB, slicer SNR {base:.2f} dB): SNR loss by tap width "
                 + ", ".join(f"{b} bits {v:.3f} dB" for b, v in sweep.items())
                 + f", HRX_TAP_W = {pkg.TAP_W}")
    loss, clip, peak = output_rounding()
    lines.append(f"ffe output (long, 21 dB): rounding to 8 bits costs {loss:.3f} dB, "
                 f"saturation rate {clip:.1e}, largest |y| {peak:.1f}")
    lines.append(f"error e = 4y - t: {signed_bits(-512 - 511, 508 + 512)} bits, "
                 f"HRX_ERR_W = {pkg.ERR_W}")
    lines.append(f"pd total at 144 symbols: {signed_bits(-864, 864)} bits, count 8 bits, "
                 f"HRX_PD_W = {pkg.PD_W}, HRX_PD_CNT_W = {pkg.PD_CNT_W}")
    ppm_codes = 200e-6 * 144 * 128 + 0.44
    lines.append(f"lf freq: 200 ppm plus SJ slope is {ppm_codes:.2f} codes per block, "
                 f"{signed_bits(-ppm_codes * 2**20, ppm_codes * 2**20)} bits at 20 fraction bits, "
                 f"HRX_FREQ_W = {pkg.FREQ_W}")
    rows, ser, count = metric_study()
    for bits, shift, top, diff, pm_bits in rows:
        lines.append(f"branch metric {bits} bits, min(|e| >> {shift}, {top}) squared: "
                     f"{diff} of {count} decisions differ from float Viterbi, "
                     f"modulo path metric {pm_bits} bits")
    lines.append(f"float Viterbi SER on long at 21 dB with a 1 + 0.5D target: {ser:.2e}")
    return lines


if __name__ == "__main__":
    for line in report():
        print(line)
