"""Stimulus and vectors for hrx_tiadc."""

import numpy as np

import adc
import channel
import harness
import pkg
import stim
from tiadc import Tiadc


def ports(symbols, slices):
    trims = pkg.Array(6, slices)
    inputs = [("adc_sample", pkg.Array(pkg.ADC_W, symbols)),
              ("top_tiadc_side_s0", pkg.SIDE), ("csr_lane_cfg", pkg.CFG),
              ("seq_lane_ctrl", pkg.SEQ_CTRL)]
    outputs = [("tiadc_ffe_sample_s1", pkg.Array(pkg.ADC_W, symbols)),
               ("tiadc_ffe_side_s1", pkg.SIDE), ("trim_offset", trims),
               ("trim_gain", trims), ("trim_skew", trims),
               ("tiadc_csr_trim", pkg.Array(pkg.TRIM, slices))]
    return inputs, outputs


def mismatched(symbols, slices, cycles, seed, offset_lsb, gain, skew_ui, snr_db=30.0):
    ch = channel.get("short")
    rng = np.random.default_rng(seed)
    total = cycles * symbols + 4 * slices
    syms = rng.integers(0, 4, total)
    slip = adc.Mismatch(slices, seed + 7, offset_lsb=offset_lsb, gain=gain, skew_ui=skew_ui)
    x = adc.received(ch, syms, 0.0, slip, slices)
    x += rng.normal(0, np.sqrt(channel.snr_noise_var(ch.signal_power, snr_db)), total)
    return adc.quantize(x)[4 * slices:].reshape(cycles, symbols)


def build(symbols, slices, cycles, seed, samples, commits, ctrl, invalid=()):
    schedule = stim.Schedule(commits, 1)
    sides = stim.sidebands(cycles, seed, invalid=invalid)
    out = []
    for t in range(cycles):
        cfg, _, epoch = schedule.at(t)
        out.append(dict(adc_sample=[int(v) for v in samples[t]],
                        top_tiadc_side_s0=dict(sides[t], epoch=epoch),
                        csr_lane_cfg=cfg, seq_lane_ctrl=ctrl(t)))
    return out


def cases(symbols, slices):
    result = {}
    fast = dict(adapt=dict(mu_tiadc=4, mu_skew=4, tiadc_skew_en=1))
    samples = mismatched(symbols, slices, 200, 71, 3.0, 0.05, 0.01)
    result["default"] = build(symbols, slices, 200, 71, samples, {2: fast},
                              lambda t: pkg.seq_ctrl(tiadc_adapt=int(t >= 8)),
                              invalid=[(50, 53)])

    # Large offsets push the integrators past the trim range
    samples = mismatched(symbols, slices, 240, 72, 14.0, 0.2, 0.02)
    result["residual"] = build(
        symbols, slices, 240, 72, samples,
        {2: dict(adapt=dict(mu_tiadc=0, mu_skew=0, tiadc_skew_en=1)),
         120: dict(adapt=dict(tiadc_gain_en=0, mu_tiadc=2)),
         180: dict(adapt=dict(tiadc_offset_en=0, tiadc_gain_en=1, tiadc_skew_en=0))},
        lambda t: pkg.seq_ctrl(tiadc_adapt=int(not 150 <= t < 160)))

    # Full-scale inputs saturate the integrators
    rng = np.random.default_rng(73)
    samples = np.where(np.arange(symbols) % slices < slices // 2, 63, -64)[None, :] \
        * np.ones((200, 1), dtype=int)
    samples[100:] = rng.choice([-64, 63, 0], size=(100, symbols))
    result["saturate"] = build(
        symbols, slices, 200, 73, samples,
        {1: dict(adapt=dict(mu_tiadc=0, mu_skew=0, tiadc_skew_en=1))},
        lambda t: pkg.seq_ctrl(tiadc_adapt=1), invalid=[(60, 70)])
    return result


def write(out, symbols):
    slices = 48 if symbols == 144 else 16
    inputs, outputs = ports(symbols, slices)
    paths = []
    for name, stimulus in cases(symbols, slices).items():
        path = harness.case_path(out, "tiadc", name, symbols)
        harness.run(Tiadc(symbols, slices), stimulus, inputs, outputs, path,
                    notes=[f"hrx_tiadc case {name}, SYMBOLS = {symbols}, ADC_SLICES = {slices}"])
        paths.append(path)
    return paths
