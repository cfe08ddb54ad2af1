"""hrx_ffe: 24-tap FFE with main position, config taps and a swap bank."""

import numpy as np

import pkg

HISTORY = pkg.FFE_TAPS - 1


def applied_taps(main_pos, main_tap, pre1_tap, bank):
    taps = list(bank)
    if main_pos < pkg.FFE_TAPS:
        taps[main_pos] = main_tap
    if 0 < main_pos <= pkg.FFE_TAPS:
        taps[main_pos - 1] = pre1_tap
    return taps


def ffe_sum(window, taps):
    """window: samples x[n-23..n] per output as a (S, 24) matrix, newest last."""
    return window[:, ::-1] @ np.asarray(taps, dtype=np.int64)


def filter_block(history, block, taps):
    """Fixed-point output and the exact sum / 64 for one block."""
    stream = np.concatenate([history, block]).astype(np.int64)
    s = block.size
    index = np.arange(s)[:, None] + np.arange(pkg.FFE_TAPS)[None, :]
    window = stream[index]
    total = ffe_sum(window, taps)
    y = np.clip((total + 32) >> pkg.FFE_SHIFT, -128, 127)
    return y, total / 64.0, stream[-HISTORY:]


class Ffe:
    def __init__(self, symbols):
        self.symbols = symbols
        self.reset()

    def reset(self):
        default = pkg.cfg_default()["ffe"]
        start = pkg.ffe_start_taps(pkg.cfg_default())
        self.cfg = dict(main_pos=default["main_pos"], main_tap=default["main_tap"],
                        pre1_tap=default["pre1_tap"])
        self.cfg_epoch = 0
        self.bank_cfg = dict(mode=pkg.cfg_default()["lane"]["mode"], main_pos=default["main_pos"],
                             tap=list(start))
        self.active = list(start)
        self.staged = list(start)
        self.pending = 0
        self.history = np.zeros(HISTORY, dtype=np.int64)
        self.prev_marker = 0
        self.s2 = None
        self.s3 = dict(y=[0] * self.symbols, side=pkg.side(0, 0, 0, 0))
        self.live = applied_taps(default["main_pos"], default["main_tap"],
                                 default["pre1_tap"], start)
        self.float_out = None

    def step(self, inp):
        side_s2 = self.s2["side"] if self.s2 is not None else pkg.side(0, 0, 0, 0)
        outputs = dict(ffe_mlse_y_s3=list(self.s3["y"]),
                       ffe_mlse_side_s3=dict(self.s3["side"]),
                       ffe_csr_taps=list(self.live),
                       ffe_mlse_side_s2=dict(side_s2))
        live = inp["csr_lane_cfg"]
        cfg = live["ffe"]
        side = inp["tiadc_ffe_side_s1"]

        start = pkg.ffe_start_taps(live)
        load = side["epoch"] != self.cfg_epoch
        reload = load and (live["lane"]["mode"] != self.bank_cfg["mode"]
                           or cfg["main_pos"] != self.bank_cfg["main_pos"]
                           or not live["adapt"]["ffe_en"]
                           or start != self.bank_cfg["tap"])
        if load:
            block_cfg = dict(main_pos=cfg["main_pos"], main_tap=cfg["main_tap"],
                             pre1_tap=cfg["pre1_tap"])
            self.cfg = dict(block_cfg)
            self.cfg_epoch = side["epoch"]
            self.bank_cfg = dict(mode=live["lane"]["mode"], main_pos=cfg["main_pos"],
                                 tap=list(start))
        else:
            block_cfg = self.cfg

        # The sequencer's reload loads the start taps of this block's bank on
        # the edge that ends the cycle, and the block still runs on the old bank
        if reload:
            bank = list(start)
            self.active = list(start)
            self.staged = list(start)
            self.pending = 0
        elif inp.get("seq_lane_reload", 0):
            bank = self.active
            self.active = list(self.bank_cfg["tap"])
            self.staged = list(self.bank_cfg["tap"])
            self.pending = 0
        else:
            bank = self.active
            if self.pending:
                self.active = list(self.staged)
            if inp["adapt_ffe_swap"]:
                self.staged = list(inp["adapt_ffe_bank"])
            self.pending = inp["adapt_ffe_swap"]

        taps = applied_taps(block_cfg["main_pos"], block_cfg["main_tap"],
                            block_cfg["pre1_tap"], bank)
        block = np.array([pkg.signed(v, pkg.ADC_W) for v in inp["tiadc_ffe_sample_s1"]],
                         dtype=np.int64)
        y, exact, self.history = filter_block(self.history, block, taps)
        self.float_out = exact

        out_side = dict(side)
        if block_cfg["main_pos"] > 0:
            out_side["marker"] = self.prev_marker
        self.prev_marker = side["marker"]

        self.s3 = self.s2 if self.s2 is not None else dict(y=[0] * self.symbols,
                                                         side=pkg.side(0, 0, 0, 0))
        self.s2 = dict(y=[int(v) for v in y], side=out_side)
        self.live = [pkg.signed(t, pkg.TAP_W) for t in taps]
        return outputs
