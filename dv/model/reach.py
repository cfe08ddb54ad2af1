"""Lock points phi_L and phi_A of each reach and mode."""

import argparse
import os

import numpy as np

import adc
import channel
import pkg
from vecfile import write_text

SCRIPT = "dv/model/reach.py"

MODES = (("pam4_53g", pkg.MODE_PAM4_53G), ("pam4_26g", pkg.MODE_PAM4_26G),
         ("nrz_26g", pkg.MODE_NRZ_26G))
REACHES = ("short", "mid", "long")

# The closed-loop testbench's defaults
SNR_DB = 30.0
MAIN_POS = 4
DETECT = "dfe1"

# Reaches on which doc/units/ffe.rst asks firmware to program FFE_TAP
PROGRAMMED_REACHES = ("short",)

MASK = pkg.cfg_default()["cdr"]["pd_mask"]
SYMBOLS = 1 << 15
SETTLE_SYMBOLS = 64
SEED = 11
TARGET_ROUNDS = 3
COARSE_STEP = 1 / 64
FINE_STEP = 1 / 512
RULE_STEP = 1 / 1024
BLEND_STEPS = 16
MARCH_STEP = 1 / 256
MARCH_LIMIT = 0.5
CHANNEL_DIR = "dv/tests/cases/channel"


def baud_of(mode):
    return channel.BAUD if mode == pkg.MODE_PAM4_53G else channel.BAUD / 2


def level_power(ch, mode):
    # The testbench sets its noise from the power of the levels it sends
    if mode == pkg.MODE_NRZ_26G:
        return float(ch.levels[3] ** 2)
    return float(np.mean(ch.levels ** 2))


def noise_sigma(ch, mode, snr_db):
    power = level_power(ch, mode) * float(np.sum(ch.h ** 2))
    return float(np.sqrt(power / 10 ** (snr_db / 10)))


def channel_stem(name, mode):
    return name if mode == pkg.MODE_PAM4_53G else f"{name}_26g"


def read_pulse(name, mode, root=CHANNEL_DIR):
    """Pulse samples and cursor index of a channel file, 1/128 UI apart."""
    cursor = None
    values = []
    with open(os.path.join(root, channel_stem(name, mode) + ".txt")) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "#":
                if len(words) == 3 and words[1] == "cursor":
                    cursor = int(words[2])
                continue
            values.append(float(words[0]))
    if cursor is None:
        raise ValueError(f"no cursor line in the pulse of {channel_stem(name, mode)}")
    return np.array(values), cursor


def read_taps(name, mode, main, root=CHANNEL_DIR):
    """Row of the channel's taps file for a main position."""
    with open(os.path.join(root, channel_stem(name, mode) + "_taps.txt")) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] != "#" and int(words[0]) == main:
                return [int(v) for v in words[1:1 + pkg.FFE_TAPS]]
    raise ValueError(f"no row for main {main} in the taps of {channel_stem(name, mode)}")


def bring_up_taps(name, mode, main=MAIN_POS, whole=False):
    """Taps the climb starts from after the bring-up writes.

    FFE_MAIN takes the main tap of the taps file row and FFE_PRE1 keeps its
    reset value. FFE_TAP is written from the same row on the reaches in
    PROGRAMMED_REACHES and stays zero elsewhere, so that the bank loads the
    preset. With ``whole`` every tap of the row is applied, FFE_PRE1 included,
    as the other top-level tests do.
    """
    taps = read_taps(name, mode, main)
    if whole:
        return taps
    cfg = pkg.cfg_default()
    cfg["lane"]["mode"] = mode
    cfg["ffe"]["main_pos"] = main
    cfg["ffe"]["main_tap"] = taps[main] & 0x1FF
    fixed = (main, main - 1)
    cfg["ffe"]["tap"] = [taps[j] & 0x1FF if name in PROGRAMMED_REACHES and j not in fixed else 0
                         for j in range(pkg.FFE_TAPS)]
    start = [pkg.signed(v, pkg.TAP_W) for v in pkg.ffe_start_taps(cfg)]
    start[main] = pkg.signed(cfg["ffe"]["main_tap"], pkg.TAP_W)
    if main > 0:
        start[main - 1] = pkg.signed(cfg["ffe"]["pre1_tap"], pkg.TAP_W)
    return start


def rule_curve(pulse, cursor, taps, main, phases):
    """First post-cursor less first precursor of the equalized pulse at each phase.

    No DFE is assumed. The pulse is interpolated linearly between its steps
    and is zero outside the file.
    """
    lags = np.arange(main + 2) - np.arange(pkg.FFE_TAPS)[:, None]
    weights = np.asarray(taps, dtype=float)[:, None] / 128.0
    curve = np.zeros(len(phases))
    for index, phase in enumerate(phases):
        position = cursor + channel.UI_STEPS * (lags + phase)
        base = np.floor(position).astype(int)
        fraction = position - base
        inside = (base >= 0) & (base + 1 < pulse.size)
        base = np.clip(base, 0, pulse.size - 2)
        h = np.where(inside, (1 - fraction) * pulse[base] + fraction * pulse[base + 1], 0.0)
        q = np.sum(weights * h, axis=0)
        curve[index] = q[main + 1] - q[main - 1]
    return curve


def rule_lock_point(name, mode, main=MAIN_POS, whole=False):
    """The lock point phi_L of doc/units/cdr.rst and every falling zero of D.

    D is piecewise linear in the phase with breaks every 1/128 UI, so a grid
    that holds those breaks makes the interpolated zero exact.
    """
    pulse, cursor = read_pulse(name, mode)
    taps = bring_up_taps(name, mode, main, whole)
    phases = np.arange(-0.5, 0.5 + RULE_STEP / 2, RULE_STEP)
    curve = rule_curve(pulse, cursor, taps, main, phases)
    zeros = [float(z) for z in falling_zeros(phases, curve)]
    if not zeros:
        return None, zeros
    return min(zeros, key=abs), zeros


def converged_taps(ch, mode, start, main, phase_ui, snr_db):
    """Taps where LMS against adapted branch targets settles at a phase.

    The targets carry the cursor and the first post-cursor, so those two lags
    carry no error. The main tap and the first precursor stay as programmed.
    """
    taps = pkg.FFE_TAPS
    g, pre = adc.pulse_at(ch, phase_ui)
    conv = channel.conv_matrix(g / 64.0, taps)
    row_lag = np.arange(conv.shape[0]) - pre
    keep = (row_lag != main) & (row_lag != main + 1)
    fixed_index = [j for j in (main, main - 1) if j >= 0]
    free = [j for j in range(taps) if j not in fixed_index]
    fixed = np.zeros(taps)
    fixed[fixed_index] = np.asarray(start)[fixed_index]
    power = level_power(ch, mode)
    noise = noise_sigma(ch, mode, snr_db) ** 2 + 1 / 12
    coef, _ = channel.settled_taps(conv, keep, free, fixed, power, noise)
    return np.clip(np.round(coef), -256, 255).astype(np.int64)


class Stream:
    """Random symbols and noise, drawn once so that every phase sees the same."""

    def __init__(self, mode, count=SYMBOLS, seed=SEED):
        rng = np.random.default_rng(seed)
        symbols = rng.integers(0, 4, count)
        if mode == pkg.MODE_NRZ_26G:
            symbols = 3 * (symbols >> 1)
        self.symbols = symbols
        self.noise = rng.normal(0.0, 1.0, count)


def ffe_output(ch, mode, stream, taps, main, phase_ui, snr_db):
    """FFE output of every symbol sampled at a phase (positive is late), in LSBs."""
    h, pre = adc.pulse_at(ch, phase_ui)
    x = np.convolve(ch.levels[stream.symbols], h)[pre:pre + stream.symbols.size]
    x = adc.quantize(x + noise_sigma(ch, mode, snr_db) * stream.noise)
    s = np.convolve(x, np.asarray(taps, dtype=np.int64))[:x.size] + 32
    y = np.clip(s >> 6, -128, 127)
    return y[main + SETTLE_SYMBOLS:]


def thresholds(targets, nrz):
    table = np.zeros((4, 3))
    for p in range(4):
        for j in range(3):
            upper = targets[3, p] if nrz else targets[j + 1, p]
            lower = targets[0, p] if nrz else targets[j, p]
            table[p, j] = np.floor((lower + upper) / 2)
    return table


def early_decisions(big, targets, nrz):
    """Four speculative slicers per symbol, resolved by the previous decision.

    Each symbol maps the previous decision to its own. A prefix scan composes
    the maps, so every decision follows from level 0 before the first symbol.
    """
    table = thresholds(targets, nrz)
    maps = np.stack([(big >= table[p][:, None]).sum(axis=0) for p in range(4)], axis=1)
    shift = 1
    while shift < maps.shape[0]:
        maps[shift:] = np.take_along_axis(maps[shift:], maps[:-shift], axis=1)
        shift *= 2
    d = maps[:, 0]
    q = np.concatenate([[0], d[:-1]])
    return d, q


def settle_branch(values):
    """Where sign-error LMS leaves a branch target, and what the detector sees.

    The target settles on the median value ``v``. A zero error does not move
    it but reads as a positive sign in the detector. When more symbols lie
    above ``v`` than below, the target dithers between ``v`` and just above
    it, and a symbol at ``v`` reads as negative for the share of the time that
    keeps the drift at zero. Returns ``v`` and the mean sign of a symbol at it.
    """
    ordered = np.sort(values)
    v = float(ordered[(ordered.size - 1) // 2])
    below = np.count_nonzero(ordered < v)
    above = np.count_nonzero(ordered > v)
    equal = ordered.size - below - above
    if above > below:
        share = (above - below) / equal
        return v, 1.0 - 2.0 * share
    return v, 1.0


def adapted_signs(big, nrz):
    """Decisions and mean error signs with every branch target settled."""
    targets = np.tile(np.array([-384.0, -128.0, 128.0, 384.0])[:, None], (1, 4))
    for _ in range(TARGET_ROUNDS):
        d, q = early_decisions(big, targets, nrz)
        sign = np.ones(big.size)
        for a in range(4):
            for p in range(4):
                branch = (d == a) & (q == p)
                if not np.any(branch):
                    continue
                tie, tie_sign = settle_branch(big[branch])
                targets[a, p] = tie
                values = big[branch]
                sign[branch] = np.where(values > tie, 1.0,
                                        np.where(values < tie, -1.0, tie_sign))
    return d, sign


def detector_mean(ch, mode, stream, taps, main, phase_ui, snr_db):
    """Mean detector term per symbol at one sampling phase, masked terms as zero."""
    y = ffe_output(ch, mode, stream, taps, main, phase_ui, snr_db)
    d, sign = adapted_signs(4 * y, mode == pkg.MODE_NRZ_26G)
    level = 2 * d - 3
    term = sign[1:] * level[:-1] - sign[:-1] * level[1:]
    keep = (MASK >> (4 * d[:-1] + d[1:])) & 1
    return float(np.mean(term * keep))


class Reach:
    """One reach in one mode, as the lane is brought up on it."""

    def __init__(self, name, mode, snr_db=SNR_DB, main=MAIN_POS, whole=False):
        self.name = name
        self.mode = mode
        self.snr_db = snr_db
        self.main = main
        self.ch = channel.get(name, baud_of(mode))
        self.start = bring_up_taps(name, mode, main, whole)
        self.stream = Stream(mode)

    def taps(self, rule, phase_ui, blend=1.0):
        if rule == "start":
            return self.start
        adapted = converged_taps(self.ch, self.mode, self.start, self.main, phase_ui, self.snr_db)
        if blend >= 1.0:
            return adapted
        start = np.asarray(self.start, dtype=float)
        return np.round(start + blend * (adapted - start)).astype(np.int64)

    def mean(self, rule, phase_ui, blend=1.0):
        return detector_mean(self.ch, self.mode, self.stream, self.taps(rule, phase_ui, blend),
                             self.main, phase_ui, self.snr_db)

    def curve(self, rule, phases):
        return np.array([self.mean(rule, phase) for phase in phases])


def falling_zeros(phases, means):
    """Phases where the mean crosses zero from positive (early) to negative."""
    zeros = []
    for k in range(phases.size - 1):
        if means[k] > 0 >= means[k + 1]:
            zeros.append(phases[k] + (phases[k + 1] - phases[k]) * means[k]
                         / (means[k] - means[k + 1]))
    return zeros


def wrap(phase):
    return phase - np.floor(phase + 0.5)


def lock_point(reach, rule, near=0.0):
    """The stable zero of the detector nearest a phase, and every stable zero.

    A coarse curve over one UI finds the falling crossings, with the ends
    joined because the phase wraps. The one nearest ``near`` is refined on a
    fine grid one coarse step either side. The point is None when the curve
    has no falling crossing.
    """
    phases = np.arange(-0.5, 0.5, COARSE_STEP)
    means = reach.curve(rule, phases)
    joined_phases = np.append(phases, 0.5)
    joined_means = np.append(means, means[0])
    zeros = sorted(float(wrap(z)) for z in falling_zeros(joined_phases, joined_means))
    if not zeros:
        return None, zeros
    coarse = min(zeros, key=lambda z: abs(wrap(z - near)))
    fine = np.arange(coarse - COARSE_STEP, coarse + COARSE_STEP + FINE_STEP / 2, FINE_STEP)
    fine_zeros = falling_zeros(fine, reach.curve(rule, fine))
    point = min(fine_zeros, key=lambda z: abs(z - coarse)) if fine_zeros else coarse
    return float(wrap(point)), zeros


def march_to_zero(reach, blend, phase):
    """The falling zero of the blended curve reached by walking from a phase.

    A positive mean pulls the phase later and a negative one earlier, so the
    walk follows the sign until it changes and then bisects the last step.
    Returns None when no zero lies within MARCH_LIMIT.
    """
    mean = reach.mean("converged", phase, blend)
    direction = 1.0 if mean > 0 else -1.0
    here = phase
    walked = 0.0
    while walked < MARCH_LIMIT:
        there = here + direction * MARCH_STEP
        next_mean = reach.mean("converged", there, blend)
        if (next_mean > 0) != (mean > 0):
            early, late = (here, there) if direction > 0 else (there, here)
            for _ in range(4):
                middle = (early + late) / 2
                if reach.mean("converged", middle, blend) > 0:
                    early = middle
                else:
                    late = middle
            early_mean = reach.mean("converged", early, blend)
            late_mean = reach.mean("converged", late, blend)
            if early_mean > 0 >= late_mean:
                return early + (late - early) * early_mean / (early_mean - late_mean)
            return (early + late) / 2
        here, mean = there, next_mean
        walked += MARCH_STEP
    return None


def adapted_lock_point(reach, rule_point):
    """phi_A of doc/units/cdr.rst, followed from phi_L.

    The free taps move from the start taps to the LMS solution in
    BLEND_STEPS equal steps, and at each step the zero is found again by a
    walk from where the previous step left it. The branch targets are the
    settled ones throughout.
    """
    if rule_point is None:
        return None
    phase = rule_point
    for step in range(BLEND_STEPS + 1):
        phase = march_to_zero(reach, step / BLEND_STEPS, phase)
        if phase is None:
            return None
    return float(wrap(phase))


def reach_lock(reach):
    """Lock point with the start taps, then with the taps converged from there.

    Acquisition runs on the start taps and settles on the stable zero nearest
    the cursor. The taps then adapt while the loop tracks, so the lane follows
    that zero to the stable zero of the converged curve nearest it.
    """
    start, start_zeros = lock_point(reach, "start")
    if start is None:
        return None, None, [], start_zeros
    point, zeros = lock_point(reach, "converged", near=start)
    return point, start, zeros, start_zeros


def zero_list(zeros):
    return ",".join(f"{z:.4f}" for z in zeros) or "none"


def fmt(value):
    return "none" if value is None else f"{value:.4f}"


def table_lines():
    lines = [
        f"# conditions snr_db {SNR_DB:g} main {MAIN_POS} detect {DETECT}",
        "# phase in UI of the mode from the cursor of the channel file, positive is late",
        "# phi_L and phi_A by doc/units/cdr.rst (Lock point), steps 1 to 3 and 4 to 5",
        "# adapted_zeros_ui lists every falling zero of the detector with adapted taps",
        "# fields: mode channel free_taps phi_l_ui rule_zeros_ui phi_a_ui adapted_zeros_ui",
    ]
    for mode_name, mode in MODES:
        for name in REACHES:
            point, rule_zeros = rule_lock_point(name, mode)
            reach = Reach(name, mode)
            adapted = adapted_lock_point(reach, point)
            _, zeros = lock_point(reach, "converged")
            free = "programmed" if name in PROGRAMMED_REACHES else "preset"
            lines.append(f"{mode_name} {name} {free} {fmt(point)} {zero_list(rule_zeros)} "
                         f"{fmt(adapted)} {zero_list(zeros)}")
            print(lines[-1], flush=True)
    return lines


def write(out):
    write_text(os.path.join(out, "reach", "lock_points.txt"), SCRIPT, table_lines())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--curve", nargs=3, metavar=("CHANNEL", "MODE", "RULE"),
                        help="print one detector curve (RULE start or converged)")
    parser.add_argument("--point", nargs=2, metavar=("CHANNEL", "MODE"),
                        help="print phi_L and the detector zeros of one reach")
    parser.add_argument("--whole-taps", action="store_true",
                        help="with --curve or --point, program every tap and FFE_PRE1")
    args = parser.parse_args()
    if args.curve:
        name, mode_name, rule = args.curve
        reach = Reach(name, dict(MODES)[mode_name], whole=args.whole_taps)
        phases = np.arange(-0.5, 0.5, COARSE_STEP)
        for phase, mean in zip(phases, reach.curve(rule, phases)):
            print(f"{phase:+.4f} {mean:+.4f}")
        return
    if args.point:
        name, mode_name = args.point
        mode = dict(MODES)[mode_name]
        rule, rule_zeros = rule_lock_point(name, mode, whole=args.whole_taps)
        reach = Reach(name, mode, whole=args.whole_taps)
        adapted = adapted_lock_point(reach, rule)
        point, start, zeros, start_zeros = reach_lock(reach)
        print(f"{mode_name} {name}: phi_L {fmt(rule)} UI (falling zeros of D {zero_list(rule_zeros)}), "
              f"phi_A {fmt(adapted)} UI, "
              f"detector zero {fmt(start)} UI with the start taps and {fmt(point)} UI with "
              f"converged taps, stable zeros {zero_list(zeros)} (converged) "
              f"{zero_list(start_zeros)} (start)")
        return
    write(args.out)


if __name__ == "__main__":
    main()
