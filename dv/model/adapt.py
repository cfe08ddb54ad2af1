"""hrx_adapt: FFE tap adaptation engine, and the float LMS solution it converges to."""

import numpy as np

import channel
import pkg

INT_W = 25
INT_FRAC = 16
ROUND_CYCLES = 32
ROUND_W = 15
FIRST_UPDATE_PHASE = 7
HISTORY = pkg.FFE_TAPS - 1

GRID_STEP_UI = 1 / 128
GRID_SPAN_UI = 0.25


def ui_pulse(ch, phase_ui, lags):
    """Pulse at integer UI lags from the cursor plus a phase, linear interpolation."""
    index = ch.cursor + channel.UI_STEPS * (np.asarray(lags, dtype=float) + phase_ui)
    base = np.floor(index).astype(int)
    weight = index - base
    inside = (base >= 0) & (base + 1 < ch.pulse.size)
    base = np.clip(base, 0, ch.pulse.size - 2)
    value = (1 - weight) * ch.pulse[base] + weight * ch.pulse[base + 1]
    return np.where(inside, value, 0.0)


def lms_solution(ch, main_pos, main_tap, pre1_tap, snr_db, phase_ui=0.0):
    """Taps that minimize the mean squared error against the branch targets.

    The targets t(a, p) adapt to the cursor and the first post-cursor of the
    equalized response, so those two lags carry no error. The main tap and the
    first precursor stay at their programmed values. Returns the 24 taps in
    tap LSBs (1.0 is 128) and the residual error power in FFE output LSB^2.
    """
    taps = pkg.FFE_TAPS
    first = -channel.PRE_UI
    g = ui_pulse(ch, phase_ui, np.arange(first, first + channel.SPAN_UI))

    # Equalized response f(l) = sum_j c_j g(l - j) / 64, in FFE output LSBs
    conv = channel.conv_matrix(g / 64.0, taps)
    row_lag = np.arange(conv.shape[0]) + first
    keep = (row_lag != main_pos) & (row_lag != main_pos + 1)

    level_power = float(np.mean(ch.levels ** 2))
    noise = channel.snr_noise_var(ch.signal_power, snr_db) + 1 / 12
    free = [j for j in range(taps) if j not in (main_pos, main_pos - 1)]
    fixed = np.zeros(taps)
    fixed[main_pos] = main_tap
    if main_pos > 0:
        fixed[main_pos - 1] = pre1_tap

    coef, residual = channel.settled_taps(conv, keep, free, fixed, level_power, noise)
    noise_fixed = noise * (fixed @ fixed) / 64.0 ** 2
    return coef, float(residual @ residual + noise_fixed)


def error_power(ch, coef, main_pos, snr_db, phase_ui=0.0):
    """Mean squared error of given taps against adapted branch targets."""
    first = -channel.PRE_UI
    g = ui_pulse(ch, phase_ui, np.arange(first, first + channel.SPAN_UI))
    f = np.convolve(np.asarray(coef, dtype=float), g) / 64.0
    row_lag = np.arange(f.size) + first
    keep = (row_lag != main_pos) & (row_lag != main_pos + 1)
    level_power = float(np.mean(ch.levels ** 2))
    noise = channel.snr_noise_var(ch.signal_power, snr_db) + 1 / 12
    return float(level_power * np.sum(f[keep] ** 2) + noise * np.sum(np.square(coef)) / 64.0 ** 2)


def phase_grid():
    count = int(round(GRID_SPAN_UI / GRID_STEP_UI))
    return np.arange(-count, count + 1) * GRID_STEP_UI



def sign(value):
    return (value > 0) - (value < 0)


def occupied(decisions, mode):
    seen = {d["sym"] for d in decisions}
    if mode == pkg.MODE_NRZ_26G:
        return 0 in seen and 3 in seen
    return len(seen) == 4


def gradient(stream, errors, used, sign_sign):
    """G[j] over the used symbols; stream[q + HISTORY] is z[q]."""
    total = [0] * pkg.FFE_TAPS
    for k in used:
        e = errors[k]
        for j in range(pkg.FFE_TAPS):
            x = stream[k - j + HISTORY]
            total[j] += sign(e) * sign(x) * 512 if sign_sign else e * x
    return total


class Adapt:
    def __init__(self, symbols):
        self.symbols = symbols
        self.reset()

    def reset(self):
        self.cfg = pkg.cfg_default()
        self.cfg_epoch = 0
        self.integ = [pkg.signed(v, pkg.TAP_W) << INT_FRAC for v in pkg.ffe_start_taps(self.cfg)]
        self.phase = 0
        self.round = 0
        self.live = 0
        self.swap = 0
        self.history = [0] * HISTORY
        self.stream = None
        self.valid = 0
        self.occupied = 0
        self.terms = None

    def outputs(self):
        return dict(adapt_ffe_bank=[v >> INT_FRAC for v in self.integ],
                    adapt_ffe_swap=self.swap)

    def step(self, inp):
        out = self.outputs()
        cfg = self.cfg
        live_cfg = inp["csr_lane_cfg"]
        side = inp["tiadc_ffe_side_s1"]
        ctrl = inp["seq_lane_ctrl"]
        block = [pkg.signed(v, pkg.ADC_W) for v in inp["tiadc_ffe_sample_s1"]]
        phase = self.phase

        load = side["epoch"] != self.cfg_epoch
        start = pkg.ffe_start_taps(live_cfg if load else cfg)
        sequencer = inp.get("seq_lane_reload", 0)
        reload = sequencer or (load and (pkg.cfg_restarts(cfg, live_cfg)
                                         or not live_cfg["adapt"]["ffe_en"]
                                         or start != pkg.ffe_start_taps(cfg)))
        hold = (not ctrl["ffe_adapt"] or ctrl["eye_active"] or inp["lf_lvl_sparse"]
                or not cfg["adapt"]["ffe_en"] or sequencer)

        # Round inputs at phases 0, 3 and 4
        if phase == 0:
            self.stream = self.history + block
            self.valid = side["valid"]
        if phase == 3:
            self.occupied = occupied(inp["mlse_pd_dec_s4"], cfg["lane"]["mode"])
        if phase == 4:
            self.terms = self.round_terms(inp, cfg, ctrl)

        # One tap per cycle from phase 7
        tap = phase - FIRST_UPDATE_PHASE
        if reload:
            next_integ = [pkg.signed(v, pkg.TAP_W) << INT_FRAC for v in start]
        else:
            next_integ = list(self.integ)
            if 0 <= tap < pkg.FFE_TAPS and self.live and tap not in self.terms["frozen"]:
                next_integ[tap] = self.update(self.integ[tap], self.terms, tap)

        # Live flag and swap
        if phase == 0:
            live = int(bool(side["valid"]) and not hold)
        elif phase == ROUND_CYCLES - 1:
            live = 0
        else:
            live = int(self.live and not hold and not load)
            if phase == 3:
                live &= int(self.occupied)
        self.swap = int(phase == ROUND_CYCLES - 2 and live)
        self.live = live

        self.integ = next_integ
        self.history = (self.history + block)[-HISTORY:]
        if load:
            self.cfg = {k: (dict(v) if isinstance(v, dict) else v) for k, v in live_cfg.items()}
            self.cfg["ffe"]["tap"] = list(live_cfg["ffe"]["tap"])
            self.cfg_epoch = side["epoch"]
        if phase == ROUND_CYCLES - 1:
            self.round = (self.round + 1) % (1 << ROUND_W)
        self.phase = (phase + 1) % ROUND_CYCLES
        return out

    def round_terms(self, inp, cfg, ctrl):
        adapt = cfg["adapt"]
        shift = max(adapt["decim"], 3)
        mask = (1 << shift) - 1
        used = [k for k in range(self.symbols) if k & mask == self.round & mask]
        errors = [pkg.signed(v, pkg.ERR_W) for v in inp["lvl_adapt_err_s5"]]
        main = cfg["ffe"]["main_pos"]
        step = adapt["mu_ffe"]
        if ctrl["ffe_coarse"]:
            step = max(step - 4, 0)
        return dict(g=gradient(self.stream, errors, used, adapt["ffe_sign_sign"]),
                    step=step, leak=adapt["leak"], frozen={main, main - 1})

    @staticmethod
    def update(value, terms, tap):
        u = -terms["g"][tap] * 512
        s = terms["step"]
        v = u if s == 0 else (u + (1 << (s - 1))) >> s
        leak = 0 if terms["leak"] == 0 else value >> (20 - terms["leak"])
        low, high = -(1 << (INT_W - 1)), (1 << (INT_W - 1)) - 1
        return max(low, min(high, value + v - leak))


def converged_lines(name="long", main_pos=4, snr_db=30.0):
    """Rows of phase, LMS taps and UI-spaced pulse for the top-level convergence test."""
    ch = channel.get(name)
    taps, _ = ch.taps(main_pos)
    main_tap = int(taps[main_pos])
    pre1_tap = int(taps[main_pos - 1]) if main_pos > 0 else 0
    lags = np.arange(-channel.PRE_UI, channel.SPAN_UI - channel.PRE_UI)
    lines = [f"# channel {name}", f"# main {main_pos}", f"# main_tap {main_tap}",
             f"# pre1_tap {pre1_tap}", f"# snr_db {snr_db:g}",
             f"# level_power {float(np.mean(ch.levels ** 2)):.6f}",
             f"# signal_power {ch.signal_power:.6f}",
             "# columns: phase_ui tap0..tap23 pulse(-8)..pulse(31)"]
    for phase in phase_grid():
        coef, _ = lms_solution(ch, main_pos, main_tap, pre1_tap, snr_db, phase)
        pulse = ui_pulse(ch, phase, lags)
        values = [f"{phase:.6f}"] + [f"{c:.4f}" for c in coef] + [f"{g:.6f}" for g in pulse]
        lines.append(" ".join(values))
    return lines
