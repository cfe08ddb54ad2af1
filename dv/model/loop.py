"""Clock-recovery loop analysis: detector S-curve and a time-domain loop model."""

import numpy as np

import adc
import channel
import pkg
from cdr import FRAC_W, PHASE_W

MASK_DEFAULT = 0x7BDE


def pd_totals(ch, phase_ui, snr_db, blocks=60, symbols=144, seed=3, main=4,
              mask=MASK_DEFAULT, nrz=False):
    """Per-block detector totals at a fixed sampling offset (slicer decisions)."""
    samples, syms = adc.adc_blocks(ch, blocks, symbols, snr_db, seed, phase=phase_ui * 128,
                                   mismatch=False, warmup=192, nrz=nrz)
    taps, _ = ch.taps(main)
    x = samples.ravel()
    y = np.clip((np.convolve(x, taps)[:x.size] + 32) >> 6, -128, 127)[main:]
    big = 4 * y
    levels = 128 * ch.levels
    thresholds = (levels[:-1] + levels[1:]) / 2
    if nrz:
        thresholds[:] = (levels[0] + levels[3]) / 2
    d = np.searchsorted(thresholds, big, side="right")
    esign = big < levels[d]
    level = 2 * d - 3
    sign = np.where(esign, -1, 1)
    term = sign[1:] * level[:-1] - sign[:-1] * level[1:]
    keep = (mask >> (4 * d[:-1] + d[1:])) & 1
    term = term * keep
    usable = term.size // symbols * symbols
    totals = term[:usable].reshape(-1, symbols).sum(axis=1)
    return totals[2:]


def s_curve(ch, snr_db, span=0.25, step=1 / 128, nrz=False):
    phases = np.arange(-span, span + step / 2, step)
    means, stds = [], []
    for phase in phases:
        totals = pd_totals(ch, phase, snr_db, nrz=nrz)
        means.append(totals.mean())
        stds.append(totals.std())
    means = np.array(means)
    stds = np.array(stds)

    # Lock point: the falling zero crossing nearest the cursor
    falling = np.nonzero((means[:-1] > 0) & (means[1:] <= 0))[0]
    k = int(falling[np.argmin(np.abs(phases[falling]))])
    lock = phases[k] + step * means[k] / (means[k] - means[k + 1])
    lo, hi = max(k - 1, 0), min(k + 3, phases.size)
    slope = np.polyfit(phases[lo:hi], means[lo:hi], 1)[0]
    return dict(phases=phases, means=means, stds=stds, kd=-slope, lock=lock,
                noise=float(np.mean(stds[lo:hi])), step=step)


def simulate(curve, kp, ki, slew=8, ppm=200.0, sj_uipp=0.2, sj_hz=2e6, baud=channel.BAUD,
             symbols=144, settle=6000, blocks=20000, seed=7):
    """Time-domain loop with the fixed-point filter, slew limit and 9-cycle delay.

    Returns the per-sample sampling-phase error after settling, in UI of the
    mode, about its mean (the lock point).
    """
    rng = np.random.default_rng(seed)
    total_blocks = settle + blocks
    first = curve["phases"][0] - curve["lock"]
    step_ui = curve["step"]
    means = curve["means"]
    last = means.size - 1
    noise = rng.normal(0, curve["noise"], total_blocks)

    # Input phase of every sample, in UI of the mode
    n = np.arange(total_blocks * symbols)
    theta = ppm * 1e-6 * n + sj_uipp / 2 * np.sin(2 * np.pi * sj_hz * n / baud)
    theta = theta.reshape(total_blocks, symbols)
    theta_mean = theta.mean(axis=1)

    kp_eff = min(kp, 20)
    ki_eff = min(ki, 20)
    phase = 0
    freq = int(round(ppm * 1e-6 * symbols * 128 * (1 << FRAC_W)))
    code = 0
    unwrapped = 0
    codes = np.zeros(total_blocks + 1, dtype=np.int64)
    pending = [0] * 5
    limit = 6 * symbols
    for c in range(total_blocks):
        effective = codes[c - 2] if c >= 2 else 0
        position = (effective / 128.0 - theta_mean[c] - first) / step_ui
        index = min(max(int(position), 0), last - 1)
        fraction = min(max(position - index, 0.0), 1.0)
        mean = means[index] + fraction * (means[index + 1] - means[index])
        total = int(round(mean + noise[c]))
        total = max(-limit, min(limit, total))

        # The block at s0 in cycle c is filtered in cycle c + 5
        pending.append(total)
        e = pending.pop(0)
        target = (phase >> FRAC_W) % 128
        diff = (target - code) % 128
        if diff >= 64:
            diff -= 128
        move = max(-slew, min(slew, diff))
        code = (code + move) % 128
        unwrapped += move
        phase = (phase + freq + e * (1 << (FRAC_W - kp_eff))) % (1 << PHASE_W)
        freq = max(-(1 << 23), min((1 << 23) - 1, freq + e * (1 << (FRAC_W - ki_eff))))
        codes[c + 1] = unwrapped

    effective = np.concatenate([[0, 0], codes[:total_blocks - 2]])
    errors = effective[:, None] / 128.0 - theta
    tail = errors[settle:]
    centred = tail - tail.mean()
    peak = float(np.max(np.abs(centred)))
    return dict(peak=peak, rms=float(centred.std()), offset=float(tail.mean()),
                stable=peak < 0.5)


def peak_text(result):
    return f"{result['peak']:.3f} UI" if result["stable"] else "unstable"


def gains_for(curve, kp, ki):
    kd = curve["kd"]
    return kd * 2.0 ** -kp / 128, kd * 2.0 ** -ki / 128


MODES = (("pam4_53g", channel.BAUD, False), ("pam4_26g", channel.BAUD / 2, False),
         ("nrz_26g", channel.BAUD / 2, True))
EARLIER_GAINS = (6, 14)
RESET_GAINS = (pkg.cfg_default()["cdr"]["kp"], pkg.cfg_default()["cdr"]["ki"])
SLOW_MODE_GAINS = (7, 16)


def report(name="mid", snr_db=25.0):
    lines = []
    curves = {}
    for mode, baud, nrz in MODES:
        curves[mode] = s_curve(channel.get(name, baud), snr_db, nrz=nrz)
    for snr in (21.0, 30.0):
        curve = s_curve(channel.get(name), snr)
        lines.append(f"loop pam4_53g {name} {snr:g} dB: Kd {curve['kd']:.0f} per UI")

    # Gain sweep in pam4_53g
    curve = curves["pam4_53g"]
    for kp in (7, 8, 9):
        cells = []
        for ki in range(kp + 5, kp + 10):
            result = simulate(curve, kp, ki, blocks=8000)
            cells.append(f"ki {ki}: {peak_text(result)}")
        kp_gain, _ = gains_for(curve, kp, 0)
        lines.append(f"loop sweep pam4_53g {name} {snr_db:g} dB kp {kp} (Kp {kp_gain:.3f}): "
                     + ", ".join(cells))

    for mode, baud, _ in MODES:
        curve = curves[mode]
        settings = [EARLIER_GAINS, RESET_GAINS]
        if baud < channel.BAUD:
            settings.append(SLOW_MODE_GAINS)
        for kp, ki in settings:
            kp_gain, ki_gain = gains_for(curve, kp, ki)
            result = simulate(curve, kp, ki, baud=baud)
            lines.append(
                f"loop {mode} {name} {snr_db:g} dB kp {kp} ki {ki}: Kd {curve['kd']:.0f}, "
                f"Kp {kp_gain:.3f}, Ki {ki_gain:.5f}, detector noise {curve['noise']:.0f}, "
                f"peak error {peak_text(result)}"
                + (f", rms {result['rms']:.3f} UI" if result["stable"] else ""))

    # Parts of the error at the recommended gains in pam4_53g
    curve = curves["pam4_53g"]
    kp, ki = RESET_GAINS
    for label, options in (("200 ppm only", dict(sj_uipp=0.0)), ("SJ only", dict(ppm=0.0)),
                           ("neither", dict(ppm=0.0, sj_uipp=0.0))):
        result = simulate(curve, kp, ki, **options)
        lines.append(f"loop pam4_53g parts, {label}: peak {peak_text(result)}")
    for snr in (21.0, 30.0):
        result = simulate(s_curve(channel.get(name), snr), kp, ki)
        lines.append(f"loop pam4_53g {snr:g} dB kp {kp} ki {ki}: peak {peak_text(result)}")
    return lines
