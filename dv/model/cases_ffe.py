"""Stimulus and vectors for hrx_ffe."""

import numpy as np

import channel
import harness
import pkg
import stim
from ffe import Ffe


def ports(symbols):
    taps = pkg.Array(pkg.TAP_W, pkg.FFE_TAPS)
    inputs = [("tiadc_ffe_sample_s1", pkg.Array(pkg.ADC_W, symbols)),
              ("tiadc_ffe_side_s1", pkg.SIDE), ("top_ffe_epoch_s0", 1), ("csr_lane_cfg", pkg.CFG),
              ("adapt_ffe_bank", taps), ("adapt_ffe_swap", 1), ("seq_lane_reload", 1)]
    outputs = [("ffe_mlse_y_s3", pkg.Array(pkg.Y_W, symbols)),
               ("ffe_mlse_side_s3", pkg.SIDE), ("ffe_csr_taps", taps),
               ("ffe_mlse_side_s2", pkg.SIDE)]
    return inputs, outputs


def channel_taps(ch, main):
    taps, _ = ch.taps(main)
    return dict(main_pos=main, main_tap=int(taps[main]),
                pre1_tap=int(taps[main - 1]) if main > 0 else 0,
                tap=[int(v) for v in taps])


def build(symbols, cycles, seed, channel_name, commits, lag=2, swaps=(),
          samples=None, invalid=(), detect_changes=None, reloads=()):
    rng = np.random.default_rng(seed)
    if samples is None:
        ch, samples, _ = stim.traffic(channel_name, cycles, symbols, 25.0, seed)
    schedule = stim.Schedule(commits, lag)
    sides = stim.sidebands(cycles, seed + 1, invalid=invalid, marker_rate=0.2)
    out = []
    for t in range(cycles):
        cfg, _, epoch = schedule.at(t)
        side = dict(sides[t], epoch=epoch)
        if detect_changes:
            side["detect"] = detect_changes(t)
        swap = 1 if t in swaps else 0
        bank = [int(v) for v in rng.integers(-40, 40, pkg.FFE_TAPS)] if swap else [0] * pkg.FFE_TAPS
        # The block at s0 arrives at s1 in the next cycle
        _, _, next_epoch = schedule.at(t + 1)
        out.append(dict(tiadc_ffe_sample_s1=[int(v) for v in samples[t]],
                        tiadc_ffe_side_s1=side, top_ffe_epoch_s0=next_epoch, csr_lane_cfg=cfg,
                        adapt_ffe_bank=bank, adapt_ffe_swap=swap,
                        seq_lane_reload=int(t in reloads)))
    return out


def cases(symbols):
    mid = channel.get("mid")
    long = channel.get("long")
    short = channel.get("short")
    result = {}
    result["default"] = build(symbols, 80, 21, "mid",
                              {3: dict(ffe=channel_taps(mid, 4))})
    result["main_pos"] = build(
        symbols, 160, 22, "long",
        {2: dict(ffe=channel_taps(long, 4)),
         30: dict(ffe=channel_taps(long, 0)),
         60: dict(ffe=channel_taps(long, 23)),
         90: dict(ffe=channel_taps(long, 1)),
         120: dict(ffe=channel_taps(short, 9))},
        lag=3, invalid=[(40, 45)],
        detect_changes=lambda t: (t // 37) % 3)
    result["swap"] = build(
        symbols, 120, 23, "short",
        {2: dict(ffe=channel_taps(short, 6)), 50: dict(ffe=dict(pre1_tap=-17)),
         90: dict(ffe=channel_taps(short, 2))},
        lag=4, swaps={20, 21, 30, 52, 53, 54, 70, 71, 92, 93, 94, 100})

    # Saturation corner: full-scale samples against extreme taps
    rng = np.random.default_rng(24)
    cycles = 60
    samples = rng.choice([-64, 63, -63, 62, 0, 1, -1], size=(cycles, symbols))
    samples[20:30] = -64
    samples[30:35] = 63
    extreme = dict(main_pos=12, main_tap=255, pre1_tap=-256,
                   tap=[int(v) for v in rng.choice([-256, 255], pkg.FFE_TAPS)])
    result["saturate"] = build(
        symbols, cycles, 24, "mid",
        {5: dict(ffe=extreme), 40: dict(ffe=dict(main_tap=-256, pre1_tap=255, main_pos=0))},
        samples=samples, swaps={10, 11, 45})

    # Bank reload only on a restart, with ffe_en off, or when the start taps change
    mid_taps = channel_taps(mid, 4)
    nudged = list(mid_taps["tap"])
    nudged[9] += 3
    result["reload"] = build(
        symbols, 130, 25, "mid",
        {2: dict(ffe=mid_taps),
         30: dict(ffe=dict(pre1_tap=-5)),
         45: dict(ffe=dict(tap=list(mid_taps["tap"])), lane=dict(lowconf_margin=3)),
         60: dict(ffe=dict(tap=nudged)),
         75: dict(adapt=dict(ffe_en=0)),
         85: dict(adapt=dict(ffe_en=1)),
         100: dict(lane=dict(mode=pkg.MODE_PAM4_26G)),
         115: dict(ffe=dict(main_pos=6, main_tap=150, pre1_tap=9))},
        lag=2, swaps={10, 11, 20, 31, 32, 33, 46, 47, 61, 62, 70, 77, 90, 101, 110, 117, 125},
        invalid=[(50, 53)])

    # Post-cursor preset while no free tap is programmed: a new main value
    # reloads it, ignored entries at m and m - 1 do not count, the 26.5625 GBd
    # preset, ffe_en off and on, a programmed tap and back, and the last
    # positions
    ignored = [0] * pkg.FFE_TAPS
    ignored[3] = 11
    ignored[4] = -9
    one_free = [0] * pkg.FFE_TAPS
    one_free[17] = 2
    result["preset"] = build(
        symbols, 150, 26, "long",
        {2: dict(ffe=dict(main_tap=199)),
         16: dict(ffe=dict(pre1_tap=-2, tap=ignored)),
         30: dict(ffe=dict(main_tap=-93)),
         44: dict(lane=dict(mode=pkg.MODE_PAM4_26G)),
         58: dict(adapt=dict(ffe_en=0)),
         70: dict(adapt=dict(ffe_en=1)),
         84: dict(ffe=dict(tap=one_free)),
         98: dict(ffe=dict(tap=[0] * pkg.FFE_TAPS), lane=dict(mode=pkg.MODE_PAM4_53G)),
         112: dict(ffe=dict(main_pos=22, main_tap=-256)),
         126: dict(ffe=dict(main_pos=23, main_tap=255)),
         138: dict(ffe=dict(main_pos=0, main_tap=255))},
        lag=2, swaps={8, 9, 20, 34, 35, 47, 60, 72, 73, 86, 100, 114, 115, 128, 140, 141})

    # The sequencer's reload: single cycles and a run of them, swaps in and
    # next to reload cycles, reloads in load cycles of commits that keep the
    # bank (pre1, same taps) and of commits that reload it (new taps, a mode
    # change), and the preset reloaded after swaps moved the bank
    long_taps = channel_taps(long, 4)
    moved = list(long_taps["tap"])
    moved[11] -= 5
    result["seq_reload"] = build(
        symbols, 150, 27, "long",
        {2: dict(ffe=long_taps),
         30: dict(ffe=dict(pre1_tap=-7)),
         50: dict(ffe=dict(tap=moved)),
         70: dict(lane=dict(mode=pkg.MODE_PAM4_26G)),
         90: dict(ffe=dict(tap=[0] * pkg.FFE_TAPS, main_tap=180)),
         120: dict(ffe=dict(tap=list(moved)), lane=dict(lowconf_margin=5))},
        lag=2,
        swaps={10, 11, 12, 21, 22, 40, 51, 52, 60, 72, 95, 96, 101, 105, 106, 130, 140},
        reloads={12, 15, 16, 17, 18, 22, 32, 52, 72, 100, 101, 102, 106, 122, 141})
    return result


def write(out, symbols):
    inputs, outputs = ports(symbols)
    paths = []
    for name, stimulus in cases(symbols).items():
        path = harness.case_path(out, "ffe", name, symbols)
        harness.run(Ffe(symbols), stimulus, inputs, outputs, path,
                    notes=[f"hrx_ffe case {name}, SYMBOLS = {symbols}"])
        paths.append(path)
    return paths
