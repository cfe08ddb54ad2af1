"""hrx_lvl: adaptive branch targets, thresholds and the s5 error count."""

import pkg

INT_W = 22
INT_FRAC = 12


FORMS = 4
FORMS_KIND = pkg.Array(pkg.LVL_TBL, FORMS)

# Level check of the lock monitor: inner spacings of the level means against
# the outer span (doc/interface.rst, Lock criteria)
SPACING_SHIFT = 3

# Margin check: each threshold's margin is a quarter of the gap it splits
MARGIN_SHIFT = 2


def form_of(detect, mode):
    return 2 * int(detect == pkg.DETECT_SLICER) + int(mode == pkg.MODE_NRZ_26G)


def make_form(upper, form):
    if form >= 2:
        target = []
        for a in range(4):
            level = sum(upper[4 * a:4 * a + 4]) // 4
            target += [level] * 4
    else:
        target = list(upper)
    thr = []
    for p in range(4):
        for j in range(3):
            if form % 2:
                thr.append((target[p] + target[12 + p]) // 2)
            else:
                thr.append((target[4 * j + p] + target[4 * (j + 1) + p]) // 2)
    return dict(target=target, thr=thr)


def spacing_ok(table, mode):
    """The spacing rules on the level means, which the slicer form holds."""
    mean = [table[form_of(pkg.DETECT_SLICER, pkg.MODE_PAM4_53G)]["target"][4 * a]
            for a in range(4)]
    span = mean[3] - mean[0]
    ok = span >= 1
    if mode != pkg.MODE_NRZ_26G:
        ok = ok and all((mean[a + 1] - mean[a]) << SPACING_SHIFT >= span for a in range(3))
    return int(ok)


def margins(form_table, form):
    """Threshold and margin pairs of each previous decision p, in the
    per-branch form 0 (PAM4) or 1 (nrz_26g)."""
    target = [pkg.signed(v, pkg.TGT_W) for v in form_table["target"]]
    thr = [pkg.signed(v, pkg.TGT_W) for v in form_table["thr"]]
    pairs = []
    for p in range(4):
        row = []
        for j in range(3):
            lo, hi = (p, 12 + p) if form == 1 else (4 * j + p, 4 * (j + 1) + p)
            row.append((thr[3 * p + j], (target[hi] - target[lo]) >> MARGIN_SHIFT))
        pairs.append(row)
    return pairs


def make_table(integrators, lane=None):
    """All four forms, or with a lane configuration only the form it picks."""
    upper = [v >> INT_FRAC for v in integrators]
    if lane is not None:
        return make_form(upper, form_of(lane["detect"], lane["mode"]))
    return [make_form(upper, form) for form in range(FORMS)]


class Lvl:
    def __init__(self, symbols):
        self.symbols = symbols
        self.reset()

    def reset(self):
        self.cfg = pkg.cfg_default()
        self.cfg_epoch = 0
        self.integ = [pkg.signed(v, pkg.TGT_W) << INT_FRAC for v in self.cfg["adapt"]["target"]]
        self.table = make_table(self.integ)
        self.view_form = form_of(pkg.DETECT_DFE1, self.cfg["lane"]["mode"])
        self.prev = 0
        self.s5 = None
        self.s6 = None
        self.errors = 0
        self.err_valid = 0
        self.err_s5 = [0] * self.symbols
        self.levels = [0] * 4
        self.near = 0
        self.spacing = spacing_ok(self.table, self.cfg["lane"]["mode"])
        self.lock_count = 0

    def step(self, inp):
        view = self.table[self.view_form]
        outputs = dict(lvl_mlse_tbl=[dict(target=list(f["target"]), thr=list(f["thr"]))
                                     for f in self.table],
                       lvl_csr_tbl=dict(target=list(view["target"]), thr=list(view["thr"])),
                       lvl_seq_errors_s5=self.errors, lvl_seq_valid_s5=self.err_valid,
                       lvl_seq_levels_s5=list(self.levels), lvl_seq_spacing_ok=self.spacing,
                       lvl_seq_near_s5=self.near, lvl_adapt_err_s5=list(self.err_s5))
        side = inp["mlse_pd_side_s4"]
        live = inp["csr_lane_cfg"]
        ctrl = inp["seq_lane_ctrl"]
        copy_cfg = self.cfg

        # All four forms from the integrators; the register view is the
        # per-branch form of the s5 block's mode
        next_table = make_table(self.integ)
        next_view = form_of(pkg.DETECT_DFE1, copy_cfg["lane"]["mode"])
        next_spacing = spacing_ok(self.table, copy_cfg["lane"]["mode"])

        # Integrators: a reload marked on the s5 block or the sequencer's
        # reload, both from the bank of the s5 block, else the s6 update
        if (self.s5 is not None and self.s5["reload"]) or inp.get("seq_lane_reload", 0):
            next_integ = [pkg.signed(v, pkg.TGT_W) << INT_FRAC
                          for v in copy_cfg["adapt"]["target"]]
        elif self.s6 is not None:
            next_integ = self.update(self.s6)
        else:
            next_integ = list(self.integ)

        # Sums and enables of the s5 block, registered into s6
        next_s6 = None
        ready = False
        if self.s5 is not None:
            next_s6 = self.sums(self.s5, copy_cfg, ctrl, inp["lf_lvl_sparse"])
            ready = next_s6["branch_on"]
            next_s6["branch_on"] = ready and (not ctrl["lock"] or self.lock_count == 0)

        # In lock only every 256th ready block adapts the branches
        if not ctrl["lock"]:
            self.lock_count = 0
        elif ready:
            self.lock_count = (self.lock_count + 1) % 256

        # Errors of the block at s4 against the current table
        load = side["epoch"] != self.cfg_epoch
        block_cfg = live if load else copy_cfg
        reload = load and (pkg.cfg_restarts(copy_cfg, live)
                           or (not live["adapt"]["lvl_en"] and not live["adapt"]["tgt_en"]))
        magnitude = 4 * block_cfg["seq"]["lock_err_mag"]
        # Per-branch targets, as the early decisions use in every detect setting
        target = [pkg.signed(v, pkg.TGT_W) for v in self.table[0]["target"]]
        # Thresholds and margins of the form the early DFE slices with
        near_form = int(block_cfg["lane"]["mode"] == pkg.MODE_NRZ_26G)
        pairs = margins(self.table[near_form], near_form)
        dec = inp["mlse_pd_dec_s4"]
        ys = inp["mlse_lvl_y_s4"]
        errors = []
        decided = []
        previous = self.prev
        count = 0
        near = 0
        for k in range(self.symbols):
            d = dec[k]["sym"]
            y4 = 4 * pkg.signed(ys[k], pkg.Y_W)
            e = y4 - target[4 * d + previous]
            errors.append(e)
            decided.append((d, previous))
            if e > magnitude or e < -magnitude:
                count += 1
            if any(-m <= y4 - h <= m for h, m in pairs[previous]):
                near += 1
            previous = d
        self.prev = dec[self.symbols - 1]["sym"]
        self.errors = count
        self.near = near
        self.err_valid = side["valid"]
        self.err_s5 = errors
        self.levels = [sum(1 for k in range(self.symbols) if dec[k]["sym"] == a)
                       for a in range(4)]

        if load:
            self.cfg = {k: (dict(v) if isinstance(v, dict) else v) for k, v in live.items()}
            self.cfg_epoch = side["epoch"]
        self.s6 = next_s6
        self.s5 = dict(valid=side["valid"], errors=errors, decided=decided, reload=reload)
        self.integ = next_integ
        self.table = next_table
        self.spacing = next_spacing
        self.view_form = next_view
        return outputs

    def sums(self, block, cfg, ctrl, sparse):
        adapt = cfg["adapt"]
        freeze = sparse or ctrl["eye_active"] or not block["valid"]
        counts = [0] * 16
        for e, (a, p) in zip(block["errors"], block["decided"]):
            counts[4 * a + p] += (e > 0) - (e < 0)
        return dict(
            counts=counts,
            level_on=bool(ctrl["lvl_adapt"] and adapt["lvl_en"] and not freeze),
            branch_on=bool(ctrl["tgt_adapt"] and adapt["tgt_en"] and not freeze),
            mu_lvl=adapt["mu_lvl"], mu_tgt=adapt["mu_tgt"])

    def update(self, s6):
        counts = s6["counts"]
        rows = [sum(counts[4 * a:4 * a + 4]) for a in range(4)]
        low, high = -(1 << (INT_W - 1)), (1 << (INT_W - 1)) - 1
        result = []
        for i in range(16):
            delta = 0
            if s6["level_on"]:
                delta += shift(rows[i // 4], 16 - s6["mu_lvl"])
            if s6["branch_on"]:
                delta += shift(counts[i], 16 - s6["mu_tgt"])
            result.append(max(low, min(high, self.integ[i] + delta)))
        return result


def shift(value, exponent):
    return value << exponent if exponent >= 0 else value >> (-exponent)
