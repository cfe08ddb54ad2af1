"""hrx_out: output path, UI counter and timestamp capture."""

import pkg
from viterbi import WARMUP

# Symbols before a block that reach its decisions (FFE history and detector
# warm-up), and the stage where the output path takes the block
EYE_REACH = WARMUP + pkg.FFE_TAPS - 1
S56 = 4 + pkg.DET_LAT


def eye_span(symbols):
    return -(-EYE_REACH // symbols)


class Out:
    def __init__(self, symbols):
        self.symbols = symbols
        self.reset()

    def reset(self):
        self.cfg_lane = pkg.cfg_default()["lane"]
        self.cfg_epoch = 0
        self.history = 0
        self.pipe = [None, None, None]
        self.eye_flags = [0] * (eye_span(self.symbols) + 2)
        self.eye_marks = [0] * S56
        self.port = dict(pcs_data=0, pcs_lowconf=0, pcs_marker=0, pcs_valid=0,
                         out_csr_epoch=0)
        self.adc_rate = 0
        self.pi_past = [0] * 8
        self.rate_past = [0] * 8
        self.code_prev = None
        self.rate_prev = 0
        self.ui_count = 0
        self.armed = 0
        self.captures = []
        self.ts = dict(valid=0, ui_count=0, pi_phase=0, latency_ui=0, done_event=0)
        self.cycle_index = 0

    def decode(self, lane, side, dec):
        s = self.symbols
        syms = [d["sym"] for d in dec]
        data = 0
        previous = self.history
        for n in range(s):
            p = syms[n]
            if lane["mode"] == pkg.MODE_NRZ_26G:
                data |= (p >> 1) << n
            else:
                g = (p + previous) % 4 if lane["precode"] else p
                msb = g >> 1
                lsb = (g >> 1) ^ (g & 1) if lane["gray"] else g & 1
                data |= msb << (2 * n)
                data |= lsb << (2 * n + 1)
            previous = p
        lowconf = 0
        for n in range(s):
            lowconf |= dec[n]["lowconf"] << n
        self.history = syms[s - 1] if side["valid"] else 0
        return data, lowconf

    def step(self, inp):
        """Outputs of this cycle, then the clock edge."""
        s = self.symbols
        cfg = inp["csr_lane_cfg"]
        side56 = inp["mlse_out_side_s56"]
        lock = inp["seq_lane_ctrl"]["lock"]

        # Values in effect for the block at s0
        pi_code = inp["pi_code"]
        delay = cfg["ts"]["ts_pi_delay"]
        pi_hist = [pi_code] + self.pi_past
        rate_hist = [self.adc_rate] + self.rate_past
        code = pi_hist[delay]
        factor = 1 + rate_hist[delay]
        if self.code_prev is None:
            wrap = 0
            count = 0
        else:
            diff = (code - self.code_prev) % 128
            if diff < 64 and code < self.code_prev:
                wrap = 1
            elif diff >= 64 and code > self.code_prev:
                wrap = -1
            else:
                wrap = 0
            count = (self.ui_count + self.rate_prev * s + factor * wrap) % (1 << 64)
        self.ui_count = count

        marker = self.armed & inp["adc_valid"]
        outputs = dict(self.port)
        outputs["out_tiadc_marker_s0"] = marker
        outputs["adc_rate"] = self.adc_rate

        # Report gated while a later capture is armed or in flight
        report = dict(self.ts)
        if self.armed or self.captures:
            report["valid"] = 0
            report["done_event"] = 0
        outputs["out_csr_ts"] = report

        # Eye mark of the block at s0 and of the block at s56
        eye_mark = int(any(self.eye_flags))
        eye_mark_s56 = self.eye_marks[-1]
        self.eye_marks = [eye_mark] + self.eye_marks[:-1]
        self.eye_flags = [inp["lf_out_eye_offset_s7"]] + self.eye_flags[:-1]

        # Output path: s56 decode, three registers, then the port
        if side56["epoch"] != self.cfg_epoch:
            lane = cfg["lane"]
            self.cfg_lane = dict(cfg["lane"])
            self.cfg_epoch = side56["epoch"]
        else:
            lane = self.cfg_lane
        data, lowconf = self.decode(lane, side56, inp["mlse_out_dec_s56"])
        entering = dict(side=dict(side56), data=data, lowconf=lowconf, eye_mark=eye_mark_s56)
        leaving = self.pipe[2]
        self.pipe = [entering] + self.pipe[:2]
        if leaving is None:
            self.port = dict(pcs_data=0, pcs_lowconf=0, pcs_marker=0,
                             pcs_valid=0, out_csr_epoch=0)
        else:
            valid = leaving["side"]["valid"] & (1 - leaving["eye_mark"]) & lock
            self.port = dict(
                pcs_data=leaving["data"] if valid else 0,
                pcs_lowconf=leaving["lowconf"] if valid else 0,
                pcs_marker=leaving["side"]["marker"] if valid else 0,
                pcs_valid=valid,
                out_csr_epoch=leaving["side"]["epoch"])

        # Capture of a marked block lands three cycles later
        if marker:
            main = cfg["ffe"]["main_pos"]
            pos = s - main if main > 0 else 0
            self.captures.append(dict(
                land=self.cycle_index + 3,
                ui_count=(count + factor * pos) % (1 << 64),
                pi_phase=code,
                latency_ui=factor * (pkg.LANE_LAT * s + main)))
        landing = [c for c in self.captures if c["land"] == self.cycle_index + 1]
        self.captures = [c for c in self.captures if c["land"] > self.cycle_index + 1]
        if landing:
            c = landing[0]
            self.ts = dict(valid=1, ui_count=c["ui_count"], pi_phase=c["pi_phase"],
                           latency_ui=c["latency_ui"], done_event=1)
        else:
            self.ts["done_event"] = 0
            if inp["csr_out_ts_arm"]:
                self.ts["valid"] = 0

        self.armed = inp["csr_out_ts_arm"] | (self.armed & (1 - inp["adc_valid"]))
        self.code_prev = code
        self.rate_prev = factor
        self.pi_past = [pi_code] + self.pi_past[:7]
        self.rate_past = [self.adc_rate] + self.rate_past[:7]
        self.adc_rate = int(cfg["lane"]["mode"] != pkg.MODE_PAM4_53G)
        self.cycle_index += 1
        return outputs
