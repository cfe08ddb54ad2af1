"""hrx_pd (sign-error Mueller-Muller terms) and hrx_lf (loop filter, PI code)."""

import pkg

PHASE_W = 27
FRAC_W = 20
EYE_SETTLE = 9
# Blocks beyond the tracking bound in one sign before TRACK takes the plain error
LIFT_RUN = 24
# Tracking lead of the 26.5625 GBd modes at 144 symbols: proportional gains
# above and below the corner, the mean's time constant (2^n blocks) and the
# limit of the led error
LEAD_HIGH = 2
LEAD_LOW = 1
LEAD_SHIFT = 4
LEAD_LIMIT = 192
LOBE_NONE, LOBE_EARLY, LOBE_LATE = 0, 1, 2


def csa_tree(operands, width):
    """3:2 counter tree in the documented order; returns (sum, carry)."""
    mask = (1 << width) - 1
    level = [v & mask for v in operands]
    while len(level) > 2:
        groups = len(level) // 3
        nxt = []
        for g in range(groups):
            a, b, c = level[3 * g:3 * g + 3]
            nxt.append(a ^ b ^ c)
            nxt.append(((a & b | a & c | b & c) << 1) & mask)
        nxt += level[3 * groups:]
        level = nxt
    while len(level) < 2:
        level.append(0)
    return level[0], level[1]


class Pd:
    def __init__(self, symbols):
        self.symbols = symbols
        self.reset()

    def reset(self):
        self.mask = pkg.cfg_default()["cdr"]["pd_mask"]
        self.cfg_epoch = 0
        self.prev_sym = 0
        self.prev_esign = 0
        self.prev_valid = 0
        self.reg = dict(side=pkg.side(0, 0, 0, 0), term_sum=0, term_carry=0,
                        count_sum=0, count_carry=0)
        self.last_total = 0
        self.last_count = 0

    def terms(self, side, dec, mask):
        halves = []
        kept = []
        prev_sym, prev_sign = self.prev_sym, -1 if self.prev_esign else 1
        for k, d in enumerate(dec):
            sym = d["sym"]
            sign = -1 if d["esign"] else 1
            term = sign * (2 * prev_sym - 3) - prev_sign * (2 * sym - 3)
            keep = side["valid"] and (mask >> (4 * prev_sym + sym)) & 1
            if k == 0 and not self.prev_valid:
                keep = 0
            halves.append(term // 2 if keep else 0)
            kept.append(1 if keep else 0)
            prev_sym, prev_sign = sym, sign
        return halves, kept

    def step(self, inp):
        outputs = dict(pd_lf_cs_s5=dict(self.reg))
        side = inp["mlse_pd_side_s4"]
        dec = inp["mlse_pd_dec_s4"]
        if side["epoch"] != self.cfg_epoch:
            mask = inp["csr_lane_cfg"]["cdr"]["pd_mask"]
            self.mask = mask
            self.cfg_epoch = side["epoch"]
        else:
            mask = self.mask
        halves, kept = self.terms(side, dec, mask)
        operands = [h + 3 for h in halves]
        operands.append((4096 - 3 * self.symbols) % 4096)
        term_sum, term_carry = csa_tree(operands, pkg.PD_W - 1)
        count_sum, count_carry = csa_tree(kept, pkg.PD_CNT_W)
        self.reg = dict(side=dict(side), term_sum=term_sum << 1, term_carry=term_carry << 1,
                        count_sum=count_sum, count_carry=count_carry)
        self.last_total = 2 * sum(halves)
        self.last_count = sum(kept)
        last = dec[-1]
        self.prev_sym = last["sym"]
        self.prev_esign = last["esign"]
        self.prev_valid = side["valid"]
        return outputs


def kick_step(slow):
    """Phase kick in phase LSBs: a quarter UI in pam4_53g, an eighth at 26.5625 GBd."""
    return 1 << (PHASE_W - 3 if slow else PHASE_W - 2)


class TrackLead:
    """Proportional error of TRACK at 26.5625 GBd, one block per call.

    The mean follows the error with a time constant of 2^LEAD_SHIFT blocks and
    is kept scaled by that, so the step is exact in phase LSBs.
    """

    def __init__(self):
        self.mean = 0

    def clear(self):
        self.mean = 0

    def update(self, error):
        self.mean += error - (self.mean >> LEAD_SHIFT)

    def step(self, error, kp_left):
        scaled = LEAD_HIGH * (error << LEAD_SHIFT) - (LEAD_HIGH - LEAD_LOW) * self.mean
        limit = LEAD_LIMIT << LEAD_SHIFT
        scaled = max(-limit, min(limit, scaled))
        return (scaled << kp_left) >> LEAD_SHIFT


def gear_shifts(cfg_cdr, gear):
    kp = cfg_cdr["kp"]
    ki = cfg_cdr["ki"]
    g = cfg_cdr["acq_gear"]
    kp_eff = min(kp, 20)
    if gear == pkg.GEAR_FREQ:
        ki_eff = min(max(ki - g, 0), 20)
    elif gear == pkg.GEAR_PHASE:
        ki_eff = min(max(ki - g // 2, 0), 20)
    else:
        ki_eff = min(ki, 20)
    return kp_eff, ki_eff


class Lf:
    def __init__(self, symbols):
        self.symbols = symbols
        self.ppm_mult = int(round(2e6 / symbols))
        block_shift = (144 // symbols).bit_length() - 1
        self.window_shift = 10 + block_shift
        self.step_shift = 19 - block_shift
        self.period_max = (1 << (8 + block_shift)) - 1
        self.period_min = 8 << block_shift
        self.vote_max = 1 << block_shift
        # The detector's steps keep freq within +/-300 ppm, the offset range
        # plus a margin, in freq LSBs of 2^-27 UI per block
        self.freq_bound = (300 * symbols * (1 << 27)) // 1000000
        # NRZ classes against a quarter of the PAM4 threshold, and against an
        # eighth where the side takes more than one vote
        self.nrz_shift = 3 if block_shift > 0 else 2
        # At 144 symbols pam4_53g classes against three quarters of the kept
        # terms, takes the gap test of pam4_26g as well and steps in PHASE
        self.full_block = block_shift == 0
        # Below 144 symbols the dead-zone test sums 2^(B+1) blocks, because a
        # single block classes as a lobe on noise too often there
        self.zone_summed = block_shift > 0
        self.zone_blocks = 1 << (block_shift + 1)
        # The lobe span and the gaps saturate at 63 blocks at 26.5625 GBd and
        # at 15 in pam4_53g
        self.run_max = 63
        self.run_fast_max = 15
        # TRACK in pam4_53g bounds the filter error to +/-128 at 144 symbols
        self.track_bound = 128 >> block_shift
        self.reset()

    def reset(self):
        default = pkg.cfg_default()
        self.cfg = dict(lane=dict(default["lane"]), cdr=dict(default["cdr"]),
                        mon=dict(default["mon"]))
        self.cfg_epoch = 0
        self.phase = 0
        self.freq = 0
        self.pi_code = 0
        self.track = 0
        self.applied = 0
        self.settle = 0
        self.hang = 0
        self.ppm = 0
        self.window_count = 0
        self.window_sum = 0
        self.mean = 0
        self.averaged = 0
        self.settled = 0
        self.lift_run = 0
        self.lift_sign = 0
        self.lead = TrackLead()
        self.fd = dict(error=0, count=0, lobe=LOBE_NONE, span=0, gap=self.run_max, quiet=0, step=0,
                       kick=0, period=0, last_period=0, down=0, active=0, armed=0,
                       vote=0, side=LOBE_NONE, done=0, last_gap=0, zone_error=0,
                       zone_count=0, zone_index=0, kicks=0, side_run=0, cut=0,
                       away=0, strong_early=0, late_seen=0, timed_late=0)

    def step(self, inp):
        sparse_out = int(self.hang != 0)
        outputs = dict(pi_code=self.pi_code, lf_lvl_sparse=sparse_out,
                       lf_seq_eye_hold_s7=int(self.applied != 0 or self.settle != 0),
                       lf_csr_status=dict(pi_code=self.pi_code, freq=self.freq,
                                          ppm=self.ppm, sparse=sparse_out))
        cs = inp["pd_lf_cs_s5"]
        ctrl = inp["seq_lane_ctrl"]
        live = inp["csr_lane_cfg"]

        # Code generator uses the copy as it stands
        generator_cfg = self.cfg
        goal = pkg.signed(generator_cfg["mon"]["pi_offset"], pkg.PI_W) if ctrl["eye_active"] else 0
        slew = generator_cfg["cdr"]["slew"]
        offset_diff = goal - self.applied
        track_diff = pkg.signed(((self.phase >> FRAC_W) - self.track) % 128, 7)
        track_limit = slew - 1 if offset_diff and slew else slew
        track_step = max(-track_limit, min(track_limit, track_diff))
        room = slew - abs(track_step)
        offset_step = max(-room, min(room, offset_diff))
        next_track = (self.track + track_step) % 128
        next_applied = self.applied + offset_step
        assert -64 <= next_applied <= 63
        next_code = (self.pi_code + track_step + offset_step) % 128
        assert next_code == (next_track + next_applied) % 128
        next_settle = EYE_SETTLE if self.applied else max(self.settle - 1, 0)
        hold = ctrl["cdr_hold"] or self.settle != 0

        # Filter stage with the block's bank
        if cs["side"]["epoch"] != self.cfg_epoch:
            block_cfg = dict(lane=dict(live["lane"]), cdr=dict(live["cdr"]), mon=dict(live["mon"]))
            self.cfg = block_cfg
            self.cfg_epoch = cs["side"]["epoch"]
        else:
            block_cfg = self.cfg
        total = pkg.signed((cs["term_sum"] + cs["term_carry"]) % (1 << pkg.PD_W), pkg.PD_W)
        count = (cs["count_sum"] + cs["count_carry"]) % (1 << pkg.PD_CNT_W)
        sparse = (not cs["side"]["valid"]) or count < block_cfg["cdr"]["min_trans"]
        error = 0 if (sparse or hold) else total
        gear = ctrl["cdr_gear"]
        kp_eff, ki_eff = gear_shifts(block_cfg["cdr"], gear)
        freq_gear = gear == pkg.GEAR_FREQ
        nrz = block_cfg["lane"]["mode"] == pkg.MODE_NRZ_26G
        slow = block_cfg["lane"]["mode"] != pkg.MODE_PAM4_53G
        count_used = count if not (sparse or hold) else 0
        # NRZ frequency acquisition opens the proportional path, and both
        # 26.5625 GBd modes open the integral path, as every mode does below
        # 144 symbols
        bounded = gear not in (pkg.GEAR_FREQ, pkg.GEAR_PHASE) and not slow
        bound = self.track_bound
        high, low = total > bound, total < -bound
        extend = self.lift_run != 0 and (low if self.lift_sign else high)
        lift = self.lift_run == LIFT_RUN and extend
        filter_error = max(-bound, min(bound, error)) if bounded and not lift else error
        if not bounded or hold:
            next_lift = (0, self.lift_sign)
        elif sparse:
            next_lift = (self.lift_run, self.lift_sign)
        elif extend:
            next_lift = (min(self.lift_run + 1, LIFT_RUN), int(low))
        else:
            next_lift = (int(high or low), int(low))
        # TRACK at 26.5625 GBd gives the proportional path a lead
        lead_gear = (gear not in (pkg.GEAR_FREQ, pkg.GEAR_PHASE) and slow
                     and self.symbols >= 144)
        if lead_gear:
            p_error_step = self.lead.step(total, FRAC_W - kp_eff)
        else:
            p_error_step = filter_error * (1 << (FRAC_W - kp_eff))
        p_step = 0 if freq_gear and nrz or sparse or hold else p_error_step
        freq_open = freq_gear and (slow or self.symbols < 144)
        i_step = 0 if freq_open else filter_error * (1 << (FRAC_W - ki_eff))
        # Phase acquisition in NRZ, and in every mode below 144 symbols,
        # integrates only blocks near a crossing until the levels adapt
        if ((nrz or self.symbols < 144) and gear == pkg.GEAR_PHASE and not ctrl["lvl_adapt"]
                and self.lobe_class(error, count_used, nrz, slow) != LOBE_NONE):
            i_step = 0
        phase_steps = gear == pkg.GEAR_PHASE and not slow and self.full_block
        f_step = self.fd["step"] if freq_gear or phase_steps else 0
        kick = kick_step(slow)
        k_step = kick if self.fd["kick"] and freq_gear and not hold else 0
        next_phase = (self.phase + self.freq + p_step + k_step) % (1 << PHASE_W)
        # A timeout turns the phase by half a UI
        if ctrl["cdr_freq_clear"]:
            next_phase ^= 1 << (PHASE_W - 1)
        if ctrl["cdr_freq_clear"]:
            next_freq = 0
        elif hold or ctrl["cdr_freq_hold"]:
            next_freq = self.freq
        else:
            next_freq = max(-(1 << 23), min((1 << 23) - 1, self.freq + i_step + f_step))

        self.fd = self.detect(error, count_used, freq_gear, nrz, hold, slow,
                              phase_gear=gear == pkg.GEAR_PHASE)

        # Readout: the mean of freq over each full window under lock but the
        # first after lock rises, and freq itself until the first mean after reset
        source = self.mean if self.averaged else self.freq
        ppm = (source * self.ppm_mult + (1 << 23)) >> 24
        self.ppm = max(-32768, min(32767, ppm))
        window = 1 << self.window_shift
        if ctrl["lock"]:
            total = self.window_sum + self.freq
            if self.window_count == window - 1:
                if self.settled:
                    self.mean = total >> self.window_shift
                    self.averaged = 1
                self.settled = 1
                total = 0
            self.window_sum = total
            self.window_count = (self.window_count + 1) % window
        else:
            self.window_sum = 0
            self.window_count = 0
            self.settled = 0
        self.hang = 8 if sparse else max(self.hang - 1, 0)
        self.phase = next_phase
        self.freq = next_freq
        self.pi_code = next_code
        self.lift_run, self.lift_sign = next_lift
        if not lead_gear or hold:
            self.lead.clear()
        elif not sparse:
            self.lead.update(total)
        self.track = next_track
        self.applied = next_applied
        self.settle = next_settle
        return outputs

    def lobe_class(self, error, count, nrz, slow=True):
        """Lobe class of this block and the one before."""
        fd = self.fd
        pair = error + fd["error"]
        pair_count = count + fd["count"]
        # NRZ has no dead zone to reject, so its lobes need only a fraction,
        # and a weak pam4_53g lobe clears three quarters at 144 symbols
        if nrz:
            pair_count >>= self.nrz_shift
        elif not slow and self.full_block:
            pair_count -= pair_count >> 2
        if pair > pair_count:
            return LOBE_EARLY
        if pair < -pair_count:
            return LOBE_LATE
        return LOBE_NONE

    def detect(self, error, count, freq_gear, nrz, hold, slow=False, phase_gear=False):
        """Rotational frequency detector, one update per cycle."""
        fd = self.fd
        lobe = self.lobe_class(error, count, nrz, slow)
        change = lobe != LOBE_NONE and fd["lobe"] != LOBE_NONE and lobe != fd["lobe"]
        # At 26.5625 GBd the lock crossing can outlast the late lobe, but it is
        # always shorter than the dead zone crossed before or after it. The
        # same holds beside a weak pam4_53g lobe at 144 symbols.
        fast_full = not slow and self.full_block
        slip = change and (fd["gap"] < fd["span"]
                           or ((slow or fast_full) and fd["gap"] < fd["last_gap"]))

        # NRZ lobe side: it turns after vote_max more votes for the new lobe
        vote = fd["vote"] + (1 if lobe == LOBE_EARLY else -1 if lobe == LOBE_LATE else 0)
        vote = max(-self.vote_max, min(self.vote_max, vote))
        side = (LOBE_EARLY if vote == self.vote_max else
                LOBE_LATE if vote == -self.vote_max else fd["side"])
        # A lobe is entered by a turn of the side into it, or by coming back
        # while the side stays after a quarter of the time being measured
        # away. Before the first rise the period counts from the start of FREQ,
        # so the time since the side turned is measured instead.
        back = side != LOBE_NONE and side == fd["side"] and lobe == side and fd["away"] > 0
        turn = fd["side"] != LOBE_NONE and side != fd["side"]
        into_late = side == LOBE_LATE and (side != fd["side"]
                                           or (back and 4 * fd["away"] >= fd["side_run"]))
        measure = fd["period"] if fd["armed"] else fd["side_run"]
        reentry = back and 4 * fd["away"] >= measure

        # The rise is an entry into the timed lobe. LATE is timed once a whole
        # UI between two entries into LATE passes without a strong EARLY pair.
        switch = into_late and not fd["timed_late"] and fd["late_seen"] and not fd["strong_early"]
        timed = LOBE_LATE if fd["timed_late"] else LOBE_EARLY

        # A turn after a side shorter than an eighth of the period is noise
        rise = (side == timed and (reentry or (turn and 8 * fd["side_run"] >= fd["period"]))
                and fd["period"] >= self.period_min
                and 4 * fd["period"] >= fd["last_period"])
        active = freq_gear and not hold
        entry = active and not fd["active"]
        measured = rise and fd["armed"] and not entry
        pam4_rule = (freq_gear or (phase_gear and fast_full)) and not nrz
        nrz_rule = freq_gear and nrz

        result = dict(fd)
        run_max = self.run_max if slow else self.run_fast_max
        if lobe != LOBE_NONE:
            if lobe == fd["lobe"]:
                result["span"] = min(fd["span"] + fd["gap"] + 1, run_max)
            else:
                result["span"] = 1
            result["lobe"] = lobe
            result["gap"] = 0
        else:
            result["gap"] = min(fd["gap"] + 1, run_max)

        # Slip period, NRZ direction and the last gap, cleared when an
        # acquisition starts. The first rise after that only starts the count.
        if change and not entry:
            result["last_gap"] = fd["gap"]
        if entry:
            result["last_gap"] = 0
            result["down"] = 0
            result["last_period"] = 0
            result["period"] = 0
        elif switch:
            result["period"] = 0
        elif rise:
            if measured:
                # After a cut at the bound the period says nothing of the direction
                turn_back = fd["period"] < fd["last_period"] and not fd["cut"]
                result["down"] = fd["down"] ^ int(turn_back)
                result["last_period"] = fd["period"]
            result["period"] = 0
        else:
            result["period"] = min(fd["period"] + 1, self.period_max)
        result["armed"] = int(not entry and (fd["armed"] or rise or switch))
        result["active"] = int(active)
        result["vote"] = vote
        result["side"] = side
        result["side_run"] = 0 if side != fd["side"] else min(fd["side_run"] + 1, self.period_max)
        result["away"] = (0 if lobe != LOBE_NONE and lobe == side else
                          min(fd["away"] + 1, self.period_max))
        strong = error + fd["error"] > count + fd["count"]
        result["strong_early"] = int(not entry and not into_late and (fd["strong_early"] or strong))
        result["late_seen"] = int(not entry and (fd["late_seen"] or into_late))
        result["timed_late"] = int(not entry and (fd["timed_late"] or switch))
        result["done"] = int(not entry and (fd["done"] or fd["period"] == self.period_max))
        stepped = measured and not fd["done"] and fd["period"] != self.period_max

        # The NRZ step is 2^(26 - floor(log2 P)) for a UI slipped in P blocks,
        # with floor(log2 P) taken as at least 4
        if pam4_rule and slip:
            step = (1 if lobe == LOBE_EARLY else -1) << self.step_shift
        elif nrz_rule and stepped:
            size = 1 << (26 - max(4, fd["period"].bit_length() - 1))
            step = -size if result["down"] else size
        else:
            step = 0
        # A step past the bound stops at it, and turns the NRZ direction back
        bound = self.freq_bound
        cut = False
        if step > 0 and self.freq + step > bound:
            step = max(bound - self.freq, 0)
            result["down"] = 0 if entry else 1
            cut = True
        elif step < 0 and self.freq + step < -bound:
            step = min(-bound - self.freq, 0)
            result["down"] = 0
            cut = True
        result["step"] = step
        if entry:
            result["cut"] = 0
        elif cut:
            result["cut"] = 1
        elif measured:
            result["cut"] = 0
        # Dead-zone test, on the block's own class at 144 symbols
        zone_error = fd["zone_error"] + error
        zone_count = fd["zone_count"] + count
        zone_end = fd["zone_index"] == self.zone_blocks - 1
        zone_lobe = zone_end and abs(zone_error) > zone_count
        quiet_lobe = zone_lobe if self.zone_summed else lobe != LOBE_NONE
        result["zone_error"] = 0 if zone_end else zone_error
        result["zone_count"] = 0 if zone_end else zone_count
        result["zone_index"] = (fd["zone_index"] + 1) % self.zone_blocks

        # Below 144 symbols an acquisition kicks at most four times
        spent = self.zone_summed and fd["kicks"] == 4
        result["kick"] = int(freq_gear and not nrz and not hold and not quiet_lobe
                             and fd["quiet"] == 63 and not spent)
        result["kicks"] = 0 if entry else fd["kicks"] + result["kick"]
        if quiet_lobe or hold or not freq_gear:
            result["quiet"] = 0
        else:
            result["quiet"] = (fd["quiet"] + 1) % 64
        result["error"] = error
        result["count"] = count
        return result
