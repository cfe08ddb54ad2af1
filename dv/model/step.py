"""Frequency steps in the tracking gear, with and without a step assist."""

import numpy as np

import adc
import channel
from cdr import FRAC_W
from loop import code_step, detector_block, full_s_curve


def block_scale(symbols):
    return 144 // symbols


def tracking_gains(symbols):
    shift = block_scale(symbols).bit_length() - 1
    return 8 - shift, 16 - shift


class Assist:
    """Step detector and assist. None stands for the loop as it ships.

    A block counts towards a run when its error is beyond level times its
    kept terms, with the sign of the run. After run blocks of one sign the
    assist acts for hold blocks and then ignores the detector for lockout
    blocks. Mode "ki" lowers ki_eff by raise_by while it acts, and mode "fd"
    adds the frequency detector's step (about 27 ppm) in the sign of the run
    in every block it acts.

    Mode "oracle" ignores the detector. It sets freq to the input's new
    frequency run cycles after the first block sampled after the step
    reaches the filter, and "oracle_phase" sets the phase to the input's as
    well. No detector can do better with that delay.
    """

    def __init__(self, mode, level=1.5, run=3, hold=16, raise_by=4, lockout=0, symbols=144):
        self.mode = mode
        self.level = level
        self.run = run
        self.hold = hold
        self.raise_by = raise_by
        self.lockout = lockout
        self.step = 1 << (19 - (block_scale(symbols).bit_length() - 1))
        self.reset()

    def reset(self):
        self.count = 0
        self.sign = 0
        self.left = 0
        self.quiet = 0
        self.active_sign = 0
        self.fired = 0

    def update(self, e, n):
        """Advance by one block and return the sign of an acting assist, or 0."""
        sign = 1 if e > self.level * n else -1 if e < -self.level * n else 0
        if sign != 0 and sign == self.sign:
            self.count += 1
        else:
            self.count = 1 if sign else 0
            self.sign = sign
        if self.left:
            self.left -= 1
            if not self.left:
                self.quiet = self.lockout
            return self.active_sign
        if self.quiet:
            self.quiet -= 1
            return 0
        if sign and self.count >= self.run:
            self.left = self.hold - 1
            if not self.left:
                self.quiet = self.lockout
            self.active_sign = sign
            self.fired += 1
            self.count = 0
            return sign
        return 0


def run_track(curve, ppm_before, ppm_after, symbols=144, step_block=300, blocks=1500,
              sj_uipp=0.0, sj_hz=2e6, seed=1, assist=None, slew=8):
    """Locked lane in TRACK whose input frequency steps at step_block.

    The loop is that of loop.acquire (filter, slew limit, 9-cycle delay) with
    the detector's mean, spread and count interpolated over a whole UI, so
    the phase can slip. Returns the largest error of any sample after the
    step, the whole UIs slipped by the end and the assist's firings.
    """
    rng = np.random.default_rng(seed)
    kp, ki = tracking_gains(symbols)
    per_block = 128 * symbols * 1e-6 * (1 << FRAC_W)
    ui = np.arange((blocks + 1) * symbols, dtype=np.float64)
    rate = np.where(ui < step_block * symbols, ppm_before, ppm_after) * 1e-6
    theta_samples = (np.cumsum(rate)
                     + sj_uipp / 2 * np.sin(2 * np.pi * sj_hz * ui / channel.BAUD))
    theta_samples = theta_samples.reshape(-1, symbols)
    theta_mean = theta_samples.mean(axis=1)
    phase = int(round(theta_mean[0] * 128 * (1 << FRAC_W))) % (1 << 27)
    freq = int(round(ppm_before * per_block))
    code = (phase >> FRAC_W) % 128
    unwrapped = code
    codes = [unwrapped] * 3
    pending = [(0, 0)] * 5
    if assist is not None:
        assist.reset()
    peak = 0.0
    errors = np.zeros(blocks)
    for c in range(blocks):
        error_ui = codes[-3] / 128.0 - theta_mean[c]
        errors[c] = error_ui
        wrapped = (error_ui + 0.5) % 1.0 - 0.5
        if c >= step_block:
            spread = codes[-3] / 128.0 - theta_samples[c] - error_ui
            peak = max(peak, float(np.max(np.abs(spread + wrapped))))
        pending.append(detector_block(curve, error_ui, rng))
        e, n = pending.pop(0)

        # Code generator, then the filter stage
        code, move = code_step(phase, code, slew)
        unwrapped += move
        codes.append(unwrapped)

        ki_eff = ki
        f_step = 0
        if assist is not None and assist.mode.startswith("oracle"):
            if c == step_block + 5 + assist.run:
                assist.fired = 1
                freq = int(round(ppm_after * per_block))
                if assist.mode == "oracle_phase":
                    phase = int(round(theta_mean[c + 1] * 128 * (1 << FRAC_W))) % (1 << 27)
        elif assist is not None:
            sign = assist.update(e, n)
            if sign and assist.mode == "ki":
                ki_eff = max(ki - assist.raise_by, 0)
            elif sign and assist.mode == "fd":
                f_step = sign * assist.step
        phase = (phase + freq + e * (1 << (FRAC_W - kp))) % (1 << 27)
        freq = max(-(1 << 23), min((1 << 23) - 1, freq + e * (1 << (FRAC_W - ki_eff)) + f_step))
    slips = int(round(abs(errors[-1] - errors[step_block - 1])))
    return dict(peak=peak, slips=slips, fired=assist.fired if assist is not None else 0)


def slicer_ser(ch, phase_ui, snr_db, blocks=400, symbols=144, seed=5, main=4):
    """Symbol error ratio of the FFE from the taps file and a plain slicer at a fixed offset."""
    samples, syms = adc.adc_blocks(ch, blocks, symbols, snr_db, seed, phase=phase_ui * 128,
                                   mismatch=False, warmup=192)
    taps, _ = ch.taps(main)
    x = samples.ravel()
    y = np.clip((np.convolve(x, taps)[:x.size] + 32) >> 6, -128, 127)[main:]
    levels = 128 * ch.levels
    thresholds = (levels[:-1] + levels[1:]) / 2
    d = np.searchsorted(thresholds, 4 * y, side="right")
    sent = syms.ravel()[:d.size]
    return float(np.mean(d[1000:] != sent[1000:]))


STEPS_PPM = (60, 100, 140, 200)
SJ_OFFSET_PPM = 200


def step_cells(curve, make, symbols, seeds=(1, 2)):
    """Worst peak and slipping runs over both signs and the seeds, per step size."""
    scale = block_scale(symbols)
    cells = []
    for size in STEPS_PPM:
        peaks, slipped = [], 0
        for sign in (1, -1):
            for seed in seeds:
                result = run_track(curve, sign * size / 2, -sign * size / 2, symbols=symbols,
                                   step_block=300 * scale, blocks=1500 * scale, seed=seed,
                                   assist=make())
                peaks.append(result["peak"])
                slipped += result["slips"] > 0
        cells.append(f"{size} ppm {max(peaks):.3f} UI, {slipped} of {2 * len(seeds)} slip")
    return cells


def sj_cell(curve, make, symbols, seeds=(1, 2, 3)):
    scale = block_scale(symbols)
    peaks, fired, slipped = [], 0, 0
    for seed in seeds:
        result = run_track(curve, SJ_OFFSET_PPM, SJ_OFFSET_PPM, symbols=symbols,
                           step_block=300 * scale, blocks=2500 * scale, sj_uipp=0.2, seed=seed,
                           assist=make())
        peaks.append(result["peak"])
        fired += result["fired"]
        slipped += result["slips"] > 0
    return (f"SJ peak {max(peaks):.4f} UI, {fired} firings, {slipped} of {len(seeds)} slip")


def candidates(symbols):
    scale = block_scale(symbols)
    runs = []
    for level in (1.5, 1.8):
        for run in (2, 4):
            for hold, raise_by in ((8, 8), (32, 4)):
                runs.append((f"ki level {level} run {run} hold {hold} raise {raise_by}",
                             lambda level=level, run=run, hold=hold, raise_by=raise_by:
                             Assist("ki", level, run * scale, hold * scale, raise_by,
                                    lockout=64 * scale, symbols=symbols)))
            for hold in (2, 4, 8):
                runs.append((f"fd level {level} run {run} hold {hold}",
                             lambda level=level, run=run, hold=hold:
                             Assist("fd", level, run * scale, hold, lockout=64 * scale,
                                    symbols=symbols)))
    return runs


def report(name="mid", snrs=(25.0, 30.0), sizes=(144, 16)):
    lines = []
    ch = channel.get(name)
    for snr in snrs:
        for offset in (0.1, 0.15, 0.2, 0.25, 0.3):
            lines.append(f"ser {name} {snr:g} dB: {slicer_ser(ch, offset, snr):.1e} at "
                         f"+{offset:.2f} UI, {slicer_ser(ch, -offset, snr):.1e} at "
                         f"-{offset:.2f} UI")
            print(lines[-1], flush=True)
    for symbols in sizes:
        for snr in snrs:
            curve = full_s_curve(ch, snr, step=1 / 64, symbols=symbols)
            head = f"step {name} {snr:g} dB {symbols} symbols"
            configs = [("as shipped", lambda: None)]
            for delay in (0, 2):
                configs.append((f"oracle freq, delay {delay}",
                                lambda delay=delay: Assist("oracle", run=delay)))
                configs.append((f"oracle freq and phase, delay {delay}",
                                lambda delay=delay: Assist("oracle_phase", run=delay)))
            if symbols == 144:
                configs += candidates(symbols)
            else:
                kept = ("ki level 1.8 run 4 hold 32 raise 4", "fd level 1.8 run 4 hold 2",
                        "fd level 1.8 run 4 hold 4")
                configs += [entry for entry in candidates(symbols) if entry[0] in kept]
            for label, make in configs:
                cells = step_cells(curve, make, symbols)
                if not label.startswith("oracle"):
                    cells.append(sj_cell(curve, make, symbols))
                lines.append(f"{head} {label}: " + "; ".join(cells))
                print(lines[-1], flush=True)
    return lines


if __name__ == "__main__":
    report()
