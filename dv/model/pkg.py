"""Widths, encodings and packed layouts of hrx_pkg."""

import copy
import os
import re

ADC_W = 7
SYM_W = 2
Y_W = 8
FFE_TAPS = 24
TAP_W = 9
FFE_SHIFT = 6
FFE_SUM_W = ADC_W + TAP_W + 5
TGT_W = 10
TGT_FRAC = 2
TARGETS = 16
THRESHOLDS = 12
ERR_W = TGT_W + 1
PI_W = 7
PD_W = 13
PD_CNT_W = 9
FREQ_W = 24
PPM_W = 16
UI_W = 64
TS_DELAY_W = 3
DET_LAT = 52
LANE_LAT = 60

MODE_PAM4_53G, MODE_PAM4_26G, MODE_NRZ_26G = 0, 1, 2
DETECT_SLICER, DETECT_DFE1, DETECT_MLSE = 0, 1, 2
GEAR_FREQ, GEAR_PHASE, GEAR_TRACK = 0, 1, 2

SEQ_STATES = dict(RESET=0, WAIT_SD=1, FREQ=2, PHASE=3, ADAPT_LVL=4,
                  ADAPT_FFE=5, ADAPT_TGT=6, DETECT=7, LOCKED=8, EYE=9,
                  TIMEOUT=10)


class Array:
    def __init__(self, elem, count):
        self.elem = elem
        self.count = count


class Struct:
    """Packed struct; fields listed MSB first as in SystemVerilog."""

    def __init__(self, fields):
        self.fields = fields


def width(kind):
    if isinstance(kind, int):
        return kind
    if isinstance(kind, Array):
        return width(kind.elem) * kind.count
    return sum(width(k) for _, k in kind.fields)


def pack(kind, value):
    if isinstance(kind, int):
        return int(value) & ((1 << kind) - 1)
    if isinstance(kind, Array):
        step = width(kind.elem)
        word = 0
        for i in range(kind.count):
            word |= pack(kind.elem, value[i]) << (i * step)
        return word
    word = 0
    for name, sub in kind.fields:
        word = (word << width(sub)) | pack(sub, value[name])
    return word


def unpack(kind, word):
    if isinstance(kind, int):
        return word & ((1 << kind) - 1)
    if isinstance(kind, Array):
        step = width(kind.elem)
        return [unpack(kind.elem, word >> (i * step)) for i in range(kind.count)]
    value = {}
    shift = width(kind)
    for name, sub in kind.fields:
        shift -= width(sub)
        value[name] = unpack(sub, word >> shift)
    return value


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


SIDE = Struct([("valid", 1), ("epoch", 1), ("marker", 1), ("detect", 2)])
DEC = Struct([("sym", SYM_W), ("esign", 1), ("lowconf", 1)])
TRIM = Struct([("skew", 6), ("gain", 6), ("offset", 6)])
LVL_TBL = Struct([("target", Array(TGT_W, TARGETS)),
                  ("thr", Array(TGT_W, THRESHOLDS))])
PD_CS = Struct([("side", SIDE), ("term_sum", PD_W), ("term_carry", PD_W),
                ("count_sum", PD_CNT_W), ("count_carry", PD_CNT_W)])
SEQ_CTRL = Struct([("cdr_gear", 2), ("cdr_hold", 1), ("cdr_freq_hold", 1),
                   ("cdr_freq_clear", 1),
                   ("tiadc_adapt", 1), ("lvl_adapt", 1), ("ffe_adapt", 1),
                   ("tgt_adapt", 1), ("detect_en", 1), ("lock", 1),
                   ("eye_active", 1), ("ffe_coarse", 1)])

CFG_LANE = Struct([("mode", 2), ("detect", 2), ("precode", 1), ("gray", 1),
                   ("lowconf_margin", 8)])
CFG_FFE = Struct([("main_pos", 5), ("main_tap", TAP_W), ("pre1_tap", TAP_W),
                  ("tap", Array(TAP_W, FFE_TAPS))])
CFG_CDR = Struct([("kp", 5), ("ki", 5), ("acq_gear", 4), ("slew", 4),
                  ("min_trans", 8), ("pd_mask", 16)])
CFG_ADAPT = Struct([("tiadc_offset_en", 1), ("tiadc_gain_en", 1),
                    ("tiadc_skew_en", 1), ("lvl_en", 1), ("ffe_en", 1),
                    ("tgt_en", 1), ("ffe_sign_sign", 1), ("decim", 4),
                    ("mu_tiadc", 4), ("mu_lvl", 4), ("mu_ffe", 4),
                    ("mu_tgt", 4), ("mu_skew", 4), ("leak", 4),
                    ("target", Array(TGT_W, TARGETS))])
CFG_SEQ = Struct([("sd_debounce", 16), ("t_freq", 20), ("t_phase", 20),
                  ("t_adapt", 20), ("watchdog", 24), ("lock_window", 4),
                  ("lock_good", 4), ("lock_fail", 4), ("lock_limit", 16),
                  ("lock_err_mag", 8), ("lock_margin", 4)])
CFG_TS = Struct([("ts_pi_delay", TS_DELAY_W)])
CFG_MON = Struct([("eye_en", 1), ("pi_offset", PI_W), ("lvl_offset", Y_W),
                  ("dwell", 16), ("burst", 8), ("prbs", 2), ("prbs_raw", 1),
                  ("snr_window", 4)])
CFG = Struct([("lane", CFG_LANE), ("ffe", CFG_FFE), ("cdr", CFG_CDR),
              ("adapt", CFG_ADAPT), ("seq", CFG_SEQ), ("ts", CFG_TS),
              ("mon", CFG_MON)])

SEQ_STATUS = Struct([("lock", 1), ("sigdet", 1), ("timeout", 1),
                     ("eye_active", 1), ("seq_state", 4), ("lock_event", 1),
                     ("lol_event", 1), ("los_event", 1), ("timeout_event", 1),
                     ("eye_done_event", 1)])
CDR_STATUS = Struct([("pi_code", PI_W), ("freq", FREQ_W), ("ppm", PPM_W),
                     ("sparse", 1)])
TS_STATUS = Struct([("valid", 1), ("ui_count", UI_W), ("pi_phase", PI_W),
                    ("latency_ui", 16), ("done_event", 1)])

TGT_LVL = [-384, -128, 128, 384]

PKG_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl",
                        "common", "hrx_pkg.sv")

NAMED = dict(HRX_MODE_PAM4_53G=MODE_PAM4_53G, HRX_MODE_PAM4_26G=MODE_PAM4_26G,
             HRX_MODE_NRZ_26G=MODE_NRZ_26G, HRX_DETECT_SLICER=DETECT_SLICER,
             HRX_DETECT_DFE1=DETECT_DFE1, HRX_DETECT_MLSE=DETECT_MLSE,
             HRX_PRBS_OFF=0, HRX_PRBS_7=1, HRX_PRBS_15=2, HRX_PRBS_31=3,
             HRX_TGT_LVL0=TGT_LVL[0], HRX_TGT_LVL1=TGT_LVL[1], HRX_TGT_LVL2=TGT_LVL[2],
             HRX_TGT_LVL3=TGT_LVL[3])


def literal(text):
    text = text.strip()
    if text in NAMED:
        return NAMED[text]
    if text == "'0":
        return 0
    match = re.fullmatch(r"(\d+)'(s?)([dhb])([0-9a-fA-F_]+)", text)
    base = dict(d=10, h=16, b=2)[match.group(3)]
    return int(match.group(4).replace("_", ""), base)


def read_default(path=PKG_FILE):
    """HRX_CFG_DEFAULT as written in hrx_pkg.sv, so the model follows the package."""
    with open(path) as handle:
        text = handle.read()
    body = text[text.index("HRX_CFG_DEFAULT = '{"):]
    body = body[:body.index("};")]
    value = {}
    for group, _ in CFG.fields:
        start = body.index(f"{group}: '{{")
        depth = 0
        for end in range(start, len(body)):
            depth += body[end] == "{"
            depth -= body[end] == "}"
            if depth == 0 and body[end] == "}":
                break
        inner = body[start + len(group) + 4:end]
        fields = {}
        array = re.search(r"(\w+):\s*'\{([^}]*)\}", inner)
        if array:
            items = [literal(v) for v in array.group(2).split(",")]
            fields[array.group(1)] = items[::-1]
            inner = inner[:array.start()] + inner[array.end():]
        for name, item in re.findall(r"(\w+):\s*([^,\s]+)", inner):
            fields[name] = literal(item)
        if "tap" in fields and not isinstance(fields["tap"], list):
            fields["tap"] = [fields["tap"]] * FFE_TAPS
        value[group] = fields
    return value


_DEFAULT = read_default()


def cfg_default():
    return copy.deepcopy(_DEFAULT)


def cfg_restarts(old, new):
    return (old["lane"]["mode"] != new["lane"]["mode"]
            or old["ffe"]["main_pos"] != new["ffe"]["main_pos"])


def ffe_start_taps(cfg):
    """Free taps a reload loads: FFE_TAP, or the first post-cursor preset."""
    ffe = cfg["ffe"]
    main = ffe["main_pos"]
    free = [j for j in range(FFE_TAPS) if j not in (main, main - 1)]
    if (not cfg["adapt"]["ffe_en"] or main > FFE_TAPS - 2
            or any(signed(ffe["tap"][j], TAP_W) for j in free)):
        return list(ffe["tap"])
    value = signed(ffe["main_tap"], TAP_W)
    taps = [0] * FFE_TAPS
    if cfg["lane"]["mode"] != MODE_PAM4_53G:
        taps[main + 1] = -(value >> 3)
        return taps
    for offset, tap in ((1, -(value >> 1)), (2, value >> 3), (3, -(value >> 3))):
        if main + offset < FFE_TAPS:
            taps[main + offset] = tap
    return taps


def seq_ctrl(**fields):
    value = dict(cdr_gear=GEAR_TRACK, cdr_hold=0, cdr_freq_hold=0, cdr_freq_clear=0,
                 tiadc_adapt=0, lvl_adapt=0, ffe_adapt=0, tgt_adapt=0,
                 detect_en=0, lock=0, eye_active=0, ffe_coarse=0)
    value.update(fields)
    return value


def side(valid=1, epoch=0, marker=0, detect=DETECT_DFE1):
    return dict(valid=valid, epoch=epoch, marker=marker, detect=detect)


LEVEL = [-3, -1, 1, 3]
