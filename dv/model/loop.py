"""Clock-recovery loop analysis: detector S-curve and a time-domain loop model."""

import numpy as np

import adc
import channel
import cdr
import pkg
import reach
from cdr import FRAC_W, PHASE_W, Lf, kick_step

MASK_DEFAULT = 0x7BDE


def pd_totals(ch, phase_ui, snr_db, blocks=60, symbols=144, seed=3, main=4,
              mask=MASK_DEFAULT, nrz=False, with_count=False, taps=None, levels=None):
    """Per-block detector totals at a fixed sampling offset (slicer decisions).

    The slicer and the error signs take the transmitted levels unless levels
    gives the targets (in quarter LSBs), such as the reset targets that hold
    until the level adaptation starts.
    """
    samples, syms = adc.adc_blocks(ch, blocks, symbols, snr_db, seed, phase=phase_ui * 128,
                                   mismatch=False, warmup=192, nrz=nrz)
    if taps is None:
        taps, _ = ch.taps(main)
    taps = np.asarray(taps)
    x = samples.ravel()
    y = np.clip((np.convolve(x, taps)[:x.size] + 32) >> 6, -128, 127)[main:]
    big = 4 * y
    levels = 128 * ch.levels if levels is None else np.asarray(levels, dtype=float)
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
    if with_count:
        counts = keep[:usable].reshape(-1, symbols).sum(axis=1)
        return totals[2:], counts[2:]
    return totals[2:]


def falling_lock(phases, means, step):
    """The S-curve's falling zero crossing nearest the cursor, interpolated,
    and the span of steps about it that its slope and noise are taken over."""
    falling = np.nonzero((means[:-1] > 0) & (means[1:] <= 0))[0]
    k = int(falling[np.argmin(np.abs(phases[falling]))])
    lock = phases[k] + step * means[k] / (means[k] - means[k + 1])
    return lock, max(k - 1, 0), min(k + 3, phases.size)


def s_curve(ch, snr_db, span=0.25, step=1 / 128, nrz=False):
    phases = np.arange(-span, span + step / 2, step)
    means, stds = [], []
    for phase in phases:
        totals = pd_totals(ch, phase, snr_db, nrz=nrz)
        means.append(totals.mean())
        stds.append(totals.std())
    means = np.array(means)
    stds = np.array(stds)

    lock, lo, hi = falling_lock(phases, means, step)
    slope = np.polyfit(phases[lo:hi], means[lo:hi], 1)[0]
    return dict(phases=phases, means=means, stds=stds, kd=-slope, lock=lock,
                noise=float(np.mean(stds[lo:hi])), step=step)


def code_step(phase, code, slew):
    """The PI code generator: one slew-limited step of the code towards the
    phase accumulator's code, modulo 128. Returns the new code and the move."""
    target = (phase >> FRAC_W) % 128
    diff = (target - code) % 128
    if diff >= 64:
        diff -= 128
    move = max(-slew, min(slew, diff))
    return (code + move) % 128, move


def curve_mean(means, position, last):
    """The S-curve's mean detector sum, interpolated at a position in steps."""
    index = min(max(int(position), 0), last - 1)
    fraction = min(max(position - index, 0.0), 1.0)
    return means[index] + fraction * (means[index + 1] - means[index])


def track_bound(symbols=144, slow=False):
    """Bound of the filter error in TRACK, None where the plain error is taken."""
    if slow:
        return None
    return 128 >> ((144 // symbols).bit_length() - 1)


def bounded(error, bound):
    return error if bound is None else max(-bound, min(bound, error))


class TrackError:
    """Filter error of TRACK as hrx_lf forms it, one block per call.

    The error is bounded unless the blocks before it have stayed beyond the
    bound in its sign for cdr.LIFT_RUN blocks, as a frequency error keeps
    them. A bound of None takes the plain error.
    """

    def __init__(self, bound):
        self.bound = bound
        self.run = 0
        self.negative = False

    def __call__(self, error):
        if self.bound is None:
            return error
        high, low = error > self.bound, error < -self.bound
        extend = self.run != 0 and (low if self.negative else high)
        lift = self.run == cdr.LIFT_RUN and extend
        self.run = min(self.run + 1, cdr.LIFT_RUN) if extend else int(high or low)
        self.negative = low
        return error if lift else bounded(error, self.bound)


def simulate(curve, kp, ki, slew=8, ppm=200.0, sj_uipp=0.2, sj_hz=2e6, baud=channel.BAUD,
             symbols=144, settle=6000, blocks=20000, seed=7, bound="rtl"):
    """Time-domain loop with the fixed-point filter, slew limit and 9-cycle delay.

    Returns the per-sample sampling-phase error after settling, in UI of the
    mode, about its mean (the lock point). The filter bounds its error as
    hrx_lf does in TRACK unless bound is None or another bound.
    """
    if bound == "rtl":
        bound = track_bound(symbols, baud < channel.BAUD)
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
    track_error = TrackError(bound)
    for c in range(total_blocks):
        effective = codes[c - 2] if c >= 2 else 0
        position = (effective / 128.0 - theta_mean[c] - first) / step_ui
        mean = curve_mean(means, position, last)
        total = int(round(mean + noise[c]))
        total = max(-limit, min(limit, total))

        # The block at s0 in cycle c is filtered in cycle c + 5
        pending.append(total)
        e = track_error(pending.pop(0))
        code, move = code_step(phase, code, slew)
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


# Tracking across the SNR range at the ADC

TRACK_POINTS = (("clean", 200.0), ("clean", 43.28), ("clean", 36.0), ("clean", 32.45),
                ("mid", 45.0), ("mid", 35.0), ("mid", 30.0), ("clean", 25.16), ("mid", 25.16),
                ("short", 25.0), ("long", 25.0))


def fine_curve(ch, snr_db, span=0.3, step=1 / 512, blocks=80, symbols=144, nrz=False):
    """Detector mean, spread and count near the lock point in fine steps.

    Near the quantization alone the detector swings through its whole range
    within about 0.01 UI, which the 1/128 UI steps of s_curve do not resolve.
    """
    phases = np.arange(-span, span + step / 2, step)
    means, stds, counts = [], [], []
    for phase in phases:
        totals, kept = pd_totals(ch, phase, snr_db, blocks=blocks * 144 // symbols,
                                 symbols=symbols, with_count=True, nrz=nrz)
        means.append(totals.mean())
        stds.append(totals.std())
        counts.append(kept.mean())
    means = np.array(means)
    falling = np.nonzero((means[:-1] > 0) & (means[1:] <= 0))[0]
    k = int(falling[np.argmin(np.abs(phases[falling]))])
    lock = phases[k] + step * means[k] / (means[k] - means[k + 1])
    near = np.abs(phases - lock) < 0.006
    slope = -np.polyfit(phases[near], means[near], 1)[0]
    return dict(phases=phases, means=means, stds=np.array(stds), counts=np.array(counts),
                lock=lock, kd=slope)


def track_peak(curve, kp=8, ki=16, bound="rtl", slew=8, ppm=200.0, sj_uipp=0.2, sj_hz=2e6,
               symbols=144, settle=2000, blocks=3000, seed=3, points=9, baud=channel.BAUD,
               lead=False):
    """Peak sampling-phase error of the locked loop in TRACK, in UI, about its mean.

    As simulate, but each block's mean and spread are taken over the phases
    of its own samples, because at 200 ppm a block of 144 symbols spans
    0.029 UI, wider than the detector's swing near the quantization alone.
    The jitter starts at a random phase of the seed. A slower baud runs a
    26.5625 GBd mode, and lead gives its proportional path the lead of hrx_lf.
    """
    if bound == "rtl":
        bound = track_bound(symbols, baud < channel.BAUD)
    rng = np.random.default_rng(seed)
    total_blocks = settle + blocks
    n = np.arange(total_blocks * symbols)
    start = rng.uniform(0, 2 * np.pi)
    theta = ppm * 1e-6 * n + sj_uipp / 2 * np.sin(2 * np.pi * sj_hz * n / baud + start)
    theta = theta.reshape(total_blocks, symbols)
    picks = np.linspace(0, symbols - 1, points).astype(int)
    phase = 0
    freq = int(round(ppm * 1e-6 * symbols * 128 * (1 << FRAC_W)))
    code = 0
    unwrapped = 0
    codes = np.zeros(total_blocks + 1, dtype=np.int64)
    pending = [0] * 5
    limit = 6 * symbols
    track_error = TrackError(bound)
    track_lead = cdr.TrackLead()
    for c in range(total_blocks):
        effective = codes[c - 2] if c >= 2 else 0
        error = effective / 128.0 - theta[c, picks] + curve["lock"]
        mean = np.interp(error, curve["phases"], curve["means"]).mean()
        spread = np.interp(error, curve["phases"], curve["stds"]).mean()
        total = int(round(mean + rng.normal(0, spread)))
        pending.append(max(-limit, min(limit, total)) & ~1)
        e = track_error(pending.pop(0))
        code, move = code_step(phase, code, slew)
        unwrapped += move
        if lead:
            p_step = track_lead.step(e, FRAC_W - kp)
            track_lead.update(e)
        else:
            p_step = e * (1 << (FRAC_W - kp))
        phase = (phase + freq + p_step) % (1 << PHASE_W)
        freq = max(-(1 << 23), min((1 << 23) - 1, freq + e * (1 << (FRAC_W - ki))))
        codes[c + 1] = unwrapped
    effective = np.concatenate([[0, 0], codes[:total_blocks - 2]])
    errors = (effective[:, None] / 128.0 - theta)[settle:]
    return float(np.max(np.abs(errors - errors.mean())))


def tracking_range_report(points=TRACK_POINTS, seeds=(3, 4, 5), symbols=144):
    """Worst peak over seeds and +/-200 ppm with 0.2 UIpp at 2 MHz, plain and bounded."""
    shift = (144 // symbols).bit_length() - 1
    kp, ki = 8 - shift, 16 - shift
    lines = []
    for name, snr in points:
        curve = fine_curve(channel.get(name), snr, symbols=symbols)
        peaks = {}
        for label, bound in (("plain", None), ("bounded", "rtl")):
            peaks[label] = max(track_peak(curve, kp, ki, bound=bound, ppm=ppm, seed=seed,
                                          symbols=symbols, settle=2000 * 144 // symbols,
                                          blocks=3000 * 144 // symbols)
                               for ppm in (200.0, -200.0) for seed in seeds)
        lines.append(f"track {name} {snr:g} dB at {symbols} symbols: Kd {curve['kd']:.0f} per UI, "
                     f"peak {peaks['plain']:.4f} UI plain, {peaks['bounded']:.4f} UI bounded")
    return lines


SLOW_TRACK_POINTS = (("clean", 200.0), ("clean", 36.0), ("mid", 45.0), ("mid", 30.0),
                     ("mid", 25.16), ("short", 25.0), ("long", 25.0))


def slow_track_point(point, seeds=(3, 4, 5)):
    """Worst peak of one channel and SNR at 26.5625 GBd, plain and with the lead,
    with the jitter and with 200 ppm alone."""
    name, snr, nrz = point
    baud = channel.BAUD / 2
    curve = fine_curve(channel.get(name, baud), snr, span=0.45, step=1 / 256, nrz=nrz)
    peaks = {}
    for jitter in (0.2, 0.0):
        for lead in (False, True):
            peaks[jitter, lead] = max(track_peak(curve, baud=baud, lead=lead, ppm=ppm, seed=seed,
                                                 sj_uipp=jitter)
                                      for ppm in (200.0, -200.0) for seed in seeds)
    mode = "nrz_26g" if nrz else "pam4_26g"
    return (f"track {mode} {name} {snr:g} dB: Kd {curve['kd']:.0f} per UI, "
            f"peak {peaks[0.2, False]:.4f} UI plain, {peaks[0.2, True]:.4f} UI with the lead, "
            f"without jitter {peaks[0.0, False]:.4f} and {peaks[0.0, True]:.4f} UI")


def tracking_range_report_size(symbols):
    points = TRACK_POINTS if symbols == 144 else (("clean", 200.0), ("clean", 43.28),
                                                  ("mid", 30.0), ("mid", 25.16), ("short", 25.0))
    return tracking_range_report(points, symbols=symbols)


def lock_point(ch, main=4, step=1 / 1024):
    """Lock point by the detector's rule, in UI of the mode from the cursor.

    The pulse is sampled at UI spacing at each phase and equalized with the
    integer taps of the channel's taps file at main position main. The lock
    point is the zero of the first post-cursor less the first precursor that
    falls as the phase grows, nearest the cursor.
    """
    taps, _ = ch.taps(main)
    phases = np.arange(-0.5, 0.5 + step / 2, step)
    rule = np.zeros(phases.size)
    for index, phase in enumerate(phases):
        h, pre = adc.pulse_at(ch, phase)
        q = np.convolve(h, taps / 128.0)
        rule[index] = q[pre + main + 1] - q[pre + main - 1]
    falling = np.nonzero((rule[:-1] > 0) & (rule[1:] <= 0))[0]
    k = int(falling[np.argmin(np.abs(phases[falling]))])
    return float(phases[k] + step * rule[k] / (rule[k] - rule[k + 1]))


def lock_point_report(snr_db=30.0):
    lines = []
    for mode, baud, nrz in MODES:
        for name in ("short", "mid", "long"):
            ch = channel.get(name, baud)
            zero = s_curve(ch, snr_db, nrz=nrz)["lock"]
            lines.append(f"lock point {mode} {name}: {lock_point(ch):+.4f} UI by the rule, "
                         f"detector zero {zero:+.4f} UI at {snr_db:g} dB")
    return lines


# Acquisition over a whole UI, gear by gear

GEAR_FREQ, GEAR_PHASE, GEAR_TRACK = 0, 1, 2
FD_STEP = 1 << (FRAC_W - 1)


def reset_targets():
    """Level targets the lane decides and signs against until ADAPT_LVL, quarter LSBs."""
    target = pkg.cfg_default()["adapt"]["target"]
    return [target[4 * level] for level in range(4)]


def full_s_curve(ch, snr_db, step=1 / 64, blocks=30, nrz=False, symbols=144, taps=None,
                 levels=None):
    """Detector mean, spread and kept-term count over one UI, -0.5 to 0.5 UI."""
    phases = np.arange(-0.5, 0.5, step)
    means, stds, counts = [], [], []
    blocks = max(blocks, blocks * 144 // symbols // 3)
    for phase in phases:
        totals, kept = pd_totals(ch, phase, snr_db, blocks=blocks, symbols=symbols, nrz=nrz,
                                 with_count=True, taps=taps, levels=levels)
        means.append(totals.mean())
        stds.append(totals.std())
        counts.append(kept.mean())
    return dict(phases=phases, means=np.array(means), stds=np.array(stds),
                counts=np.array(counts), step=step)


def detector_block(curve, error_ui, rng):
    """Detector total and kept-term count of one block sampled error_ui late.

    The mean, spread and count are interpolated from a full_s_curve table at
    the error wrapped into one UI, and the total takes one normal draw.
    """
    size = curve["means"].size
    position = ((error_ui + 0.5) % 1.0 - 0.5 - curve["phases"][0]) / curve["step"]
    index = int(np.floor(position)) % size
    weight = position - np.floor(position)
    upper = (index + 1) % size

    def at(name):
        table = curve[name]
        return table[index] + weight * (table[upper] - table[index])

    total = int(round(at("means") + rng.normal(0, at("stds"))))
    return total, int(round(at("counts")))


class FreqDetector:
    """The rotational frequency detector of hrx_lf, taken from the bit-exact model."""

    def __init__(self, nrz=False, symbols=144):
        self.nrz = nrz
        self.lf = Lf(symbols)
        self.step = 0
        self.kick = 0

    def update(self, e, n, gear, hold, slow=False):
        self.lf.fd = self.lf.detect(e, n, gear == GEAR_FREQ, self.nrz, hold, slow,
                                    phase_gear=gear == GEAR_PHASE)
        self.step = self.lf.fd["step"]
        self.kick = self.lf.fd["kick"]


def acquire(curve, ppm, kp=8, ki=16, acq_gear=2, slew=8, t_freq=1024, t_phase=512,
            t_track=1500, start_ui=0.0, start_ppm=0.0, symbols=144, seed=1, detector=True,
            steps=True, nrz=False, slow=False, trace=False, t_lobe_hold=None):
    """Gear-sequenced acquisition with the hrx_lf filter, slew limit and 9-cycle delay.

    The input phase starts at start_ui (0 is the eye centre) and moves at ppm;
    freq starts at start_ppm. slow selects a 26.5625 GBd mode (nrz implies it).
    The lobe hold of NRZ and of every mode below 144 symbols lasts the first
    t_lobe_hold blocks of PHASE (all of it by default), the part of PHASE
    before the levels adapt.
    Returns the readout at the end of FREQ and at the end, the largest phase
    error in the last 16 blocks of FREQ, the mean and peak phase error over the
    last 500 blocks, in UI.
    """
    rng = np.random.default_rng(seed)
    per_block = 128 * symbols * 1e-6 * (1 << FRAC_W)
    drift = ppm * 1e-6 * symbols
    theta = start_ui
    phase = 0
    freq = int(round(start_ppm * per_block))
    code = 0
    unwrapped = 0
    codes = [0, 0, 0]
    pending = [(0, 0)] * 5
    fd = FreqDetector(nrz, symbols)
    track_error = TrackError(track_bound(symbols, slow or nrz))
    track_lead = cdr.TrackLead() if (slow or nrz) and symbols >= 144 else None
    blocks = t_freq + t_phase + t_track
    errors = np.zeros(blocks)
    freqs = np.zeros(blocks, dtype=np.int64)
    for c in range(blocks):
        gear = GEAR_FREQ if c < t_freq else GEAR_PHASE if c < t_freq + t_phase else GEAR_TRACK

        # Block sampled with the code of two cycles before, detector output
        # with the interpolated mean, spread and count of its phase error
        error_ui = codes[-3] / 128.0 - theta
        errors[c] = error_ui
        pending.append(detector_block(curve, error_ui, rng))
        e, n = pending.pop(0)
        theta += drift

        # Code generator, then the filter stage
        code, move = code_step(phase, code, slew)
        unwrapped += move
        codes.append(unwrapped)

        shift = acq_gear if gear == GEAR_FREQ else acq_gear // 2 if gear == GEAR_PHASE else 0
        kp_eff = min(kp, 20)
        ki_eff = min(max(ki - shift, 0), 20)
        freq_gear = gear == GEAR_FREQ and detector
        # At 144 symbols pam4_53g keeps the detector's steps in PHASE
        phase_steps = (detector and gear == GEAR_PHASE and not (slow or nrz)
                       and symbols >= 144)
        f_step = fd.step if (freq_gear or phase_steps) and steps else 0
        k_step = kick_step(slow or nrz) if freq_gear and fd.kick else 0
        # NRZ frequency acquisition opens the proportional path, both
        # 26.5625 GBd modes and every mode below 144 symbols open the integral
        # path, and phase acquisition in NRZ and below 144 symbols integrates
        # only blocks near a crossing
        open_gear = detector and gear == GEAR_FREQ
        p_e = 0 if nrz and open_gear else e
        i_e = 0 if (slow or nrz or symbols < 144) and open_gear else e
        lobe_hold = t_lobe_hold is None or c < t_freq + t_lobe_hold
        if ((nrz or symbols < 144) and gear == GEAR_PHASE and lobe_hold
                and fd.lf.lobe_class(e, n, nrz, slow or nrz) != cdr.LOBE_NONE):
            i_e = 0
        if gear == GEAR_TRACK:
            p_e = i_e = track_error(e)
        if gear == GEAR_TRACK and track_lead is not None:
            p_step = track_lead.step(e, FRAC_W - kp_eff)
            track_lead.update(e)
        else:
            p_step = p_e * (1 << (FRAC_W - kp_eff))
        phase = (phase + freq + p_step + k_step) % (1 << PHASE_W)
        freq = max(-(1 << 23), min((1 << 23) - 1,
                                   freq + i_e * (1 << (FRAC_W - ki_eff)) + f_step))
        fd.update(e, n, gear, False, slow)
        freqs[c] = freq

    handover = errors[t_freq - 16:t_freq]
    handover = handover - np.round(handover)
    tail = errors[-500:]
    tail = tail - np.round(tail)
    readout = freqs / per_block
    result = dict(freq_end=float(readout[t_freq - 1]), final=float(readout[-1]),
                  handover=float(np.max(np.abs(handover))),
                  offset=float(tail.mean()), peak=float(np.max(np.abs(tail - tail.mean()))))
    if trace:
        result.update(readout=readout, errors=errors)
    return result


def acquisition_report(channels=("short", "mid", "long"), snrs=(21.0, 30.0),
                       offsets=(-300, -250, -200, 200, 250, 300), seeds=(1, 2, 3),
                       t_freq=1024, detector=True, start_ppm=None, nrz=False, slow=False,
                       symbols=144, levels="reset", bring_up=False):
    """Pass counts of gear-sequenced acquisition, one line per channel and SNR.

    A smaller block runs the same times in UI, with the timers scaled up and
    both shifts lowered by log2 of the scale, as the testbench does. A run
    passes when it ends within 20 ppm and 0.1 UI of the eye centre. It also
    counts as settled in FREQ when freq is within 40 ppm of the offset at the
    end of FREQ. slow runs pam4_26g, nrz runs nrz_26g.

    The detector decides and signs against the reset targets, which hold
    until ADAPT_LVL. With bring_up the FFE starts from the bring-up writes
    (FFE_PRE1 at 0, the free taps written on the short reach and the preset
    elsewhere) and PHASE lasts through the three adaptation steps, as in the
    reach test, with the NRZ lobe hold in its first 512 blocks only. The eye centre is then the lock point phi_L of those taps,
    which lies late of the cursor on the mid and long reaches.
    """
    lines = []
    slow = slow or nrz
    baud = channel.BAUD / 2 if slow else channel.BAUD
    mode = "nrz_26g " if nrz else "pam4_26g " if slow else ""
    mode_code = (pkg.MODE_NRZ_26G if nrz else pkg.MODE_PAM4_26G if slow else pkg.MODE_PAM4_53G)
    t_phase = (512 + 3 * 256) if bring_up else 512
    scale = 144 // symbols
    shift = scale.bit_length() - 1
    for name in channels:
        for snr in snrs:
            taps = reach.bring_up_taps(name, mode_code) if bring_up else None
            curve = full_s_curve(channel.get(name, baud), snr, nrz=nrz, symbols=symbols,
                                 levels=reset_targets() if levels == "reset" else levels,
                                 taps=taps)
            centre = reach.rule_lock_point(name, mode_code)[0] if bring_up else 0.0
            passed, settled, runs, misses = 0, 0, 0, []
            for ppm in offsets:
                for seed in seeds:
                    start = 0.0 if start_ppm is None else start_ppm * ppm
                    result = acquire(curve, ppm, kp=8 - shift, ki=16 - shift,
                                     t_freq=t_freq * scale, t_phase=t_phase * scale,
                                     t_track=1500 * scale, symbols=symbols, seed=seed,
                                     detector=detector, start_ui=(0.23 * seed + 0.05) % 1.0,
                                     start_ppm=start, nrz=nrz, slow=slow,
                                     t_lobe_hold=512 * scale if bring_up else None)
                    good = abs(result["final"] - ppm) < 20 and abs(result["offset"] - centre) < 0.1
                    passed += good
                    settled += abs(result["freq_end"] - ppm) < 40
                    runs += 1
                    if not good:
                        misses.append(f"{ppm:+d} ppm seed {seed}: {result['final']:.0f} ppm, "
                                      f"{result['offset']:+.2f} UI")
            lines.append(f"acquire {mode}{name} {snr:g} dB t_freq {t_freq}"
                         f"{' from the bring-up writes' if bring_up else ''}"
                         f"{'' if symbols == 144 else f' at {symbols} symbols'}: "
                         f"{passed} of {runs}, {settled} settled in FREQ"
                         + (" (" + "; ".join(misses[:3]) + ")" if misses else ""))
    return lines


def acquisition_groups():
    """The report groups that make model-acquire prints, in order."""
    groups = []
    for size in (144, 16):
        for options in (dict(), dict(start_ppm=-1.0), dict(offsets=(-100, 0, 100))):
            groups.append((dict(slow=True, symbols=size, **options), options))
    cases = (dict(), dict(t_freq=512), dict(start_ppm=-1.0),
             dict(offsets=(-100, 0, 100), channels=("short", "mid")))
    for size in (144, 16):
        for options in cases:
            groups.append((dict(nrz=True, symbols=size, **options), options))

    # The reach test's bring-up at its SNR
    bring_up = dict(offsets=(-200, 200), snrs=(30.0,), seeds=(1, 2, 3, 4, 5, 6), bring_up=True)
    for kind in (dict(slow=True), dict(nrz=True)):
        groups.append((dict(symbols=16, **kind, **bring_up), dict(seeds="1 to 6")))
    return groups


def acquisition_group(group):
    arguments, options = group
    label = ", ".join(f"{key} {value}" for key, value in options.items() if key != "channels")
    return [text + (f" [{label}]" if label else "") for text in acquisition_report(**arguments)]


if __name__ == "__main__":
    import multiprocessing
    import sys

    # Tracking across the SNR range, both block sizes side by side
    if sys.argv[1:] == ["track"]:
        with multiprocessing.Pool(2) as pool:
            for lines in pool.imap(tracking_range_report_size, (144, 16)):
                for text in lines:
                    print(text, flush=True)
        sys.exit(0)

    # The 26.5625 GBd modes at 144 symbols, with and without the lead
    if sys.argv[1:] == ["track-slow"]:
        points = [(name, snr, nrz) for nrz in (False, True) for name, snr in SLOW_TRACK_POINTS]
        with multiprocessing.Pool(2) as pool:
            for text in pool.imap(slow_track_point, points):
                print(text, flush=True)
        sys.exit(0)

    # pam4_26g and NRZ acquisition at both block sizes, as quoted in the
    # clock-recovery spec, two groups at a time

    with multiprocessing.Pool(2) as pool:
        for lines in pool.imap(acquisition_group, acquisition_groups()):
            for text in lines:
                print(text, flush=True)
