"""Channel pulse responses, ADC sampling and the programmed FFE taps."""

import functools

import numpy as np
from scipy import signal

BAUD = 53.125e9
UI_STEPS = 128
SPAN_UI = 40
PRE_UI = 8
LEVELS = np.array([-3.0, -1.0, 1.0, 3.0])

# Reach table: loss at Nyquist, transmitter FIR (pre, main, post), CTLE peaking
CHANNELS = {
    "short": dict(loss_db=10.0, tx_fir=(-0.05, 0.85, -0.10), ctle_db=3.0),
    "mid": dict(loss_db=20.0, tx_fir=(-0.10, 0.75, -0.15), ctle_db=8.0),
    "long": dict(loss_db=30.0, tx_fir=(-0.125, 0.70, -0.175), ctle_db=12.0),
}

# Clean channel: a raised-cosine pulse with one post-cursor, at fixed ADC
# scale (16 LSB per unit level) and with uncompressed levels
CLEAN = dict(rolloff=0.6, post1=0.2, unit_lsb=16.0)

# Outer levels are compressed by this fraction at the transmitter
COMPRESSION = 0.04

# Peak of the received signal that lands at this many ADC LSBs (1e-5 quantile)
FULL_SCALE_TARGET = 60.0

FFT_POINTS = 1 << 16


def tx_levels():
    levels = LEVELS.copy()
    levels[0] *= 1.0 - COMPRESSION
    levels[3] *= 1.0 - COMPRESSION
    return levels


def line_loss_db(freq, loss_db):
    # 30 % skin effect, 70 % dielectric loss at Nyquist
    nyquist = BAUD / 2
    ratio = np.abs(freq) / nyquist
    return loss_db * (0.3 * np.sqrt(ratio) + 0.7 * ratio)


def minimum_phase(log_magnitude):
    # Real cepstrum, folded onto positive quefrency
    n = log_magnitude.size
    cepstrum = np.fft.ifft(log_magnitude).real
    fold = np.zeros(n)
    fold[0] = cepstrum[0]
    fold[1:n // 2] = 2 * cepstrum[1:n // 2]
    fold[n // 2] = cepstrum[n // 2]
    return np.exp(np.fft.fft(fold))


def ctle_response(freq, peak_db):
    # One zero, two poles; peaking set by the zero below the first pole
    nyquist = BAUD / 2
    pole1 = 2 * np.pi * nyquist
    pole2 = 2 * np.pi * 2.5 * nyquist
    zero = pole1 / 10 ** (peak_db / 20)
    s = 2j * np.pi * freq
    return (s + zero) / zero * pole1 / (s + pole1) * pole2 / (s + pole2)


def analog_front_end(freq):
    # Driver and ADC track bandwidth, 4th-order Bessel at 0.75 baud
    b, a = signal.bessel(4, 2 * np.pi * 0.75 * BAUD, analog=True, norm="mag")
    _, response = signal.freqs(b, a, worN=2 * np.pi * freq)
    return response


def pulse_response(name, baud=BAUD):
    """Pulse of one unit level, 1/128 UI steps, unscaled."""
    cfg = CHANNELS[name]
    dt = 1.0 / (baud * UI_STEPS)
    freq = np.fft.fftfreq(FFT_POINTS, dt)

    loss = line_loss_db(freq, cfg["loss_db"])
    line = minimum_phase(-loss / 20 * np.log(10))
    response = line * ctle_response(freq, cfg["ctle_db"]) * analog_front_end(freq)

    # Transmitter: FIR at UI spacing on a one-UI hold
    hold = np.zeros(FFT_POINTS)
    for k, c in enumerate(cfg["tx_fir"]):
        hold[(k + 16) * UI_STEPS:(k + 17) * UI_STEPS] += c
    pulse = np.fft.ifft(np.fft.fft(hold) * response).real
    return pulse


def ui_samples(pulse, cursor):
    """UI-spaced samples of a pulse with the main cursor at index cursor."""
    first = cursor % UI_STEPS
    taps = pulse[first::UI_STEPS]
    return taps, cursor // UI_STEPS


def conv_matrix(h, taps):
    """Column j holds h delayed by j symbols, so conv @ c is the response of taps c."""
    conv = np.zeros((h.size + taps - 1, taps))
    for j in range(taps):
        conv[j:j + h.size, j] = h
    return conv


def settled_taps(conv, keep, free, fixed, power, noise):
    """Free taps that minimize the kept lags of the equalized response, weighted
    by the level power, plus the noise they pass, beside the fixed taps as given.
    This is where LMS settles against targets that absorb the other lags.
    Returns the taps and the residual of the solve."""
    a = conv[keep][:, free] * np.sqrt(power)
    b = -(conv[keep] @ fixed) * np.sqrt(power)
    a = np.vstack([a, np.eye(len(free)) * np.sqrt(noise) / 64.0])
    b = np.concatenate([b, np.zeros(len(free))])
    solution, *_ = np.linalg.lstsq(a, b, rcond=None)
    coef = fixed.copy()
    coef[free] = solution
    return coef, a @ solution - b


def ffe_solve(h, main, precursors, taps=24, ffe_gain=2.0, level_lsb=32.0,
              noise_var=0.0):
    """MMSE FFE for full-response targets; returns float coefficients."""
    # Convolution matrix: y_n = sum_j c_j x_(n-j), x_n = sum_k h_k a_(n-k)
    length = h.size + taps - 1
    conv = conv_matrix(h, taps)
    # Equalized response of symbol delay d: sum_j c_j h_(d-j)
    delay = precursors + main
    desired = np.zeros(length)
    desired[delay] = level_lsb / ffe_gain
    gram = conv.T @ conv + noise_var * np.eye(taps)
    coef = np.linalg.solve(gram, conv.T @ desired)
    residual = conv @ coef - desired
    return coef, float(residual @ residual)


def snr_noise_var(signal_power, snr_db):
    return signal_power / 10 ** (snr_db / 10)


class Channel:
    """A scaled pulse response with its cursor and programmed taps."""

    def __init__(self, name, baud=BAUD, design_snr_db=25.0, seed=1):
        self.name = name
        self.baud = baud
        self.levels = tx_levels()
        raw = pulse_response(name, baud)
        peak = int(np.argmax(raw))

        # Cursor phase with the lowest MMSE at the default main position
        best = None
        for offset in range(-64, 65, 2):
            cursor = peak + offset
            h, _ = ui_samples(raw, cursor)
            h = h / raw[peak]
            _, mse = ffe_solve(self._window(h, cursor), 4, PRE_UI,
                               noise_var=1e-3)
            if best is None or mse < best[0]:
                best = (mse, cursor)
        cursor = best[1]

        start = cursor - PRE_UI * UI_STEPS
        pulse = raw[start:start + SPAN_UI * UI_STEPS] / raw[peak]
        self.cursor = PRE_UI * UI_STEPS

        # Scale to ADC LSBs from the 1e-5 quantile of the received signal
        rng = np.random.default_rng(seed)
        symbols = rng.integers(0, 4, 200000)
        h = pulse[self.cursor % UI_STEPS::UI_STEPS]
        received = np.convolve(self.levels[symbols], h, mode="valid")
        scale = FULL_SCALE_TARGET / np.quantile(np.abs(received), 1 - 1e-5)
        self.pulse = pulse * scale
        self.h = h * scale

        # Received power per sample at the cursor phase, in LSB^2
        self.signal_power = float(np.mean(self.levels ** 2) * np.sum(self.h ** 2))
        self.design_snr_db = design_snr_db

    @staticmethod
    def _window(h, cursor):
        first = cursor // UI_STEPS - PRE_UI
        return h[first:first + SPAN_UI]

    def ui_response(self):
        return self.h, self.cursor // UI_STEPS

    def taps(self, main):
        """Integer taps (value/128 is the coefficient) for main position main."""
        noise = snr_noise_var(self.signal_power, self.design_snr_db) + 1 / 12
        coef, _ = ffe_solve(self.h, main, PRE_UI,
                            noise_var=noise / np.mean(self.levels ** 2))
        return np.clip(np.round(coef * 128), -256, 255).astype(int), coef


def raised_cosine(time, rolloff):
    """Raised-cosine pulse of unit peak, time in UI."""
    time = np.asarray(time, dtype=float)
    edge = np.isclose(np.abs(2 * rolloff * time), 1.0)
    shaped = np.where(edge, 0.0, 1.0 - (2 * rolloff * time) ** 2)
    value = np.sinc(time) * np.cos(np.pi * rolloff * time) / np.where(edge, 1.0, shaped)
    return np.where(edge, np.pi / 4 * np.sinc(1 / (2 * rolloff)), value)


class CleanChannel:
    """Nyquist pulse plus one post-cursor, the lane's high-SNR end.

    Sampled at the cursor the UI response is exactly (1, post1) times
    unit_lsb, so the zero-forcing FFE is the truncated series of
    1 / (1 + post1 D), which the MMSE solution reaches at high SNR.
    """

    name = "clean"

    def __init__(self, baud=BAUD):
        self.baud = baud
        self.levels = LEVELS.copy()
        time = np.arange(SPAN_UI * UI_STEPS) / UI_STEPS - PRE_UI
        unit = CLEAN["unit_lsb"]
        shape = raised_cosine(time, CLEAN["rolloff"])
        shape = shape + CLEAN["post1"] * raised_cosine(time - 1, CLEAN["rolloff"])
        self.pulse = unit * shape
        self.cursor = PRE_UI * UI_STEPS
        self.h = self.pulse[self.cursor % UI_STEPS::UI_STEPS]
        self.signal_power = float(np.mean(self.levels ** 2) * np.sum(self.h ** 2))
        self.design_snr_db = None

    def ui_response(self):
        return self.h, self.cursor // UI_STEPS

    def taps(self, main, taps=24):
        """Zero-forcing taps: 128 (-post1)^k from the main position on."""
        coef = np.zeros(taps)
        for k in range(taps - main):
            coef[main + k] = (-CLEAN["post1"]) ** k
        return np.clip(np.round(coef * 128), -256, 255).astype(int), coef


@functools.lru_cache(maxsize=None)
def get(name, baud=BAUD):
    if name == "clean":
        return CleanChannel(baud)
    return Channel(name, baud)
