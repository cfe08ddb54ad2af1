"""hrx_mlse: early loop-unrolled 1-tap DFE and the final-decision delay line."""

import numpy as np

import pkg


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


class Mlse:
    def __init__(self, symbols):
        self.symbols = symbols
        self.reset()

    def reset(self):
        self.margin = pkg.cfg_default()["lane"]["lowconf_margin"]
        self.cfg_epoch = 0
        self.carry = 0
        self.s4 = None
        self.s4_side = pkg.side(0, 0, 0, 0)
        self.s4_y = None
        self.line = [None] * pkg.DET_LAT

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
            self.margin = margin
            self.cfg_epoch = side["epoch"]
        else:
            margin = self.margin
        y = [pkg.signed(v, pkg.Y_W) for v in inp["ffe_mlse_y_s3"]]
        decisions, self.carry = slice_block(y, inp["lvl_mlse_tbl"], margin, self.carry)

        if self.s4 is not None:
            self.line = [dict(side=dict(self.s4_side), dec=self.s4)] + self.line[:-1]
        else:
            self.line = [dict(side=pkg.side(0, 0, 0, 0), dec=None)] + self.line[:-1]
        self.s4 = decisions
        self.s4_side = dict(side)
        self.s4_y = y
        return outputs
