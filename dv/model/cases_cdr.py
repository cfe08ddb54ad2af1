"""Stimulus and vectors for hrx_pd and hrx_lf."""

import numpy as np

import cases_seq
import harness
import pkg
import stim
from cdr import Lf, Pd


def pd_ports(symbols):
    inputs = [("mlse_pd_side_s4", pkg.SIDE),
              ("mlse_pd_dec_s4", pkg.Array(pkg.DEC, symbols)),
              ("csr_lane_cfg", pkg.CFG)]
    outputs = [("pd_lf_cs_s5", pkg.PD_CS)]
    return inputs, outputs


def lf_ports():
    inputs = [("pd_lf_cs_s5", pkg.PD_CS), ("csr_lane_cfg", pkg.CFG),
              ("seq_lane_ctrl", pkg.SEQ_CTRL)]
    outputs = [("pi_code", pkg.PI_W), ("lf_lvl_sparse", 1), ("lf_seq_eye_hold_s7", 1),
               ("lf_csr_status", pkg.CDR_STATUS)]
    return inputs, outputs


def random_decisions(rng, symbols, nrz=False, run=False):
    syms = rng.integers(0, 4, symbols)
    if nrz:
        syms = 3 * (syms >> 1)
    if run:
        syms[:] = syms[0]
    signs = rng.integers(0, 2, symbols)
    low = rng.integers(0, 2, symbols)
    return [dict(sym=int(a), esign=int(b), lowconf=int(c)) for a, b, c in zip(syms, signs, low)]


def pd_build(symbols, cycles, seed, commits, invalid=(), nrz_from=None, runs=()):
    rng = np.random.default_rng(seed)
    schedule = stim.Schedule(commits, 1)
    sides = stim.sidebands(cycles, seed, invalid=invalid)
    out = []
    for t in range(cycles):
        cfg, _, epoch = schedule.at(t)
        nrz = nrz_from is not None and t >= nrz_from
        dec = random_decisions(rng, symbols, nrz=nrz, run=t in runs)
        out.append(dict(mlse_pd_side_s4=dict(sides[t], epoch=epoch),
                        mlse_pd_dec_s4=dec, csr_lane_cfg=cfg))
    return out


def pd_cases(symbols):
    return {
        "default": pd_build(symbols, 60, 41, {}, invalid=[(20, 22)]),
        "masks": pd_build(symbols, 100, 42,
                          {10: dict(cdr=dict(pd_mask=0xFFFF)),
                           30: dict(cdr=dict(pd_mask=0x0000)),
                           50: dict(cdr=dict(pd_mask=0x1248)),
                           70: dict(cdr=dict(pd_mask=0x8421))},
                          invalid=[(31, 33), (60, 61)], runs={5, 6, 80}),
        "nrz": pd_build(symbols, 60, 43, {5: dict(lane=dict(mode=pkg.MODE_NRZ_26G),
                                                  cdr=dict(pd_mask=0x1008))},
                        nrz_from=5, invalid=[(40, 41)]),
    }


def cs_value(rng, total, count, side):
    mask13 = (1 << pkg.PD_W) - 1
    part = int(rng.integers(0, 1 << pkg.PD_W)) & ~1
    carry = (total - part) & mask13
    cpart = int(rng.integers(0, 1 << pkg.PD_CNT_W))
    ccarry = (count - cpart) & ((1 << pkg.PD_CNT_W) - 1)
    return dict(side=side, term_sum=part, term_carry=carry,
                count_sum=cpart, count_carry=ccarry)


def lf_build(symbols, cycles, seed, commits, ctrl, totals, counts, invalid=()):
    rng = np.random.default_rng(seed)
    schedule = stim.Schedule(commits, 1)
    sides = stim.sidebands(cycles, seed, invalid=invalid)
    out = []
    for t in range(cycles):
        cfg, _, epoch = schedule.at(t)
        side = dict(sides[t], epoch=epoch)
        out.append(dict(pd_lf_cs_s5=cs_value(rng, totals(t, rng), counts(t, rng), side),
                        csr_lane_cfg=cfg, seq_lane_ctrl=ctrl(t)))
    return out


def lf_cases(symbols):
    top = 6 * symbols
    result = {}
    result["track"] = lf_build(
        symbols, 200, 51, {},
        lambda t: pkg.seq_ctrl(cdr_gear=pkg.GEAR_TRACK),
        lambda t, rng: 2 * int(rng.integers(-40, 60)),
        lambda t, rng: int(rng.integers(0, symbols)) if t % 17 == 3 else symbols // 2,
        invalid=[(30, 33)])

    # Runs beyond the tracking bound. Runs as long as the limit cycle's keep
    # the bound, a longer one lifts it, and a block inside the bound, a hold,
    # the PHASE gear or pam4_26g ends it, while a sparse block does not.
    bound = 128 >> ((144 // symbols).bit_length() - 1)
    signs = [1] * 20 + [-1] * 18 + [1] * 40 + [0] + [-1] * 30 + [1] * 32 + [-1] * 35 + [1] * 40

    def run_ctrl(t):
        return pkg.seq_ctrl(cdr_gear=pkg.GEAR_PHASE if 150 <= t < 153 else pkg.GEAR_TRACK,
                            cdr_hold=int(t == 120))

    def run_total(t, rng):
        size = int(rng.integers(bound // 2 + 1, 3 * bound // 2))
        return 2 * signs[t] * size if signs[t] else 2 * int(rng.integers(-bound // 2, bound // 2))

    result["track_lift"] = lf_build(
        symbols, len(signs), 59, {190: dict(lane=dict(mode=pkg.MODE_PAM4_26G))},
        run_ctrl, run_total, lambda t, rng: 0 if 90 <= t < 93 else symbols // 2)

    # Lead of TRACK at 26.5625 GBd: a swinging error in both modes, with sparse
    # blocks, a hold, the PHASE gear and gear value 3, then pam4_53g without it
    def lead_ctrl(t):
        gear = pkg.GEAR_PHASE if 60 <= t < 64 else 3 if 90 <= t < 100 else pkg.GEAR_TRACK
        return pkg.seq_ctrl(cdr_gear=gear, cdr_hold=int(140 <= t < 144))

    def lead_total(t, rng):
        swing = top // 3 if (t // 25) % 2 else -top // 4
        return 2 * (int(rng.integers(-top // 8, top // 8)) + swing // 2)

    result["track_lead"] = lf_build(
        symbols, 260, 60,
        {1: dict(lane=dict(mode=pkg.MODE_PAM4_26G), cdr=dict(kp=5, slew=15)),
         120: dict(lane=dict(mode=pkg.MODE_NRZ_26G)), 200: dict(lane=dict(mode=pkg.MODE_PAM4_53G))},
        lead_ctrl, lead_total,
        lambda t, rng: 0 if t % 13 == 5 else symbols // 2)

    # Acquisition gears, holds and fast gains drive the code round the wrap
    def gears(t):
        if t < 40:
            return pkg.seq_ctrl(cdr_gear=pkg.GEAR_FREQ, cdr_hold=int(t < 5), cdr_freq_hold=int(t < 5))
        if t < 80:
            return pkg.seq_ctrl(cdr_gear=pkg.GEAR_PHASE, cdr_freq_hold=int(60 <= t < 64))
        if t < 120:
            return pkg.seq_ctrl(cdr_gear=3)
        return pkg.seq_ctrl(cdr_gear=pkg.GEAR_TRACK, cdr_hold=int(150 <= t < 155))
    result["gears"] = lf_build(
        symbols, 200, 52,
        {2: dict(cdr=dict(kp=2, ki=6, acq_gear=4, slew=5)),
         100: dict(cdr=dict(kp=0, ki=25, acq_gear=15, slew=15, min_trans=255)),
         130: dict(cdr=dict(kp=31, ki=3, acq_gear=1, slew=1, min_trans=0))},
        gears,
        lambda t, rng: 2 * int(rng.integers(-top // 2, top // 2 + 1)),
        lambda t, rng: int(rng.integers(0, 2 * symbols)))

    # Frequency integrator saturation both ways, slew 0, ppm readout limits,
    # and the sequencer's clear after a timeout at the high rail and on the
    # way down
    def saturate(t):
        if t in (40, 41, 62):
            return pkg.seq_ctrl(cdr_gear=pkg.GEAR_FREQ, cdr_hold=1, cdr_freq_hold=1,
                                cdr_freq_clear=1)
        return pkg.seq_ctrl(cdr_gear=pkg.GEAR_TRACK)
    result["saturate"] = lf_build(
        symbols, 160, 53,
        {1: dict(cdr=dict(kp=20, ki=0, acq_gear=0, slew=15, min_trans=1)),
         90: dict(cdr=dict(slew=0)), 110: dict(cdr=dict(slew=7))},
        saturate,
        lambda t, rng: (2 * (top // 2) if t < 45 else -2 * (top // 2)),
        lambda t, rng: symbols)

    # Eye-scan offset in and out through the slew clamp
    def eye(t):
        return pkg.seq_ctrl(cdr_gear=pkg.GEAR_TRACK, eye_active=int(20 <= t < 40 or 70 <= t < 75),
                            cdr_hold=int(20 <= t < 40 or 70 <= t < 75))
    result["eye"] = lf_build(
        symbols, 120, 54,
        {2: dict(mon=dict(pi_offset=-40), cdr=dict(slew=6)),
         60: dict(mon=dict(pi_offset=63)), 90: dict(mon=dict(pi_offset=-64), cdr=dict(slew=3))},
        eye,
        lambda t, rng: 2 * int(rng.integers(-20, 30)),
        lambda t, rng: 40)
    result["eye_wrap"] = eye_wrap(symbols)

    # The sequencer's schedule for scans committed in one go
    for name, (cycles, seed, commits) in cases_seq.one_commit_scans().items():
        result[name] = cases_seq.eye_loop(symbols, cycles, seed, commits)[1]
    result["acquire"] = acquire(symbols)
    result["acquire_nrz"] = acquire_nrz(symbols)
    result["readout"] = readout(symbols)
    return result


def readout(symbols):
    """Readout windows: a dropped window, the settling window after lock, a
    full window at the high rail, one near zero across an eye-scan hold, and
    the mean held while lock is low."""
    window = 1 << Lf(symbols).window_shift
    rail = 113 + window
    swing = rail + window
    cycles = swing + window + 60

    def locked(t):
        return 10 <= t < 110 or 113 <= t < cycles - 50 or cycles - 30 <= t

    def ctrl(t):
        hold = swing + 100 <= t < swing + 140
        return pkg.seq_ctrl(cdr_gear=pkg.GEAR_TRACK, lock=int(locked(t)), cdr_hold=int(hold),
                            eye_active=int(hold))

    # Two large negative totals bring freq from the rail to near zero
    def totals(t, rng):
        if t < swing:
            return 2 * int(rng.integers(0, 3 * symbols))
        if t < swing + 2:
            return -64
        return 2 * int(rng.integers(-symbols, symbols + 1))

    commits = {1: dict(cdr=dict(kp=12, ki=4, slew=8)), swing + 2: dict(cdr=dict(ki=14))}
    return lf_build(symbols, cycles, 60, commits, ctrl, totals, lambda t, rng: symbols // 2)


def eye_wrap(symbols):
    """Eye-scan offsets at the ends of the range with the phase running."""
    bursts = [(20, 36, 1), (60, 76, 1), (90, 101, 0), (130, 146, 1), (160, 171, 1),
              (185, 201, 1), (235, 251, 1), (270, 271, 1), (280, 283, 0)]

    def burst(t):
        return next((hold for start, end, hold in bursts if start <= t < end), None)

    def ctrl(t):
        hold = burst(t)
        return pkg.seq_ctrl(cdr_gear=pkg.GEAR_TRACK, eye_active=int(hold is not None),
                            cdr_hold=int(bool(hold)))

    # A fast integral gain sets freq near +3.75 and later -3.75 codes per block
    def totals(t, rng):
        if t == 4:
            return 30
        if t == 124:
            return -60
        if t < 12 or 118 <= t < 130:
            return 0
        return 2 * int(rng.integers(-10, 11))

    commits = {1: dict(cdr=dict(kp=8, ki=3, slew=8), mon=dict(pi_offset=-64)),
               10: dict(cdr=dict(ki=16)),
               50: dict(mon=dict(pi_offset=63)),
               85: dict(mon=dict(pi_offset=61)),
               121: dict(cdr=dict(ki=3)),
               126: dict(cdr=dict(ki=16), mon=dict(pi_offset=62)),
               150: dict(mon=dict(pi_offset=-64)),
               180: dict(cdr=dict(slew=4)),
               203: dict(cdr=dict(slew=0)),
               212: dict(cdr=dict(slew=1)),
               230: dict(cdr=dict(slew=8)),
               242: dict(mon=dict(pi_offset=-30)),
               262: dict(mon=dict(pi_offset=50))}
    return lf_build(symbols, 320, 59, commits, ctrl, totals, lambda t, rng: symbols // 2)


def acquire(symbols):
    """Frequency detector: lobes, slips, kicks, holds and gear changes."""
    c = symbols // 2
    big = 3 * c
    script = []

    # A hold in FREQ comes with freq_hold, as the sequencer's waiting states
    # give it, because hold alone there is the clear after a timeout
    def add(pattern, gear=pkg.GEAR_FREQ, hold=0, freq_hold=None, count=c):
        if freq_hold is None:
            freq_hold = hold
        for mark in pattern:
            total = dict(E=big, L=-big, e=c + 2, l=-c - 2, p=c, m=-c, o=0)[mark]
            script.append((total, count, gear, hold, freq_hold))

    # Held start, then slips each way and a crossing of the dead zone
    add("EELL", hold=1, freq_hold=1)
    add("LLLoE" + "oo" + "EEEooL" + "oooo")
    add("LLoooooooooooooooooEE" + "ooo")

    # Threshold hits: a pair equal to the count sum is no lobe
    add("pppeoo" + "mmmlooo" + "ppep" + "mmlm" + "oooo")

    # Long lobes saturate the span, long gaps the gap
    add("E" * 66 + "oL" + "o" * 4 + "L" * 64 + "ooE" + "o" * 66 + "L")

    # Quiet stretches: kicks at 64, a hold and a gear change restart the count
    add("o" * 70)
    add("o" * 30)
    add("oo", hold=1)
    add("o" * 66)
    add("o" * 20, gear=pkg.GEAR_PHASE)
    add("o" * 64)
    add("o" * 3, gear=pkg.GEAR_FREQ, hold=1)
    add("o" * 65)

    # Slips in other gears, at a gear change, under holds and in sparse blocks
    add("LLLo")
    add("E", gear=pkg.GEAR_PHASE)
    add("LLLoE")
    add("oo", gear=pkg.GEAR_TRACK)
    add("EEEoL", gear=3)
    add("LLLoE", freq_hold=1)
    add("ooEEEoL")
    add("Loo", count=3)
    add("LLoE")
    add("E", hold=1)
    add("EEoLo")

    # Mixed traffic with sparse blocks and both signs sustained
    rng = np.random.default_rng(55)
    for _ in range(60):
        mark = "ELelpmo"[int(rng.integers(0, 7))]
        run = int(rng.integers(1, 6))
        count = c if rng.random() < 0.8 else int(rng.integers(0, 2 * c))
        gear = pkg.GEAR_FREQ if rng.random() < 0.85 else pkg.GEAR_PHASE
        add(mark * run, gear=gear, hold=int(rng.random() < 0.05), count=count)
    mixed_end = len(script)
    commits = {mixed_end // 2: dict(cdr=dict(kp=6, acq_gear=4))}

    # The block added last is at s5 in the commit cycle, so it still runs on the old bank
    def commit(mode):
        commits[len(script) - 1] = dict(lane=dict(mode=mode))

    # pam4_26g: slips step freq, lobes leave it alone in FREQ, move it in
    # PHASE at 144 symbols only, and a quiet stretch kicks by an eighth of a UI
    commit(pkg.MODE_PAM4_26G)
    add("LLLoE" + "EEEoL" + "ppeemmll")
    add("EEeLLl", gear=pkg.GEAR_PHASE)
    add("o" * 66)
    add("o" * 3, hold=1)
    add("EEE" + "o" * 65)

    # A change whose gap outlasts the lobe before it still slips when the gap
    # before the last change was longer, both ways
    slow_slips = "EEEE" + "o" * 8 + "LL" + "oooo" + "E" + "ooo" + "LLLL" + "o" * 8 + "EE" + "oooo" + "L"
    add(slow_slips)

    # Both gaps of a slipped UI can pass 15 blocks
    add("EEE" + "o" * 20 + "LL" + "o" * 18 + "E")

    # Kicks due on the last block of one rate land on the first of the other
    commit(pkg.MODE_PAM4_53G)
    add("o" * 10 + "E" + "o" * 65)
    commit(pkg.MODE_PAM4_26G)
    add("o" * 10 + "LLLoE" + "o" * 4)
    commit(pkg.MODE_PAM4_53G)
    add("o" * 4)

    # pam4_53g keeps the span test alone
    add(slow_slips)

    cycles = len(script)
    return lf_build(
        symbols, cycles, 56, commits,
        lambda t: pkg.seq_ctrl(cdr_gear=script[t][2], cdr_hold=script[t][3],
                               cdr_freq_hold=script[t][4]),
        lambda t, rng: script[t][0], lambda t, rng: script[t][1],
        invalid=[(mixed_end - 40, mixed_end - 37)])


def acquire_nrz(symbols):
    """NRZ slip-rate rule in nrz_26g, across mode commits both ways."""
    c = symbols // 2
    big = 3 * c
    script = []
    commits = {}

    def add(pattern, gear=pkg.GEAR_FREQ, hold=0, count=c, level=0):
        for mark in pattern:
            total = dict(E=big, L=-big, e=c + 2, l=-c - 2, p=c, m=-c, o=0, s=2, n=-2,
                         w=2 * (c // 8), v=-2 * (c // 8))[mark]
            script.append((total, count, gear, hold, level))

    # The block added last is at s5 in the commit cycle, so it still runs on the old bank
    def commit(mode, **cdr):
        change = dict(lane=dict(mode=mode))
        if cdr:
            change["cdr"] = cdr
        commits[len(script) - 1] = change

    nrz = pkg.MODE_NRZ_26G
    pam4 = pkg.MODE_PAM4_53G

    # Sustained slips of both signs and quiet stretches in NRZ
    add("oo")
    commit(nrz)
    add(("LLLoE" + "EEEoL") * 4)
    add("LLLLEEEE" + "EEEELLLL" + "LoE" * 6 + "EoL" * 6)
    add("pppeoo" + "mmmlooo" + "eLeLlElE")
    add("o" * 140)
    add("LLLoE", gear=pkg.GEAR_PHASE)

    # PHASE integrates only blocks near a crossing, and TRACK every block.
    # A pair at a quarter of its kept terms is a lobe at 16 symbols only.
    add("sonos" + "EEEE" + "soon" + "LLL" + "nsnon" + "pppp" + "ssss", gear=pkg.GEAR_PHASE)
    add("wwwwoo" + "vvvvoo", gear=pkg.GEAR_PHASE)
    add("sonos" + "EE" + "nn", gear=pkg.GEAR_TRACK)

    # Once the levels adapt, PHASE integrates the lobes as well
    add("sonos" + "EEEE" + "soon" + "LLL" + "wwwwoo" + "vvvv", gear=pkg.GEAR_PHASE, level=1)
    add("EEoLL", gear=pkg.GEAR_PHASE)
    add("o" * 70, hold=1)
    add("o" * 70)

    # Rises spaced 20, 12, 12, 30 and 8 blocks apart, then fd_period held at 255
    for gap in (17, 9, 9, 27, 5):
        add("LoE" + "o" * gap)
    add("o" * 300 + "LoE" + "o" * 297 + "LoE")
    add("o" * 97 + "LoE" + "o" * 40)

    # Rises outside FREQ leave a period and a direction behind. Starting an
    # acquisition clears them, the first rise after it only starts the count,
    # and a rise in the starting cycle is not counted
    add("LoE" + "o" * 40 + "LoE" + "o" * 12 + "LoE" + "o" * 3, gear=pkg.GEAR_TRACK)
    add("o" * 14 + "LoE" + "o" * 40 + "LoE" + "o" * 20 + "LoE" + "o" * 10)
    add("Lo", gear=pkg.GEAR_PHASE)
    add("E" + "o" * 30 + "LoE" + "o" * 30 + "LoE" + "o" * 4)

    # A held stretch in FREQ, as in the sequencer's waiting states, also
    # starts a new acquisition
    add("LoE" + "o" * 9 + "LoE" + "o" * 30)
    add("o" * 20, hold=1)
    add("o" * 14 + "LoE" + "o" * 25 + "LoE" + "o" * 40 + "LoE" + "o" * 4)

    # A rise in PHASE moves the period and direction, a hold hides the lobes
    add("LoE" + "o" * 20, gear=pkg.GEAR_PHASE)
    add("LLoEE" + "o" * 6, hold=1)
    add("LoE" + "o" * 3 + "LoE" + "o" * 30 + "LoE" + "o" * 4)

    # Lobe sides by vote: a run of 2 * vote_max classes turns the side and a
    # shorter flicker does not. A rise under a quarter of the last period is
    # not counted, and a saturated period ends the steps until the next start.
    block_shift = (144 // symbols).bit_length() - 1
    vote = 1 << block_shift
    period_min = 8 << block_shift
    period_max = (1 << (8 + block_shift)) - 1

    def rise_after(spacing, flicker=0):
        add("L" * (2 * vote) + "E" * (2 * vote) + "LE" * flicker
            + "o" * (spacing - 4 * vote - 2 * flicker))

    add("o" * 3, hold=1)
    for spacing in (2 * period_min, 6 * period_min, period_min + 3 * vote):
        rise_after(spacing, flicker=vote - 1)
    add("L" * (2 * vote) + "E" * (2 * vote) + "o" * (period_min - 4 * vote))
    rise_after(2 * period_min)
    add("o" * period_max)
    for spacing in (period_min, 2 * period_min):
        rise_after(spacing)
    add("o" * 3, hold=1)
    for spacing in (period_min, 3 * period_min, 2 * period_min):
        rise_after(spacing)

    # Rises whose LATE side lasts a quarter of the period. Steps of equal
    # periods run freq into the bound, and the period after the cut step
    # keeps its direction although it is shorter. Then a turn whose LATE
    # side is under an eighth of the period so far is no rise.
    def long_rise(spacing):
        late = spacing // 4
        add("L" * late + "E" * (2 * vote) + "o" * (spacing - late - 2 * vote))

    add("o" * 3, hold=1)
    for spacing in (2 * period_min, 2 * period_min, 2 * period_min, 3 * period_min // 2,
                    5 * period_min // 4):
        long_rise(spacing)
    long_rise(2 * period_min)
    add("o" * (3 * period_min) + "L" * (2 * vote) + "E" * (2 * vote) + "o" * period_min)
    long_rise(2 * period_min)
    long_rise(2 * period_min)

    # Gain commit that keeps the mode
    commit(nrz, kp=6, acq_gear=4)
    add("EEEoL" + "LLLoE" * 3 + "o" * 66)

    # Lobe in NRZ, slip on the first PAM4 block
    add("LLLo")
    commit(pam4)
    add("E" + "EEEoL" + "LLLoE")

    # Slip on the last PAM4 block, its step lands on the first NRZ block
    add("EEEoL")
    commit(nrz)
    add("LLoE" + "EEoL")

    # Slip on the last NRZ block, where the live bank is already PAM4
    add("LLLoE")
    commit(pam4)
    add("EoL" + "LoE")

    # Periods counted in PAM4 steer the first NRZ rise
    add("LoE" + "o" * 25 + "LoE" + "o" * 10)
    commit(nrz)
    add("LoE" + "o" * 15 + "LoE" + "o" * 4)
    commit(pam4)
    add("o" * 4)

    # Quiet stretch from NRZ into PAM4, kick on the first PAM4 block
    commit(nrz)
    add("E" + "o" * 64)
    commit(pam4)
    add("o" * 3 + "LLLoE")

    # Kick due on the last PAM4 block lands on the first NRZ block
    add("E" + "o" * 65)
    commit(nrz)
    add("o" * 10)

    # Kick due on the last NRZ block, where the live bank is already PAM4
    add("E" + "o" * 65)
    commit(pam4)
    add("o" * 70)

    # pam4_26g keeps the detector, then NRZ again
    commit(pkg.MODE_PAM4_26G)
    add("LLLoE" + "EEEoL" + "o" * 66)
    commit(nrz)
    add("LLLoE" + "EEEoL" + "o" * 66)

    # Mixed traffic with mode commits under way
    rng = np.random.default_rng(57)
    for index in range(80):
        if index % 10 == 9:
            commit(nrz if rng.random() < 0.5 else pam4)
        mark = "ELelpmo"[int(rng.integers(0, 7))]
        run = int(rng.integers(1, 6))
        count = c if rng.random() < 0.85 else int(rng.integers(0, 2 * c))
        gear = pkg.GEAR_FREQ if rng.random() < 0.9 else pkg.GEAR_PHASE
        add(mark * run, gear=gear, hold=int(rng.random() < 0.05), count=count)

    cycles = len(script)
    return lf_build(
        symbols, cycles, 58, commits,
        lambda t: pkg.seq_ctrl(cdr_gear=script[t][2], cdr_hold=script[t][3],
                               cdr_freq_hold=script[t][3], lvl_adapt=script[t][4]),
        lambda t, rng: script[t][0], lambda t, rng: script[t][1],
        invalid=[(cycles - 30, cycles - 28)])


def write(out, symbols):
    paths = []
    inputs, outputs = pd_ports(symbols)
    for name, stimulus in pd_cases(symbols).items():
        path = harness.case_path(out, "pd", name, symbols)
        harness.run(Pd(symbols), stimulus, inputs, outputs, path,
                    notes=[f"hrx_pd case {name}, SYMBOLS = {symbols}"])
        paths.append(path)
    inputs, outputs = lf_ports()
    for name, stimulus in lf_cases(symbols).items():
        path = harness.case_path(out, "lf", name, symbols)
        harness.run(Lf(symbols), stimulus, inputs, outputs, path,
                    notes=[f"hrx_lf case {name}, SYMBOLS = {symbols}"])
        paths.append(path)
    return paths
