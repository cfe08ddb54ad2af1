"""hrx_tiadc: per-slice correction, statistics and trim integrators.

Gain and skew follow the corrected samples at s1. The offset follows the
errors of the early decisions that hrx_lvl returns four cycles later, each
charged to the slice of the sample it was equalized from, apart from their
mean over the slices, which is replaced by the mean of the s1 samples."""

import numpy as np

import pkg

INT_W = 19
INT_FRAC = 12
WINDOW = 16
ERR_DELAY = 4
UPDATE_DELAY = 7
LOW, HIGH = -(1 << (INT_W - 1)), (1 << (INT_W - 1)) - 1
MEAN_SHIFT = 16
MEAN_FRAC = 4


def trim_of(value):
    return max(-32, min(31, value >> INT_FRAC))


def residual_of(value):
    return (value - trim_of(value) * 4096) >> 8


def shift(value, exponent):
    return value << exponent if exponent >= 0 else value >> (-exponent)


class Tiadc:
    def __init__(self, symbols, slices):
        self.symbols = symbols
        self.slices = slices
        self.log_slices = int(np.ceil(np.log2(slices)))
        self.reset()

    def reset(self):
        n = self.slices
        default = pkg.cfg_default()
        self.cfg = dict(default["adapt"], main_pos=default["ffe"]["main_pos"])
        self.cfg_epoch = 0
        self.offset = [0] * n
        self.gain = [0] * n
        self.skew = [0] * n
        self.s1 = [0] * self.symbols
        self.s1_side = pkg.side(0, 0, 0, 0)
        self.window_count = 0
        self.sum_e = [0] * n
        self.sum_m = [0] * n
        self.sum_c = [0] * n
        self.sum_y = 0
        self.errors_due = []
        self.pending = []
        self.prev_last = 0
        self.cycle = 0

    def trims(self):
        offset = [trim_of(v) for v in self.offset]
        gain = [trim_of(v) for v in self.gain]
        skew = [trim_of(v) for v in self.skew]
        return offset, gain, skew

    def step(self, inp):
        offset, gain, skew = self.trims()
        outputs = dict(
            tiadc_ffe_sample_s1=list(self.s1), tiadc_ffe_side_s1=dict(self.s1_side),
            trim_offset=offset, trim_gain=gain, trim_skew=skew,
            tiadc_csr_trim=[dict(skew=skew[s], gain=gain[s], offset=offset[s])
                            for s in range(self.slices)])

        # Statistics of the block at s1 with its configuration
        side = self.s1_side
        live = dict(inp["csr_lane_cfg"]["adapt"], main_pos=inp["csr_lane_cfg"]["ffe"]["main_pos"])
        if side["epoch"] != self.cfg_epoch:
            block_cfg = dict(live)
            self.cfg = block_cfg
            self.cfg_epoch = side["epoch"]
        else:
            block_cfg = self.cfg
        if side["valid"]:
            y = np.array(self.s1, dtype=np.int64)
            prev = np.concatenate([[self.prev_last], y[:-1]])
            per_slice = y.reshape(-1, self.slices)
            self.errors_due.append((self.cycle + ERR_DELAY, block_cfg["main_pos"], self.sum_e))
            self.sum_m = [a + int(v) for a, v in zip(self.sum_m, np.abs(per_slice).sum(axis=0))]
            corr = (prev * y).reshape(-1, self.slices).sum(axis=0)
            self.sum_c = [a + int(v) for a, v in zip(self.sum_c, corr)]
            self.sum_y += int(y.sum())
            self.window_count += 1
            if self.window_count == WINDOW:
                self.pending.append(dict(
                    land=self.cycle + UPDATE_DELAY, e=self.sum_e, m=self.sum_m, c=self.sum_c,
                    y=self.sum_y,
                    adapt=inp["seq_lane_ctrl"]["tiadc_adapt"], cfg=dict(block_cfg)))
                self.window_count = 0
                self.sum_e = [0] * self.slices
                self.sum_m = [0] * self.slices
                self.sum_c = [0] * self.slices
                self.sum_y = 0
        self.prev_last = self.s1[-1]

        # Errors of the blocks that were at s1 four cycles ago. The window
        # sum is shared by reference, so it fills after its window closed.
        for due, main, window in [d for d in self.errors_due if d[0] == self.cycle]:
            errors = [pkg.signed(v, pkg.ERR_W) for v in inp["lvl_tiadc_err_s5"]]
            for k, value in enumerate(errors):
                window[(k - main) % self.slices] += value
        self.errors_due = [d for d in self.errors_due if d[0] > self.cycle]

        # Correction with the residuals current in this cycle
        self.s1 = self.correct(inp["adc_sample"])

        # Integrator updates land seven cycles after the window closes
        for update in [u for u in self.pending if u["land"] == self.cycle]:
            self.apply(update)
        self.pending = [u for u in self.pending if u["land"] > self.cycle]
        self.s1_side = dict(inp["top_tiadc_side_s0"])
        self.cycle += 1
        return outputs

    def correct(self, samples):
        x = np.array([pkg.signed(v, pkg.ADC_W) for v in samples], dtype=np.int64)
        res_gain = np.array([residual_of(v) for v in self.gain], dtype=np.int64)
        res_offset = np.array([residual_of(v) for v in self.offset], dtype=np.int64)
        index = np.arange(self.symbols) % self.slices
        acc = x * 4096 - x * res_gain[index] - res_offset[index] * 64 + 2048
        return [int(v) for v in np.clip(acc >> 12, -64, 63)]

    def apply(self, update):
        n = self.slices
        cfg = update["cfg"]
        mu = cfg["mu_tiadc"]
        mus = cfg["mu_skew"]
        total_m = sum(update["m"])
        # Common part in sixteenths of an integrator step, before mu
        scale = ((1 << MEAN_SHIFT) + n // 2) // n
        common = ((update["y"] << (12 - 4)) - (sum(update["e"]) << (12 - 7))) * scale \
            >> (MEAN_SHIFT - MEAN_FRAC)
        for s in range(n):
            eo = (update["e"][s] << (12 - 7 + MEAN_FRAC)) + common
            eg = n * update["m"][s] - total_m
            ek = update["c"][(s + 1) % n] - update["c"][s]
            if update["adapt"] and cfg["tiadc_offset_en"]:
                self.offset[s] = max(LOW, min(HIGH, self.offset[s] + (eo >> (MEAN_FRAC + mu))))
            if update["adapt"] and cfg["tiadc_gain_en"]:
                self.gain[s] = max(LOW, min(HIGH, self.gain[s] + shift(eg, 12 - 2 - self.log_slices - mu)))
            if update["adapt"] and cfg["tiadc_skew_en"]:
                self.skew[s] = max(LOW, min(HIGH, self.skew[s] + shift(ek, 12 - 8 - mus)))
