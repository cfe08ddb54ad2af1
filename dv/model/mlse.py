"""hrx_mlse: early loop-unrolled 1-tap DFE and the final-decision delay line."""

import numpy as np

import pkg
import viterbi


def slice_block(y, table, margin, carry):
    """Serial evaluation of the early DFE recurrence for one block."""
    target = np.array([pkg.signed(v, pkg.TGT_W) for v in table["target"]])
    thr = np.array([pkg.signed(v, pkg.TGT_W) for v in table["thr"]]).reshape(4, 3)
    big = 4 * np.asarray(y, dtype=np.int64)
    bound = 4 * margin

    # Speculative slicers, one per hypothesis p
    level = (big[:, None, None] >= thr[None, :, :]).sum(axis=2)
    tgt = target.reshape(4, 4)
    spec_target = tgt[level, np.arange(4)[None, :]]
    spec_sign = (big[:, None] < spec_target).astype(int)
    spec_low = (np.abs(big[:, None, None] - thr[None, :, :]) < bound).any(axis=2).astype(int)

    decisions = []
    previous = carry
    for k in range(big.size):
        d = int(level[k, previous])
        decisions.append(dict(sym=d, esign=int(spec_sign[k, previous]),
                              lowconf=int(spec_low[k, previous])))
        previous = d
    return decisions, previous


def block_form(detect, mode):
    return 2 * int(detect == pkg.DETECT_SLICER) + int(mode == pkg.MODE_NRZ_26G)


def slice_levels(y, table, margin, early):
    """Plain slicer on the level means, the early error signs kept."""
    thr = [pkg.signed(v, pkg.TGT_W) for v in table["thr"][:3]]
    bound = 4 * margin
    decisions = []
    for value, first in zip(y, early):
        big = 4 * value
        decisions.append(dict(sym=sum(big >= t for t in thr), esign=first["esign"],
                              lowconf=int(any(abs(big - t) < bound for t in thr))))
    return decisions


class Mlse:
    def __init__(self, symbols, block=None):
        self.symbols = symbols
        self.block = block if block is not None else (24 if symbols % 24 == 0 else 8)
        self.reset()

    def reset(self):
        self.margin = pkg.cfg_default()["lane"]["lowconf_margin"]
        self.mode = pkg.cfg_default()["lane"]["mode"]
        self.cfg_epoch = 0
        self.carry = 0
        self.s4 = None
        self.s4_side = pkg.side(0, 0, 0, 0)
        self.s4_y = None
        self.line = [None] * pkg.DET_LAT
        self.s4_cfg = None
        self.s3_prev_side = pkg.side(0, 0, 0, 0)
        self.s3_prev_y = None

    def step(self, inp):
        chain_out = self.line[-1]
        outputs = dict(
            mlse_pd_side_s4=dict(self.s4_side),
            mlse_pd_dec_s4=self.s4,
            mlse_lvl_y_s4=self.s4_y,
            mlse_out_side_s56=chain_out["side"] if chain_out else pkg.side(0, 0, 0, 0),
            mlse_out_dec_s56=chain_out["dec"] if chain_out else None)

        side = inp["ffe_mlse_side_s3"]
        if side["epoch"] != self.cfg_epoch:
            margin = inp["csr_lane_cfg"]["lane"]["lowconf_margin"]
            mode = inp["csr_lane_cfg"]["lane"]["mode"]
            self.margin = margin
            self.mode = mode
            self.cfg_epoch = side["epoch"]
        else:
            margin = self.margin
            mode = self.mode
        y = [pkg.signed(v, pkg.Y_W) for v in inp["ffe_mlse_y_s3"]]
        # The early path takes the dfe1 form whatever the detect setting
        form = block_form(pkg.DETECT_DFE1, mode)
        decisions, self.carry = slice_block(y, inp["lvl_mlse_tbl"][form], margin, self.carry)

        if self.s4 is not None:
            final = self.s4
            if self.s4_side["detect"] == pkg.DETECT_MLSE:
                final = self.trellis(inp)
            elif self.s4_side["detect"] == pkg.DETECT_SLICER:
                form = block_form(pkg.DETECT_SLICER, self.s4_cfg["mode"])
                final = slice_levels(self.s4_y, inp["lvl_mlse_tbl"][form],
                                     self.s4_cfg["margin"], self.s4)
            self.line = [dict(side=dict(self.s4_side), dec=final)] + self.line[:-1]
        else:
            self.line = [dict(side=pkg.side(0, 0, 0, 0), dec=None)] + self.line[:-1]
        self.s3_prev_side = dict(self.s4_side)
        self.s3_prev_y = self.s4_y
        self.s4 = decisions
        self.s4_side = dict(side)
        self.s4_y = y
        self.s4_cfg = dict(margin=margin, mode=mode)
        return outputs

    def trellis_targets(self, inp):
        # Per-branch targets of the dfe1 and mlse form of the block's mode
        form = block_form(pkg.DETECT_MLSE, self.s4_cfg["mode"])
        return inp["lvl_mlse_tbl"][form]["target"]

    def trellis(self, inp):
        """Viterbi decisions of the block at s4, its early esign kept."""
        side = self.s4_side
        before, after = self.s3_prev_side, inp["ffe_mlse_side_s3"]
        live_before = bool(before["valid"]) and before["epoch"] == side["epoch"] \
            and self.s3_prev_y is not None
        live_after = bool(after["valid"]) and after["epoch"] == side["epoch"]
        y_before = self.s3_prev_y if self.s3_prev_y is not None else [0] * self.symbols
        y_after = [pkg.signed(v, pkg.Y_W) for v in inp["ffe_mlse_y_s3"]]
        sym, low = viterbi.block_decisions(
            y_before, self.s4_y, y_after, live_before, live_after,
            self.trellis_targets(inp), self.block,
            self.s4_cfg["mode"] == pkg.MODE_NRZ_26G, self.s4_cfg["margin"])
        return [dict(sym=s, esign=early["esign"], lowconf=flag)
                for s, early, flag in zip(sym, self.s4, low)]
