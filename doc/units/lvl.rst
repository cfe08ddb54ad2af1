hrx_lvl: levels and branch targets
==================================

``hrx_lvl`` keeps the 16 branch targets ``t(a, p)``, the expected FFE output
for symbol ``a`` after symbol ``p``. Adapted per branch, they carry the level
nonlinearity of the transmitter and the first post-cursor that the FFE leaves
behind. From them we derive the per-hypothesis thresholds of the early DFE
and hand both to ``hrx_mlse`` as one registered table. The table is given
in all four of its forms side by side. The early DFE slices each block with
the per-branch form of that block's mode, whatever its detect setting, and
``hrx_mlse`` slices slicer blocks a second time with the level-mean form. The
unit also computes the error of every early decision against its target, one stage
after the decisions (s5), counts the large ones for the sequencer's lock
monitor and passes the errors on to the tap adaptation. For the lock
monitor's level check it also counts the decisions of each level and flags
level means whose spacing no working lock gives, and for its margin check it
counts the decisions that lie close to a threshold.

All targets, thresholds and errors are in quarter LSBs of the FFE output
(``HRX_TGT_FRAC = 2``). Cycle ``t = 0`` below is the first cycle after the
lane reset (``rst_n``) is released, and every register of the unit is reset.

Ports
-----

======================  =====  ============================  ==================================================
Port                    Dir    Type                          Use
======================  =====  ============================  ==================================================
``clk``                 in     logic                         lane clock
``rst_n``               in     logic                         lane reset, active low
``mlse_pd_side_s4``     in     ``hrx_side_t``                sideband of the block at s4
``mlse_pd_dec_s4``      in     ``hrx_dec_t [SYMBOLS-1:0]``   early decisions, only ``sym`` is used
``mlse_lvl_y_s4``       in     ``hrx_y_t [SYMBOLS-1:0]``     FFE output of the block at s4
``csr_lane_cfg``        in     ``hrx_cfg_t``                 active configuration
``seq_lane_ctrl``       in     ``hrx_seq_ctrl_t``            ``lvl_adapt``, ``tgt_adapt``, ``lock``, ``eye_active``
``lf_lvl_sparse``       in     logic                         too few transitions, freezes adaptation
``seq_lane_reload``     in     logic                         reload of the targets (``hrx_seq``)
``lvl_mlse_tbl``        out    ``hrx_lvl_forms_t``           the four table forms, registered
``lvl_csr_tbl``         out    ``hrx_lvl_tbl_t``             register view of the table (see Table)
``lvl_seq_errors_s5``   out    8 bits                        large errors of the block at s5, registered
``lvl_seq_valid_s5``    out    logic                         the block at s5 was valid, registered
``lvl_seq_levels_s5``   out    ``hrx_level_count_t``         decisions at each level of the block at s5, registered
``lvl_seq_spacing_ok``  out    logic                         the level means pass the spacing rules, registered
``lvl_seq_near_s5``     out    8 bits                        decisions near a threshold in the block at s5, registered
``lvl_adapt_err_s5``    out    see below                     error of every symbol of the block at s5, registered
======================  =====  ============================  ==================================================

``lvl_adapt_err_s5`` is ``logic [SYMBOLS-1:0][HRX_ERR_W-1:0]``. Element ``k``
is the 11-bit two's complement error ``e_k`` of symbol ``k``.

``SYMBOLS`` must not exceed 255, so the error count fits its 8 bits.

Configuration
-------------

We keep a copy of the whole ``hrx_cfg_t`` in an ``hrx_cfg_copy`` keyed by
``mlse_pd_side_s4.epoch``, starting at ``HRX_CFG_DEFAULT`` with epoch 0. It
loads on the edge that moves the first block of a new epoch from s4 to s5.
Below, the configuration of the block at s4 is ``csr_lane_cfg`` of the same
cycle when that block's epoch differs from the copy's epoch and the copy
otherwise. The configuration of the block at s5 is always the copy.

==========================  ==========================================================
Field                       Use
==========================  ==========================================================
``lane.mode``               form of the register view and of the margin check, and reload on change
``ffe.main_pos``            reload on change
``adapt.lvl_en``            enables level adaptation, and reload when off with tgt_en
``adapt.tgt_en``            enables per-branch adaptation
``adapt.mu_lvl``            level step
``adapt.mu_tgt``            per-branch step
``adapt.target``            reset and reload values of the 16 targets
``seq.lock_err_mag``        error magnitude for the lock monitor, FFE output LSBs
==========================  ==========================================================

Errors at s5
------------

For the block at s4 in cycle ``t``, with decisions ``d_k`` (``sym`` of
``mlse_pd_dec_s4[k]``) and samples ``y_k``:

* the previous decision is ``q_0 = Q`` for ``k = 0`` and ``q_k = d_{k-1}``
  otherwise, where ``Q`` is a 2-bit register that takes ``d_{SYMBOLS-1}`` on
  every edge, valid block or not, and resets to 0,
* the error is ``e_k = 4 * y_k - target[4 d_k + q_k]`` (11-bit signed,
  ``HRX_ERR_W``, never overflows), with the per-branch targets of the table
  register in cycle ``t`` (form 0, whose targets form 1 shares) in every
  detect setting, as the early decisions use them,
* the symbol is a large error when ``e_k > 4 * lock_err_mag`` or
  ``e_k < -4 * lock_err_mag``, with ``lock_err_mag`` of the block's
  configuration at s4.

In cycle ``t + 1`` ``lvl_seq_errors_s5`` is the number of large errors in the
block, ``lvl_seq_valid_s5`` the block's ``valid`` and ``lvl_adapt_err_s5[k]``
the error ``e_k``. The count and the errors are given for invalid blocks too,
where they follow from whatever the decision and sample inputs hold. All
three are 0 in cycle 0.

Note that the table used here is one cycle newer than the one that made the
decisions. The difference is at most one adaptation step.

Level check
-----------

Two more outputs feed the level check of the sequencer's lock monitor
(``doc/interface.rst``, Lock criteria).

In cycle ``t + 1`` element ``a`` of ``lvl_seq_levels_s5`` is the number of
symbols of the block at s4 in cycle ``t`` with ``d_k = a``. The four counts
add up to ``SYMBOLS``. Like the error count, they are given for invalid
blocks too and are 0 in cycle 0.

``lvl_seq_spacing_ok`` judges the level means ``m_a``, the targets of form 2
(see Table), of the table register. In cycle ``u + 1`` it is 1 when, with the
table register of cycle ``u`` and the mode of the block at s5 in cycle
``u``, ``S = m_3 - m_0 >= 1`` and, in the PAM4 modes,
``8 (m_{a+1} - m_a) >= S`` for ``a`` = 0, 1 and 2. It resets to the value
of the reset table, which is 1. For example, the reset targets give
``S = 768`` and inner spacings of 256, and the rule would still pass with
the inner levels at -288 and 128, but not at -289 and 128.

A commit that reloads the targets (the first block at s5 in cycle ``t``)
changes the table at the end of cycle ``t + 1`` and the flag at the end of
cycle ``t + 2``. The early DFE slices with the new table from cycle
``t + 2``, so the counts follow in cycle ``t + 4``.

Margin check
------------

One more count feeds the margin check of the lock monitor (interface
specification, Lock criteria). It is formed with the errors, from the same
inputs and the same table register.

For the block at s4 in cycle ``t``, with samples ``y_k`` and previous
decisions ``q_k`` as under Errors at s5, take the table register of cycle
``t`` in form 0 for a block whose configuration at s4 has a PAM4 mode and in
form 1 for one in nrz_26g. These are the per-branch forms that the early
DFE slices with. For ``j`` = 0, 1 and 2, ``h(p, j)`` is the threshold
``thr[3p + j]`` of that form, and its margin is

``M(p, j) = floor((target[hi] - target[lo]) / 4)``

with ``lo = 4j + p`` and ``hi = 4(j + 1) + p`` in form 0 and ``lo = p`` and
``hi = 12 + p`` in form 1, from the targets of the same form. So the margin
is a quarter of the gap that the threshold splits, and in form 1 all three
thresholds and margins of a branch are the same. Symbol ``k`` is near when
``-M(q_k, j) <= 4 y_k - h(q_k, j) <= M(q_k, j)`` for at least one ``j``. A
margin below 0, which crossed targets give, makes no symbol near. The
decision ``d_k`` itself does not enter.

In cycle ``t + 1`` ``lvl_seq_near_s5`` is the number of near symbols of the
block. Like the other counts it is given for invalid blocks too and is 0 in
cycle 0. For example, with the reset table a PAM4 sample of 16 LSBs after
any previous decision is near the threshold at 0, whose margin is 64
quarter LSBs, one of 48 LSBs is near the threshold at 256, and samples of
17 to 47 LSBs are near none. In nrz_26g the
same table gives one threshold at 0 with a margin of 192, so every sample
from -48 to 48 LSBs is near.

The margins are held in a register of their own beside the table register.
It loads on the same edges from the same integrators, so in every cycle it
holds the margins of the table register of that cycle, and it resets to the
margins of the reset table.

Adaptation
----------

Each target has an integrator ``I(a, p)``, 22-bit signed, that holds the
target with 12 more fraction bits. The target is its upper part,
``U(a, p) = floor(I(a, p) / 2^12)``. We adapt by sign-error LMS, so each
symbol moves its branch by a fixed step in the direction of its error. Using
the sign rather than the value keeps the 16 per-branch sums to 2-bit terms
instead of 11-bit ones, which makes their adder trees several times smaller.
In steady state the targets settle where errors of either sign are equally
frequent, the median of each branch, which for symmetric noise is the mean.

The block that is at s4 in cycle ``t`` is at s5 in cycle ``t + 1``, and in
that cycle we form its sums and enables:

* ``g_k = +1`` if ``e_k > 0``, ``-1`` if ``e_k < 0``, and 0 if ``e_k = 0``,
* ``N(a, p)`` is the sum of ``g_k`` over the symbols with ``d_k = a`` and
  ``q_k = p``, and ``R(a) = N(a, 0) + N(a, 1) + N(a, 2) + N(a, 3)``,
* level adaptation is on when the block is valid, ``seq_lane_ctrl.lvl_adapt``
  and ``adapt.lvl_en`` are set, and neither ``lf_lvl_sparse`` nor
  ``seq_lane_ctrl.eye_active`` is,
* the block is ready for branch adaptation under the same conditions with
  ``tgt_adapt`` and ``adapt.tgt_en`` in place of the level enables,
* branch adaptation is on for a ready block when ``seq_lane_ctrl.lock`` is
  low, or when it is high and the lock count ``C`` is 0.

Neither depends on the detect setting, because the early decisions do not.

``C`` is an 8-bit register that resets to 0. At the end of cycle ``t + 1``
it becomes 0 when ``seq_lane_ctrl.lock`` is low, ``(C + 1) mod 256`` when
lock is high and the block is ready, and keeps its value otherwise. So once
the lane is locked the first ready block adapts the branches, the next 255
ready blocks do not, and so on. For example, with every block ready from the
first locked cycle ``u`` on, the blocks at s5 in cycles ``u``, ``u + 256``,
``u + 512`` and so on adapt the branches.

``seq_lane_ctrl`` and ``lf_lvl_sparse`` are taken in cycle ``t + 1`` and the
configuration (enables, ``mu_lvl``, ``mu_tgt``) is that of the block at s5.
The two steps of every target (the terms of the sum below) are registered at
the end of cycle ``t + 1``, so the block is at s6 in cycle ``t + 2``. On the
edge at the end of cycle ``t + 2`` every integrator takes

.. code-block:: text

   I(a, p) = sat( I(a, p) + [level on]  * R(a)    * 2^(16 - mu_lvl)
                          + [branch on] * N(a, p) * 2^(16 - mu_tgt) )

where the sum is exact and ``sat`` clamps it to -2^21 .. 2^21 - 1, so the
targets stop at -512 and 511 and never wrap. One symbol moves its branch by
``2^(4 - mu)`` quarter LSBs. At the reset values (``mu_lvl = 8``,
``mu_tgt = 9``) that is 1/16 and 1/32 of a quarter LSB.

Level adaptation moves the four targets of a level together, by the net
error sign of all symbols decided at that level, so it tracks the level
while keeping the per-branch differences. Branch adaptation moves each target
by its own errors. With both on, the two steps add. In nrz_26g no symbol is
decided at levels 1 and 2, so only the outer levels move.

The sequencer's adaptation order (levels first, then FFE taps, then branch
targets) comes through ``lvl_adapt`` and ``tgt_adapt``. It keeps both low in
its eye-scan state. ``eye_active`` is a second freeze for the bursts.

Branch rate in lock
~~~~~~~~~~~~~~~~~~~

We slow the branch adaptation by 256 once the lane is locked, because at the
climb's rate the targets would take part in the clock recovery. At 144
symbols each branch sees about nine symbols a block, so a target settles in
a few tens of blocks, far faster than the integral path of ``TRACK``. The
targets then follow every phase error that the loop holds for long, and in
following it they cancel the post-cursor term ``s_k * L_{k-1}`` of the timing
detector (Clock recovery, Lock point). Only the precursor term is left
to pull the phase back. Under a frequency ramp the integral path needs a
steady detector output of about 79 per block at the reset ``ki`` (12 ppm/us
at 26.5625 GBd, 144 symbols). On the short channel at 26.5625 GBd, with every
tap written, the precursor term alone gives at most about +35 per block on
the early side (reference model at 31 dB), so the phase slid until a symbol
slipped. At the slow rate a target moves by only a few quarter LSBs over
one leg of the fastest ramp of the operating conditions, and the detector
keeps both terms. The lock point does not move, because the targets were
adapted at that phase before lock.

The level steps keep their rate in lock. They move the four targets of a
level together, which leaves the timing terms alone, and they follow gain
changes of the channel and the TI-ADC at once. Every climb adapts the
branches at the full rate.

Reset and reload
~~~~~~~~~~~~~~~~

At reset ``I(a, p) = target[4a + p] * 2^12`` of ``HRX_CFG_DEFAULT.adapt``.

A commit can mark the first block of its epoch for a reload. In the cycle
``t`` in which that block is at s4 (its epoch differs from the copy's), the
mark is set when

* ``hrx_cfg_restarts`` of the copy and ``csr_lane_cfg`` is true (MODE or the
  FFE main position changed), or
* ``csr_lane_cfg.adapt.lvl_en`` and ``csr_lane_cfg.adapt.tgt_en`` are both 0.

The mark is registered with the block. On the edge at the end of cycle
``t + 1``, while the block is at s5 and the copy holds its configuration,
the integrators take ``adapt.target[4a + p] * 2^12`` of the copy instead of
the update of the block at s6, which is the last block of the old epoch.
That update is dropped. The marked block itself updates the reloaded values
one cycle later, in the normal way. With adaptation off in the configuration
the targets therefore follow LVL_TARGET at every commit.

The sequencer reloads the targets too, in every ``FREQ`` cycle of a climb
that follows a loss of lock or a loss of signal. On the edge at
the end of a cycle with ``seq_lane_reload`` high the integrators take
``adapt.target[4a + p] * 2^12`` of the copy, which holds the configuration
of the block at s5, and the update of the block at s6 is dropped. A commit
whose first block is at s5 in that cycle is taken, and one whose first
block is still at s4 is not. The reload runs in every ``FREQ`` cycle, so
only a commit whose first block reaches s5 after the last one misses it, and
that commit keeps the reloaded targets unless it reloads by the rule above.

Table
-----

The table has four forms, numbered by ``hrx_lvl_form(detect, mode)`` of the
package, ``f = 2 * [detect is slicer] + [mode is nrz_26g]``:

====  ================  ====================
Form  Targets           Thresholds
====  ================  ====================
0     per branch        between levels
1     per branch        outer midpoint
2     level means       between levels
3     level means       outer midpoint
====  ================  ====================

In cycle ``u`` the table register ``lvl_mlse_tbl`` takes, on the edge at the
end of the cycle, all four forms computed from the integrators in cycle
``u``. No configuration enters. Form ``f`` is:

* targets: ``target[4a + p] = U(a, p)`` in forms 0 and 1. In forms 2 and 3
  every ``p`` gets the level instead,
  ``target[4a + p] = floor((U(a, 0) + U(a, 1) + U(a, 2) + U(a, 3)) / 4)``.
* thresholds, from the targets of the same form:
  ``thr[3p + j] = floor((target[4j + p] + target[4(j + 1) + p]) / 2)``
  for ``j = 0, 1, 2`` in forms 0 and 2. In forms 1 and 3 all three are the
  outer midpoint ``floor((target[p] + target[12 + p]) / 2)``.

Forms 0 and 1 hold the per-branch targets ``t(a, p)`` that the Viterbi
engines use, in their ``target`` field.

At reset every form is this function of the reset integrators, so forms 0
and 2 have targets -384, -128, 128 and 384 for every ``p`` and thresholds
-256, 0 and 256, and forms 1 and 3 the same targets and all thresholds 0.

A block at s4 in cycle ``t`` moves the integrators at the end of cycle
``t + 2`` and the table at the end of cycle ``t + 3``, so the early DFE slices
with it from cycle ``t + 4``. Only the table register feeds ``hrx_mlse``, and
it changes only on a clock edge, so every block is sliced with one table.
The early DFE picks the form by the block's own mode, so a commit that
changes MODE is sliced in the new form from its first block on, and one that
changes only DETECT keeps the form.

The register view ``lvl_csr_tbl`` (LVL_TARGET_LIVE and LVL_THR_LIVE) shows the
per-branch form that the early decisions use. In cycle ``u + 1`` it is form
``hrx_lvl_form(dfe1, lane.mode)`` (0 or 1) of the table register in cycle
``u + 1``, with the mode of the block at s5 in cycle ``u``, in every detect
setting. A 2-bit register holds this form number. It resets to form 0, so
the view resets to targets -384, -128, 128, 384 and thresholds -256, 0, 256.
Software that freezes the tables by copying LVL_TARGET_LIVE into LVL_TARGET
therefore keeps the per-branch targets, whatever DETECT says.

Structure
---------

The per-symbol and per-branch work sits in two small modules, each instanced
by generate, so that synthesis maps each of them once and links the copies
as blocks. Both hold no registers.

=====================  =====================================  ===========================================================
Module                 Instances                              Work
=====================  =====================================  ===========================================================
``hrx_lvl_error``      ``g_symbol[k].u_error``, one a symbol  target select by ``4 d_k + q_k``, error ``e_k``, large-error
                                                              compare and error sign
``hrx_lvl_near``       ``g_near[k].u_near``, one a symbol     threshold and margin select by ``q_k``, three distance
                                                              compares
``hrx_lvl_sign_sum``   ``g_branch[b].u_sign_sum`` (16),       balanced adder tree over ``SYMBOLS`` 2-bit signed terms
                       ``u_large_count``,
                       ``g_level[a].u_level_count`` (4) and
                       ``u_near_count``
=====================  =====================================  ===========================================================

The branch decode stays in ``hrx_lvl``. At s5 the sign ``g_k`` goes to tree
``4 d_k + q_k`` and a zero term to the other 15, so tree ``b`` gives
``N(a, p)`` for ``b = 4a + p``. The large-error count uses the same tree, with
every large error as a +1 term and the rest as 0, and so do the four level
counts, with a +1 term for every decision at their level. The row sums
``R(a)`` add four branch sums each.

Timing
------

===========  ======================================================================
Register     Work before it
===========  ======================================================================
s5           16:1 target select, error, large-error compare and count, level counts,
             near compares and count
s6           per-branch sign sums (balanced trees of 2-bit terms), level sums, shifts
integrators  three-input 29-bit add, saturation
table        target rows, midpoints, four forms, margins
spacing      three subtractions and four compares on the level means
===========  ======================================================================

The sums and the integrator update sit in separate stages because together
they do not fit the 2,604 ps cycle. A trial synthesis of the 16-symbol build
with the single-stage update, mapped with Yosys to the ASAP7 RVT slow-corner
library, placed and buffered in OpenROAD without timing repair, missed by
966 ps on that path. With the split, the same flow with timing repair meets
the cycle at 16 symbols, and its worst path is now the s5 stage.

At 144 symbols the unit meets the cycle before placement with 43 ps of
slack (``make synth UNIT="lvl_error lvl_sign_sum lvl_near lvl"``, with the
error slice, the margin slice and the sign tree linked through their own
timing models, see Synthesis and timing). The worst path is the near count.
It runs from the epoch of the configuration copy through the mode select of
the block at s4, which picks the thresholds and margins of one form for all
144 margin slices, then through a slice and a tree into the top bit of
``lvl_seq_near_s5``. The path through the branch decode, one sign tree, the
row sum and the step shift into ``lvl_row_step_s6`` follows with 197 ps.
A level count is a 2-bit compare and the same tree, so its path is shorter
than the near count's, and the spacing flag and the margin register start
and end at a register.

Tap adaptation
--------------

``hrx_adapt`` takes the error of every symbol from ``lvl_adapt_err_s5``,
registered beside ``lvl_seq_errors_s5`` (see Errors at s5). The decisions it
needs are already on ``mlse_pd_dec_s4``. The same register also drives the
offset calibration of ``hrx_tiadc`` (its input ``lvl_tiadc_err_s5``) and the
monitor, so a change to the errors moves the slice offsets too.

Checker
-------

``hrx_lvl_checker`` is bound into every ``hrx_lvl`` in simulation. It
asserts:

* ``lvl_seq_valid_s5`` is the previous cycle's ``valid`` at s4 and the count
  never exceeds ``SYMBOLS``,
* the table changes only after the integrators changed,
* in every form the thresholds are the midpoints of the form's own targets
  (outer midpoint in forms 1 and 3), slicer targets do not depend on ``p``,
  and the two forms of one detect setting have the same targets,
* the register view is the per-branch form of the mode of the previous
  cycle's block at s5,
* an integrator never moves against the sign of its applied step, so it
  saturates instead of wrapping, and holds when nothing is enabled,
* after a cycle with ``seq_lane_reload`` high every integrator holds the
  target of the copy (``lvl_sequencer_reload``),
* the four level counts of a valid block add up to ``SYMBOLS``
  (``lvl_level_total``),
* branch adaptation follows the lock count rule, recomputed from a count
  of its own (``lvl_lock_rate``), and a block without it leaves no branch
  step in s6 (``lvl_lock_hold``),
* the spacing flag follows the rule above, recomputed from the per-branch
  targets of form 0 (``lvl_spacing_rule``),
* the near count of a valid block follows the margin rule, recomputed from
  the per-branch targets of form 0 with thresholds and margins of its own
  (``lvl_near_count``),
* the outputs are never unknown after reset.

It covers a failing spacing flag, a valid block with no decision at
levels 1 and 2, a valid block with a near decision and a branch step in lock.

Tests
-----

``dv/unit/lvl/hrx_lvl_tb.sv`` replays ``dv/tests/cases/lvl/*_s<SYMBOLS>.vec``
and compares every output bit that a vector line gives. The case
``level_check`` writes targets with adaptation off, all zero, with the
inner levels merged, with an inner spacing at its bound and one LSB below
it, and with crossed levels, then restarts into NRZ, where only the span
counts, and back into PAM4 on NRZ traffic.
