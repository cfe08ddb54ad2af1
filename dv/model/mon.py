"""Cycle model of hrx_mon: histograms, SNR, PRBS checker, counters and eye scan."""

import math

import pkg

EYE_DELAY = 7
HIST_BINS = 256
HIST_MAX = (1 << 32) - 1
SNR_MIN, SNR_MAX = -32768, 32767
ENERGY_W = 48

PRBS_TAPS = {1: (6, 7), 2: (14, 15), 3: (28, 31)}
PRBS_HISTORY = 31

LOG_P = [math.floor(p * 2560 * math.log10(2) + 0.5) for p in range(64)]
LOG_M = [math.floor(2560 * math.log10(1 + f / 256) + 0.5) for f in range(256)]

# Live counters: name, width
COUNTERS = [("prbs_err", 64), ("prbs_bits", 64), ("lowconf", 32), ("symerr", 32)]

REQ = [("cnt_snapshot", 1), ("cnt_clear", 1), ("hist_clear", 1),
       ("hist_addr_write", 1), ("hist_addr", 10), ("hist_read", 1)]
RSP = [("hist_valid", 1), ("hist_data", 32)]
STATUS = [("prbs_err", 64), ("prbs_bits", 64), ("lowconf", 32), ("symerr", 32),
          ("prbs_lock", 1), ("snr", 16), ("eye_err", 32), ("eye_count", 32),
          ("hist_clearing", 1), ("hist_addr", 10), ("eye_done_event", 1)]


def table_log(x):
    """10 log10(x) in 1/256 dB from the two tables."""
    p = x.bit_length() - 1
    f = (x >> (p - 8)) if p >= 8 else (x << (8 - p))
    return LOG_P[p] + LOG_M[f & 0xFF]


def snr_estimate(targets, mode, symbols, blocks, energy):
    spread = sum(targets[12 + p] - targets[p] for p in range(4))
    if spread <= 0:
        return SNR_MIN
    if energy == 0:
        return SNR_MAX
    scale = 64 if mode == pkg.MODE_NRZ_26G else 576
    value = table_log(spread * spread * symbols * blocks) - table_log(scale * energy)
    return max(SNR_MIN, min(SNR_MAX, value))


def snr_exact(targets, mode, symbols, blocks, energy):
    """The same figure in floating point, for the tolerance check."""
    spread = sum(targets[12 + p] - targets[p] for p in range(4))
    scale = 64 if mode == pkg.MODE_NRZ_26G else 576
    return 10 * math.log10(spread * spread * symbols * blocks / (scale * energy))


class EpochCopy:
    """hrx_cfg_copy seen from one stage: the bank of the block in this cycle."""

    def __init__(self):
        self.epoch = 0
        self.cfg = pkg.cfg_default()

    def bank(self, epoch, cfg):
        return cfg if epoch != self.epoch else self.cfg

    def load(self, epoch, cfg):
        if epoch != self.epoch:
            self.cfg = cfg
            self.epoch = epoch


class Prbs:
    """Checker state of the PCS-port block stream."""

    def __init__(self):
        self.locked = 0
        self.inv = 0
        self.known = 0
        self.history = [0] * PRBS_HISTORY
        self.checked = []

    @staticmethod
    def stream(history, bits):
        """History (oldest first) followed by the block's bits."""
        return history[::-1] + list(bits)

    def step(self, bits, active, taps):
        """One block. Returns (errors, checked_locked)."""
        lost = False
        if len(self.checked) >= 2:
            was_locked, errors, count = self.checked[-2]
            lost = was_locked and 8 * errors > count
        result = (0, False)
        if not active:
            self.locked = 0
            self.known = 0
        else:
            a, b = taps
            count = len(bits)
            older = self.stream(self.history, [])
            if self.locked:
                expected = list(older)
                for _ in bits:
                    n = len(expected)
                    expected.append(expected[n - a] ^ expected[n - b] ^ self.inv)
                expected = expected[len(older):]
                errors = sum(x ^ e for x, e in zip(bits, expected))
                result = (errors, True)
                if lost:
                    self.locked = 0
                    self.known = min(count, PRBS_HISTORY)
                    self.history = self.tail(older, bits)
                else:
                    self.history = self.tail(older, expected)
            else:
                line = older + list(bits)
                first = len(older)
                marks = [line[n] ^ line[n - a] ^ line[n - b] for n in range(first, len(line))]
                if lost:
                    self.known = min(count, PRBS_HISTORY)
                else:
                    if self.known >= b and all(m == marks[0] for m in marks):
                        self.locked = 1
                        self.inv = marks[0]
                    self.known = min(self.known + count, PRBS_HISTORY)
                self.history = self.tail(older, bits)
        self.checked.append((result[1], result[0], len(bits)) if active else (False, 0, 0))
        self.checked = self.checked[-2:]
        return result

    @staticmethod
    def tail(older, bits):
        line = older + list(bits)
        return line[::-1][:PRBS_HISTORY]


class Mon:
    """hrx_mon per cycle. step() takes the inputs of one cycle and returns the
    outputs seen in that cycle, then applies the edge that ends it."""

    def __init__(self, symbols):
        self.symbols = symbols
        self.cycle = 0
        self.copy_s4 = EpochCopy()
        self.copy_port = EpochCopy()
        self.eye_line = [(0, 0, 0)] * EYE_DELAY
        self.last_sym_s4 = 0
        self.hold = 0
        self.events = {}
        self.adds = {name: {} for name, _ in COUNTERS}
        self.table_now = None
        self.eye_event_next = 0

        # Histograms
        self.ram = [[0] * HIST_BINS for _ in range(4)]
        self.pointer = 0
        self.sample = None
        self.read_sample = None
        self.sweep_start = 0
        self.read_pending = False
        self.hist_addr = 0
        self.hist_rsp = None

        # SNR
        self.qualified_s5 = (False, None, 0)
        self.window_blocks = 0
        self.energy = 0
        self.snr = 0

        # PRBS, counters and eye
        self.prbs = Prbs()
        self.dec_s56 = [None] * 4
        self.live = {name: 0 for name, _ in COUNTERS}
        self.snapshot = {name: 0 for name, _ in COUNTERS}
        self.eye_err_acc = 0
        self.eye_count_acc = 0
        self.eye_err = 0
        self.eye_count = 0
        self.eye_event = 0

        # Records for the case writers
        self.windows = []
        self.hist_reads = []

    def at(self, cycle, action):
        self.events.setdefault(cycle, []).append(action)

    def sweeping(self, cycle):
        return self.sweep_start <= cycle < self.sweep_start + HIST_BINS

    def outputs(self):
        status = dict(self.snapshot)
        status.update(prbs_lock=self.prbs.locked, snr=self.snr & 0xFFFF,
                      eye_err=self.eye_err, eye_count=self.eye_count,
                      hist_clearing=int(self.sweeping(self.cycle)),
                      hist_addr=self.hist_addr, eye_done_event=self.eye_event)
        if self.hist_rsp is None:
            rsp = dict(hist_valid=0, hist_data=None)
        else:
            rsp = dict(hist_valid=1, hist_data=self.hist_rsp)
        flat = {f"mon_csr_rsp.{name}": value for name, value in rsp.items()}
        flat.update({f"mon_csr_status.{name}": value for name, value in status.items()})
        return flat

    def step(self, inp):
        t = self.cycle
        symbols = self.symbols
        out = self.outputs()
        req = {name: inp[f"csr_mon_req.{name}"] for name, _ in REQ}
        ctrl = inp["seq_lane_ctrl"]
        cfg = inp["csr_lane_cfg"]

        # Banks of the block at s4 and of the block at the port
        side = inp["mlse_pd_side_s4"]
        bank_s4 = self.copy_s4.bank(side["epoch"], cfg)
        port_epoch = inp["out_csr_epoch"]
        bank_port = self.copy_port.bank(port_epoch, cfg)
        port_new = port_epoch != self.copy_port.epoch
        old = self.copy_port.cfg
        port_changed = port_new and (
            old["mon"]["prbs"] != cfg["mon"]["prbs"] or
            old["mon"]["prbs_raw"] != cfg["mon"]["prbs_raw"] or
            old["lane"]["mode"] != cfg["lane"]["mode"])

        eye_flag, eye_scan, eye_done = self.eye_line[0]
        qualified = bool(side["valid"] and ctrl["lock"] and not eye_flag and self.hold == 0)
        dec = [d["sym"] for d in inp["mlse_pd_dec_s4"]]
        ys = [pkg.signed(y, pkg.Y_W) for y in inp["mlse_lvl_y_s4"]]
        table = inp["lvl_csr_tbl"]
        self.table_now = table

        # Histogram sampling, read and write slots
        sweep_now = self.sweeping(t)
        self.hist_rsp = None
        if req["hist_read"]:
            self.read_pending = True
        if t % 2 == 0:
            self.read_sample = None
            if not sweep_now:
                if self.read_pending:
                    level, bin_index = self.hist_addr >> 8, self.hist_addr & 0xFF
                    self.hist_rsp = self.ram[level][bin_index]
                    self.hist_reads.append((t, self.hist_addr, self.hist_rsp))
                    self.read_pending = False
                elif self.sample is not None:
                    level, bin_index = self.sample
                    self.read_sample = (level, bin_index, self.ram[level][bin_index])
            self.sample = None
        else:
            if not sweep_now and self.read_sample is not None:
                level, bin_index, count = self.read_sample
                self.ram[level][bin_index] = min(count + 1, HIST_MAX)
            self.read_sample = None
            k = self.pointer
            self.sample = (dec[k], (ys[k] + 128) & 0xFF) if qualified else None
            self.pointer = (k + 1) % symbols
        if sweep_now:
            n = t - self.sweep_start
            for level in range(4):
                self.ram[level][n] = 0

        # SNR: block at s5 counts if qualified at s4 one cycle earlier
        # A cycle without lock empties the window that is being filled
        was_qualified, window_bank, lock_before = self.qualified_s5
        if not lock_before:
            self.at(t + 3, lambda c: self.window_clear())
        elif was_qualified and inp["lvl_seq_valid_s5"]:
            errors = [pkg.signed(e, pkg.ERR_W) for e in inp["lvl_adapt_err_s5"]]
            energy = sum(e * e for e in errors)
            self.at(t + 3, lambda c, s=energy, b=window_bank: self.window_add(c, s, b))
        self.qualified_s5 = (qualified, bank_s4, ctrl["lock"])

        # Eye scan: second slicer on the block at s4
        offset = pkg.signed(bank_s4["mon"]["lvl_offset"], pkg.Y_W)
        eye_errors = 0
        previous = self.last_sym_s4
        for k in range(symbols):
            q = previous if k == 0 else dec[k - 1]
            thresholds = [pkg.signed(table["thr"][3 * q + j], pkg.TGT_W) for j in range(3)]
            second = sum(1 for thr in thresholds if 4 * ys[k] >= thr + 4 * offset)
            eye_errors += int(second != dec[k])
        counted = bool(side["valid"] and eye_flag)
        amounts = (eye_errors, symbols) if counted else (0, 0)
        self.at(t + 3, lambda c, a=amounts, s=eye_scan, d=eye_done: self.eye_edge(a, s, d))
        if eye_done:
            self.at(t + 2, lambda c: setattr(self, "eye_event_next", 1))
        self.last_sym_s4 = dec[symbols - 1]

        # PRBS checker on the block at the port
        mode = bank_port["lane"]["mode"]
        poly = bank_port["mon"]["prbs"]
        data = inp["pcs_data"]
        delayed = self.dec_s56[0]
        if mode == pkg.MODE_NRZ_26G:
            bits = [(data >> n) & 1 for n in range(symbols)]
        elif bank_port["mon"]["prbs_raw"]:
            levels = [d["sym"] for d in delayed] if delayed is not None else [0] * symbols
            bits = []
            for s in levels:
                bits += [(s >> 1) & 1, s & 1]
        else:
            bits = [(data >> n) & 1 for n in range(2 * symbols)]
        active = bool(inp["pcs_valid"]) and poly != 0 and not port_changed
        errors, locked_check = self.prbs.step(bits, active, PRBS_TAPS.get(poly, (1, 2)))
        if locked_check:
            self.add(t + 2, "prbs_err", errors)
            self.add(t + 2, "prbs_bits", len(bits))
        self.add(t + 2, "lowconf", bin(inp["pcs_lowconf"]).count("1"))
        if inp["lvl_seq_valid_s5"]:
            self.add(t, "symerr", inp["lvl_seq_errors_s5"])
        self.dec_s56 = self.dec_s56[1:] + [inp["mlse_out_dec_s56"]]

        # Edge: counters, then the scheduled updates
        self.eye_event_next = 0
        for action in self.events.pop(t, []):
            action(t)
        for name, bits_w in COUNTERS:
            amount = self.pending_add(name, t)
            top = (1 << bits_w) - 1
            if req["cnt_snapshot"]:
                self.snapshot[name] = self.live[name]
            base = 0 if req["cnt_clear"] else self.live[name]
            self.live[name] = min(base + amount, top)
        self.eye_event = self.eye_event_next
        if req["hist_addr_write"]:
            self.hist_addr = req["hist_addr"]
        if req["hist_clear"]:
            self.sweep_start = t + 1

        # Register stages of the next cycle
        self.eye_line = self.eye_line[1:] + [(
            ctrl["eye_active"],
            int(inp["seq_csr_status"]["seq_state"] == pkg.SEQ_STATES["EYE"]),
            inp["seq_csr_status"]["eye_done_event"])]
        # Post-burst hold while the code slews back from the offset
        if eye_flag:
            self.hold = abs(pkg.signed(bank_s4["mon"]["pi_offset"], pkg.PI_W)) + 8
        elif self.hold:
            self.hold -= 1
        self.copy_s4.load(side["epoch"], cfg)
        self.copy_port.load(port_epoch, cfg)
        self.cycle += 1
        return out

    def add(self, cycle, name, amount):
        self.adds[name][cycle] = self.adds[name].get(cycle, 0) + amount

    def pending_add(self, name, cycle):
        return self.adds[name].pop(cycle, 0)

    def window_clear(self):
        self.window_blocks = 0
        self.energy = 0

    def window_add(self, cycle, energy, bank):
        limit = 1 << bank["mon"]["snr_window"]
        if self.window_blocks + 1 >= limit:
            blocks = self.window_blocks + 1
            total = (self.energy + energy) & ((1 << ENERGY_W) - 1)
            self.window_blocks = 0
            self.energy = 0
            self.window_close(cycle, blocks, total, bank["lane"]["mode"])
        else:
            self.window_blocks += 1
            self.energy = (self.energy + energy) & ((1 << ENERGY_W) - 1)

    def window_close(self, cycle, blocks, energy, mode):
        targets = [pkg.signed(v, pkg.TGT_W) for v in self.table_now["target"]]
        value = snr_estimate(targets, mode, self.symbols, blocks, energy)
        self.windows.append(dict(cycle=cycle, blocks=blocks, energy=energy, mode=mode,
                                 targets=targets, snr=value))
        self.at(cycle + 5, lambda c, v=value: setattr(self, "snr", v))

    def eye_edge(self, amounts, scan, done):
        if done:
            self.eye_err = self.eye_err_acc
            self.eye_count = self.eye_count_acc
        if not scan:
            self.eye_err_acc = 0
            self.eye_count_acc = 0
        else:
            self.eye_err_acc = min(self.eye_err_acc + amounts[0], HIST_MAX)
            self.eye_count_acc = min(self.eye_count_acc + amounts[1], HIST_MAX)
