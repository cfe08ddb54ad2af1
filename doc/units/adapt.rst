hrx_adapt: FFE tap adaptation
=============================

``hrx_adapt`` adapts the 22 free taps of the FFE by LMS, or by sign-sign LMS
when ``adapt.ffe_sign_sign`` is set. One gradient engine is shared by all
taps. It works in rounds of 32 cycles. A round takes one block, pairs the
errors of a few of its symbols with the FFE input samples that made them,
walks through the taps one per cycle, and at the end hands the new taps to
the FFE as a staged bank with a swap request. The main tap and the first
precursor are never adapted, so the sampling phase stays with the CDR.

Taps are in the FFE's units (1.0 is 128) and errors in quarter LSBs of the
FFE output, as ``hrx_lvl`` gives them. Cycle ``t = 0`` is the first cycle
after ``rst_n`` is released, and every register of the unit is reset.

Ports
-----

========================  ===  ======================================  ===========================================
Port                      Dir  Type                                    Use
========================  ===  ======================================  ===========================================
``clk``                   in   logic                                   lane clock
``rst_n``                 in   logic                                   lane reset, active low
``tiadc_ffe_sample_s1``   in   ``hrx_sample_t [SYMBOLS-1:0]``          FFE input block at s1
``tiadc_ffe_side_s1``     in   ``hrx_side_t``                          its sideband, ``valid`` and ``epoch`` used
``mlse_pd_dec_s4``        in   ``hrx_dec_t [SYMBOLS-1:0]``             early decisions, only ``sym`` is used
``lvl_adapt_err_s5``      in   ``logic [SYMBOLS-1:0][HRX_ERR_W-1:0]``  error ``e_k`` of every symbol at s5
``csr_lane_cfg``          in   ``hrx_cfg_t``                           active configuration
``seq_lane_ctrl``         in   ``hrx_seq_ctrl_t``                      ``ffe_adapt``, ``eye_active``, ``ffe_coarse``
``lf_lvl_sparse``         in   logic                                   sparse-block flag of the loop filter
``seq_lane_reload``       in   logic                                   reload of the start taps (``hrx_seq``)
``adapt_ffe_bank``        out  ``hrx_tap_t [HRX_FFE_TAPS-1:0]``        taps of the integrators, from flops
``adapt_ffe_swap``        out  logic                                   swap request, from a flop
========================  ===  ======================================  ===========================================

``SYMBOLS`` must be a multiple of 8.

Configuration
-------------

We keep a copy of the fields below in an ``hrx_cfg_copy`` keyed by
``tiadc_ffe_side_s1.epoch``, which is the same key as the FFE's own copy. It
starts at ``HRX_CFG_DEFAULT`` with epoch 0. A cycle in which the epoch of the
block at s1 differs from the copy's is a load cycle, and the copy takes
``csr_lane_cfg`` at its end. ``cfg`` below is the copy as it stands in the
cycle named.

========================  ==========================================================
Field                     Use
========================  ==========================================================
``lane.mode``             level-occupancy test, reload on change
``ffe.main_pos``          taps that are never adapted, reload on change
``ffe.tap``               start taps, reload on change
``ffe.main_tap``          start taps while the preset is in use
``adapt.ffe_en``          enables adaptation, reload at every commit when 0
``adapt.ffe_sign_sign``   sign-sign LMS instead of LMS
``adapt.decim``           symbol decimation
``adapt.mu_ffe``          step shift
``adapt.leak``            leakage
========================  ==========================================================

Integrators and taps
--------------------

Every tap ``j`` (0 to 23) has a 25-bit signed integrator ``I[j]`` that holds
the tap with 16 more fraction bits. The bank is its upper part::

    adapt_ffe_bank[j] = floor(I[j] / 2^16)         # bits 24 to 16

At reset ``I[j] = S[j] * 2^16``, where ``S`` is the start taps of
``HRX_CFG_DEFAULT`` (``hrx_ffe_start_taps``, see ``doc/units/ffe.rst``), so
taps 5, 6 and 7 start at -64, 16 and -16 and the others at 0. The entries at the main position
``m`` and at ``m - 1`` are never updated, and the FFE ignores them because
FFE_MAIN and FFE_PRE1 set those taps.

Rounds
------

A free-running 5-bit phase counter resets to 0 and adds 1 every cycle, and
a 15-bit round number ``n`` resets to 0 and adds 1 (wrapping) at the end of
every phase 31. The round with number ``n`` uses these inputs:

=====  ==============================================================================
Phase  Taken in this cycle
=====  ==============================================================================
0      the samples of the block at s1 and its ``valid``
3      the early decisions of the same block, now at s4 (occupancy test)
4      the errors of the same block, now at s5, ``seq_lane_ctrl.ffe_coarse``, and
       ``cfg`` (``main_pos``, ``ffe_sign_sign``, ``decim``, ``mu_ffe``, ``leak``)
=====  ==============================================================================

The sample stream of the round is ``z[q]`` for ``q = -23 .. SYMBOLS-1``:
``z[q]`` is ``tiadc_ffe_sample_s1[q]`` of phase 0 for ``q >= 0``, and for
negative ``q`` it is the sample ``-q`` places before the first one of that
block. We keep those 23 samples in our own history register, which is
updated every cycle whatever ``valid`` says and is 0 after reset, exactly
as in the FFE. Output symbol ``k`` of the block was computed by the FFE from
``z[k - j]`` for tap ``j``, so that is the sample we pair with ``e_k``.

The decimation is ``d = max(decim, 3)``. The round uses the symbols ``k`` of
its block with ``k mod 2^d = n mod 2^d``. For example with ``decim = 3`` and
144 symbols, round 5 uses symbols 5, 13, .. 141 (18 symbols) and the next
round uses 6, 14, .. 142. With ``decim = 4`` round 9 uses 9, 25, .. 137, and
with ``decim = 8`` only round numbers whose low 8 bits are below ``SYMBOLS``
use a symbol at all.

Gradient and update
-------------------

For every used symbol ``k`` and tap ``j``, with ``e = e_k`` (signed 11 bits)
and ``x = z[k - j]`` (signed 7 bits), the term is::

    p = e * x                           # LMS
    p = sgn(e) * sgn(x) * 512           # sign-sign, sgn(0) = 0

and ``G[j]`` is the exact sum of the terms of all used symbols. The step
shift is ``s = mu_ffe`` in the fine gear and ``s = max(mu_ffe - 4, 0)`` when
``ffe_coarse`` was high at phase 4. Then::

    u = -G[j] * 2^9
    v = u                                   # s = 0
    v = floor((u + 2^(s-1)) / 2^s)          # s > 0, rounds half up
    l = 0                                   # leak = 0
    l = floor(I[j] / 2^(20 - leak))         # leak > 0
    I[j] = sat(I[j] + v - l)

where the sum is exact and ``sat`` clamps to ``-2^24 .. 2^24 - 1``, so the
taps stop at -256 and 255 and never wrap. Leakage pulls every adapted tap
towards zero by ``2^(leak - 20)`` of its value per update and never past
zero on its own. At ``mu_ffe = 10`` in the fine gear one LMS term moves a tap by
``e * x / 2^17`` of a tap LSB, and one sign-sign term by 1/256 of a tap LSB.

Tap ``j`` is updated on the edge at the end of phase ``7 + j`` of the round,
with ``I[j]`` as it stands in that cycle, when all of these hold:

* ``j`` is neither ``m`` nor ``m - 1`` (``m`` is ``main_pos`` of phase 4),
* the round is live in that cycle (next section),
* that cycle is not a reload cycle (see Commits), because a reload wins.

A tap that is not updated keeps its value. The terms of a round are all
taken at phases 0 to 4, so the order in which the taps are updated does not
change the result.

Freeze and swap
---------------

The unit holds in every cycle in which any of these is true:
``seq_lane_ctrl.ffe_adapt`` is 0, ``seq_lane_ctrl.eye_active`` is 1,
``lf_lvl_sparse`` is 1, ``cfg.adapt.ffe_en`` is 0, or ``seq_lane_reload`` is
1. The sequencer's ``ffe_adapt`` is 0 during frequency and phase
acquisition, in the eye scan and after loss of signal or lock, so those all
freeze the taps. A cycle of the sequencer's reload ends the round in any
phase, so no swap follows it.

A live flag decides whether the round counts. It is a register, 0 after
reset, and on the edge at the end of a cycle of phase ``p`` it takes

============  ======================================================================
Phase ``p``   New value
============  ======================================================================
0             ``valid`` of the block at s1, and not holding
3             live, not holding, not a load cycle, and the block's levels occupied
1, 2, 4..30   live, not holding, and not a load cycle
31            0
============  ======================================================================

The levels are occupied when the early decisions of the block at s4 contain
every level 0 to 3 in the PAM4 modes, or both levels 0 and 3 in nrz_26g
(``lane.mode`` of ``cfg`` at phase 3). This keeps single-level and other
degenerate data, which would drag the taps, out of the gradient. A random
144-symbol block is practically always occupied, and a random 16-symbol
block misses a level about 4 % of the time.

``adapt_ffe_swap`` is 1 exactly in phase 31 of a round that is still live
in phase 31, and ``adapt_ffe_bank`` then holds all the taps of the round.
A swap therefore needs a round without a hold in phases 0 to 30, so no swap
is ever requested while the unit is frozen. A hold in the middle of a round
stops the remaining tap updates of the round and its swap, and the taps
already updated reach the FFE with the next swap. Swaps are at least 32
cycles apart. The FFE applies a swap from the block at s1 two cycles later,
at a block boundary, so every block is filtered with one bank.

The block that a round measures was filtered with the bank swapped in at
least one round earlier, so the loop is a delayed LMS with one round of
delay. That is harmless at the step sizes above.

Gears
-----

The sequencer raises ``seq_lane_ctrl.ffe_coarse`` in ADAPT_FFE and
ADAPT_TGT, so the taps move sixteen times faster during the acquisition
climb. At the reset timers the climb gives the taps 512 blocks, 16 rounds of
18 symbols at 144 symbols, and from the post-cursor preset of
``doc/units/ffe.rst`` the long channel's tail taps need that step to come
close to their solution before ``DETECT``.
In DETECT and LOCKED the fine gear applies.

Commits
-------

A cycle with ``seq_lane_reload`` high is a reload cycle. The sequencer
raises it in ``FREQ`` after a loss of lock or a loss of signal
(``doc/units/seq.rst``, Reload after a fall). A load cycle is a reload cycle
as well when any of these holds:

* ``hrx_cfg_restarts`` of ``cfg`` and ``csr_lane_cfg`` (MODE or the FFE main
  position changed),
* ``csr_lane_cfg.adapt.ffe_en`` is 0,
* the start taps of ``csr_lane_cfg`` differ from those of ``cfg`` in any
  entry.

On the edge at the end of a reload cycle, ``I[j] = S[j] * 2^16`` for every
``j``, with ``S`` the start taps of the block at s1, those of
``csr_lane_cfg`` in a load cycle and those of ``cfg`` otherwise. The FFE
applies the same rule on the same edge (see ``doc/units/ffe.rst``), so its
bank and our integrators agree again. When the sequencer's reload meets a
load cycle, the reload takes the incoming start taps and there is one
reload, whatever the commit's own test says. Other commits keep the adapted
taps. With ``ffe_en`` at 0 the taps follow FFE_TAP at every commit, and the
unit holds.

Note that FFE_TAP counts as written only when the start taps change.
Writing the same values again and committing keeps the adapted taps, so
firmware that wants the registered taps back writes them with ``ffe_en`` at
0 for one commit. While every free FFE_TAP entry is zero, the start taps are
the post-cursor preset, and a commit that only changes the main tap value
reloads the preset for the new value.

A load cycle in phases 1 to 30 ends the round (the live flag falls on its
edge), because its block may have been taken under the old epoch. A load in
phase 0 starts the round under the new epoch. A reload in phase 31 meets the
round's swap, and the FFE drops the swap while both reload.

Reset values
------------

Integrators at the start taps of ``HRX_CFG_DEFAULT`` (see Integrators and
taps), phase and round number 0, live flag 0, history 0,
``adapt_ffe_swap`` 0, and the configuration copy at ``HRX_CFG_DEFAULT`` with
epoch 0.

Timing
------

=========================  ===================================================================
Register                   Work before it
=========================  ===================================================================
sample snapshot (phase 0)  block and history, shifted one place per slot from phase 5
error capture (phase 4)    the used symbols' errors, one 8:1 select per lane
term (phase 5 + j)         8:1 sample select and one 11 x 7 product per lane
gradient (phase 6 + j)     sum of ``SYMBOLS / 8`` terms
integrator (phase 7 + j)   shift with rounding, leak, three-input add, saturation
=========================  ===================================================================

The engine has ``SYMBOLS / 8`` product lanes, 18 in the full build and 2 in
the reduced build, and lane ``i`` serves the used symbol among ``8i`` to
``8i + 7``. No stage holds more than one narrow product or one adder tree.

Mapped on its own at full size with ``make synth UNIT=adapt`` (ASAP7 RVT,
slow corner, 2,604 ps, before placement), the unit has 25,013 cells and
3,462 um2 and meets setup with +173 ps (24,589 cells and +306 ps before the
sequencer's reload, whose start-tap select sits beside this path). The worst path runs from the round
phase through the selection of the integrator being updated, the step with
rounding, the three-input add and the saturation, and fans out to all 24
integrators. The start taps of the preset are formed from the configuration
beside this path and only select the reload value.

Checker
-------

``hrx_adapt_checker`` is bound into every ``hrx_adapt`` in simulation. It
asserts:

* an integrator never moves against the sign of its applied step
  ``v - l``, so at a rail it only stays or moves back from it, and it never
  wraps,
* the integrators at ``m`` and ``m - 1`` change only on a reload,
* a swap is never requested in a cycle that follows a hold or a load cycle,
* swaps are single-cycle pulses at least 32 cycles apart, and only a reload
  changes the bank on the edge that ends a swap cycle, so the FFE stages the
  bank the round built,
* after every reload the bank equals the start taps of the block at s1
  (``a_reload_start_taps``), and a cycle with ``seq_lane_reload`` high is a
  reload cycle and a hold with no swap after it,
* the outputs are never unknown after reset.

Tests
-----

``dv/unit/adapt_engine/hrx_adapt_engine_tb.sv`` drives random blocks,
decisions, errors, holds and commits of every kind into one ``hrx_adapt``
and compares the bank and the swap request in every cycle with a cycle model
written from this document. Its sections cover LMS at the reset values, both
rails with ``mu_ffe = 0``, sign-sign with leakage and ``decim = 4``, blocks
with two levels only (no swap may follow), 20,000 cycles of random holds
and commits, and 8,000 cycles with the sequencer's reload on 2 % of the
cycles and commits on 10 %, which must give more than 50 reload cycles and
more than 3 of them in load cycles. It runs at both sizes with
``make unit_adapt_engine``.
