hrx_mlse: detector
==================

``hrx_mlse`` decides the symbols. Its early path is a loop-unrolled 1-tap DFE
that turns the FFE output block at s3 into early decisions at s4, in one
register stage. The clock recovery, the level adaptation and the lock monitor
work from these decisions in every detect setting. The final decisions leave
the unit at s56, ``HRX_DET_LAT = 52`` cycles after the early ones, through a
delay line that keeps the output latency the same whatever the detector.

Blocks whose ``detect`` field is ``HRX_DETECT_MLSE`` are decided a second
time by ``SYMBOLS / MLSE_BLOCK`` sliding-block Viterbi engines, and those
decisions replace the delayed early ones at s56. The engines only ever see
blocks of one configuration epoch in a window, and they sit behind a clock
gate that is open only while mlse blocks are in flight.

Cycle ``t = 0`` below is the first cycle after the lane reset (``rst_n``) is
released.

Ports
-----

======================  =====  ============================  ==================================================
Port                    Dir    Type                          Use
======================  =====  ============================  ==================================================
``clk``                 in     logic                         lane clock
``rst_n``               in     logic                         lane reset, active low
``test_mode``           in     logic                         holds the engines' clock gate open
``ffe_mlse_y_s3``       in     ``hrx_y_t [SYMBOLS-1:0]``     FFE output block, element 0 earliest
``ffe_mlse_side_s3``    in     ``hrx_side_t``                sideband of the block at s3
``csr_lane_cfg``        in     ``hrx_cfg_t``                 active configuration, ``lane.mode`` and ``lane.lowconf_margin`` used
``lvl_mlse_tbl``        in     ``hrx_lvl_tbl_t``             targets and thresholds from ``hrx_lvl``
``seq_lane_ctrl``       in     ``hrx_seq_ctrl_t``            not used
``mlse_pd_side_s4``     out    ``hrx_side_t``                sideband at s4, registered
``mlse_pd_dec_s4``      out    ``hrx_dec_t [SYMBOLS-1:0]``   early decisions, registered
``mlse_lvl_y_s4``       out    ``hrx_y_t [SYMBOLS-1:0]``     ``ffe_mlse_y_s3`` delayed one cycle
``mlse_out_side_s56``   out    ``hrx_side_t``                sideband at s56, registered
``mlse_out_dec_s56``    out    ``hrx_dec_t [SYMBOLS-1:0]``   final decisions, registered
======================  =====  ============================  ==================================================

The parameters are ``SYMBOLS``, ``MLSE_BLOCK`` and ``ACS_PER_STAGE``.
``SYMBOLS`` must be a multiple of ``MLSE_BLOCK`` and ``ACS_PER_STAGE`` must
be 1, which elaboration checks.

Early decisions
---------------

Every symbol gets four speculative slicers, one per hypothesis ``p`` of the
previous decision. All compares are done in quarter LSBs of the FFE output
(two fraction bits, ``HRX_TGT_FRAC``), the format of the table.

For symbol ``k`` of the block at s3 in cycle ``t`` let ``Y = 4 * y_k``
(10-bit signed, range -512 to 508). The table is ``lvl_mlse_tbl`` in the same
cycle ``t``, with targets ``T(a, p) = target[4a + p]`` and thresholds
``H(p, j) = thr[3p + j]``, all 10-bit signed. Let ``M = 4 * margin``, where
``margin`` is the block's ``lowconf_margin`` (0 to 255, so ``M`` is 0 to 1020).
For each hypothesis ``p = 0..3``:

* ``d(p) = [Y >= H(p, 0)] + [Y >= H(p, 1)] + [Y >= H(p, 2)]``, a level
  index 0 to 3. A sample exactly on a threshold goes up.
* ``s(p) = [Y < T(d(p), p)]``, the error sign, 1 for a negative error
  ``Y - T(d(p), p)``. A zero error gives 0.
* ``c(p) = 1`` when ``|Y - H(p, j)| < M`` for at least one ``j``, else 0. This
  is the same as the distance to the nearest of the three thresholds being
  below ``M``. With ``margin = 0`` no symbol is flagged.

The decisions follow the recurrence

* ``d_{-1} = C``, the carry register,
* ``d_k = d(p = d_{k-1})``, ``esign_k = s(p = d_{k-1})`` and
  ``lowconf_k = c(p = d_{k-1})`` for ``k = 0 .. SYMBOLS-1``,

and ``mlse_pd_dec_s4[k]`` in cycle ``t + 1`` is ``{sym: d_k, esign:
esign_k, lowconf: lowconf_k}``. The carry register ``C`` takes
``d_{SYMBOLS-1}`` on every edge, whether the block is valid or not, and resets
to 0. So the first symbol of a block is decided under the last decision of the
block before it, including an invalid one, and the first block after reset
is decided as if the symbol before it had been level 0.

Nothing else in the unit depends on the mode or the detect setting.
``hrx_lvl`` shapes the table instead. In slicer mode its targets and
thresholds do not depend on ``p``, so the four slicers agree and the unit is
a plain slicer with the same latency. In nrz_26g the three thresholds of each
hypothesis are equal, so ``d(p)`` is 0 or 3.

Example, with the reset table (targets -384, -128, 128, 384 for every ``p``,
thresholds -256, 0, 256) and ``margin = 8``: ``y = -3`` gives ``Y = -12``,
``d = 1`` (only ``Y >= -256`` holds), ``esign = 0`` because -12 is above
-128, and ``lowconf = 1`` because ``|-12 - 0| = 12 < 32``.

Resolving the chain in one stage
--------------------------------

The recurrence above is what the unit computes. A serial chain of 144
selects does not fit in a 2.6 ns cycle, so we resolve it with a parallel
prefix. Each symbol's slicers give a map ``f_k: p -> d(p)`` with four
entries. Two maps compose as ``(g o f)(p) = g(f(p))``, and the composition is
associative, so a Sklansky prefix over ``ceil(log2 SYMBOLS)`` levels (8 at
144 symbols) gives every ``F_k = f_k o ... o f_0``. Then ``d_k = F_k(C)``, and
``esign_k`` and ``lowconf_k`` are the speculative ``s(p)`` and ``c(p)`` of
symbol ``k`` selected by ``d_{k-1}``. We carry the map entries one-hot
(4 bits each), so a composition is one AND-OR per bit instead of a 4:1
select behind a decode of its select lines.

The low-confidence test needs no subtraction per symbol. We form the bounds
``H(p, j) - M`` and ``H(p, j) + M`` (12-bit signed) once per cycle and
compare ``Y`` against them, so ``c(p) = OR_j (H(p, j) - M < Y < H(p, j) + M)``.

The critical path at 384 MHz in ASAP7 runs from the sample and the table
through the threshold compares, the prefix levels with buffering for their
fan-out, the carry select and the error-sign or low-confidence select. Trial
syntheses of the early DFE, mapped with Yosys to the ASAP7 RVT slow-corner
library and placed, buffered and repaired in OpenROAD, give these results.

=======  ===========  =========================  ========================  ===========
Symbols  Prefix maps  Worst slack before repair  Worst slack after repair  Area (um2)
=======  ===========  =========================  ========================  ===========
16       binary       -414 ps                    +2 ps                     1,084
48       binary       -1,988 ps                  -9 ps                     3,273
48       one-hot      -1,113 ps                  0 ps                      3,135
=======  ===========  =========================  ========================  ===========

The one-hot maps are what the RTL uses. The 144-symbol build adds two prefix
levels and a deeper table fan-out and has not been timed, so it is the path
to watch in the first full synthesis.

Configuration
-------------

Only ``lane.lowconf_margin`` is used. We keep it in an ``hrx_cfg_copy`` keyed
by ``ffe_mlse_side_s3.epoch``, starting at ``HRX_CFG_DEFAULT`` (8) with epoch
0. In a cycle where the epoch of the block at s3 differs from the copy's
epoch, that block is sliced with ``csr_lane_cfg.lane.lowconf_margin`` of the
same cycle, and the copy takes this value and epoch at the clock edge.
Otherwise the block uses the copy.

The table is adapted state, not configuration. A block is sliced with the
table of the cycle it spends at s3, and ``hrx_lvl`` changes the table only on
clock edges, so every block meets one table.

Viterbi engines
---------------

The trellis has four states, the previous symbol ``p``, and every state can
be reached from every state. The branch from state ``p`` to state ``a`` at a
symbol expects the FFE output ``t(a, p)``, the branch target of ``hrx_lvl``,
so the targets carry the first post-cursor and the level nonlinearity. Each
engine decides ``MLSE_BLOCK`` consecutive symbols of a block from a window of
``N = 12 + MLSE_BLOCK + 12`` symbols: 12 warm-up symbols before them, the
decided ones, and 12 look-ahead symbols after them. That is 48 steps in the
full build and 32 in the reduced one. Survivors are kept by register
exchange, and at the end of the window the best state's survivor gives the
decisions. There is no traceback.

Window of a block
~~~~~~~~~~~~~~~~~

Let block ``b`` be the block on ``mlse_pd_side_s4`` and ``mlse_lvl_y_s4`` in
cycle ``t``. Block ``b - 1`` is the block that was there in cycle ``t - 1``,
and block ``b + 1`` is the block on ``ffe_mlse_side_s3`` and
``ffe_mlse_y_s3`` in cycle ``t``, whether these blocks are valid or not. For
``i`` from ``-12`` to ``SYMBOLS + 11`` the window sample ``x(i)`` is

* ``y`` of block ``b - 1`` at index ``i + SYMBOLS`` for ``i < 0``,
* ``y`` of block ``b`` at index ``i`` for ``0 <= i < SYMBOLS``,
* ``y`` of block ``b + 1`` at index ``i - SYMBOLS`` for ``i >= SYMBOLS``.

A position from a neighbouring block is live only when that block is valid
and has the same epoch as block ``b``. The positions of block ``b`` itself are
always live. A dead position has every branch metric zero, which is how a
window is kept inside one epoch and one stretch of valid blocks. With zero
metrics the warm-up leaves all four path metrics equal, so the first engine
after an epoch edge, a lane reset or an ``adc_valid`` gap starts from equal
metrics at the edge. Zero metrics in the look-ahead let every state take the
best predecessor, so all four survivors become the best path at the edge and
the last engine before an edge decides from its best state without
look-ahead.

All positions of the window use the same targets, those of the table in
cycle ``t``, and the configuration of block ``b`` (its ``lane.mode`` and
``lane.lowconf_margin``, taken from the unit's epoch-keyed configuration
copy as the early DFE takes its margin). The targets are the 16 per-branch
values ``t(a, p)`` at index ``4a + p``, the form that ``hrx_lvl`` presents for
the dfe1 and mlse settings.

Branch metrics
~~~~~~~~~~~~~~

For a live position ``i`` and a branch ``(a, p)``, with ``Y = 4 * x(i)`` in
quarter LSBs:

* ``d = Y - t(a, p)``, 11-bit signed and exact,
* ``u = min(floor(|d| / 4), 63)``, the distance in FFE output LSBs,
  saturated (``HRX_BM_DIST_SHIFT``, ``HRX_BM_DIST_MAX``),
* ``BM = floor(u * u / 64)``, 0 to 62, six bits (``HRX_BM_SQ_SHIFT``,
  ``HRX_BM_W``).

For example, the reset targets and ``y = 20`` give, for ``a = 2``
(``t = 128``), ``d = -48``, ``u = 12`` and ``BM = 2``, and for ``a = 1``
(``t = -128``), ``d = 208``, ``u = 52`` and ``BM = 42``. A distance of one
level spacing of the reset table (64 LSB) saturates at ``u = 63`` and
``BM = 62``.

The reference model chooses these constants by analysis and reports the loss
against a float Viterbi (``doc/model.rst``).

Path metrics and the step
~~~~~~~~~~~~~~~~~~~~~~~~~

Engine ``e`` (0 to ``SYMBOLS / MLSE_BLOCK - 1``) runs steps ``j = 0`` to
``N - 1`` over positions ``i = e * MLSE_BLOCK - 12 + j``. Its path metrics
``PM(s)`` are ``HRX_PM_W = 8`` bits wide, taken modulo 256, and all four start
at 0. The states taken into account are all four in the PAM4 modes and only
0 and 3 in nrz_26g.

At step ``j``, for every state ``a``, every predecessor ``p`` among the
states taken into account gives the candidate ``c(p) = (PM(p) + BM(a, p))
mod 256``. The new ``PM(a)`` is the smallest candidate and the survivor of
``a`` becomes the survivor of that ``p``, extended by the decision ``a`` at
position ``i`` when ``12 <= j < 12 + MLSE_BLOCK``. Among equal candidates the
lowest ``p`` wins. States 1 and 2 are updated in nrz_26g too, but as they are
never a predecessor or the best state there, they never reach a decision.

Candidates are ordered by modulo difference: ``x`` is smaller than ``y`` when
bit 7 of ``(x - y) mod 256`` is set. This order is the true order because of a
bound. After any step every path metric lies within 62 of the smallest one
(a new metric is at least the old minimum and at most the old minimum plus
one branch metric), so the candidates of one state lie within 124 of each
other, which is below half the modulus. There is no normalization by
subtraction.

Decisions and low confidence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After step ``N - 1`` the best state ``s*`` is the state taken into account
with the smallest path metric, ties going to the lowest state. Decision
``n`` of engine ``e`` (symbol ``k = e * MLSE_BLOCK + n`` of block ``b``) is
the survivor of ``s*`` at position ``k``.

With ``M`` the block's ``lane.lowconf_margin`` in path-metric units, symbol
``k`` is low-confidence when some state ``s`` taken into account has
``(PM(s) - PM(s*)) mod 256 < M`` and a survivor that differs from the
survivor of ``s*`` at position ``k``. So a symbol is flagged when a path that
the window could not rule out by the margin decides it differently. With
``M = 0`` no symbol is flagged, and with ``M`` above 62 every disagreement is
flagged.

For a block with ``detect`` mlse, ``mlse_out_dec_s56[k]`` is ``{sym:`` the
Viterbi decision, ``esign:`` the early decision's ``esign``, ``lowconf:`` the
flag above``}``. The latency is unchanged: the block that is on
``mlse_pd_*_s4`` in cycle ``t`` is on ``mlse_out_*_s56`` in cycle ``t + 52``.

Clock gate and pipelining
~~~~~~~~~~~~~~~~~~~~~~~~~

One trellis step is one register stage (``ACS_PER_STAGE = 1``). A window
enters every engine every cycle, so each engine is a pipeline of ``N``
trellis-step stages, each stage holding the path metrics and survivors of one
window and the samples that its later steps still need. Every engine and
every step is an instance of the same modules. The engine registers hold no
reset and sit behind an ``hrx_clock_gate``. The gate is open in every cycle in
which a block with ``detect`` mlse is anywhere from s3 to s56, and always
while ``test_mode`` is high, so the first mlse block after a commit is decided
in full.

We compute the 16 branch metrics of a position at the step that uses it, from
the sample carried down the pipeline. Every symbol is used by two engines, 24
steps apart, so carrying the 8-bit sample and computing its metrics twice is
about five times smaller than computing them once and carrying 96 bits of
metrics to both uses.

Delay path and final decisions
------------------------------

A chain of ``HRX_DET_LAT = 52`` registers carries the early decisions and
their sideband. The block that is on ``mlse_pd_*_s4`` in cycle ``t`` is on
``mlse_out_side_s56`` and ``mlse_out_dec_s56`` in cycle ``t + 52``. The final
decision of a block is selected by its own ``detect`` field at the end of the
chain. For slicer and dfe1 it is the delayed early decision, and for mlse it
is the Viterbi decision given above.

``mlse_lvl_y_s4`` is ``ffe_mlse_y_s3`` of the previous cycle and is not
carried further.

Reset
-----

The sideband registers at s4 and in the whole delay chain, the carry
register and the configuration copy are reset. The sidebands reset to zero,
so ``valid`` is low on ``mlse_pd_side_s4`` in cycle 0 and on
``mlse_out_side_s56`` in cycles 0 to 52.

The decision and sample registers (``mlse_pd_dec_s4``, ``mlse_lvl_y_s4`` and
the 52 decision stages) have no reset, which saves about 30,000 reset flops
at 144 symbols. Their contents are undefined until the first block after
reset reaches them: ``mlse_pd_dec_s4`` and ``mlse_lvl_y_s4`` in cycle 0 and
``mlse_out_dec_s56`` in cycles 0 to 52. Every consumer qualifies them with the
sideband ``valid``, which is reset, and every one of these registers is
loaded on every edge, so no undefined value survives the first pass of a
block.

Checker
-------

``hrx_mlse_checker`` is bound into every ``hrx_mlse`` in simulation. It
asserts:

* the early decisions of every symbol, including the first one against the
  previous block's last decision, match a serial evaluation of the
  recurrence with the previous cycle's table and margin,
* the sideband and samples at s4 are the s3 values of the previous cycle,
* the margin stays the same while the epoch at s3 does, and a new epoch
  brings ``csr_lane_cfg.lane.lowconf_margin`` of that cycle,
* the s56 outputs are the s4 outputs of 52 cycles earlier,
* the sidebands are never unknown after reset, and the decisions are never
  unknown in a valid block.

Tests
-----

``dv/unit/mlse/hrx_mlse_tb.sv`` replays ``dv/tests/cases/mlse/*_s<SYMBOLS>.vec``
and compares every output bit that a vector line gives. Decision and sample
columns are marked not compared where the text above calls them undefined.
