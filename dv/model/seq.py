"""hrx_seq: start-up climb, lock monitor, watchdog and eye scan."""

import copy

import pkg

S = pkg.SEQ_STATES
CLIMB = [S["FREQ"], S["PHASE"], S["ADAPT_LVL"], S["ADAPT_FFE"], S["ADAPT_TGT"], S["DETECT"]]
LOCKED_STATES = [S["LOCKED"], S["EYE"]]

# Level use of a window: every level in use takes at least 1/16 (PAM4) or
# 1/8 (NRZ) of the decisions (doc/interface.rst, Lock criteria)
USE_SHIFT_PAM4 = 4
USE_SHIFT_NRZ = 3

# hrx_lf copies the bank at s5, four cycles after the sequencer at s1, and a
# scan's first burst waits for it. The leading gap is at least three cycles.
COPY_LAG = 4
LEAD_MIN = COPY_LAG - 1


def ctrl_of(state, burst):
    row = dict(cdr_gear=pkg.GEAR_FREQ, cdr_hold=0, cdr_freq_hold=0, cdr_freq_clear=0,
               tiadc_adapt=0, lvl_adapt=0, ffe_adapt=0, tgt_adapt=0, detect_en=0, lock=0,
               eye_active=0, ffe_coarse=0)
    if state in (S["RESET"], S["WAIT_SD"]):
        row.update(cdr_hold=1, cdr_freq_hold=1)
    elif state == S["TIMEOUT"]:
        row.update(cdr_hold=1, cdr_freq_hold=1, cdr_freq_clear=1)
    elif state == S["FREQ"]:
        pass
    elif state in (S["PHASE"], S["ADAPT_LVL"], S["ADAPT_FFE"], S["ADAPT_TGT"]):
        row.update(cdr_gear=pkg.GEAR_PHASE, tiadc_adapt=1,
                   lvl_adapt=int(state >= S["ADAPT_LVL"]),
                   ffe_adapt=int(state >= S["ADAPT_FFE"]),
                   tgt_adapt=int(state >= S["ADAPT_TGT"]),
                   ffe_coarse=int(state >= S["ADAPT_FFE"]))
    elif state in (S["DETECT"], S["LOCKED"]):
        row.update(cdr_gear=pkg.GEAR_TRACK, tiadc_adapt=1, lvl_adapt=1, ffe_adapt=1,
                   tgt_adapt=1, detect_en=1, lock=int(state == S["LOCKED"]))
    elif state == S["EYE"]:
        row.update(cdr_gear=pkg.GEAR_TRACK, cdr_hold=burst, detect_en=1, lock=1,
                   eye_active=burst)
    return row


class Seq:
    def __init__(self):
        self.reset()

    def reset(self):
        self.cfg = pkg.cfg_default()
        self.cfg_epoch = 0
        self.state = S["RESET"]
        self.sync = [0, 0]
        self.sd_run = 0
        self.present_prev = 0
        self.state_count = 0
        self.wd_run = 0
        self.wd_count = 0
        self.win_count = 0
        self.err_sum = 0
        self.level_sum = [0] * 4
        self.near_sum = 0
        self.spacing_bad = 0
        self.good_run = 0
        self.bad_run = 0
        self.windows = 0
        self.burst = 0
        self.eye_count = 0
        self.dwell = 0
        self.request = 0
        self.copy_age = COPY_LAG - 1
        self.timeout_flag = 0
        self.fall = 0
        self.events = dict(lock_event=0, lol_event=0, los_event=0, timeout_event=0,
                           eye_done_event=0)

    def outputs(self):
        ctrl = ctrl_of(self.state, self.burst)
        status = dict(lock=ctrl["lock"], sigdet=self.present_prev, timeout=self.timeout_flag,
                      eye_active=ctrl["eye_active"], seq_state=self.state, **self.events)
        # A climb after a loss of lock, a loss of signal or a timeout reloads
        # the adapted state in every FREQ cycle
        reload = int(self.state == S["FREQ"] and self.fall)
        return dict(seq_lane_ctrl=ctrl, seq_lane_reload=reload, seq_csr_status=status)

    def step(self, inp):
        outputs = self.outputs()
        cfg = self.cfg["seq"]
        mon = self.cfg["mon"]
        incoming = inp["csr_lane_cfg"]
        load = inp["tiadc_seq_side_s1"]["epoch"] != self.cfg_epoch
        state = self.state

        # Signal detect
        synced = self.sync[1]
        raw = synced and inp["adc_valid"]
        present = bool(raw and self.sd_run + 1 >= cfg["sd_debounce"])

        # Lock monitor evaluation
        monitoring = state in (S["DETECT"], S["LOCKED"])
        window_end = False
        good = False
        total = 0
        if monitoring:
            e = inp["lvl_seq_errors_s5"] if inp["lvl_seq_valid_s5"] else 0
            total = min(self.err_sum + e, (1 << 17) - 1)
            window_end = self.win_count >= (1 << cfg["lock_window"]) - 1
            levels = inp["lvl_seq_levels_s5"] if inp["lvl_seq_valid_s5"] else [0] * 4
            level_sum = [s + n for s, n in zip(self.level_sum, levels)]
            used = sum(level_sum)
            if self.cfg["lane"]["mode"] == pkg.MODE_NRZ_26G:
                rare = any(level_sum[a] << USE_SHIFT_NRZ < used for a in (0, 3))
            else:
                rare = any(n << USE_SHIFT_PAM4 < used for n in level_sum)
            near_sum = self.near_sum + (inp["lvl_seq_near_s5"] if inp["lvl_seq_valid_s5"] else 0)
            marginal = near_sum << cfg["lock_margin"] > used
            spacing_bad = self.spacing_bad or not inp["lvl_seq_spacing_ok"]
            good = total <= cfg["lock_limit"] and not rare and not marginal and not spacing_bad

        # Eye scan evaluation: a gap ends once it is long enough, hrx_lf has
        # released the loop and, before the first burst, its copy holds the bank
        leading = self.dwell == 0
        gap_long = self.eye_count + 1 >= mon["burst"] and (
            not leading or self.eye_count + 1 >= LEAD_MIN)
        copies_ready = not load and self.copy_age >= COPY_LAG - 1
        gap_end = gap_long and not inp["lf_seq_eye_hold_s7"] and (not leading or copies_ready)
        scan_done = False
        if state == S["EYE"] and not self.burst:
            scan_done = gap_end and self.dwell >= max(mon["dwell"], 1)

        climbing = state in CLIMB
        locked = state in LOCKED_STATES
        watchdog_expired = self.wd_run and self.wd_count + 1 >= cfg["watchdog"]
        # After a bad window in DETECT, lock waits until TA blocks have passed
        # since the last one ended
        settled = self.good_run == self.windows or self.state_count + 1 >= cfg["t_adapt"]
        lock_found = (state == S["DETECT"] and window_end and good
                      and self.good_run + 1 >= cfg["lock_good"] and settled)
        detect_out = state == S["DETECT"] and window_end and not lock_found and self.windows == 15
        restart = (climbing or locked) and load and pkg.cfg_restarts(self.cfg, incoming)
        clearing = load and not incoming["mon"]["eye_en"]

        nxt = None
        cause = None
        if state in (S["RESET"], S["TIMEOUT"]):
            nxt = S["WAIT_SD"]
        elif watchdog_expired or detect_out:
            nxt, cause = S["TIMEOUT"], "timeout"
        elif (climbing or locked) and not present:
            nxt, cause = S["WAIT_SD"], "los"
        elif restart:
            nxt = S["FREQ"]
        elif state == S["WAIT_SD"]:
            if present:
                nxt = S["FREQ"]
        elif state in (S["FREQ"], S["PHASE"], S["ADAPT_LVL"], S["ADAPT_FFE"], S["ADAPT_TGT"]):
            timer = dict([(S["FREQ"], cfg["t_freq"]), (S["PHASE"], cfg["t_phase"])]).get(
                state, cfg["t_adapt"])
            if self.state_count + 1 >= timer:
                nxt = state + 1
        elif state == S["DETECT"]:
            if lock_found:
                nxt, cause = S["LOCKED"], "lock"
        elif state == S["LOCKED"]:
            if window_end and not good and self.bad_run + 1 >= cfg["lock_fail"]:
                nxt, cause = S["FREQ"], "lol"
            elif self.request and not clearing:
                nxt = S["EYE"]
        elif state == S["EYE"]:
            if clearing:
                nxt = S["LOCKED"]
            elif scan_done:
                nxt, cause = S["LOCKED"], "eye_done"
        transition = nxt is not None
        new_state = nxt if transition else state

        # Watchdog
        if transition and nxt == S["FREQ"] and not self.wd_run:
            self.wd_run, self.wd_count = 1, 0
        elif transition and ((nxt == S["LOCKED"] and state == S["DETECT"]) or nxt == S["TIMEOUT"]):
            self.wd_run, self.wd_count = 0, 0
        elif self.wd_run:
            self.wd_count = min(self.wd_count + 1, (1 << 24) - 1)

        # Lock monitor registers
        if transition or not monitoring:
            self.win_count = self.err_sum = self.good_run = self.bad_run = self.windows = 0
            self.level_sum = [0] * 4
            self.near_sum = 0
            self.spacing_bad = 0
        elif window_end:
            self.win_count = 0
            self.err_sum = 0
            self.level_sum = [0] * 4
            self.near_sum = 0
            self.spacing_bad = 0
            if good:
                self.good_run = min(self.good_run + 1, 15)
                self.bad_run = 0
            else:
                self.bad_run = min(self.bad_run + 1, 15)
                self.good_run = 0
            self.windows = min(self.windows + 1, 15)
        else:
            self.win_count = min(self.win_count + 1, (1 << 16) - 1)
            self.err_sum = total
            self.level_sum = level_sum
            self.near_sum = near_sum
            self.spacing_bad = int(spacing_bad)

        # Eye-scan registers, a scan opens with a settle gap
        if transition:
            self.burst, self.eye_count, self.dwell = 0, 0, 0
        elif state == S["EYE"]:
            if self.burst:
                self.dwell = min(self.dwell + 1, 65535)
                if self.eye_count + 1 >= mon["burst"] or self.dwell >= mon["dwell"]:
                    self.burst, self.eye_count = 0, 0
                else:
                    self.eye_count += 1
            elif gap_end:
                self.burst, self.eye_count = 1, 0
            elif not gap_long:
                self.eye_count += 1
            self.eye_count &= 0xFF
        self.copy_age = 0 if load else min(self.copy_age + 1, COPY_LAG - 1)

        # Eye-scan request
        if load and incoming["mon"]["eye_en"] and not self.cfg["mon"]["eye_en"]:
            self.request = 1
        elif clearing or (transition and nxt == S["EYE"]):
            self.request = 0

        # State count, status and events
        restart_count = transition or (state == S["DETECT"] and window_end and not good)
        self.state_count = 0 if restart_count else min(self.state_count + 1, (1 << 20) - 1)
        self.events = dict(
            lock_event=int(cause == "lock"), lol_event=int(cause == "lol"),
            los_event=int(cause == "los"), timeout_event=int(cause == "timeout"),
            eye_done_event=int(cause == "eye_done"))
        if cause in ("lol", "los", "timeout"):
            self.fall = 1
        elif transition and nxt == S["PHASE"]:
            self.fall = 0
        if cause == "timeout":
            self.timeout_flag = 1
        elif cause == "lock":
            self.timeout_flag = 0
        self.state = new_state
        self.present_prev = int(present)
        self.sd_run = min(self.sd_run + 1, 65535) if raw else 0
        self.sync = [inp["sigdet_async"], self.sync[0]]
        if load:
            self.cfg = copy.deepcopy(incoming)
            self.cfg_epoch = inp["tiadc_seq_side_s1"]["epoch"]
        return outputs
