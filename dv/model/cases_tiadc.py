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
              ("seq_lane_ctrl", pkg.SEQ_CTRL),
              ("lvl_tiadc_err_s5", pkg.Array(pkg.ERR_W, symbols))]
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


ERR_LOW, ERR_HIGH = -(1 << (pkg.ERR_W - 1)), (1 << (pkg.ERR_W - 1)) - 1


def slice_errors(offsets, sigma, seed):
    """Errors of a lane whose slices carry offsets (LSB) that the trims
    remove: 8 quarter LSBs per LSB left over on the slice of each symbol's
    sample, plus noise. offsets=None gives full-scale errors instead."""
    rng = np.random.default_rng(seed)

    def errors(t, main, model):
        symbols = model.symbols
        if offsets is None:
            sign = np.where((np.arange(symbols) - main) % model.slices < model.slices // 2, 1, -1)
            return [ERR_HIGH if v > 0 else ERR_LOW for v in sign]
        left = np.array([offsets[s] - model.offset[s] / 4096.0 for s in range(model.slices)])
        slice_of = (np.arange(symbols) - main) % model.slices
        values = np.rint(8.0 * left[slice_of] + rng.normal(0.0, sigma, symbols))
        return [int(v) for v in np.clip(values, ERR_LOW, ERR_HIGH)]
    return errors


def build(symbols, slices, cycles, seed, samples, commits, ctrl, errors, invalid=()):
    """The errors close the offset loop around a twin of the unit, so the
    integrators settle as they would on the lane."""
    schedule = stim.Schedule(commits, 1)
    sides = stim.sidebands(cycles, seed, invalid=invalid)
    twin = Tiadc(symbols, slices)
    out = []
    for t in range(cycles):
        cfg, _, epoch = schedule.at(t)
        step = dict(adc_sample=[int(v) for v in samples[t]],
                    top_tiadc_side_s0=dict(sides[t], epoch=epoch),
                    csr_lane_cfg=cfg, seq_lane_ctrl=ctrl(t))
        step["lvl_tiadc_err_s5"] = errors(t, cfg["ffe"]["main_pos"], twin)
        twin.step(step)
        out.append(step)
    return out


def cases(symbols, slices):
    result = {}
    fast = dict(adapt=dict(mu_tiadc=4, mu_skew=4, tiadc_skew_en=1))
    samples = mismatched(symbols, slices, 200, 71, 3.0, 0.05, 0.01)
    offsets = adc.Mismatch(slices, 71 + 7, offset_lsb=3.0).offset
    result["default"] = build(symbols, slices, 200, 71, samples, {2: fast},
                              lambda t: pkg.seq_ctrl(tiadc_adapt=int(t >= 8)),
                              slice_errors(offsets, 12.0, 171), invalid=[(50, 53)])

    # Large offsets push the integrators past the trim range
    # The main position moves at 90 and 130, so the errors change slices
    samples = mismatched(symbols, slices, 240, 72, 14.0, 0.2, 0.02)
    offsets = adc.Mismatch(slices, 72 + 7, offset_lsb=14.0).offset
    result["residual"] = build(
        symbols, slices, 240, 72, samples,
        {2: dict(adapt=dict(mu_tiadc=0, mu_skew=0, tiadc_skew_en=1)),
         90: dict(ffe=dict(main_pos=9)),
         120: dict(adapt=dict(tiadc_gain_en=0, mu_tiadc=2)),
         130: dict(ffe=dict(main_pos=0)),
         180: dict(adapt=dict(tiadc_offset_en=0, tiadc_gain_en=1, tiadc_skew_en=0))},
        lambda t: pkg.seq_ctrl(tiadc_adapt=int(not 150 <= t < 160)),
        slice_errors(offsets, 40.0, 172))

    # Full-scale inputs saturate the integrators
    rng = np.random.default_rng(73)
    samples = np.where(np.arange(symbols) % slices < slices // 2, 63, -64)[None, :] \
        * np.ones((200, 1), dtype=int)
    samples[100:] = rng.choice([-64, 63, 0], size=(100, symbols))
    result["saturate"] = build(
        symbols, slices, 200, 73, samples,
        {1: dict(adapt=dict(mu_tiadc=0, mu_skew=0, tiadc_skew_en=1))},
        lambda t: pkg.seq_ctrl(tiadc_adapt=1), slice_errors(None, 0.0, 173),
        invalid=[(60, 70)])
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
