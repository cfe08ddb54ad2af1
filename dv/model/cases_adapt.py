"""Stimulus and vectors for hrx_adapt, from a closed loop of the FFE, early DFE and levels."""

import os

import numpy as np

import adapt
import channel
import harness
import pkg
import stim
from adapt import Adapt
from ffe import Ffe
from vecfile import write_text
from lvl import Lvl
from mlse import Mlse


def ports(symbols):
    inputs = [("tiadc_ffe_sample_s1", pkg.Array(pkg.ADC_W, symbols)),
              ("tiadc_ffe_side_s1", pkg.SIDE),
              ("mlse_pd_dec_s4", pkg.Array(pkg.DEC, symbols)),
              ("lvl_adapt_err_s5", pkg.Array(pkg.ERR_W, symbols)),
              ("csr_lane_cfg", pkg.CFG), ("seq_lane_ctrl", pkg.SEQ_CTRL),
              ("lf_lvl_sparse", 1), ("seq_lane_reload", 1)]
    outputs = [("adapt_ffe_bank", pkg.Array(pkg.TAP_W, pkg.FFE_TAPS)),
               ("adapt_ffe_swap", 1)]
    return inputs, outputs


def programmed(name, main, free=None):
    """FFE registers for a channel: main and first precursor from its taps file."""
    taps, _ = channel.get(name).taps(main)
    bank = [0] * pkg.FFE_TAPS if free is None else list(free)
    return dict(main_pos=main, main_tap=int(taps[main]),
                pre1_tap=int(taps[main - 1]) if main > 0 else 0, tap=bank)


class Loop:
    """The lane from s1 to s5 around the engine, all models bit-exact."""

    def __init__(self, symbols):
        self.symbols = symbols
        self.ffe = Ffe(symbols)
        self.det = Mlse(symbols)
        self.lvl = Lvl(symbols)
        self.adapt = Adapt(symbols)

    def step(self, samples, side, cfg, ctrl, sparse, reload=0):
        engine = self.adapt.outputs()
        f = self.ffe.step(dict(tiadc_ffe_sample_s1=samples, tiadc_ffe_side_s1=side,
                               csr_lane_cfg=cfg, adapt_ffe_bank=engine["adapt_ffe_bank"],
                               adapt_ffe_swap=engine["adapt_ffe_swap"],
                               seq_lane_reload=reload))
        d = self.det.step(dict(test_mode=0, ffe_mlse_y_s3=f["ffe_mlse_y_s3"],
                               ffe_mlse_side_s3=f["ffe_mlse_side_s3"], csr_lane_cfg=cfg,
                               lvl_mlse_tbl=self.lvl.table, seq_lane_ctrl=ctrl))
        zero_dec = [dict(sym=0, esign=0, lowconf=0)] * self.symbols
        decisions = d["mlse_pd_dec_s4"] or zero_dec
        v = self.lvl.step(dict(mlse_pd_side_s4=d["mlse_pd_side_s4"], mlse_pd_dec_s4=decisions,
                               mlse_lvl_y_s4=d["mlse_lvl_y_s4"] or [0] * self.symbols,
                               csr_lane_cfg=cfg, seq_lane_ctrl=ctrl, lf_lvl_sparse=sparse,
                               seq_lane_reload=reload))
        inp = dict(tiadc_ffe_sample_s1=samples, tiadc_ffe_side_s1=side,
                   mlse_pd_dec_s4=decisions, lvl_adapt_err_s5=v["lvl_adapt_err_s5"],
                   csr_lane_cfg=cfg, seq_lane_ctrl=ctrl, lf_lvl_sparse=sparse,
                   seq_lane_reload=reload)
        self.adapt.step(inp)
        return inp


def build(symbols, cycles, seed, samples, commits, ctrl, sparse=lambda t: 0, invalid=(),
          base=None, reload=lambda t: 0):
    schedule = stim.Schedule(commits, 1, base=base)
    sides = stim.sidebands(cycles, seed, invalid=invalid)
    loop = Loop(symbols)
    out = []
    for t in range(cycles):
        cfg, _, epoch = schedule.at(t)
        detect = schedule.at(t - 1)[0]["lane"]["detect"]
        side = dict(sides[t], epoch=epoch, detect=detect)
        out.append(loop.step([int(v) for v in samples[t]], side, cfg, ctrl(t), sparse(t),
                             reload(t)))
    return out


def single_level(samples, start, stop, level_value):
    held = samples.copy()
    held[start:stop] = level_value
    return held


def cases(symbols):
    result = {}
    base = pkg.cfg_default()
    base["ffe"].update(programmed("long", 4))
    climb = lambda t: pkg.seq_ctrl(lvl_adapt=1, ffe_adapt=int(t >= 40), tgt_adapt=int(t >= 40),
                                   ffe_coarse=int(t < 400))

    # LMS from the default taps on the long channel, coarse then fine gear
    cycles = 900
    _, samples, _ = stim.traffic("long", cycles, symbols, 27.0, 71)
    result["lms"] = build(symbols, cycles, 71, samples,
                          {3: dict(adapt=dict(mu_ffe=7, decim=4))}, climb,
                          invalid=[(300, 303)], base=base)

    # Sign-sign LMS with leakage, decimation changes and a mid-round load
    cycles = 700
    _, samples, _ = stim.traffic("long", cycles, symbols, 27.0, 72)
    result["sign_sign"] = build(
        symbols, cycles, 72, samples,
        {3: dict(adapt=dict(ffe_sign_sign=1, mu_ffe=4, decim=3)),
         210: dict(adapt=dict(leak=6)),
         333: dict(adapt=dict(decim=8, leak=15)),
         470: dict(adapt=dict(decim=15, ffe_sign_sign=0, mu_ffe=6, leak=0)),
         600: dict(adapt=dict(decim=5))},
        climb, base=base)

    # Freezes: sequencer, eye scan, sparse flag, ffe_en, invalid and single-level blocks
    cycles = 640
    _, samples, _ = stim.traffic("mid", cycles, symbols, 25.0, 73)
    samples = single_level(samples, 420, 470, 40)
    mid = pkg.cfg_default()
    mid["ffe"].update(programmed("mid", 4))
    freeze = lambda t: pkg.seq_ctrl(lvl_adapt=1, tgt_adapt=1,
                                    ffe_adapt=int(not 100 <= t < 140),
                                    eye_active=int(200 <= t < 215), ffe_coarse=1)
    result["freeze"] = build(
        symbols, cycles, 73, samples,
        {3: dict(adapt=dict(mu_ffe=6)),
         250: dict(adapt=dict(ffe_en=0)),
         351: dict(adapt=dict(ffe_en=1))},
        freeze, sparse=lambda t: int(t in range(160, 170) or t == 500),
        invalid=[(380, 400), (530, 531)], base=mid)

    # Saturation at both rails, then commits that reload or keep the taps
    cycles = 560
    rng = np.random.default_rng(74)
    samples = rng.choice([-64, 63, -50, 50, 1, -1, 0], size=(cycles, symbols))
    alternating = np.where(np.arange(symbols) % 2, -63, 63)
    samples[300:440] = alternating + rng.integers(-1, 2, size=(140, symbols))
    hot = pkg.cfg_default()
    hot["ffe"].update(main_pos=0, main_tap=40, pre1_tap=0, tap=[0] * pkg.FFE_TAPS)
    hot["adapt"].update(mu_ffe=0)
    nudged = [0] * pkg.FFE_TAPS
    nudged[7] = 200
    nudged[15] = -250
    result["saturate"] = build(
        symbols, cycles, 74, samples,
        {100: dict(ffe=dict(tap=nudged)),
         160: dict(adapt=dict(mu_ffe=3), lane=dict(lowconf_margin=4)),
         222: dict(ffe=dict(main_pos=9, main_tap=100, pre1_tap=20)),
         300: dict(lane=dict(mode=pkg.MODE_NRZ_26G), adapt=dict(mu_ffe=0)),
         380: dict(ffe=dict(tap=list(nudged))),
         445: dict(adapt=dict(ffe_en=0)),
         478: dict(adapt=dict(ffe_en=1, mu_ffe=1), ffe=dict(main_pos=23, main_tap=60))},
        lambda t: pkg.seq_ctrl(lvl_adapt=1, ffe_adapt=1, ffe_coarse=int(t % 200 < 90)),
        base=hot)

    # The sequencer's reload, as after a fall: a run of reload cycles with the
    # adaptation held, then reloads into live rounds (phases 0, 12 and 31),
    # in the load cycle of a commit that brings new taps and of one that
    # keeps them, and the preset reloaded on the long channel
    cycles = 620
    _, samples, _ = stim.traffic("long", cycles, symbols, 27.0, 75)
    fall = lambda t: pkg.seq_ctrl(lvl_adapt=int(not 200 <= t < 240), tgt_adapt=int(t >= 40),
                                  ffe_adapt=int(t >= 40 and not 200 <= t < 250),
                                  ffe_coarse=int(t < 150))
    marks = set(range(205, 230)) | {288, 332, 383, 416, 481, 545}
    result["seq_reload"] = build(
        symbols, cycles, 75, samples,
        {3: dict(adapt=dict(mu_ffe=6)),
         415: dict(ffe=dict(tap=[0] * 5 + [-60, 14, -12] + [0] * 16)),
         480: dict(lane=dict(lowconf_margin=6)),
         544: dict(ffe=dict(tap=[0] * pkg.FFE_TAPS, main_tap=190))},
        fall, base=base, reload=lambda t: int(t in marks))
    return result


def write(out, symbols):
    inputs, outputs = ports(symbols)
    paths = []
    if symbols == 144:
        path = os.path.join(out, "adapt", "converged_long.txt")
        write_text(path, harness.SCRIPT, adapt.converged_lines())
        paths.append(path)
    for name, stimulus in cases(symbols).items():
        path = harness.case_path(out, "adapt", name, symbols)
        harness.run(Adapt(symbols), stimulus, inputs, outputs, path,
                    notes=[f"hrx_adapt case {name}, SYMBOLS = {symbols}"])
        paths.append(path)
    return paths
