"""Stimulus and vectors for hrx_lvl, with decisions from the early DFE model."""

import numpy as np

import cases_mlse
import harness
import pkg
import stim
from lvl import Lvl
from mlse import Mlse


def ports(symbols):
    inputs = [("mlse_pd_side_s4", pkg.SIDE),
              ("mlse_pd_dec_s4", pkg.Array(pkg.DEC, symbols)),
              ("mlse_lvl_y_s4", pkg.Array(pkg.Y_W, symbols)),
              ("csr_lane_cfg", pkg.CFG), ("seq_lane_ctrl", pkg.SEQ_CTRL),
              ("lf_lvl_sparse", 1), ("seq_lane_reload", 1)]
    outputs = [("lvl_mlse_tbl", pkg.Array(pkg.LVL_TBL, 4)), ("lvl_csr_tbl", pkg.LVL_TBL),
               ("lvl_seq_errors_s5", 8), ("lvl_seq_valid_s5", 1),
               ("lvl_seq_levels_s5", pkg.Array(8, 4)), ("lvl_seq_spacing_ok", 1),
               ("lvl_seq_near_s5", 8), ("lvl_adapt_err_s5", pkg.Array(pkg.ERR_W, symbols))]
    return inputs, outputs


def build(symbols, cycles, seed, y, commits, ctrl, sparse, invalid=(), reload=lambda t: 0):
    """Closed loop of the early DFE and hrx_lvl; returns hrx_lvl's stimulus."""
    schedule = stim.Schedule(commits, 1)
    sides = stim.sidebands(cycles, seed, invalid=invalid)
    det = Mlse(symbols)
    lvl = Lvl(symbols)
    out = []
    zero_dec = [dict(sym=0, esign=0, lowconf=0)] * symbols
    for t in range(cycles):
        cfg, _, epoch = schedule.at(t)
        detect = schedule.at(t - 1)[0]["lane"]["detect"]
        s4 = det.step(dict(test_mode=0, ffe_mlse_y_s3=[int(v) for v in y[t]],
                           ffe_mlse_side_s3=dict(sides[t], epoch=epoch, detect=detect),
                           csr_lane_cfg=cfg, lvl_mlse_tbl=lvl.table,
                           seq_lane_ctrl=ctrl(t)))
        inp = dict(mlse_pd_side_s4=s4["mlse_pd_side_s4"],
                   mlse_pd_dec_s4=s4["mlse_pd_dec_s4"] or zero_dec,
                   mlse_lvl_y_s4=s4["mlse_lvl_y_s4"] or [0] * symbols,
                   csr_lane_cfg=cfg, seq_lane_ctrl=ctrl(t), lf_lvl_sparse=sparse(t),
                   seq_lane_reload=reload(t))
        lvl.step(inp)
        out.append(inp)
    return out


def cases(symbols):
    result = {}
    rng = np.random.default_rng(61)
    y = cases_mlse.synthetic_y(rng, 160, symbols, main=31, post=10, noise=4.0)
    result["default"] = build(
        symbols, 160, 61, y, {2: dict(adapt=dict(mu_lvl=5, mu_tgt=6))},
        lambda t: pkg.seq_ctrl(lvl_adapt=int(t >= 10), tgt_adapt=int(t >= 60)),
        lambda t: int(100 <= t < 108), invalid=[(40, 43)])

    rng = np.random.default_rng(62)
    y = np.concatenate([cases_mlse.synthetic_y(rng, 100, symbols, main=33, post=6, noise=3.0),
                        cases_mlse.synthetic_y(rng, 100, symbols, main=30, post=0, noise=3.0,
                                               nrz=True)])
    shifted = [pkg.TGT_LVL[i // 4] + 8 * (i % 4) - 12 for i in range(16)]
    result["commits"] = build(
        symbols, 200, 62, y,
        {5: dict(adapt=dict(mu_lvl=4, mu_tgt=5), seq=dict(lock_err_mag=10)),
         30: dict(lane=dict(detect=pkg.DETECT_SLICER)),
         55: dict(adapt=dict(lvl_en=0, tgt_en=0, target=shifted)),
         75: dict(adapt=dict(lvl_en=1, tgt_en=1), lane=dict(detect=pkg.DETECT_DFE1),
                  seq=dict(lock_err_mag=0)),
         100: dict(lane=dict(mode=pkg.MODE_NRZ_26G)),
         150: dict(ffe=dict(main_pos=7), seq=dict(lock_err_mag=255))},
        lambda t: pkg.seq_ctrl(lvl_adapt=1, tgt_adapt=1, eye_active=int(120 <= t < 125)),
        lambda t: int(t % 37 == 0), invalid=[(90, 92)])

    rng = np.random.default_rng(63)
    y = rng.choice([-128, 127], size=(120, symbols))
    y[60:] = rng.choice([-128, -127, 127, 126], size=(60, symbols))
    result["saturate"] = build(
        symbols, 120, 63, y,
        {2: dict(adapt=dict(mu_lvl=0, mu_tgt=0))},
        lambda t: pkg.seq_ctrl(lvl_adapt=1, tgt_adapt=1), lambda t: 0)

    # DETECT and MODE commits under traffic, and each adaptation enable alone
    rng = np.random.default_rng(64)
    y = np.concatenate([cases_mlse.synthetic_y(rng, 130, symbols, main=32, post=9, noise=3.5),
                        cases_mlse.synthetic_y(rng, 70, symbols, main=31, post=5, noise=3.0,
                                               nrz=True)])
    result["tables"] = build(
        symbols, 200, 64, y,
        {4: dict(adapt=dict(mu_lvl=4, mu_tgt=5)),
         20: dict(lane=dict(detect=pkg.DETECT_SLICER)),
         32: dict(lane=dict(detect=pkg.DETECT_MLSE)),
         44: dict(adapt=dict(lvl_en=0)),
         58: dict(lane=dict(detect=pkg.DETECT_SLICER)),
         70: dict(adapt=dict(lvl_en=1, tgt_en=0), lane=dict(detect=pkg.DETECT_DFE1)),
         84: dict(lane=dict(mode=pkg.MODE_PAM4_26G)),
         100: dict(adapt=dict(tgt_en=1), lane=dict(detect=pkg.DETECT_MLSE)),
         128: dict(lane=dict(mode=pkg.MODE_NRZ_26G, detect=pkg.DETECT_DFE1)),
         150: dict(lane=dict(detect=pkg.DETECT_SLICER)),
         170: dict(lane=dict(detect=pkg.DETECT_MLSE), adapt=dict(lvl_en=0))},
        lambda t: pkg.seq_ctrl(lvl_adapt=1, tgt_adapt=int(t >= 8)),
        lambda t: int(t in (110, 111)), invalid=[(64, 66)])

    # The sequencer's reload while the targets adapt and while they hold,
    # single cycles and a run, and reloads in the cycles where a commit that
    # changes LVL_TARGET without reloading is at s4 and at s5
    rng = np.random.default_rng(65)
    y = cases_mlse.synthetic_y(rng, 180, symbols, main=32, post=8, noise=3.5)
    moved = [pkg.TGT_LVL[i // 4] + 6 * (i % 4) - 9 for i in range(16)]
    again = [pkg.TGT_LVL[i // 4] - 4 * (i % 4) + 5 for i in range(16)]
    marks = {30, 31, 32, 33, 34, 35, 60, 61, 62, 90, 110, 111, 112, 140, 141, 170}
    result["seq_reload"] = build(
        symbols, 180, 65, y,
        {2: dict(adapt=dict(mu_lvl=4, mu_tgt=5)),
         58: dict(adapt=dict(target=moved)),
         108: dict(adapt=dict(target=again), lane=dict(detect=pkg.DETECT_SLICER)),
         138: dict(lane=dict(detect=pkg.DETECT_DFE1))},
        lambda t: pkg.seq_ctrl(lvl_adapt=int(not 100 <= t < 130), tgt_adapt=int(t >= 8)),
        lambda t: int(t == 75), invalid=[(150, 152)], reload=lambda t: int(t in marks))

    # Targets written with adaptation off for the level check: all zero,
    # merged inner levels, the inner spacing at its bound and one below it,
    # crossed levels, then NRZ, where only the span counts, and a restart
    # that reloads the reset targets with adaptation on
    rng = np.random.default_rng(66)
    y = np.concatenate([cases_mlse.synthetic_y(rng, 150, symbols, main=32, post=6, noise=3.0),
                        cases_mlse.synthetic_y(rng, 70, symbols, main=31, post=4, noise=3.0,
                                               nrz=True)])

    def levels(means):
        return [means[i // 4] for i in range(16)]

    frozen = dict(lvl_en=0, tgt_en=0)
    result["level_check"] = build(
        symbols, 220, 66, y,
        {2: dict(adapt=dict(mu_lvl=4, mu_tgt=5)),
         20: dict(adapt=dict(frozen, target=[0] * 16)),
         40: dict(adapt=dict(target=levels([-384, -20, 20, 384]))),
         60: dict(adapt=dict(target=levels([-384, -288, 128, 384]))),
         80: dict(adapt=dict(target=levels([-384, -289, 128, 384]))),
         100: dict(adapt=dict(target=levels([-384, 128, -128, 384]))),
         120: dict(adapt=dict(target=levels([-384, -128, 128, 384]))),
         150: dict(lane=dict(mode=pkg.MODE_NRZ_26G),
                   adapt=dict(target=levels([-384, 300, -300, 384]))),
         170: dict(adapt=dict(target=levels([384, -128, 128, -384]))),
         190: dict(lane=dict(mode=pkg.MODE_PAM4_53G),
                   adapt=dict(lvl_en=1, tgt_en=1, target=levels(pkg.TGT_LVL)))},
        lambda t: pkg.seq_ctrl(lvl_adapt=1, tgt_adapt=1), lambda t: 0, invalid=[(30, 32)])

    # Branch rate in lock: lock rises with every block ready, stays over
    # more than two counts, drops and rises again, with invalid blocks,
    # sparse blocks and an eye burst inside the locked stretches that leave
    # the count alone
    rng = np.random.default_rng(67)
    y = cases_mlse.synthetic_y(rng, 900, symbols, main=32, post=7, noise=3.5)
    result["lock_rate"] = build(
        symbols, 900, 67, y, {2: dict(adapt=dict(mu_lvl=5, mu_tgt=2))},
        lambda t: pkg.seq_ctrl(lvl_adapt=1, tgt_adapt=int(t >= 10),
                               lock=int(40 <= t < 640 or 700 <= t),
                               eye_active=int(500 <= t < 510)),
        lambda t: int(t in (300, 301, 302) or t == 760), invalid=[(200, 205), (720, 722)])

    # Samples spread over the thresholds and their margins with the targets
    # frozen: the reset table, targets whose gaps differ by branch, then NRZ
    # with those targets and with the outer targets crossed, whose negative
    # margin makes no sample near
    rng = np.random.default_rng(68)
    y = rng.integers(-100, 101, size=(200, symbols))
    by_branch = [pkg.TGT_LVL[i // 4] + 5 * (i % 4) * (i // 4 - 1) - 3 * (i % 4) for i in range(16)]
    crossed = [pkg.TGT_LVL[3 - i // 4] + 2 * (i % 4) for i in range(16)]
    result["margin_check"] = build(
        symbols, 200, 68, y,
        {2: dict(adapt=dict(frozen)),
         60: dict(adapt=dict(target=by_branch)),
         110: dict(lane=dict(mode=pkg.MODE_NRZ_26G)),
         160: dict(adapt=dict(target=crossed))},
        lambda t: pkg.seq_ctrl(lvl_adapt=1, tgt_adapt=1), lambda t: 0, invalid=[(80, 83)])
    return result


def write(out, symbols):
    inputs, outputs = ports(symbols)
    paths = []
    for name, stimulus in cases(symbols).items():
        path = harness.case_path(out, "lvl", name, symbols)
        harness.run(Lvl(symbols), stimulus, inputs, outputs, path,
                    notes=[f"hrx_lvl case {name}, SYMBOLS = {symbols}"])
        paths.append(path)
    return paths
