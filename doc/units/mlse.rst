hrx_mlse: detector
==================

``hrx_mlse`` decides the symbols. Its early path is a loop-unrolled 1-tap DFE
that turns the FFE output block at s3 into early decisions at s4, in one
register stage. The clock recovery, the level adaptation and the lock monitor
work from these decisions, and the early path slices every block in the same
way whatever its detect setting, so a commit of DETECT does not move the
sampling phase or the targets. The final decisions leave the unit at s56,
``HRX_DET_LAT = 52`` cycles after the early ones, through a delay line that
keeps the output latency the same whatever the detector.

Blocks whose ``detect`` field is ``HRX_DETECT_SLICER`` are sliced a second
time at s4, with fixed thresholds between the level means, and enter the
delay line with those decisions. Blocks whose ``detect`` field is
``HRX_DETECT_MLSE`` are decided a second time by ``SYMBOLS / MLSE_BLOCK`` sliding-block Viterbi engines, and those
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
``ffe_mlse_side_s2``    in     ``hrx_side_t``                sideband of the block at s3 in the next cycle
``csr_lane_cfg``        in     ``hrx_cfg_t``                 active configuration, ``lane.mode`` and ``lane.lowconf_margin`` used
``lvl_mlse_tbl``        in     ``hrx_lvl_forms_t``           the four forms of the table from ``hrx_lvl``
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
(10-bit signed, range -512 to 508). The table is ``lvl_mlse_tbl[f]`` in the
same cycle ``t``, with targets ``T(a, p) = target[4a + p]`` and thresholds
``H(p, j) = thr[3p + j]``, all 10-bit signed. The form ``f`` is the dfe1 form
of the block's mode, ``f = hrx_lvl_form(dfe1, mode) = [mode is nrz_26g]``,
with ``mode`` the block's ``lane.mode`` from the configuration copy (see
Configuration). The block's detect field plays no part. Let ``M = 4 * margin``, where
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

Apart from the choice of the form, nothing in the early path depends on the
mode. ``hrx_lvl`` shapes the forms instead. In the nrz_26g form the three
thresholds of each hypothesis are equal, so ``d(p)`` is 0 or 3.

We keep the early path on the per-branch targets in slicer too. The
sign-error Mueller-Muller detector of ``hrx_pd`` takes the error signs of
these decisions, and against level means they would carry the first
post-cursor that the per-branch targets absorb. The loop would then settle
at another phase, and with frozen targets a commit to slicer could walk the
lane out of lock.

Example, with the reset table in form 0 (targets -384, -128, 128, 384 for
every ``p``, thresholds -256, 0, 256) and ``margin = 8``: ``y = -3`` gives ``Y = -12``,
``d = 1`` (only ``Y >= -256`` holds), ``esign = 0`` because -12 is above
-128, and ``lowconf = 1`` because ``|-12 - 0| = 12 < 32``.

Resolving the chain in one stage
--------------------------------

The recurrence above is what the unit computes. A serial chain of 144
selects does not fit in a 2.6 ns cycle, so we resolve it with a parallel
prefix. Each symbol's slicers give a map ``f_k: p -> d(p)`` with four
entries. Two maps compose as ``(g o f)(p) = g(f(p))``, and the composition is
associative, so a parallel prefix over ``ceil(log2 SYMBOLS)`` levels (8 at
144 symbols) gives every ``F_k = f_k o ... o f_0``. Then ``d_k = F_k(C)``, and
``esign_k`` and ``lowconf_k`` are the speculative ``s(p)`` and ``c(p)`` of
symbol ``k`` selected by ``d_{k-1}``. We carry the map entries one-hot
(4 bits each), so a composition is one AND-OR per bit instead of a 4:1
select behind a decode of its select lines.

The low-confidence test needs no subtraction per symbol. We form the bounds
``H(p, j) - M`` and ``H(p, j) + M`` (12-bit signed) once per cycle and
compare ``Y`` against them, so ``c(p) = OR_j (H(p, j) - M < Y < H(p, j) + M)``.
The adders sit only on the way to the low-confidence flags, which wait for
the prefix anyway.

Groups of symbols
~~~~~~~~~~~~~~~~~

The symbols are split into groups of ``GROUP = 16`` consecutive symbols (9
groups at 144 symbols, one at 16), and each group is one instance of
``hrx_mlse_dfe_group``, which is also its macro in the layout. A group holds
its 16 slicers, its own copy of the block's form and margin, the table and
bound select for that form, and a Kogge-Stone prefix over its own symbols.
Its prefix gives the local maps ``L_k = f_k o ... o f_{16g}`` for the
symbols of group ``g``.

``hrx_mlse_dfe`` composes the groups and resolves the decisions. The last
local map of each group is the map of the whole group, ``G_g``, and a second
Kogge-Stone prefix over ``G_0`` to ``G_7`` gives the map from the carry to
the end of every group. The carry into group ``g`` is ``c_0 = C`` and
``c_g = (G_{g-1} o ... o G_0)(C)``, and then ``d_k = L_k(c_g)``. The last
group's own map is not needed. At 144 symbols this is 4 levels in the group,
3 across the groups and one select each for the group carry and the symbol,
the same 9 steps as the flat prefix of 8 levels and its one select. The
carry stays in this cycle and the loop keeps its latency, so the prefix has
no register.

Each repeated module has ``/*verilator no_inline_module*/`` in its body, so
that Verilator compiles it once instead of inlining every instance.

=========================  =======================  ========================================================
Module                     Instances (144 symbols)  Contents
=========================  =======================  ========================================================
``hrx_mlse_dfe_group``     9                        form and margin registers, table and bound select,
                                                    16 slicers and a local prefix
``hrx_mlse_slicer``        144                      the four slicers of one symbol, giving ``f_k`` one-hot
                                                    and the speculative ``s(p)`` and ``c(p)``
``hrx_mlse_dfe_prefix``    10                       a prefix network of composition cells, one per group
                                                    and one across the groups
``hrx_mlse_dfe_cell``      458                      one composition ``g o f`` of two one-hot maps, 49 in
                                                    each group and 17 across the groups
=========================  =======================  ========================================================

The prefix across the groups, the group carries, the resolution of every
symbol, the selects of the error sign and the low-confidence flag, and the
s4 registers stay in ``hrx_mlse_dfe``.

A Kogge-Stone network composes at level ``l`` every map ``k >= 2^l`` with
the map ``2^l`` places before it, and the others pass unchanged. A flat
network over 144 symbols takes 897 cells, where a Sklansky network takes
496, but no map feeds more than nine loads. In the Sklansky form the last map
of each lower half feeds every cell of the upper half (64 at the last full
level), and each of the upper levels then costs a buffer tree on top of the
cell. The grouped network needs 458 cells.

Form one cycle early
~~~~~~~~~~~~~~~~~~~~

A block's form and margin would otherwise be decided at s3 from
``ffe_mlse_side_s3`` and then drive the table and bound select of every
slicer, a net of 432 loads on the critical path. The FFE gives the sideband
of the next block a cycle ahead on ``ffe_mlse_side_s2`` (its own s2
register), and the unit's configuration copy follows the epoch of that block.
So in cycle ``t - 1`` we know the form and margin of the block that is at s3
in cycle ``t``, and each group registers them next to its slicers (a one-hot
form and 8 bits of margin). No block is delayed.

The table words themselves are not registered. ``lvl_mlse_tbl`` is a
register of ``hrx_lvl`` that loads on every edge while the levels adapt, so
the table that a block meets in cycle ``t`` does not exist in cycle ``t - 1``.
Every group therefore takes all four forms from the ``hrx_lvl`` register and
selects its form locally, and the bounds are added after that select. The
table net has the whole cycle from its register, and a block meets the same
table bit for bit as before.

The critical path at 384 MHz in ASAP7 runs from the sample and the table
through the threshold compares, the prefix levels, the carry select and the
error-sign or low-confidence select. Trial syntheses of the early DFE,
mapped with Yosys to the ASAP7 RVT slow-corner library and placed, buffered
and repaired in OpenROAD, give these results.

=======  ===========  =========================  ========================  ===========
Symbols  Prefix maps  Worst slack before repair  Worst slack after repair  Area (um2)
=======  ===========  =========================  ========================  ===========
16       binary       -414 ps                    +2 ps                     1,084
48       binary       -1,988 ps                  -9 ps                     3,273
48       one-hot      -1,113 ps                  0 ps                      3,135
=======  ===========  =========================  ========================  ===========

The one-hot maps are what the RTL uses.

``make synth UNIT=mlse_dfe`` times the whole stage at 144 symbols, from the
registers and ports at s3 through the groups, the prefix across them and the
resolution into ``mlse_pd_dec_s4`` and the carry register. The slicer, the
cell and the group are units of their own in ``syn/synth.sh``, listed ahead
of ``mlse_dfe``, and each is linked into its parent through the timing model
of its own run. The models keep an arc from every input to every output it
reaches, so the path crosses a group and three cells as one timed path. The
figures below are at the slow corner before placement, from
``make synth UNIT="mlse_slicer mlse_dfe_cell mlse_dfe_group mlse_dfe"``.

===================  ======  ==========  ===========  ==============================================
Unit                 Cells   Area (um2)  Worst slack  Worst path
===================  ======  ==========  ===========  ==============================================
``mlse_slicer``      1,004   108.0       +1,773 ps    ``y``, compares, ``esign_map``
``mlse_dfe_cell``    32      4.2         +2,502 ps    ``later_map``, ``composed_map``
``mlse_dfe_group``   1,506   182.7       +991 ps      form register, table select, slicer 0, four
                                                      prefix levels, ``prefix_map`` of symbol 15
``mlse_dfe``         5,343   1,110.0     +228 ps      form register of group 0, its slicer and
                                                      prefix, three levels across the groups, group
                                                      carry and resolution, decision of symbol 135
===================  ======  ==========  ===========  ==============================================

Cells and area leave out the contained units. A group with its 16 slicers
and 49 cells comes to 2,116 um2. The worst path of ``mlse_dfe`` takes
1,647 ps inside group 0 from the clock to its last local map, 347 ps in the
three levels across the groups and 374 ps in the group carry, the
resolution and the flag select. About 390 ps of the group's part is a chain
of seven buffers that Yosys builds for the 280 loads of each form register
bit, which a buffer tree in the layout shortens. Before the groups, the same
run gave +304 ps with the form select at s3 and a flat prefix, and the path
started at the mode copy's epoch compare.

We keep the prefix in the carry's cycle, because a register inside it would
add a cycle to the early decisions and so to the clock recovery loop, whose
tracking budget has no cycle to spare.

Configuration
-------------

The unit uses ``lane.lowconf_margin`` and ``lane.mode``. We keep both in one
``hrx_cfg_copy`` keyed by ``ffe_mlse_side_s2.epoch``, starting at
``HRX_CFG_DEFAULT`` (margin 8, mode pam4_53g) with epoch 0. In a cycle where
the epoch of the block at s2 differs from the copy's epoch, that block takes
``csr_lane_cfg.lane.lowconf_margin`` and ``csr_lane_cfg.lane.mode`` of the
same cycle, and the copy takes these values and the epoch at the clock edge.
Otherwise the block takes the copy. After the edge the copy holds the
configuration of the block that has moved on to s3, which the engines use,
and the DFE groups have registered the same margin and form. The detect
setting needs no copy, because every block carries it in its sideband.

A new epoch therefore takes the active configuration of the cycle in which
its first block is at s2, one cycle before it reaches s3. The register file
loads the active bank together with the epoch at the ADC port, at least two
cycles before that block is at s2, and loads no other bank until the epoch
has reached the PCS port, so the bank is the same in both cycles. The first
block after reset carries epoch 0, as the register file resets its epoch.

The table is adapted state, not configuration. A block is sliced with the
table of the cycle it spends at s3, and ``hrx_lvl`` changes the table only on
clock edges, so every block meets one table, in the form of its own mode.
For example, after a commit that changes MODE from pam4_53g to nrz_26g the
last block of the old epoch is sliced with form 0 and the first block of the
new one, in the next cycle, with form 1. A commit that changes only DETECT
leaves the early decisions in form 0 or 1.

Slicer decisions
----------------

A block whose ``detect`` field is slicer is sliced again in the cycle ``t``
it spends at s4, from ``mlse_lvl_y_s4`` and the table of that cycle in form
``hrx_lvl_form(slicer, mode) = 2 + [mode is nrz_26g]``, with the block's mode
and margin (registered from s3 beside the block). These forms hold the level
means as targets, and their thresholds ``H(0, j)`` do not depend on ``p``.
For symbol ``k``, with ``Y = 4 * y_k`` and ``M`` as above:

* ``sym = [Y >= H(0, 0)] + [Y >= H(0, 1)] + [Y >= H(0, 2)]``,
* ``lowconf = 1`` when ``|Y - H(0, j)| < M`` for at least one ``j``,
* ``esign`` is that of the early decision.

These decisions, not the early ones, enter the first stage of the delay line
at the end of cycle ``t``. They feed nothing else. The table here is one
cycle newer than the one the early DFE used for the same block, which
differs by at most one adaptation step.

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
values ``t(a, p)`` at index ``4a + p`` of form
``hrx_lvl_form(HRX_DETECT_MLSE, mode)`` of ``lvl_mlse_tbl``, with the mode of
block ``b``, so form 0 in the PAM4 modes and form 1 in nrz_26g.

Branch metrics
~~~~~~~~~~~~~~

For a live position ``i`` and a branch ``(a, p)``, with ``Y = 4 * x(i)`` in
quarter LSBs:

* ``d = Y - t(a, p)``, 11-bit signed and exact,
* ``u = min(|d|, 255)``, the distance in quarter LSBs, saturated
  (``HRX_BM_DIST_SHIFT = 0``, ``HRX_BM_DIST_MAX = 255``), and in nrz_26g
  ``u = min(floor(|d| / 2), 255)`` (``HRX_BM_DIST_SHIFT_NRZ = 1``),
* ``BM = floor(u * u / 128)``, 0 to 508, nine bits (``HRX_BM_SQ_SHIFT = 7``,
  ``HRX_BM_W = 9``).

For example, the reset targets and ``y = 20`` give, for ``a = 2``
(``t = 128``), ``d = -48``, ``u = 48`` and ``BM = 18``, and for ``a = 1``
(``t = -128``), ``d = 208``, ``u = 208`` and ``BM = 338``. A distance of one
level spacing of the reset table (256 quarter LSBs) saturates at ``u = 255``
and ``BM = 508``.

The NRZ levels lie three PAM4 spacings apart, so with the PAM4 scale every
sample within about 32 LSB of the NRZ midpoint would saturate both branches
and carry no information, and the engine would lose symbols that the slicer
gets right. Halving the distance in nrz_26g keeps every sample between the
two levels below saturation. The reference model chose these constants by
analysis (``doc/model.rst``).
Keeping the quarter-LSB fraction of the distance matters most. Truncating the
distance to whole LSBs biases every metric by the target's fraction bits, and
that alone put the windowed detector about four times over its limit against
the float Viterbi, whatever the square was shifted by.

Path metrics and the step
~~~~~~~~~~~~~~~~~~~~~~~~~

Engine ``e`` (0 to ``SYMBOLS / MLSE_BLOCK - 1``) runs steps ``j = 0`` to
``N - 1`` over positions ``i = e * MLSE_BLOCK - 12 + j``. Its path metrics
``PM(s)`` are ``HRX_PM_W = 11`` bits wide, taken modulo 2048, and all four
start at 0. The states taken into account are all four in the PAM4 modes and only
0 and 3 in nrz_26g.

At step ``j``, for every state ``a``, every predecessor ``p`` among the
states taken into account gives the candidate ``c(p) = (PM(p) + BM(a, p))
mod 2048``. The new ``PM(a)`` is the smallest candidate and the survivor of
``a`` becomes the survivor of that ``p``, extended by the decision ``a`` at
position ``i`` when ``12 <= j < 12 + MLSE_BLOCK``. Among equal candidates the
lowest ``p`` wins. States 1 and 2 are updated in nrz_26g too, but as they are
never a predecessor or the best state there, they never reach a decision.

Candidates are ordered by modulo difference: ``x`` is smaller than ``y`` when
bit 10 of ``(x - y) mod 2048`` is set. This order is the true order because
of a bound. After any step every path metric lies within 508 of the smallest
one (a new metric is at least the old minimum and at most the old minimum
plus one branch metric), so the candidates of one state lie within 1016 of
each other, which is below half the modulus (1024). There is no normalization by
subtraction.

Decisions and low confidence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After step ``N - 1`` the best state ``s*`` is the state taken into account
with the smallest path metric, ties going to the lowest state. Decision
``n`` of engine ``e`` (symbol ``k = e * MLSE_BLOCK + n`` of block ``b``) is
the survivor of ``s*`` at position ``k``.

With ``M = 16 * lowconf_margin`` (``HRX_LOWCONF_PM_SHIFT = 4``), from the
block's ``lane.lowconf_margin``, symbol ``k`` is low-confidence when some
state ``s`` taken into account has ``(PM(s) - PM(s*)) mod 2048 < M`` and a
survivor that differs from the survivor of ``s*`` at position ``k``. So a
symbol is flagged when a path that the window could not rule out by the
margin decides it differently. The factor 16 makes the margin mean roughly
what it means for the slicers. For an isolated decision between two levels
of the reset table, a sample ``m`` LSB from the threshold gives two paths
about ``16 * m`` apart. With ``lowconf_margin`` zero no symbol is flagged,
and from 32 on every disagreement is flagged.

For a block with ``detect`` mlse, ``mlse_out_dec_s56[k]`` is ``{sym:`` the
Viterbi decision, ``esign:`` the early decision's ``esign``, ``lowconf:`` the
flag above``}``. The latency is unchanged: the block that is on
``mlse_pd_*_s4`` in cycle ``t`` is on ``mlse_out_*_s56`` in cycle ``t + 52``.

Pipelining
~~~~~~~~~~

One trellis step is one register stage (``ACS_PER_STAGE = 1``). A window
enters every engine every cycle, so each engine is a pipeline of ``N``
trellis-step stages, each holding the path metrics and survivors of one
window. Every engine and every step is an instance of the same modules:
``hrx_mlse_window`` builds the windows and carries the samples,
``hrx_mlse_engine`` chains the ``N`` instances of ``hrx_mlse_step`` and picks
the best state, and the step is built from ``hrx_mlse_bm`` (the 16 branch
metrics), ``hrx_mlse_acs`` (four add-compare-selects) and ``hrx_mlse_argmin``
(the modulo tournament, also used for the best state).

The table below follows block ``b``, which is on ``mlse_pd_*_s4`` in cycle
``t``, through the full build (``N = 48``).

=============  ========  ==========================================================
Cycle          Stage     What happens to block ``b``
=============  ========  ==========================================================
``t``          s4        window assembled, branch metrics of step 0, window register
``t + 1 + j``  s5 + j    step ``j`` (``j = 0 .. 47``), branch metrics of step ``j + 1``
``t + 49``     s53       best state, decisions and low-confidence flags, registered
``t + 50``     s54       one pad register
``t + 51``     s55       final select by ``detect``, into the s56 register
``t + 52``     s56       on ``mlse_out_dec_s56``
=============  ========  ==========================================================

The reduced build has ``N = 32`` and pads with 17 registers instead of one,
so its latency is the same. The pad sits after the decisions, where a stage
costs three bits per symbol.

The window is assembled from ``mlse_lvl_y_s4`` (block ``b``),
``ffe_mlse_y_s3`` (block ``b + 1``) and the window register itself, which
still holds block ``b - 1`` and so gives its last 12 samples without a tail
register of its own. The two live flags come from the sidebands at s3, s4 and
s5 (the first stage of the delay line). The mode and margin of block ``b``
are registered from the configuration copy at s3, and the targets are read
from ``lvl_mlse_tbl`` in cycle ``t`` through the one signal
``mlse_engine_target_s4``.

Each window position then rides a delay line of its own, only as far as the
stage before its last step. The lines are shared by all engines, and every
step taps the line of its position. The targets, mode, margin and live flags
of the window ride one shared control line beside them.

We compute the 16 branch metrics of a step in the stage before it, from the
sample and targets one stage early, and register them inside the step. With
the metrics and the add-compare-select in one stage the step missed the
clock by about 1 ns (see Timing). Step 0 takes its metrics from the window
before it is registered, in cycle ``t``. The lines still carry samples, not
metrics. A sample is 8 bits and its 16 metrics are 144, and every symbol is
used by two engines in the full build, 24 steps apart, so each step computes
its own metrics and keeps them for one stage only.

Survivors are exchanged by register and hold only decided positions. After
step ``j`` a survivor has ``min(max(j - 11, 0), MLSE_BLOCK)`` positions of two
bits, so the 12 warm-up steps carry none. Unwritten positions are never
stored.

Flip-flops of the engines, counted from the RTL structure before synthesis:

==========================  ============  ============
Item                        144 symbols   16 symbols
==========================  ============  ============
Window samples              43,104        5,728
Branch-metric registers     41,472        9,216
Path metrics                12,672        2,816
Survivors                   28,224        2,112
Control line                7,985         5,281
Decisions and pad           864           864
Total                       134,321       26,017
==========================  ============  ============

Clock gate
~~~~~~~~~~

The engine registers, including the window and pad registers, hold no reset
and sit behind one ``hrx_clock_gate`` (``u_engine_clock_gate``). Its enable
``mlse_engine_clock_enable`` is high in every cycle in which a block with
``detect`` mlse is anywhere from s3 to s56, read from the sidebands at s3, s4
and in the delay line, whether the block is valid or not. ``test_mode`` holds
the gate open. A block that is mlse keeps the gate open from the cycle it is
at s3, so the window register holds block ``b - 1`` when it is needed and the
first mlse block after a commit is decided in full. Slicer and dfe1 blocks
never read the engines, so stale engine contents behind a closed gate are
harmless.

The gate contains the only latch of the design. ``syn/elab.tcl`` finds it by
its output net (``enable_latched`` of the wrapper) and fails on any other
latch.

Timing
~~~~~~

The step must fit 2,604 ps at the ASAP7 RVT slow corner. We mapped
``hrx_mlse_step`` (``MLSE_BLOCK = 24``, ``STEP = 30``, a decided step) with
``syn/synth.tcl`` and timed it with ``syn/sta.tcl``, before placement and
without buffering repair.

=====================================================  =========  ==========
Step                                                   Slack      Area (um2)
=====================================================  =========  ==========
Metrics and add-compare-select in one stage            -973 ps    893
Metrics registered one stage ahead (the RTL)           +781 ps    936
=====================================================  =========  ==========

The first row was measured with the 10-bit metrics of an earlier constant
set, the second with the package constants. The path of the second runs from
the metric register through the candidate adders, the six pair compares, the
final-round select and the survivor multiplexers, whose select fans out to
48 bits per state. The metric stage itself (subtract, absolute value,
saturation, 8 by 8 square) is shorter.

``make synth`` maps the step, the engine, the window module and the unit one
at a time at full size, and a contained module is linked through the timing
model of its own run. The step on its own is the module default, the last
decided step (``STEP = 35``), which carries the longest survivors. The table
gives the results before placement. Cells and area leave out the contained
modules (48 steps in an engine, and the DFE, the window and six engines in
``hrx_mlse``).

===========  ======  ==========  ===========  =====================================================================
Unit         Cells   Area (um2)  Worst slack  Worst path
===========  ======  ==========  ===========  =====================================================================
mlse_step    8,741   1,057.4     +1,041 ps    ``sample_early``, branch metrics, ``bm`` register
mlse_engine  1,142   149.6       +958 ps      ``pm_out`` of step 47, best state, margin test, ``engine_lowconf``
mlse_window  50,596  18,441.9    +2,485 ps    window register to the first stage of a delay line
mlse         32,372  11,318.1    +374 ps      ``ffe_mlse_side_s3.epoch`` into the early DFE's mode copy and form select
===========  ======  ==========  ===========  =====================================================================

The ``hrx_mlse`` row links the early DFE through its own model. Its worst
path is the epoch bit of the block at s3, which the DFE's model gives a setup
time of 2,218 ps, because it decides between the mode copy and the live mode
ahead of the form select, the slicers and the prefix. The worst path that
leaves the DFE, from ``mlse_lvl_y_s4`` through the window to the early
samples of the engines, has +942 ps (``report_checks -through`` the DFE's
output pins on the netlist and models of the same run). The clock-gate latch meets its
clock-gating check with +1,242 ps.

Delay path and final decisions
------------------------------

A chain of ``HRX_DET_LAT = 52`` registers carries the early decisions and
their sideband. The block that is on ``mlse_pd_*_s4`` in cycle ``t`` is on
``mlse_out_side_s56`` and ``mlse_out_dec_s56`` in cycle ``t + 52``. The final
decision of a block is selected by its own ``detect`` field at the end of the
chain. For dfe1 it is the delayed early decision, for slicer the delayed
slicer decision of s4 (see Slicer decisions), and for mlse the Viterbi
decision given above.

``mlse_lvl_y_s4`` is ``ffe_mlse_y_s3`` of the previous cycle and is not
carried further.

Reset
-----

The sideband registers at s4 and in the whole delay chain, the carry
register, the configuration copy and its s4 stage for the slicer are reset. The sidebands reset to zero,
so ``valid`` is low on ``mlse_pd_side_s4`` in cycle 0 and on
``mlse_out_side_s56`` in cycles 0 to 52.

The form and margin registers of the DFE groups are reset too, to the dfe1
form of the reset mode (form 0, pam4_53g) and the reset
``LANE_CTRL.lowconf_margin`` of 8. That is what the configuration copy gives
at s2 while it is held in reset, so the block at s3 in cycle 0, the FFE's
reset sideband, is sliced in its own form. From then on the registers load
on every edge, and every later block brings its own form and margin from s2.

The decision and sample registers (``mlse_pd_dec_s4``, ``mlse_lvl_y_s4`` and
the 52 decision stages) have no reset, which saves about 30,000 reset flops
at 144 symbols. Their contents are undefined until the first block after
reset reaches them: ``mlse_pd_dec_s4`` and ``mlse_lvl_y_s4`` in cycle 0 and
``mlse_out_dec_s56`` in cycles 0 to 52. Every consumer qualifies them with the
sideband ``valid``, which is reset, and every one of these registers is
loaded on every edge, so no undefined value survives the first pass of a
block.

The engine registers have no reset either. An mlse block opens the engine
clock gate from the cycle it is at s3, so every register that its decisions
depend on is loaded from defined values before they are read. The first
mlse block after reset sees a dead warm-up, because the delay line that
gives the sideband of the block before it is reset.

Checker
-------

``hrx_mlse_checker`` is bound into every ``hrx_mlse`` in simulation. It
asserts:

* the early decisions of every symbol, including the first one against the
  previous block's last decision, match a serial evaluation of the
  recurrence with the previous cycle's table, in the dfe1 form of the
  block's mode, and margin,
* the sideband and samples at s4 are the s3 values of the previous cycle,
* the sideband at s3 is the one that ``ffe_mlse_side_s2`` gave in the
  previous cycle,
* the margin stays the same while the epoch at s3 does, and a new epoch
  brings ``csr_lane_cfg.lane.lowconf_margin`` of the previous cycle, when
  its first block was at s2,
* the s56 sidebands are the s4 sidebands of 52 cycles earlier, the s56
  decisions of dfe1 blocks are the early decisions of 52 cycles earlier,
  those of slicer blocks a serial slicer on the level means of 52 cycles
  earlier, and every block keeps the early ``esign``,
* the sidebands are never unknown after reset, and the decisions are never
  unknown in a valid block,
* the engine clock enable is high exactly while an mlse block is between s3
  and s56, from a sideband history of the checker's own,
* every window position of an mlse block is live exactly when the rule of
  "Window of a block" says, so no live position comes from another epoch or
  an invalid block,
* after every step, every path metric of an mlse block lies within the
  largest branch metric (508) of the smallest one.

Proof
-----

``dv/formal/pm_modulo.sby`` proves with SymbiYosys that the modulo metrics
are exact. The harness ``dv/formal/pm_modulo.sv`` drives ``hrx_mlse_acs``
with free branch metrics (at most 508), a free mode and free path metrics
within 508 of the smallest, written as a free base plus unwrapped offsets
(the smallest zero) so that every wrap of the modulus is covered. For the
state it checks, it asserts that

* the chosen predecessor is taken into account in the mode, its unwrapped
  candidate is below that of every earlier state and not above that of any
  later one (the true minimum, lowest state on ties), and the new metric is
  that candidate modulo 2048,
* the new metric is at most 508 above every old metric taken into account.
  As it is also at least the old metric it came from, no two new metrics
  lie more than 508 apart, so the bound holds again after the step,

and that ``hrx_mlse_bm`` never gives more than 508 for any sample, target
and live flag. The step holds no state in the harness, so the spread bound
is proved as a one-step invariant, and a start inside the bound stays inside
it for every window by induction over the steps.

The solvers take one state at a time in seconds but did not finish all four
in one query within several minutes, so a 2-bit counter picks the checked
state, one per cycle. The proof runs as bounded model checking at depth 4,
which reaches every value of the counter and is therefore complete. It runs
in about 10 s. Changing the tie rule of ``hrx_mlse_argmin`` or replacing a
modulo compare by a plain one makes it fail.

Tests
-----

``dv/unit/mlse/hrx_mlse_tb.sv`` replays ``dv/tests/cases/mlse/*_s<SYMBOLS>.vec``
and compares every output bit that a vector line gives. Decision and sample
columns are marked not compared where the text above calls them undefined.
The model writes ``ffe_mlse_side_s2`` of a line as ``ffe_mlse_side_s3`` of the
next line. The testbench ends the reset of every file with one more edge
that has the first line's sideband on ``ffe_mlse_side_s2``, since that block
was at s2 in the last reset cycle.

``dv/unit/mlse_engine/hrx_mlse_engine_tb.sv`` drives random blocks into
``hrx_mlse`` (random and full-scale samples, epoch edges, invalid blocks,
all three modes, margins 0, 8, 255 and random, random table forms that
change between blocks, and ``test_mode``), each announced on
``ffe_mlse_side_s2`` a cycle before it is at s3, and compares every s56 decision
with a direct Viterbi of the text above, written with unwrapped metrics in
the testbench. It runs at both sizes with ``make unit_mlse_engine``.
