"""Stimulus and vectors for hrx_mon."""

import argparse
import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import harness  # noqa: E402
import pkg  # noqa: E402
from mon import COUNTERS, REQ, RSP, STATUS, Mon, snr_exact  # noqa: E402

# The SNR register must stay within 13 LSBs (0.05 dB) of the exact figure
SNR_TOLERANCE = 13

GRAY_BITS = {0: (0, 0), 1: (0, 1), 2: (1, 1), 3: (1, 0)}
GRAY_LEVEL = {bits: level for level, bits in GRAY_BITS.items()}


def ports(symbols):
    inputs = [("csr_lane_cfg", pkg.CFG), ("seq_lane_ctrl", pkg.SEQ_CTRL),
              ("seq_csr_status", pkg.SEQ_STATUS), ("mlse_pd_side_s4", pkg.SIDE),
              ("mlse_pd_dec_s4", pkg.Array(pkg.DEC, symbols)),
              ("mlse_lvl_y_s4", pkg.Array(pkg.Y_W, symbols)),
              ("lvl_csr_tbl", pkg.LVL_TBL),
              ("lvl_adapt_err_s5", pkg.Array(pkg.ERR_W, symbols)),
              ("lvl_seq_errors_s5", 8), ("lvl_seq_valid_s5", 1),
              ("mlse_out_dec_s56", pkg.Array(pkg.DEC, symbols)),
              ("pcs_data", 2 * symbols), ("pcs_lowconf", symbols), ("pcs_valid", 1),
              ("out_csr_epoch", 1)]
    inputs += [(f"csr_mon_req.{name}", width) for name, width in REQ]
    outputs = [(f"mon_csr_rsp.{name}", width) for name, width in RSP]
    outputs += [(f"mon_csr_status.{name}", width) for name, width in STATUS]
    return inputs, outputs


def default_table():
    targets = [pkg.TGT_LVL[i // 4] for i in range(pkg.TARGETS)]
    return table_of(targets)


def table_of(targets):
    thresholds = []
    for p in range(4):
        for j in range(3):
            thresholds.append((targets[4 * j + p] + targets[4 * (j + 1) + p]) // 2)
    return dict(target=list(targets), thr=thresholds)


def prbs_bits(poly, count, state):
    """Continue a PRBS stream; state holds the last 31 bits, newest last."""
    a, b = {1: (6, 7), 2: (14, 15), 3: (28, 31)}[poly]
    line = state["bits"]
    out = []
    for _ in range(count):
        bit = line[-a] ^ line[-b] ^ state["inv"]
        line.append(bit)
        out.append(bit)
    state["bits"] = line[-31:]
    return out


def encode_levels(bits, gray, precode, state):
    """Transmitter mapping of bit pairs onto levels and the 1/(1+D) precoder."""
    symbols = []
    for n in range(0, len(bits), 2):
        pair = (bits[n], bits[n + 1])
        level = GRAY_LEVEL[pair] if gray else 2 * pair[0] + pair[1]
        if precode:
            sym = (level - state["sym"]) % 4
        else:
            sym = level
        state["sym"] = sym
        symbols.append(sym)
    return symbols


def decode_levels(symbols, gray, precode, state):
    """What hrx_out hands the PCS for these raw levels."""
    bits = []
    for sym in symbols:
        level = (sym + state["sym"]) % 4 if precode else sym
        state["sym"] = sym
        msb = int(level >= 2)
        lsb = int(level in (1, 2)) if gray else level & 1
        bits += [msb, lsb]
    return bits


class Lane:
    """Per-cycle inputs of the monitor, built from a simple lane picture."""

    def __init__(self, symbols, seed):
        self.symbols = symbols
        self.rng = np.random.default_rng(seed)
        self.cfg = pkg.cfg_default()
        self.epoch = 0
        self.table = default_table()
        self.noise = 1.0
        self.lock = 1
        self.valid_s4 = 1
        self.eye_active = 0
        self.state = pkg.SEQ_STATES["LOCKED"]
        self.eye_done = 0
        self.error_sigma = 12.0
        self.large_mag = 18
        self.previous_s5 = None

    def commit(self, **groups):
        cfg = copy.deepcopy(self.cfg)
        for group, fields in groups.items():
            cfg[group].update(fields)
        self.cfg = cfg
        self.epoch ^= 1

    def s4_block(self):
        symbols = self.symbols
        nrz = self.cfg["lane"]["mode"] == pkg.MODE_NRZ_26G
        dec = []
        ys = []
        for _ in range(symbols):
            sym = 3 * int(self.rng.integers(0, 2)) if nrz else int(self.rng.integers(0, 4))
            target = pkg.signed(self.table["target"][4 * sym], pkg.TGT_W)
            y = int(round(target / 4 + self.rng.normal(0, self.noise)))
            y = max(-128, min(127, y))
            dec.append(dict(sym=sym, esign=int(self.rng.integers(0, 2)),
                            lowconf=int(self.rng.integers(0, 2))))
            ys.append(y & 0xFF)
        return dec, ys

    def s5_errors(self):
        errors = [int(round(self.rng.normal(0, self.error_sigma))) for _ in range(self.symbols)]
        errors = [max(-1024, min(1023, e)) for e in errors]
        large = sum(1 for e in errors if abs(e) > 4 * self.large_mag)
        return [e & 0x7FF for e in errors], large


class Port:
    """The PCS-port stream and the s56 decisions four cycles ahead of it."""

    def __init__(self, symbols, seed, poly=1, inv=0):
        self.symbols = symbols
        self.rng = np.random.default_rng(seed + 1000)
        self.poly = poly
        self.prbs = dict(bits=[int(b) for b in self.rng.integers(0, 2, 31)], inv=inv)
        self.prbs["bits"][-1] = 1 - self.prbs["bits"][-2]
        self.tx = dict(sym=0)
        self.rx = dict(sym=0)
        self.valid = 1
        self.lowconf_rate = 0.05

    def positions(self, count, flips):
        return [int(n) for n in self.rng.choice(count, size=min(flips, count), replace=False)]

    def block(self, cfg, flips=0, flip_levels=0):
        symbols = self.symbols
        mode = cfg["lane"]["mode"]
        raw = cfg["mon"]["prbs_raw"]
        gray, precode = cfg["lane"]["gray"], cfg["lane"]["precode"]
        if not self.valid:
            return dict(data=0, lowconf=0, valid=0, levels=[0] * symbols)
        if mode == pkg.MODE_NRZ_26G:
            bits = prbs_bits(self.poly, symbols, self.prbs)
            for n in self.positions(symbols, flips):
                bits[n] ^= 1
            levels = [3 * bit for bit in bits]
            data = sum(bit << n for n, bit in enumerate(bits))
        elif raw:
            bits = prbs_bits(self.poly, 2 * symbols, self.prbs)
            levels = [2 * bits[2 * n] + bits[2 * n + 1] for n in range(symbols)]
            for n in self.positions(symbols, flip_levels):
                levels[n] ^= int(self.rng.integers(1, 4))
            data_bits = decode_levels(levels, gray, precode, self.rx)
            data = sum(bit << n for n, bit in enumerate(data_bits))
        else:
            bits = prbs_bits(self.poly, 2 * symbols, self.prbs)
            levels = encode_levels(bits, gray, precode, self.tx)
            for n in self.positions(2 * symbols, flips):
                bits[n] ^= 1
            data = sum(bit << n for n, bit in enumerate(bits))
        lowconf = sum(int(self.rng.random() < self.lowconf_rate) << n for n in range(symbols))
        return dict(data=data, lowconf=lowconf, valid=1, levels=levels)


def idle_req():
    return {f"csr_mon_req.{name}": 0 for name, _ in REQ}


def build(symbols, cycles, seed, script, poly=1, inv=0):
    """script(t, lane, port, req, extra) edits the cycle's picture in place."""
    lane = Lane(symbols, seed)
    port = Port(symbols, seed, poly, inv)
    epoch_line = []
    cfg_line = []
    s56_line = []
    stim = []
    previous = None
    for t in range(cycles + 4):
        req = idle_req()
        extra = dict(flips=0, flip_levels=0, port_epoch_lag=3, s4_epoch_lag=0)
        script(t, lane, port, req, extra)
        dec, ys = lane.s4_block()
        errors, large = lane.s5_errors()
        epoch_line.append(lane.epoch)
        cfg_line.append(lane.cfg)
        lag = extra["port_epoch_lag"]
        port_epoch = epoch_line[t - lag] if t >= lag else 0
        s4_lag = extra["s4_epoch_lag"]
        s4_epoch = epoch_line[t - s4_lag] if t >= s4_lag else 0
        port_cfg = cfg_line[t - lag] if t >= lag else pkg.cfg_default()
        block = port.block(port_cfg, extra["flips"], extra["flip_levels"])
        s56_line.append(block["levels"])
        stim.append({
            "csr_lane_cfg": copy.deepcopy(lane.cfg),
            "seq_lane_ctrl": pkg.seq_ctrl(lock=lane.lock, eye_active=lane.eye_active),
            "seq_csr_status": dict(lock=lane.lock, sigdet=1, timeout=0,
                                   eye_active=lane.eye_active, seq_state=lane.state,
                                   lock_event=0, lol_event=0, los_event=0, timeout_event=0,
                                   eye_done_event=lane.eye_done),
            "mlse_pd_side_s4": pkg.side(valid=lane.valid_s4, epoch=s4_epoch),
            "mlse_pd_dec_s4": dec,
            "mlse_lvl_y_s4": ys,
            "lvl_csr_tbl": copy.deepcopy(lane.table),
            "lvl_adapt_err_s5": errors,
            "lvl_seq_errors_s5": large,
            "lvl_seq_valid_s5": previous if previous is not None else 0,
            "pcs_data": block["data"],
            "pcs_lowconf": block["lowconf"],
            "pcs_valid": block["valid"],
            "out_csr_epoch": port_epoch,
            **req,
        })
        previous = lane.valid_s4
    # The s56 decisions lead the port by four cycles
    for t in range(cycles):
        levels = s56_line[t + 4]
        stim[t]["mlse_out_dec_s56"] = [dict(sym=s, esign=0, lowconf=0) for s in levels]
    return stim[:cycles]


# Cases

def case_hist(symbols):
    sweep_again = 600

    def script(t, lane, port, req, extra):
        lane.noise = 1.2
        lane.lock = int(t >= 20)
        lane.valid_s4 = int(t % 37 != 5)
        if t == sweep_again:
            req["csr_mon_req.hist_clear"] = 1
        # One read every 12 cycles outside the sweeps, the address written first
        phase = t % 12
        in_sweep = t < 260 or sweep_again <= t < sweep_again + 262
        if not in_sweep and phase == 0:
            level = (t // 12) % 4
            centre = pkg.TGT_LVL[level] // 4 + 128
            offset = int((t // 48) % 5) - 2
            req["csr_mon_req.hist_addr_write"] = 1
            req["csr_mon_req.hist_addr"] = (level << 8) | ((centre + offset) & 0xFF)
        if not in_sweep and phase in (2, 7):
            req["csr_mon_req.hist_read"] = 1
        if t == 430:
            lane.eye_active = 1
        if t == 470:
            lane.eye_active = 0

    return build(symbols, 1000, 21, script)


def case_snr(symbols, nrz):
    def script(t, lane, port, req, extra):
        if t == 0 and nrz:
            lane.commit(lane=dict(mode=pkg.MODE_NRZ_26G), mon=dict(snr_window=2))
        elif t == 0:
            lane.commit(mon=dict(snr_window=2))
        lane.lock = int(t >= 10)
        lane.error_sigma = [12.0, 30.0, 6.0, 60.0][(t // 60) % 4]
        if t == 130:
            lane.commit(mon=dict(snr_window=3))
        if t == 200:
            targets = [pkg.TGT_LVL[i // 4] + 8 * (i % 4) - 12 for i in range(pkg.TARGETS)]
            lane.table = table_of(targets)
        if 250 <= t < 280:
            lane.error_sigma = 0.0
        if t == 300:
            lane.commit(mon=dict(snr_window=0))
        if t == 330:
            targets = [-pkg.TGT_LVL[i // 4] for i in range(pkg.TARGETS)]
            lane.table = table_of(targets)
        if t == 345:
            lane.table = default_table()
        if t == 360:
            lane.commit(mon=dict(snr_window=4))
        if 380 <= t < 400:
            lane.eye_active = 1
        else:
            lane.eye_active = 0
        lane.valid_s4 = int(t % 29 != 3)

    return build(symbols, 480, 31 + nrz, script)


def case_prbs(symbols, poly):
    inv = 1 if poly in (2, 3) else 0
    segments = [
        dict(lane=dict(mode=pkg.MODE_PAM4_53G, gray=1, precode=0), mon=dict(prbs=poly, prbs_raw=0)),
        dict(lane=dict(mode=pkg.MODE_PAM4_53G, gray=0, precode=1), mon=dict(prbs=poly, prbs_raw=0)),
        dict(lane=dict(mode=pkg.MODE_PAM4_53G, gray=1, precode=1), mon=dict(prbs=poly, prbs_raw=1)),
        dict(lane=dict(mode=pkg.MODE_PAM4_53G, gray=0, precode=0), mon=dict(prbs=poly, prbs_raw=1)),
        dict(lane=dict(mode=pkg.MODE_NRZ_26G, gray=1, precode=0), mon=dict(prbs=poly, prbs_raw=0)),
        dict(lane=dict(mode=pkg.MODE_PAM4_26G, gray=1, precode=1), mon=dict(prbs=poly, prbs_raw=0)),
    ]
    length = 70

    def script(t, lane, port, req, extra):
        segment, offset = divmod(t, length)
        if offset == 0 and segment < len(segments):
            lane.commit(**segments[segment])
        if segment >= len(segments):
            if offset == 0:
                lane.commit(mon=dict(prbs=0))
        raw = lane.cfg["mon"]["prbs_raw"] and lane.cfg["lane"]["mode"] != pkg.MODE_NRZ_26G
        bits = symbols if lane.cfg["lane"]["mode"] == pkg.MODE_NRZ_26G else 2 * symbols
        kind = "flip_levels" if raw else "flips"
        # Single errors, M/8 errors that keep lock, M/8 + 1 that lose it, a
        # burst, and a gap in valid
        if offset in (20, 21, 33):
            extra[kind] = 1
        if offset == 26 and not raw:
            extra[kind] = bits // 8
        if offset == 30 and not raw:
            extra[kind] = bits // 8 + 1
        if offset == 40:
            extra[kind] = symbols
        port.valid = int(offset not in (50, 51))
        if offset in (18, 45, 60, 69):
            req["csr_mon_req.cnt_snapshot"] = 1
        if offset == 60 and segment % 2:
            req["csr_mon_req.cnt_clear"] = 1
        lane.lock = 1

    return build(symbols, length * (len(segments) + 1), 40 + poly, script, poly=poly, inv=inv)


def case_counters(symbols):
    def script(t, lane, port, req, extra):
        if t == 0:
            lane.commit(mon=dict(prbs=1))
        lane.error_sigma = 40.0
        lane.valid_s4 = int(t % 7 != 2)
        port.lowconf_rate = 0.3
        port.valid = int(t % 11 != 4)
        if t % 9 == 0:
            req["csr_mon_req.cnt_snapshot"] = 1
        if t in (50, 51, 90):
            req["csr_mon_req.cnt_clear"] = 1
        if t in (120, 150):
            req["csr_mon_req.cnt_snapshot"] = 1
            req["csr_mon_req.cnt_clear"] = 1
        if t % 23 == 5:
            extra["flips"] = 2

    return build(symbols, 200, 51, script)


def case_eye(symbols):
    burst, gap = 8, 5
    scans = [(30, 4, True), (130, 3, False), (200, 5, True)]

    def script(t, lane, port, req, extra):
        if t == 0:
            lane.commit(mon=dict(lvl_offset=(6 & 0xFF), eye_en=1))
        if t == 180:
            lane.commit(mon=dict(lvl_offset=(-9 & 0xFF)))
        lane.noise = 20.0
        lane.lock = 1
        lane.eye_active = 0
        lane.eye_done = 0
        lane.state = pkg.SEQ_STATES["LOCKED"]
        lane.valid_s4 = int(t % 13 != 6)
        for start, bursts, completes in scans:
            end = start + bursts * (burst + gap)
            if start <= t < end:
                lane.state = pkg.SEQ_STATES["EYE"]
                lane.eye_active = int((t - start) % (burst + gap) < burst)
                if not completes and t >= end - gap - 3:
                    lane.state = pkg.SEQ_STATES["WAIT_SD"]
                    lane.eye_active = 0
                    lane.lock = 0
            if completes and t == end:
                lane.eye_done = 1

    return build(symbols, 320, 61, script)


def case_hold(symbols):
    # Scans as (first eye_active cycle, bursts, gap). The commits at 692 and
    # 770 land just before the last flagged cycle, so the s4 copy and
    # csr_lane_cfg give different offsets there
    burst = 16
    scans = [(350, 1, 0), (500, 1, 0), (630, 3, 6), (750, 1, 0), (850, 1, 0)]
    commits = {0: dict(snr_window=2, pi_offset=40, lvl_offset=(-20) & 0xFF, eye_en=1),
               450: dict(pi_offset=(-64) & 0x7F),
               540: dict(pi_offset=10),
               560: dict(pi_offset=24),
               692: dict(pi_offset=(-3) & 0x7F),
               770: dict(pi_offset=63),
               820: dict(pi_offset=(-64) & 0x7F)}
    held = [(350, 430), (500, 600), (630, 690), (750, 790), (850, 940)]

    def script(t, lane, port, req, extra):
        extra["s4_epoch_lag"] = 4
        if t in commits:
            lane.commit(mon=commits[t])
        lane.lock = int(t >= 10)
        lane.valid_s4 = int(t % 31 != 7)
        lane.eye_active = 0
        lane.eye_done = 0
        lane.state = pkg.SEQ_STATES["LOCKED"]
        for start, bursts, gap in scans:
            end = start + bursts * burst + (bursts - 1) * gap
            if start <= t < end:
                lane.state = pkg.SEQ_STATES["EYE"]
                lane.eye_active = int((t - start) % (burst + gap) < burst)
            if t == end:
                lane.eye_done = 1
        inside = any(first <= t < last for first, last in held)
        lane.noise = 6.0 if inside else 1.5
        lane.error_sigma = 50.0 if inside else 10.0

        # Reads of the bins around each level, the address written first
        phase = t % 12
        if t >= 262 and phase == 0:
            level = (t // 12) % 4
            centre = pkg.TGT_LVL[level] // 4 + 128
            offset = 2 * ((t // 48) % 9) - 8
            req["csr_mon_req.hist_addr_write"] = 1
            req["csr_mon_req.hist_addr"] = (level << 8) | ((centre + offset) & 0xFF)
        if t >= 262 and phase in (2, 7):
            req["csr_mon_req.hist_read"] = 1

    return build(symbols, 1000, 71, script)


def case_snr_lock(symbols):
    # Lock drops with a window open, one of them across a MODE commit
    drops = [(60, 61), (100, 105), (131, 132), (203, 204), (217, 218), (240, 244)]

    def script(t, lane, port, req, extra):
        if t == 0:
            lane.commit(mon=dict(snr_window=3))
        if t == 102:
            lane.commit(lane=dict(mode=pkg.MODE_NRZ_26G))
        if t == 180:
            lane.commit(mon=dict(snr_window=1))
        lane.lock = int(t >= 10 and not any(first <= t < last for first, last in drops))
        lane.error_sigma = 12.0 if t < 102 else 30.0
        if t % 40 >= 30:
            lane.error_sigma = 4.0
        lane.valid_s4 = int(t % 29 != 3)

    return build(symbols, 300, 81, script)


def case_prbs31_stale(symbols):
    # PRBS31 in nrz_26g, where a 16-symbol block is shorter than the history.
    # After the gaps the stream continues, is spliced onto the old history or
    # restarts. Also a lock lost to errors, PRBS off and on, single blocks
    # between gaps, and a wrong bit in the first block after a gap
    gaps = [(30, 32), (50, 53), (80, 81), (150, 151), (152, 153), (155, 157), (175, 177)]

    def script(t, lane, port, req, extra):
        if t == 0:
            lane.commit(lane=dict(mode=pkg.MODE_NRZ_26G), mon=dict(prbs=3))
        if t == 120:
            lane.commit(mon=dict(prbs=0))
        if t == 128:
            lane.commit(mon=dict(prbs=3))
        port.valid = int(not any(first <= t < last for first, last in gaps))
        state = port.prbs["bits"]
        if t == 53:
            # New oldest 16 bits, so the first block after the gap does not
            # follow from the old history but the second one does
            fresh = [int(b) for b in port.rng.integers(0, 2, 16)]
            port.prbs["bits"] = fresh + state[16:]
        if t == 81:
            port.prbs["bits"] = [int(b) for b in port.rng.integers(0, 2, 31)]
        if t == 100:
            extra["flips"] = symbols // 8 + 1
        if t in (140, 177):
            extra["flips"] = 1
        if t % 10 == 9:
            req["csr_mon_req.cnt_snapshot"] = 1
        lane.lock = 1

    return build(symbols, 200, 91, script, poly=3, inv=1)


CASES = {
    "hist": case_hist,
    "snr_pam4": lambda symbols: case_snr(symbols, False),
    "snr_nrz": lambda symbols: case_snr(symbols, True),
    "prbs7": lambda symbols: case_prbs(symbols, 1),
    "prbs15": lambda symbols: case_prbs(symbols, 2),
    "prbs31": lambda symbols: case_prbs(symbols, 3),
    "counters": case_counters,
    "eye": case_eye,
    "hold": case_hold,
    "snr_lock": case_snr_lock,
    "prbs31_stale": case_prbs31_stale,
}


def write(out, symbols):
    inputs, outputs = ports(symbols)
    written = []
    for name, make in CASES.items():
        stim = make(symbols)
        model = Mon(symbols)
        path = harness.case_path(out, "mon", name, symbols)
        harness.run(model, stim, inputs, outputs, path,
                    notes=[f"hrx_mon case {name}, SYMBOLS = {symbols}"])
        for window in model.windows:
            if window["energy"] == 0 or sum(window["targets"][12 + p] - window["targets"][p]
                                            for p in range(4)) <= 0:
                continue
            exact = snr_exact(window["targets"], window["mode"], symbols, window["blocks"],
                              window["energy"])
            if abs(window["snr"] - exact * 256) > SNR_TOLERANCE:
                raise AssertionError(f"{name}: SNR {window['snr']} against {exact:.4f} dB")
        written.append((path, model))
    return written


def summary(written):
    lines = []
    for path, model in written:
        status = model.outputs()
        counts = ", ".join(f"{name} {model.live[name]}" for name, _ in COUNTERS)
        lines.append(f"{os.path.basename(path)}: {len(model.windows)} SNR windows, "
                     f"{len(model.hist_reads)} histogram reads, prbs lock "
                     f"{status['mon_csr_status.prbs_lock']}, eye {model.eye_err}/{model.eye_count}, "
                     f"{counts}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--symbols", type=int, nargs="*", default=[16, 144])
    args = parser.parse_args()
    for symbols in args.symbols:
        for line in summary(write(args.out, symbols)):
            print(line)


if __name__ == "__main__":
    main()
