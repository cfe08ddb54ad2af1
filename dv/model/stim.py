"""Shared stimulus pieces: commit schedules, sidebands and ADC traffic."""

import copy

import numpy as np

import adc
import channel
import pkg


class Schedule:
    """Live configuration and epoch per cycle from a list of commits.

    commits: {cycle: {group: {field: value}}}; the live bank changes in that
    cycle and blocks at the unit input carry the new epoch lag cycles later.
    """

    def __init__(self, commits, lag, base=None):
        self.commits = commits
        self.lag = lag
        self.base = base if base is not None else pkg.cfg_default()

    def at(self, cycle):
        cfg = copy.deepcopy(self.base)
        live_epoch = 0
        block_epoch = 0
        for when in sorted(self.commits):
            if when <= cycle:
                for group, fields in self.commits[when].items():
                    cfg[group].update(copy.deepcopy(fields))
                live_epoch ^= 1
            if when + self.lag <= cycle:
                block_epoch ^= 1
        return cfg, live_epoch, block_epoch


def traffic(name, cycles, symbols, snr_db, seed, phase=0.0, nrz=False,
            baud=channel.BAUD):
    ch = channel.get(name, baud)
    slices = 48 if symbols == 144 else 16
    samples, syms = adc.adc_blocks(ch, cycles, symbols, snr_db, seed, phase=phase,
                                   slices=slices, nrz=nrz, warmup=slices * 4)
    return ch, samples, syms


def sidebands(cycles, seed, invalid=(), marker_rate=0.05, detect=pkg.DETECT_DFE1):
    rng = np.random.default_rng(seed)
    out = []
    for t in range(cycles):
        valid = 0 if any(a <= t < b for a, b in invalid) else 1
        out.append(dict(valid=valid, epoch=0, marker=int(valid and rng.random() < marker_rate),
                        detect=detect))
    return out
