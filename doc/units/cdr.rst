Clock recovery (hrx_pd, hrx_lf)
===============================

The lane recovers its sampling phase with a baud-rate Mueller-Muller loop.
``hrx_pd`` forms one sign-error timing term per symbol from the early
decisions at s4 and reduces the block's terms to carry-save form at s5.
``hrx_lf`` finishes that addition, filters it with a proportional-integral
filter into a phase accumulator at s6 and moves ``pi_code`` towards the
accumulator's integer part at s7, by at most a programmed slew per cycle.
During an eye scan it adds the scan's offset to the code beside the tracking.
Every cycle is one block and one loop update, so times below are in cycles
and blocks alike.

Cycle 0 is the first cycle after ``rst_n`` is released. An input seen in
cycle ``c`` acts on the registers at the end of cycle ``c``. Every output of
both units comes straight from a flop. Every register named here is reset
asynchronously by ``rst_n`` to the value given.

Loop timing
-----------

A code registered in cycle ``c`` governs the samples on ``adc_sample`` from
cycle ``c + 2`` (the analog contract). That block is at s4 in cycle ``c + 6``,
its carry-save sum at s5 in ``c + 7``, the filter has taken it into the phase
accumulator by cycle ``c + 8`` and ``pi_code`` shows the result in cycle
``c + 9``. The loop from ``pi_code`` to ``pi_code`` is exactly 9 cycles.

=============================================  ======
Segment                                        Cycles
=============================================  ======
``pi_code`` to the ADC samples                 2
``hrx_tiadc``                                  1
``hrx_ffe``                                    2
early DFE in ``hrx_mlse``                      1
``hrx_pd``                                     1
``hrx_lf`` filter                              1
``hrx_lf`` code generator                      1
=============================================  ======

Configuration
-------------

Both units keep their own copy of the configuration in an ``hrx_cfg_copy``,
reset to ``HRX_CFG_DEFAULT`` with epoch 0. ``hrx_pd`` keys its copy by the
epoch of the block at s4 and ``hrx_lf`` by the epoch of the block at s5. In a
cycle where the two epochs differ the copy loads ``csr_lane_cfg`` at the end
of the cycle. Within a stage, the block being computed uses the bank it
carries. For the stage that feeds the copy's own register this is
``csr_lane_cfg`` in a load cycle and the copy otherwise. The stage after it
(the code generator) uses the copy as it stands, which then belongs to the
block at s6.

======================  ======  ==================================================================
Field                   Stage   Use
======================  ======  ==================================================================
``cdr.pd_mask``         s4      bit ``4 * d_{k-1} + d_k`` keeps the term of that transition pattern
``cdr.min_trans``       s5      fewest kept terms for a block to count
``cdr.kp``              s5      proportional shift
``cdr.ki``              s5      integral shift
``cdr.acq_gear``        s5      integral gain raise in the acquisition gears
``lane.mode``           s5      rule, open paths and kick size in ``FREQ`` (see the filter stage)
``cdr.slew``            s6      largest code step per cycle (0 freezes the code)
``mon.pi_offset``       s6      signed eye-scan offset applied beside the tracking code
======================  ======  ==================================================================

The default mask 0x7BDE drops the four patterns without a transition
(0-0, 1-1, 2-2 and 3-3) and keeps the other twelve. ``min_trans`` resets to
8 in the full build and to 1 at 16 symbols (``doc/interface.rst``), while
the units' own copies start from 8 until the first commit loads them.

Phase detector (hrx_pd)
-----------------------

=====================  ===  ===========================  ==============================================
Port                   Dir  Type                         Use
=====================  ===  ===========================  ==============================================
``clk``                in   logic                        lane clock
``rst_n``              in   logic                        lane reset, active low
``mlse_pd_side_s4``    in   ``hrx_side_t``               sideband of the block at s4
``mlse_pd_dec_s4``     in   ``hrx_dec_t [SYMBOLS-1:0]``  early decisions and error signs at s4
``csr_lane_cfg``       in   ``hrx_cfg_t``                active configuration
``pd_lf_cs_s5``        out  ``hrx_pd_cs_t``              carry-save term and count sums, registered
=====================  ===  ===========================  ==============================================

Terms
~~~~~

For symbol ``k`` of the block (``k = 0`` earliest) let ``d_k`` be its level
index (``sym``), ``L_k = 2 d_k - 3`` its level and ``s_k`` its error sign,
``-1`` when ``esign`` is 1 and ``+1`` otherwise. The ``lowconf`` flag is not
used. The term is

.. code-block:: text

   t_k = s_k * L_{k-1} - s_{k-1} * L_k

For ``k = 0``, ``d_{-1}`` and ``s_{-1}`` are the last symbol of the previous
block, kept in two registers loaded at the end of every cycle from the block
at s4, valid or not: ``prev_dec`` (the decision of its last symbol, reset 0)
and ``prev_valid`` (the block's ``valid``, reset 0).

A term is kept when the block is valid, the mask bit ``4 * d_{k-1} + d_k`` is
set and, for ``k = 0``, ``prev_valid`` is 1. Otherwise it counts as zero and
is not counted. In NRZ the decisions are 0 and 3, so every term is 0 or
+/-6, and with the default mask only patterns 0-3 and 3-0 carry one.

Terms are even and lie in -6 to +6, so we work with halves ``h_k = t_k / 2``
in -3 to +3. The sum over a block lies in -864 to +864 at 144 symbols.

Reduction to carry-save form
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each sum is reduced by a tree of 3:2 counters. To keep the operands narrow
we bias the halves. Operand ``k`` of the term tree is ``u_k = h_k + 3`` for a
kept term and 3 for any other, a 3-bit value in 0 to 6. After the
``SYMBOLS`` operands comes one constant, ``(4096 - 3 * SYMBOLS) mod 4096``
(3664 at 144 symbols, 4048 at 16). The term tree works modulo 2^12
(``HRX_PD_W - 1`` bits). The count tree has ``SYMBOLS`` one-bit operands, 1
for a kept term, and works modulo 2^9 (``HRX_PD_CNT_W``).

Both trees follow the same rule. Operands are zero-extended to the tree
width ``w``. While a level holds more than two operands, the next level is
formed from it in order: each full group of three operands ``a, b, c`` taken
from the front gives ``a ^ b ^ c`` followed by
``((a & b | a & c | b & c) << 1) mod 2^w``, and the one or two operands left
over at the end are passed on unchanged after all groups. The first of the
last two operands is the sum and the second the carry. For example, a level
of 7 operands ``x0 .. x6`` gives ``s(x0,x1,x2), c(x0,x1,x2), s(x3,x4,x5),
c(x3,x4,x5), x6``. At 144 symbols the term tree takes 12 steps (145, 97, 65, 44, 30, 20, 14,
10, 7, 5, 4, 3 and 2 operands) and so does the count tree (144, 96, 64, 43,
29, 20, 14, 10, 7, 5, 4, 3, 2). At 16 symbols each takes 6 steps.

The register ``pd_lf_cs_s5`` takes, at the end of the cycle:

=================  ===============================================================
Field              Value
=================  ===============================================================
``side``           ``mlse_pd_side_s4``
``term_sum``       term-tree sum shifted left by one (bit 0 is 0)
``term_carry``     term-tree carry shifted left by one (bit 0 is 0)
``count_sum``      count-tree sum
``count_carry``    count-tree carry
=================  ===============================================================

So ``(term_sum + term_carry) mod 2^13`` is the block's exact sum of ``t_k``
in two's complement, and ``(count_sum + count_carry) mod 2^9`` is its number
of kept terms. An invalid block gives a zero sum and a zero count. The
register resets to all zeros.

Loop filter and code generator (hrx_lf)
---------------------------------------

========================  ===  ======================  ==============================================
Port                      Dir  Type                    Use
========================  ===  ======================  ==============================================
``clk``                   in   logic                   lane clock
``rst_n``                 in   logic                   lane reset, active low
``pd_lf_cs_s5``           in   ``hrx_pd_cs_t``         carry-save sums of the block at s5
``csr_lane_cfg``          in   ``hrx_cfg_t``           active configuration
``seq_lane_ctrl``         in   ``hrx_seq_ctrl_t``      gear, holds, clear and ``eye_active``, used as they stand
``pi_code``               out  ``hrx_pi_t``            phase-interpolator code, registered (s7)
``lf_lvl_sparse``         out  logic                   sparse-block flag with hang-over, registered
``lf_seq_eye_hold_s7``    out  logic                   eye-scan offset applied or its hold running, registered
``lf_out_eye_offset_s7``  out  logic                   eye-scan offset applied to this cycle's ``pi_code``, registered
``lf_csr_status``         out  ``hrx_cdr_status_t``    code, integrator, ppm and sparse flag
========================  ===  ======================  ==============================================

The module has one parameter, ``SYMBOLS`` (default 144), which sets the ppm
constant and the frequency detector's block shift ``B``.

The frequency detector and the readout window are submodules of ``hrx_lf``,
and both take ``SYMBOLS`` from it.

===============  ==========  ===============================================================
Module           Instance    Work
===============  ==========  ===============================================================
``hrx_lf``                   configuration copy, sparse test, gear shifts, proportional and
                             integral steps, phase accumulator, frequency integrator, sparse
                             flag, code generator and status
``hrx_lf_fd``    ``u_fd``    frequency detector: lobe class, slip test, NRZ slip period and
                             votes, step bound, dead-zone test and kick budget
``hrx_lf_ppm``   ``u_ppm``   readout window and its scaling to ``CDR_PPM``
===============  ==========  ===============================================================

The detector gets the block at s5 together with the loop's holds, gear and
mode in one ``hrx_lf_fd_t`` (``lf_fd_block_s5``), and ``freq``
(``lf_fd_freq_s6``). It returns the registered step and kick
(``fd_lf_step_s6``, ``fd_lf_kick_s6``) and the lobe flag of the block pair
(``fd_lf_lobe_s5``), which the lobe hold of ``PHASE`` reads. The kick's size is set in
``hrx_lf``. The readout gets ``seq_lane_ctrl.lock`` and ``freq`` and returns
the registered readout (``ppm_lf_readout_s8``).

Filter stage (s5 to s6)
~~~~~~~~~~~~~~~~~~~~~~~

The state is the phase accumulator ``phase`` (27 bits unsigned, reset 0),
the frequency integrator ``freq`` (24 bits signed, reset 0), and the
tracking bound's run of blocks beyond ``+/-b`` and its sign, ``lift_run``
(5 bits, reset 0) and ``lift_sign`` (1 bit, reset 0, 1 for a run below
``-b``), and the tracking lead's mean ``lead_mean`` (17 bits signed, reset
0). The top 7 bits of ``phase`` are whole PI codes and the 20 bits
below them are fraction, so one LSB is 2^-20 code. ``freq`` is in the same
LSBs per block. The frequency detector described next adds two registers of
its own, ``fd_step`` and ``fd_kick``, which act here.

In every cycle, with the block at s5 and its bank ``cfg``:

1. ``total`` is ``(term_sum + term_carry) mod 2^13`` read as signed, and
   ``count`` is ``(count_sum + count_carry) mod 2^9`` read as unsigned.
2. The block is sparse when ``side.valid`` is 0 or ``count < cfg.min_trans``.
3. The loop is held when ``cdr_hold`` is high or ``eye_settle`` (see Code
   generator) is not 0. The detector error ``e`` is ``total``, or 0 when the
   block is sparse or the loop is held.
4. The filter error ``f`` is ``e`` limited to ``-b`` and ``+b`` in gear
   ``TRACK`` (gear value 3 too) when ``cfg.mode`` is ``pam4_53g``, unless the
   block continues a run: ``lift_run`` is 24 and ``total`` lies above ``+b``
   with ``lift_sign`` 0 or below ``-b`` with ``lift_sign`` 1. Then, and in
   every other gear and mode, ``f`` is ``e`` itself. The bound ``b`` is
   ``128 >> B``, 128 at 144 symbols and 16 at 16, with the block shift ``B``
   of the frequency detector (see Tracking bound). The frequency detector and
   the lobe hold still take ``e``.

   ``lift_run`` becomes 0 when the loop is held, outside gear ``TRACK``
   (gear value 3 too) and in the 26.5625 GBd modes. Otherwise it keeps its
   value for a sparse block, and becomes ``min(lift_run + 1, 24)`` for a
   ``total`` beyond ``+/-b`` in the sign of a run with ``lift_run`` above 0,
   1 for any other ``total`` beyond ``+/-b``, and 0 for a ``total`` within
   the bound. So a block beyond the bound in the other sign starts a new run
   of 1. In every cycle in which ``lift_run`` does not keep its value for a
   sparse block, ``lift_sign`` takes whether ``total < -b``.
5. The shifts follow the gear (below). ``p_step = f * 2^(20 - kp_eff)`` and
   ``i_step = f * 2^(20 - ki_eff)``, exact integers. In gear ``FREQ``
   ``i_step`` is 0 when ``cfg.mode`` is ``pam4_26g`` or ``nrz_26g`` (the
   26.5625 GBd modes) and in every mode below 144 symbols, and ``p_step`` is
   0 as well when ``cfg.mode`` is ``nrz_26g``. In gear ``TRACK`` (gear value
   3 too) in the 26.5625 GBd modes at 144 symbols ``p_step`` takes the led
   error instead, ``p_step = floor(l * 2^(20 - kp_eff) / 16)``, and is 0 for
   a sparse block and while the loop is held (see Tracking lead). ``i_step``
   keeps ``f`` there.
6. The frequency step ``f_step`` is ``fd_step`` when the gear is ``FREQ``,
   or when the gear is ``PHASE`` and ``cfg.mode`` is ``pam4_53g`` at 144
   symbols, and 0 otherwise. The kick ``k_step`` is 0 unless ``fd_kick`` is
   1, the gear is ``FREQ`` and the loop is not held. It is then 2^25 (32
   codes) when ``cfg.mode`` is ``pam4_53g`` and 2^24 (16 codes) in the
   26.5625 GBd modes.
7. ``phase`` becomes ``(phase + freq + p_step + k_step) mod 2^27``, with the
   value of ``freq`` before this update, and with 2^26 (half a UI) added
   when ``cdr_freq_clear`` is high.
8. ``freq`` becomes 0 when ``cdr_freq_clear`` is high (the sequencer's
   ``TIMEOUT``), whatever the gear and the holds. Otherwise it keeps its
   value when the loop is held or ``cdr_freq_hold`` is high. In the
   remaining cycles it becomes ``freq + f_step`` for a sparse block and for a
   lobe hold, and ``freq + i_step + f_step`` for any other block, saturated
   to -2^23 and 2^23 - 1. A lobe hold is a cycle in gear ``PHASE`` with
   ``lvl_adapt`` low, with ``cfg.mode`` at ``nrz_26g`` or in any mode below
   144 symbols, whose class (step 3 of the frequency detector) is EARLY or
   LATE.

The clear in step 8 means that a climb after a timeout starts with ``freq``
at 0, while a climb after loss of signal, loss of lock or a restart starts
from the value ``freq`` held (``doc/units/seq.rst``). The half UI of step 7
moves a climb that timed out on a false zero of the dead zone into a lobe,
and one that timed out near the lock point into the dead zone, which the
kick of the PAM4 modes leaves. In ``nrz_26g`` it lands near the wrap, where
the lobes push the phase apart. Either way the next climb does not start
where the last one failed. A timed-out climb can
leave ``freq`` at a rail, and at 16 symbols the rail is about 3,900 ppm, a
UI slipped in 16 blocks. That is faster than the NRZ rule counts as a UI, so
a climb that started there would never take a step.

A positive ``total`` means the block was sampled early, so it raises the
code. A held loop therefore leaves the phase advancing by ``freq`` alone, a
sparse block by ``freq`` and any kick, and ``cdr_freq_hold`` alone keeps the
proportional path. A frequency step that meets a held ``freq`` is dropped,
but a sparse block takes it. In ``nrz_26g`` at 16 symbols about 40 % of blocks are sparse with
a ``min_trans`` of 8. If those blocks dropped the detector's steps, the
slip-rate rule below would lose about as many steps as it takes, read the
UI after a lost step as the result of that step, turn the wrong way and run
``freq`` towards its rail. In ``FREQ`` at 26.5625 GBd, and in every mode
below 144 symbols, only the frequency detector moves ``freq``, and in
``nrz_26g`` the whole loop is open (see below).

The lobe hold keeps NRZ phase acquisition from gathering a frequency error
while a lobe pulls the phase in. Until ``ADAPT_LVL`` the error signs are
taken against the reset targets, and the NRZ outer target of 96 LSB lies
4 % above the compressed outer level. On the short channel with FFE_PRE1 at
0 the early lobe then reaches about +2 per kept term and the late lobe only
about -0.2 (the loop model at 30 dB, 16 symbols). ``PHASE`` starts wherever
the open loop of ``FREQ`` left the phase, often deep in the wide early lobe.
Pulling the phase across it at ``kp_eff`` 5 and ``ki_eff`` 12 gathers up to
about 0.7 codes per block in ``freq``, while the late lobe holds about 0.06.
Without the hold the phase then slips on, the integrator follows the mean
of the unequal lobes and ``freq`` runs to its rail. The hold ends when
``ADAPT_LVL`` begins (``lvl_adapt`` high), because the levels then come from
the data and the lobes are even, and ``TRACK`` keeps every block.

Below 144 symbols the PAM4 modes hold the lobes in the same way, because
``PHASE`` can open inside a slip. ``FREQ`` there leaves ``freq`` to the
detector, and the proportional path alone holds the phase on a lobe against
up to about 240 ppm. The tap preset of ``pam4_26g`` gives an early lobe of
only about 1.15 per kept term on the mid channel (the loop model at 30 dB,
16 symbols), against about 1.1 that 200 ppm needs at ``kp_eff`` 5, so with
``freq`` near 0 at a negative offset the phase rests at the top of that lobe
and slips a UI now and then. The detector cannot step ``freq`` in from those
slips, because the preset's curve has a dip of about -0.5 per kept term near
-0.31 UI and a bump of about +0.25 on either side of half a UI, and each
slipped UI gives as many steps down at them as steps up at the lock
crossing. If ``PHASE`` opens inside a slip, the closed integral path takes
the late lobe of about -2.2 per kept term and ``freq`` goes the wrong way,
the phase slips faster and ``freq`` runs to its rail. With the hold,
``PHASE`` integrates only blocks that class as NONE. With the pair's noise
of about 0.55 per kept term at 16 symbols, roughly 40 % of the blocks at the
top of the early lobe still class as NONE, so the offset is pulled in, while
a slip adds little. In the climbs after the forced timeout of
``relock_reload`` seed 9000010 (``pam4_26g``, mid channel, -200 ppm)
``FREQ`` ended with ``freq`` at -31, -147 and +31 ppm, where the lock holds
about +200 ppm. The first climb entered ``PHASE`` inside a slip and the
second with the phase slipping on, both took ``freq`` to the negative rail
and timed out after all 16 ``DETECT`` windows, and only the third locked. With the hold the first climb locks (``make
relock_reload BUILD_SIZE=reduced SEED=9000010 MODE=pam4_26g CHANNEL=mid
PPM=-200 DETECT=dfe1 PRECODE=1 GRAY=0 PRBS=3``). At 144 symbols the pair's
noise is about a third as large, the lobes class in nearly every block and
the hold would keep the offset out of ``freq``. The proportional path there
holds only about 27 ppm at the top of such a lobe, so the phase slips
through ``FREQ`` and the detector steps ``freq`` in.

The hold must not last longer. To carry a residue of ``FREQ`` the
proportional path needs a detector output of about 4.7 per ppm at 144
symbols, and above about 4 ppm that already classes the block pair as a
lobe (a quarter of about 70 kept terms per block). The residue then stays in
``freq`` for as long as the hold lasts, with the phase held in the lobe. When
the hold lasted through the adaptation steps, the taps and targets adapted
around that phase and kept it after lock. In ``top_acquire`` seed 2000292
(nrz_26g, mid channel, +200 ppm, 144 symbols) ``FREQ`` left ``freq`` 17 ppm
high, it stayed there until ``DETECT``, and the lane locked 0.342 UI early of
the cursor, where the slicer got 3.5 % of the bits wrong. Seed 1 locked
0.455, 0.330 and 0.228 UI early on the short, mid and long channels at
+200 ppm. With the hold ending at ``ADAPT_LVL`` the same runs lock within
0.033 UI of the cursor (``make top_acquire BUILD_SIZE=full TB_OPT=-O1
MODE=nrz_26g CHANNEL=<channel> PPM=<ppm> DETECT=slicer PRBS=2``).

=========  ===========================  ===========================
Gear       ``kp_eff``                   ``ki_eff``
=========  ===========================  ===========================
``FREQ``   ``min(kp, 20)``              ``min(max(ki - g, 0), 20)``
``PHASE``  ``min(kp, 20)``              ``min(max(ki - h, 0), 20)``
``TRACK``  ``min(kp, 20)``              ``min(ki, 20)``
=========  ===========================  ===========================

Here ``g`` is ``cfg.acq_gear`` and ``h`` is ``floor(g / 2)``. Gear value 3 is
handled as ``TRACK``. Only the integral gain is raised in acquisition because
the proportional gain is bounded by the 9-cycle delay in every gear (see the
small-signal model). ``FREQ`` pulls in the frequency 2^g times faster than
tracking and ``PHASE`` 2^h times.

The stage holds one carry-propagate add of the carry-save pair, the shift
and one add into the phase. The sum ``phase + freq`` is formed beside the
detector addition, and the shift amounts and the sparse test are computed
for both the incoming and the local bank and selected last, so the epoch
compare stays off the path into the shifter. ``f_step`` and ``k_step`` come
from registers, so they add no logic behind the detector sum. The lobe
hold picks between ``freq + f_step`` and the full sum last, beside the sparse
test, so the class compare runs beside the shift and the add.

The tracking bound adds two compares of ``total`` against the constant
``b`` and a select in front of the shifter. Its lift adds a 5-bit run count
beside the shifter, and the select then also waits for the compare of the
block's sign with the run's. The tracking lead puts an add of constant
multiples, a limit and its own shifter beside the plain shifter, and a
select after both.

Tracking bound
~~~~~~~~~~~~~~

The sign-error terms saturate once the phase error moves the equalized
error by more than the noise. The detector's slope at the lock point
therefore grows as the noise falls, while its output beyond about 0.03 UI
stays near 2.4 per kept term, about 260 per block at 144 symbols. Near the
quantization alone the whole swing from -260 to +260 lies within about
0.01 UI of the lock point, so the detector is a bang-bang detector there and
the loop's step is its largest proportional step, about one code per block
at ``kp`` 8. Against the 9-cycle delay that step sustains a limit cycle of
about +/-0.06 UI at a static offset. A plain gain cannot help, because a
bang-bang loop's step is set by the output swing, not by the slope.

In ``TRACK`` in ``pam4_53g`` we therefore limit the filter error to
``+/-b``. Near 25 dB the lock point's slope is about 3,000 to 4,500 per UI
and the tracking error stays within about 0.03 UI, so most blocks stay
inside the bound and the loop keeps its small-signal gain. Near the quantization
alone the bound halves the bang-bang step to half a code per block, which
halves the limit cycle. At 16 symbols ``kp`` is 3 lower and a block holds
about a ninth of the terms, so ``b`` shrinks by ``B`` and the step stays
half a code per block.

The bound cannot tell the limit cycle from a frequency error, because near
the quantization alone the detector gives the same +/-260 for both. While
it acts, the proportional path holds only half a code per block (27 ppm at
144 symbols) and the integral path follows at most ``b * 2^(20 - ki)`` LSBs
per block (0.1 ppm). A step of 40 ppm, which the operating conditions allow,
then needs about 380 blocks while the phase runs off, and with both paths
bounded the lane lost lock after such a step on the clean channel at 25.6
dB.

We tell the two apart by how long the total keeps one sign. Against the
9-cycle delay the limit cycle turns about every 18 blocks, while a frequency
error keeps the total beyond the bound until the integral path has caught
up. The filter therefore counts the blocks in a row whose ``total`` lies
beyond ``+/-b`` in one sign (``lift_run``, saturating at 24). A block that
continues a run of 24 lifts the bound, so both paths take the plain
``total`` and the proportional path holds about 54 ppm. A block within the
bound ends the run, and one beyond it in the other sign starts a new run. A hold, another gear or a
26.5625 GBd mode clears it, and a sparse block leaves it as it is. We ran the
loop model with runs of 16, 20, 24, 32 and 48 blocks. The peak after a
40 ppm step on the clean channel at 25.6 dB grew from 0.107 to 0.146 UI
with the run, against 0.185 UI without the lift and 0.078 UI without the
bound, and runs under 24 raised the SJ peak at 39.6 dB from 0.075 to about
0.083 UI. Bounding the proportional path alone left 0.138 UI after the step,
and feeding the clipped part of the error to the integral path with a
larger gain raised the SJ peak at the top of the range beyond 0.08 UI.

In the closed loop at 144 symbols we ran ``freq_step`` in ``pam4_53g``
with seed 1 on the clean channel with ``FFE_TAPS=-26,5,-1`` (``make
freq_step BUILD_SIZE=full TB_OPT=-O1 CHANNEL=clean ADC_SNR=25.6
FFE_TAPS=-26,5,-1 PPM=<from> STEP_PPM=<step>``, or ``SNR=<snr>`` in place
of ``ADC_SNR``) and on the mid channel. The SNR is given at the ADC. A run
is clean when no symbol slips,
no bit is wrong and ``pcs_valid`` stays high.

==========================================  ==================  ==================
Channel, offsets                            Bound alone         With the lift
==========================================  ==================  ==================
clean 25.6 dB, +26 to -14 ppm               0.177 UI, 71 bits   0.116 UI, clean
clean 25.6 dB, +22 to +62 ppm               0.197 UI, 295 bits  0.119 UI, clean
clean 25.6 dB, -20 to +20 ppm               0.193 UI, 212 bits  0.117 UI, clean
clean 25.6 dB, +23 to -17 ppm               0.188 UI, 177 bits  0.112 UI, clean
clean 42.0 dB, +26 to -14 ppm               0.203 UI, 72 bits   0.083 UI, clean
clean 42.0 dB, +22 to +62 ppm               0.165 UI, 1 bit     0.126 UI, clean
clean 39.6 dB, -20 to +20 ppm               0.203 UI, 77 bits   0.131 UI, clean
clean 32.0 dB, +23 to -17 ppm               0.208 UI, 260 bits  0.118 UI, clean
mid 29.5 dB, taps file, +160 to +200 ppm    0.200 UI, 40 bits   0.133 UI, clean
mid 29.5 dB, taps file, -160 to -200 ppm    0.191 UI, 277 bits  0.128 UI, clean
mid 25.0 dB, 193 alone, +26 to -14 ppm      0.187 UI, 360 bits  0.119 UI, 2 bits
mid 25.0 dB, 193 alone, -20 to +20 ppm      0.197 UI, 126 bits  0.140 UI, 10 bits
==========================================  ==================  ==================

Every run with the bound alone lost lock and relocked. With the lift the
mid channel at 25.0 dB with ``FFE_MAIN`` 193 alone still passes wrong bits,
and the second run loses lock (``freq-step-mid-25db`` in
``dv/known_issues.txt``). Without any bound the same two runs peak at 0.081
and 0.097 UI and still pass 1 and 2 wrong bits. A run of 32 blocks took every peak up by about
0.01 UI and gave a wrong bit on the clean channel at 25.6 dB. The tracking
runs of ``dv/run_tests.sh`` at 144 symbols over seeds 1 to 3 at +200 and
-200 ppm peaked at 0.0479 to 0.0554 UI at 42.0 dB (0.0446 to 0.0584 UI with
the bound alone), 0.0485 to 0.0560 UI at 39.6 dB (0.0473 to 0.0561 UI),
0.0480 to 0.0518 UI at 35.6 dB (0.0468 to 0.0618 UI), 0.0480 to 0.0539 UI
at 32.0 dB (0.0512 to 0.0552 UI) and 0.0524 to 0.0568 UI on the mid channel
at 29.5 dB with its taps file (0.0524 to 0.0560 UI). On the mid channel at 25.0 dB with
``FFE_MAIN`` 193 alone no run reaches the lift, and the figures stay at
0.0683 to 0.0727 UI. At 16 symbols the bounded proportional path already
holds about 240 ppm, and ``top_sj`` (0.0341 UI) and the step from +26 to
-14 ppm at 25.6 dB (0.031 UI, clean) gave the same figures with and without
the lift.

``make model-track`` runs the locked loop of the loop model in ``TRACK``
with 200 ppm and 0.2 UIpp at 2 MHz across the lane's SNR range, with the
plain error and with the bound and its lift. It takes the detector's mean and spread in
steps of 1/512 UI and averages each block over the phases of its own
samples, because at 200 ppm a block of 144 symbols spans 0.029 UI. The
table gives the worst peak over seeds 3 to 5 at +200 and -200 ppm at 144
symbols. The SNR is the noise before the quantizer as the testbench sets
it (``SNR``), so 200 dB is the quantization alone (42.0 dB at the ADC) and
43.28 dB is 0.25 LSB (39.6 dB at the ADC).

=========  ========  ============  ===========  ===========
Channel    SNR       ``Kd``/UI     Plain        Bounded
=========  ========  ============  ===========  ===========
clean      200 dB    31,500        0.109 UI     0.079 UI
clean      43.28 dB  21,257        0.110 UI     0.074 UI
clean      36 dB     12,734        0.101 UI     0.073 UI
clean      32.45 dB  9,519         0.092 UI     0.066 UI
mid        45 dB     13,295        0.093 UI     0.073 UI
mid        35 dB     10,106        0.081 UI     0.064 UI
mid        30 dB     6,586         0.058 UI     0.060 UI
clean      25.16 dB  4,499         0.062 UI     0.059 UI
mid        25.16 dB  4,120         0.063 UI     0.064 UI
short      25 dB     2,900         0.072 UI     0.072 UI
long       25 dB     4,159         0.064 UI     0.066 UI
=========  ========  ============  ===========  ===========

The bound takes about a third off the peak from 32 dB up and leaves the low
end within 0.002 UI, but the model still misses 0.06 UI at both ends. At the
top the bang-bang loop must still follow the jitter's slope of 0.44 codes
per block with a step of 0.5, and a smaller bound (112, or 64 with ``kp`` 7)
or a bound on the proportional path alone gave 0.076 to 0.081 UI there. At
the bottom the short channel's slope of 2,900 per UI puts ``Kp`` at 0.09,
and a gain of 1.5 times that helps it (0.066 UI with a bound of 80) but
takes the mid channel at 30 dB, whose slope is 6,600 per UI, to 0.074 UI. A
bang-bang loop with both paths of fixed size peaked above 0.16 UI or slipped
at every setting tried. At 16 symbols the nine cycles last only 144 UI, and
the bound lowers the model's peak at every point it runs there, from 0.085
to 0.045 UI on the clean channel without noise and to 0.041 to 0.047 UI
over the range.

The acquisition gears keep the plain error, because the frequency detector
and the pull-in use the lobes' full height. The 26.5625 GBd modes keep it in
``TRACK`` as well. They update at half the rate against the same 2 MHz
jitter, whose slope is then about 0.9 codes per block, more than the
bounded step gives. In the loop model the bound raised their peak on the
clean channel without noise from 0.110 to 0.143 UI in ``pam4_26g`` and from
0.130 to 0.143 UI in ``nrz_26g``.

Tracking lead
~~~~~~~~~~~~~

At 26.5625 GBd a block of 144 symbols lasts twice as long, so the 2 MHz
jitter of the operating conditions moves the phase by up to about 0.9 codes
per block. The weak early lobe of the mid, short and long channels reaches
only about 115 to 150 per block, which at ``kp`` 8 moves the code by at
most about 0.6 codes per block. The loop therefore falls behind on the early side, the
error grows until it nearly leaves the lobe, and the loop model peaks at
about 0.155 UI on every one of these channels, whatever the SNR. While the
branch targets adapted at the full rate in lock, they followed part of that
error, and the post-cursor term then reached the loop with a phase lead that
made up for some of this. At the slow rate of ``hrx_lvl`` (Branch rate in
lock) that lead is gone.

In ``TRACK`` in the 26.5625 GBd modes at 144 symbols the proportional path
therefore takes a lead of its own. ``lead_mean`` becomes 0 when the loop is
held, outside that gear and mode and at 16 symbols. Otherwise it keeps its
value for a sparse block and becomes ``lead_mean + total -
floor(lead_mean / 16)`` for any other, so ``lead_mean / 16`` is the mean of
``total`` over about the last 16 blocks. The led error, in sixteenths, is

.. code-block:: text

   l = min(max(2 * 16 * total - lead_mean, -3072), 3072)

Well above the corner of about 1/16 radian per block (1.8 MHz) the
proportional gain is 2, and well below it the gain is 1. At 2 MHz that is
a gain of about 1.6 with about 18 degrees of lead. The limit of 192 (3072
sixteenths) keeps the step near the quantization alone at or below the
plain one. There the clean channel's S-curve swings through about +/-260
within about 0.01 UI of the lock point, and a lead of 3 without a limit
tripled the step of that bang-bang loop and raised the model's peak on the
clean channel to 0.258 UI in ``pam4_26g`` and 0.224 UI in ``nrz_26g``, at
200 dB and at 36 dB alike. On the other channels the led error of the weak
lobe mostly stays below the limit. With a limit of 128 and a gain of 2, 2.5
or 3 the loop model slipped whole UIs after a 40 ppm step in ``pam4_26g``
on the mid channel at 30 dB, because the proportional path could then no
longer hold the step.

The integral path keeps the plain ``total``, and below the corner the
proportional gain is the plain one, so a static offset, the ramp and a
frequency step of the operating conditions are still held. A lead that
lowered the gain to a quarter below the corner instead, as the branch
targets did, slipped whole UIs after a step from 180 to 140 ppm in the loop
model (mid channel at 30 dB, a script that was not kept), because the
proportional path then held only a quarter of the step until the integral
path caught up.

The lead has a cost when the jitter is absent. A higher gain above the
corner brings the loop nearer its limit against the 9-cycle delay, so the
phase wanders further on the detector's noise. In the loop model the peak
with 200 ppm alone rises from 0.031 to 0.047 UI in ``pam4_26g`` and from
0.029 to 0.053 UI in ``nrz_26g`` on the mid channel at 30 dB, and to 0.035
to 0.061 UI on the other channels with a weak lobe, while the clean channel
drops from 0.078 to 0.084 UI to 0.066 to 0.068 UI (``make
model-track-slow``). We first built a gain of 3, which gave 0.063 and
0.062 UI there and in the closed loop failed the settling check of a
40 ppm step in ``nrz_26g``. A gain of 2.5 (``(5 * 16 * total - 3 *
lead_mean) / 2``) gave 0.057 and 0.059 UI, and ``make synth UNIT=lf`` put
its wider sum on a path of -118.6 ps. With a gain of 2 both products are
shifts. A corner at 1/8 radian per block instead of 1/16 gave less of the
rise for the same gain but less of the jitter gain too, and with a gain of
3 it slipped after a step in the loop model, so the corner stays at 1/16.
The limits and the corner were compared in a loop-model sweep that was not
kept.

``make model-track-slow`` runs the locked loop of the loop model in
``TRACK`` at 26.5625 GBd with 200 ppm and 0.2 UIpp at 2 MHz, as ``make
model-track`` does for ``pam4_53g``, with the plain error and with the
lead, and once more with 200 ppm alone. The table gives the worst peak with
the jitter over seeds 3 to 5 at +200 and -200 ppm.
The SNR is the testbench's ``SNR``.

=========  ========  ============  ============  ============  ============
Channel    SNR       ``pam4_26g``  ``pam4_26g``  ``nrz_26g``   ``nrz_26g``
                     plain         lead          plain         lead
=========  ========  ============  ============  ============  ============
clean      200 dB    0.125 UI      0.132 UI      0.133 UI      0.129 UI
clean      36 dB     0.083 UI      0.126 UI      0.134 UI      0.129 UI
mid        45 dB     0.156 UI      0.119 UI      0.160 UI      0.121 UI
mid        30 dB     0.155 UI      0.108 UI      0.157 UI      0.115 UI
mid        25.16 dB  0.155 UI      0.111 UI      0.155 UI      0.111 UI
short      25 dB     0.156 UI      0.131 UI      0.154 UI      0.124 UI
long       25 dB     0.155 UI      0.107 UI      0.151 UI      0.105 UI
=========  ========  ============  ============  ============  ============

The lead lowers the peak by 15 to 32 % on the channels with a weak early
lobe. On the clean channel in ``pam4_26g`` at 36 dB, where the plain loop is
not yet bang-bang and stays well inside the lobes, it raises the model's
peak from 0.083 to 0.126 UI, and the closed loop shows the same rise.

In the closed loop at 144 symbols (seed 1 on the mid channel at 30 dB and
+200 ppm unless the row says otherwise) the lead gives these peaks, against
the RTL just before it. The ramp rows are the CI runs
``ramp_hold_pam4_26g`` and ``ramp_hold_nrz_26g`` of ``dv/run_tests.sh``,
and ``make pi_wrap_ramp BUILD_SIZE=full MODE=<mode>``. The step rows are
``make freq_step BUILD_SIZE=full MODE=<mode> PPM=<from> STEP_PPM=<step>``,
with the blocks of the last run within 0.06 UI that ``freq_step_settle``
counts out of 1,542 (it asks for 64). The jitter rows are ``make top_sj
BUILD_SIZE=full MODE=<mode>`` with the knobs in the row. The column without
the lead is from ``TB_OPT=-O1`` builds of 0fc14ca, and the column with it
from the ``TB_OPT=-O0`` build of 7530f08.

====================================  =============================  =============================
Run                                   Without the lead               With the lead
====================================  =============================  =============================
pam4_26g jitter                       0.1627 UI                      0.1012 UI
pam4_26g jitter, -200 ppm             0.1550 UI, 2 wrong bits        0.0921 UI
pam4_26g jitter, ``SEED=2``           0.1927 UI, 3 wrong bits, fall  0.1009 UI
pam4_26g jitter, ``SEED=3``           0.1609 UI                      0.0993 UI
pam4_26g jitter, ``SNR=25``           0.1524 UI, 4 wrong bits, fall  0.1064 UI
pam4_26g jitter, clean, ``SNR=36``    0.0941 UI                      0.1212 UI
pam4_26g jitter, clean, ``SNR=200``   0.0910 UI                      0.1182 UI
nrz_26g jitter                        0.1489 UI                      0.0940 UI
nrz_26g jitter, -200 ppm              0.1495 UI                      0.0853 UI
nrz_26g jitter, ``SEED=2``            0.1499 UI                      0.0994 UI
nrz_26g jitter, ``SEED=3``            0.1553 UI                      0.0872 UI
nrz_26g jitter, ``SNR=25``            0.1542 UI                      0.1054 UI
nrz_26g jitter, clean, ``SNR=36``     0.1326 UI                      0.1075 UI
nrz_26g jitter, clean, ``SNR=200``    0.1300 UI                      0.1112 UI
``ramp_hold_pam4_26g``                0.0854 UI                      0.0938 UI
``ramp_hold_nrz_26g``                 0.1029 UI                      0.1080 UI
pam4_26g ``pi_wrap_ramp``             0.0600 UI                      0.0674 UI
nrz_26g ``pi_wrap_ramp``              0.0630 UI                      0.0791 UI
pam4_26g step, +200 to +160 ppm       0.1160 UI                      0.0845 UI, 1,373 blocks
pam4_26g step, -200 to -160 ppm       0.1046 UI                      0.0942 UI, 1,294 blocks
nrz_26g step, +200 to +160 ppm        0.1093 UI                      0.0910 UI, 1,307 blocks
nrz_26g step, -200 to -160 ppm        0.1047 UI                      0.0858 UI, 1,132 blocks
====================================  =============================  =============================

A fall is one fall of ``pcs_valid``. With the lead no run slips a symbol,
passes a wrong bit or drops ``pcs_valid``, and the first climb locks in
352,944 UI in ``top_acquire`` at +200 and -200 ppm in both modes and in
``walk_26g_prbs7_taps``. On the mid channel the jitter peaks fall by 30 to
48 %, and in ``nrz_26g`` on the clean channel by 14 to 19 %, but in
``pam4_26g`` on the clean channel they rise by about 0.03 UI, as the loop
model predicts (``track-lead-clean`` in ``dv/known_issues.txt``). The ramp
peaks rise by 5 to 26 %. With ``SEED=2`` to ``5`` the other 16 steps settle
as well, within 0.06 UI for the last 1,210 to 1,363 blocks, at peaks of
0.0781 to 0.1082 UI.

A gain of 3, the first build of the lead (c96a154, on the RTL before the
lobe hold of ``PHASE``), gave lower jitter peaks (0.0791 UI in
``pam4_26g`` and 0.0741 UI in ``nrz_26g``) but ramp peaks of 0.0887 to
0.1151 UI, and in ``nrz_26g`` 4 of the 10 steps of 40 ppm over seeds 1 to 5
failed ``freq_step_settle``, with the phase within 0.06 UI for only the last
15 to 57 blocks. Its steps in ``pam4_26g`` settled. The gain of 2 keeps the
jitter runs within their CI bounds (0.1447 and 0.1048 UI) and lets every
step settle.

Frequency detector
~~~~~~~~~~~~~~~~~~

A proportional step at the detector's peak moves the code by about one code
per block at the tracking ``kp``, while 200 ppm needs 3.7 codes per block.
Far from lock the phase therefore slips through whole UIs, and the detector
output averaged over a slip is nearly zero with a bias that depends on the
channel. The frequency integrator alone cannot be trusted to pull in, so the
``FREQ`` gear adds a rotational frequency detector built on the shape of the
S-curve.

Over one UI the detector output has an early lobe (positive), the lock
point, a late lobe (negative) and a wide dead zone around half a UI where the
output is small and can even cross zero. When the phase slips through the
lock point, the two lobes follow each other with a short gap. When it slips
through the dead zone the gap is long, longer than the time spent in a lobe.
A late lobe followed closely by an early lobe means the sampling phase moved
earlier across the lock point, so the input runs ahead of the code and
``freq`` is too low. The detector then raises ``freq`` by one PAM4 step of
``2^(19 - B)``, with ``B = floor(log2(144 / SYMBOLS))`` (0 at 144 symbols, 3
at 16). That is 27 ppm at 144 symbols (half a code per block) and 31 ppm at
16 (a sixteenth). It lowers ``freq`` by the same step in the mirrored case.
A change of lobe across the dead zone is ignored. In lock the detector output
stays between the thresholds, so the detector is silent.

While the phase slips, the integral path adds the S-curve's mean over a UI,
which has the sign of the stronger lobe whatever the sign of the frequency
error. At 16 symbols this adds several times the detector's 27 ppm step per
slipped UI. At 26.5625 GBd the early lobe reaches only about 1.3 per kept
term and the phase slips, and a closed integral path would run ``freq`` the
wrong way to its rail on the mid and long channels. In ``pam4_53g`` the
programmed taps give early lobes of about 1.6 to 1.8 per kept term and late
lobes of about -2.2 to -2.4 (the model at 30 dB, 144 symbols). The tap preset of the
FFE document (hrx_ffe: Start taps) over-equalizes the short channel, and
against the targets of ``FREQ`` its S-curve has a falling zero near
-0.23 UI, an early lobe that peaks at about 0.85 per kept term and a late
lobe of about -1.5 (the model at 31 dB, at either block size). Its mean over
a UI is about -0.2 per kept term. Any pull-in from the late side, the
kick's included, gathers a negative ``freq`` that the weak early lobe cannot
hold, the phase slips earlier through the late lobe again, and the integral
path ran ``freq`` past -2,000 ppm within about 6,000 blocks of ``FREQ`` in
``relock_reload`` seeds 7314 and 1000144 at 16 symbols.

``FREQ`` therefore keeps the integral path open at 26.5625 GBd, and in
``pam4_53g`` below 144 symbols, where one LSB of ``freq`` is nine times as
many ppm as at 144. Only the detector moves ``freq`` there, while the
proportional path stays closed in the PAM4 modes. ``PHASE`` closes the
integral path again and pulls in what the proportional path held. At 144
symbols ``pam4_53g`` keeps the integral path closed, because the loop model
then acquires better with it (108 of 108 runs of the table under
Acquisition, against 104 with it open, from ``acquisition_report()`` in
``dv/model/loop.py``). At 16 symbols the same report passes all 108 runs
either way. With the path open no run ends ``FREQ`` within 40 ppm of the
offset (93 did with it closed), because the proportional path holds the
offset on a lobe until ``PHASE`` pulls it in, as in ``pam4_26g``.

At 144 symbols the preset's S-curve defeats the detector in two ways. First,
the pair holds about 216 kept terms, so its noise is only about 0.19 per
kept term and the early lobe of 0.85 hardly ever clears the full threshold
of 1. The detector then sees one lobe per UI and takes no step, while the
closed integral path adds the curve's negative mean over every slipped UI.
Second, even a detector that sees both lobes loses against that mean once
the error is small. A UI slipped at an error of ``x`` LSBs lasts
``2^27 / x`` blocks, and at the ``FREQ`` gain (``ki_eff`` 14) the mean
gathered over it exceeds one step of 2^19 below about 20 ppm. That is also
about as much as the proportional path holds on the weak early lobe, so a
climb that leaves ``FREQ`` 20 ppm or more below the offset slips on in
``PHASE``, where the integral path runs ``freq`` further down. In the loop
model at +123 ppm ``FREQ`` ended between -85 and +27 ppm, and the climb
after a timeout starts in the same place, because it clears ``freq`` and
reloads the preset.

``pam4_53g`` at 144 symbols therefore takes three rules that leave its lock
behaviour alone. Its blocks class against three quarters of the kept terms,
which the preset's early lobe clears while the dead zone of every model
channel stays below it at 30 dB. The largest excursion there is a dip of about -0.4
per kept term just early of the programmed short channel's early lobe, and
a half threshold took that dip for a lobe and stepped the wrong way (82 of
the 108 runs of the table passed). The weak lobe is also narrow, so the gap
at the lock crossing can outlast its span, and a change then counts as a
slip when its gap is shorter than the gap before the last change, as in
``pam4_26g``. Finally the PAM4 rule keeps stepping in ``PHASE`` and the
adaptation steps, without kicks, so a residue that the early lobe cannot
hold is stepped in rather than left to the integral path. In lock the
detector is silent, so a climb that ends ``FREQ`` near the offset takes no
step in ``PHASE``.

In the loop model with the preset on the short channel at 31 dB
(``acquire`` at -200, -123, -80, +80, +123 and +200 ppm, seeds 1 to 8, with
``PHASE`` lasting through the adaptation steps) the three rules lock 48 of
48 runs with every one settled in ``FREQ``, against 24 locked and 9
settled without them. The threshold alone locks 39, and the threshold with
the gap test 40. The table under Acquisition still passes 108 of 108 runs.
At 16 symbols the pair's noise is about 0.55 per kept term and the
detector steps on noise at the lock crossing. There the same runs lock 43
of 48 without the rules and 37 with them, so the smaller block keeps the
full threshold, the span test and the steps of ``FREQ`` alone. A
negative offset from the preset on the short channel then still has to be
held by the weak early lobe, and the climb after a timeout can lock only on
a later climb (``dv/known_issues.txt``, ``preset-short-kicks``).

The NRZ S-curve has no dead zone. Its lobes meet at the lock point and again
at the wrap, 0.38 to 0.45 UI from it on the model's channels. On the short
and mid channels the wrap is steeper than the lock crossing, and on the long
channel it has a shelf below the threshold. Nothing in the detector output
tells the two crossings apart reliably, so in ``nrz_26g`` the detector
steers by the slip rate instead.

The slip rate only measures the frequency error when nothing else moves the
phase, so in ``nrz_26g`` the ``FREQ`` gear opens the loop: ``p_step`` and
``i_step`` are 0 and the phase advances by ``freq`` alone. With the loop
closed, the proportional path holds part of the offset. It pushes the phase
back in one lobe and along in the other, by up to about one code per block at
the tracking ``kp``, which at 16 symbols is more than twice the drift at
200 ppm. The phase then crawls through one lobe and runs through the other,
the UI takes far longer than the frequency error gives and hardly changes
from one step to the next, and the direction rule below follows the noise.
The integral path would add the S-curve's mean over a UI, which the unequal
NRZ lobes make non-zero. With the loop open the phase slips through one UI
in exactly ``2^27 / |x|`` blocks for a frequency error of ``x`` LSBs.

NRZ classes its blocks against a quarter of the PAM4 threshold at 144
symbols and an eighth at 16, because its S-curve has no dead zone to reject
and one lobe can be weak. With FFE_PRE1 at 0 on the short channel, and error
signs taken against the reset targets, the model's late lobe reaches only
about 0.24 per kept term at 30 dB against an early lobe of 2.0. Against the
full threshold of 1 per term the side would never turn LATE in ``FREQ``,
and the detector would take no step. A missed late lobe doubles the
measured UI, so the detector takes the next step for a good one, keeps its
direction and can end ``FREQ`` hundreds of ppm from the offset. At 16
symbols a quarter still misses a late lobe now and then, so the threshold
is an eighth there. The eighth brings flicker between the classes near a
crossing, which the votes of the side ride out at 16 symbols. At 144
symbols two votes turn the side, and the flicker can end ``FREQ``
further from the offset than the weak early lobe of the short channel's
taps holds, so the threshold stays at a quarter.

Every UI the phase slips passes each lobe once, whichever way it slips. NRZ
takes the lobe from votes rather than from the class itself. ``fd_vote`` counts EARLY blocks up and LATE blocks down and
saturates at ``+/-2^B``, and the side ``fd_side`` turns to EARLY when the
count reaches ``+2^B`` and to LATE when it reaches ``-2^B``. Near a crossing,
where the phase lingers once the error is small, the class flickers between
EARLY, NONE and LATE at 16 symbols, and each flicker would otherwise count as
a slipped UI. Eight blocks at 16 symbols hold as many terms as one block at
144, so the side takes about the same time in UI to turn at either size.

The detector times the UI between two entries into one lobe, the timed lobe.
An entry is a turn of the side into the lobe, or the lobe coming back while
the side stays, which is a class equal to ``fd_side`` after the side's lobe
was away (``fd_away``) for at least a quarter of ``fd_period``. A UI slipped
without the other lobe gives such a return, while a lobe that flickers at
its edge does not. Before the first rise of an acquisition ``fd_period``
counts from its start, so the return is measured against ``fd_side_run``
instead. Both lobes normally clear the NRZ threshold, and the timed
lobe is EARLY, so each turn from LATE to EARLY is an entry. With ideal ADC
slices and no noise, however, the short channel with every tap written
(FFE_PRE1 6) leaves the early side at only +0.01 to +0.08 per kept term
against the reset targets, because nearly every sample then lies inside the
outer target and the terms cancel. The late lobe reaches about -1.8 (the
loop model at 80 dB). The side then never turns EARLY, and at 0.8 LSB of
noise (33.8 dB) the early side classes in some UIs only, so a rise timed on
EARLY would measure one UI as two or as a fraction of one. The LATE lobe
therefore becomes the timed lobe when a whole UI between two entries into
LATE (``fd_late_seen``) passes without an EARLY pair above the full
threshold, ``pair > pair_n`` (``fd_strong_early``). On the mid and long
channels and with the bring-up writes the early lobe clears the full
threshold in every UI, so EARLY stays timed there. For the LATE side before
it is timed, the return is always measured against ``fd_side_run``. The
entry that changes the timed lobe (``fd_timed_late``)
only restarts the period count, so the next entry measures a whole UI. It
leaves ``fd_done`` as it is: once the steps have ended, the phase no longer
slips and rests at the lock crossing, where the class flickers with noise,
so a switch then comes from noise and no slipped UI follows it. In the loop model with every tap written on the short
channel (``acquire`` at -200, -100, +100 and +200 ppm, seeds 1 to 4, 144
symbols) ``FREQ`` ends within 40 ppm of the offset in 16 of 16 runs at
each of 31, 33.8, 40 and 80 dB, against 16, 14, 0 and 0 with a rise timed
on EARLY alone.

At each entry into the timed lobe (a rise) the detector steps ``freq`` in
its current direction, and it reverses the direction first when the UI just
slipped took fewer blocks than the one before, because the last step then
made the error larger. A UI slipped in ``P`` blocks means an error of ``2^27 / P`` LSBs, so
the step is ``2^(26 - floor(log2 P))``, between half the error and all of
it. A step in the right direction therefore at least halves the error and at
least doubles the next UI, and one in the wrong direction multiplies the error
by 1.5 to 2 and shortens the next UI to at most two thirds. ``floor(log2 P)``
is taken as at least 4, which caps a step at 4 codes per block.

Three kinds of entry are not counted as rises. A UI of fewer than ``8 * 2^B``
blocks would be a frequency error of ``2^(24 - B)`` LSBs or more, which is
twice the range of ``freq`` at 144 symbols and about 980 ppm at 16. A UI of
less than a quarter of the last counted one cannot follow from any step. Both
come from noise at a crossing. The third is a turn whose earlier side lasted
fewer than an eighth of the period counted so far (``fd_side_run``). A
slipped UI spends about a third of its length in the late lobe on the
short channel (the model's S-curve against the reset targets), but with
two votes to a turn at 144 symbols a short run of LATE classes inside the
weak early lobe can turn the side and back within a few blocks. Counted as
a rise, such a turn ends the period early, and the rule can reverse and take
a step up to four times too large. An entry that is not
counted leaves ``fd_period`` running, so the next rise measures the whole
UI. When the period count saturates at
``2^(8 + B) - 1`` blocks without a rise, the error is below ``2^27 / (2^(8 + B)
- 1)`` LSBs (27 ppm at 144 symbols, 31 ppm at 16), less than the smallest step
the rule could take. The detector then takes no further NRZ step until the
next acquisition (``fd_done``), and the ``PHASE`` gear pulls in the rest with
the loop closed.

For example, at 200 ppm, 144 symbols and ``freq`` 0 a UI slips in about 35
blocks, so the step is 2^21 (2 codes per block, 108 ppm). The next UI then
takes about 76 blocks and brings a step of 2^20 (54 ppm), and the one after
about 186 blocks and 2^19 (27 ppm). The remaining 10 ppm slips a UI in about
690 blocks, so the period saturates after 255 and the steps end, about 590
blocks into ``FREQ``. Had the first step gone the wrong way, the next UI would
have taken about 22 blocks, so the detector reverses and steps 2^22 back.

Noise can still step ``freq`` when the phase hardly moves. After a loss of
signal the climb keeps ``freq`` at the offset, so in ``FREQ`` the phase can
rest near the NRZ lock crossing, where the lobe votes can turn on noise and
each turn passes for a slipped UI. In ``pam4_26g`` on the long channel, where
the proportional path stays closed, the slips into EARLY can outnumber those
into LATE against the sign of the error. In ``long_bringup`` seed 901169
(+200 ppm, where ``freq`` settles near -430,000) there were 114 slips into
EARLY against 79 into LATE, and ``FREQ`` ended with ``freq`` at +2,359,296
(about +1,100 ppm), after which ``PHASE`` ran it to its rail and the climb
timed out. In NRZ an error beyond about 980 ppm at 16 symbols slips a UI in
fewer blocks than the rule counts, so no later step can bring ``freq`` back.

A step of the detector therefore never carries ``freq`` past +/-300 ppm (the
offset range plus a margin of 100 ppm), which is ``FD_FREQ_BOUND``, 644,245
LSBs at 16 symbols and 5,798,205 at 144. A step that would is cut to end at
the bound, and the NRZ direction turns back towards zero, because a
``freq`` that far out can only be too far out. The cut step moved ``freq``
by less than its period asked for, or not at all, so the next period says
nothing about the direction. The next measured rise therefore keeps the
direction the cut set (``fd_cut``). Otherwise a climb whose ``freq``
reached the bound would compare two periods at the same ``freq``, turn
outwards again whenever the second came out shorter, and could stay at the
bound. The error left after
``FREQ`` is then at most 500 ppm, which the NRZ rule still measures and
``PHASE`` pulls in. Seed 901169 above then locks on its first climb
(``make long_bringup BUILD_SIZE=reduced SEED=901169 MODE=pam4_26g PPM=200
DETECT=mlse PRECODE=0 GRAY=0 PRBS=1``).

The period and the direction must be measured in the present acquisition.
A period left from an earlier acquisition, or one counted from reset, could
size the first step at 2^22 in the wrong direction. The start of every
acquisition therefore clears ``fd_period``, ``fd_last_period``, ``fd_down``
and ``fd_done``, and the first rise after the start only starts the period
count, because the blocks before it are no whole UI. The first step comes on
the second rise, upwards and sized by the first whole UI. The sequencer's
waiting states hold the loop in the ``FREQ`` gear, so an acquisition starts
in the first ``FREQ`` cycle in which the loop is not held, whether the gear
was different or the loop was held before.

The dead zone also holds the loop when there is little frequency error to
move the phase out of it. In ``FREQ`` in the PAM4 modes the filter therefore
kicks the phase later after 64 blocks without a lobe, by a quarter UI (32
codes) in ``pam4_53g`` and by an eighth (16 codes) in ``pam4_26g``. The
class is NONE in lock as well, so the lane is kicked from lock too, and the
kick must then land where the detector pulls the phase back. At 53.125 GBd
the mean a quarter UI late is still well below zero on every model channel.
At 26.5625 GBd the short channel's late lobe ends at about 0.22 UI, and just
beyond it lie the false zeros described under Lock point. A quarter-UI kick
from lock lands next to them and the lane can stay there, so the slow mode
kicks by an eighth. From the dead zone, which is narrower than
half a UI in every mode, a lobe is then reached within two kicks in
``pam4_53g`` and within four in ``pam4_26g``. The kick never happens outside
``FREQ`` or while the loop is held.

At 16 symbols a single block cannot tell the dead zone from noise. In
``top_acquire`` seed 53149 (``pam4_53g``, mid channel, 0 ppm, 30 dB) the
phase stayed 0.32 to 0.50 UI from the cursor through every climb. Over each
1,024 blocks of ``FREQ`` the detector's mean stayed within 0.05 per kept
term, against a block spread of about 9.5 for 11 kept terms, and 7 to 12 %
of the blocks classed as lobes. A run of 64 quiet blocks came once in the
9,216 blocks of the first ``FREQ`` and its kick landed at -0.31 UI, next to
the false zero near -0.34 UI (see Lock point), where the lane then stayed. Below 144 symbols the dead-zone test therefore sums ``2^(B + 1)``
blocks (16 at 16 symbols, about as many terms as the pair at 144 symbols)
and classes the sum against its kept terms. The sum stays below that
threshold in the dead zone by about four spreads, while a lobe clears it
within one sum. The slip test keeps the class of the pair.

A kick from lock lands in the late lobe, and the proportional path pulls
it back. With the summed test the lane is kicked from lock every 64 to 150
blocks, and on the short channel from the tap preset, where the detector's
zero lies near -0.25 UI, every 64 to 100 blocks. Below 144 symbols an
acquisition therefore kicks at most four times, which leaves the dead zone
in every mode. Because the integral path is open in ``FREQ`` at that size,
a pull-in no longer moves ``freq``.

The budget is also spent by kicks from lock. On the long channel in
``pam4_53g`` the lane's late lobe has faded to about -0.5 per kept term a
quarter UI late, below the zone threshold, so a kick from lock starts
another quiet run there. The next kick can then come before the phase is
back, and the kicks can add up and carry the phase through the dead zone
(``dv/known_issues.txt``, ``sweep-long-53g-climb``).

The registers and their reset values are:

====================  ======================  =====  ==============================================
Register              Width                   Reset  Content
====================  ======================  =====  ==============================================
``fd_error``          13 bits, signed         0      ``e`` of the previous cycle
``fd_count``          9 bits                  0      ``n`` of the previous cycle
``fd_lobe``           2 bits                  NONE   last lobe seen (NONE 0, EARLY 1, LATE 2)
``fd_span``           6 bits                  0      blocks from entering ``fd_lobe`` to its last block
``fd_gap``            6 bits                  63     blocks without a lobe since then
``fd_last_gap``       6 bits                  0      ``fd_gap`` at the last change
``fd_quiet``          6 bits                  0      blocks without a lobe in ``FREQ``
``fd_step``           24 bits, signed         0      frequency step for the next cycle, ``freq`` LSBs
``fd_kick``           1 bit                   0      phase kick for the next cycle
``fd_period``         ``8 + B`` bits          0      blocks since the last change into EARLY
``fd_last_period``    ``8 + B`` bits          0      ``fd_period`` at the last change into EARLY
``fd_down``           1 bit                   0      NRZ step direction (0 up, 1 down)
``fd_active``         1 bit                   0      previous cycle was in ``FREQ`` with the loop not held
``fd_armed``          1 bit                   0      a rise was seen since entering ``FREQ``
``fd_vote``           ``B + 2`` bits, signed  0      NRZ lobe votes, -2^B to 2^B
``fd_side``           2 bits                  NONE   NRZ lobe side (NONE 0, EARLY 1, LATE 2)
``fd_done``           1 bit                   0      NRZ steps ended in this acquisition
``fd_side_run``       ``8 + B`` bits          0      blocks since ``fd_side`` last changed
``fd_away``           ``8 + B`` bits          0      blocks since the last class equal to ``fd_side``
``fd_strong_early``   1 bit                   0      EARLY pair above ``pair_n`` since the last entry into LATE
``fd_late_seen``      1 bit                   0      an entry into LATE was seen since entering ``FREQ``
``fd_timed_late``     1 bit                   0      LATE is the timed lobe
``fd_cut``            1 bit                   0      step cut at the bound, not yet measured
``fd_zone_error``     ``14+B`` bits, signed   0      sum of ``e`` in the present zone
``fd_zone_count``     ``10 + B`` bits         0      sum of ``n`` in the present zone
``fd_zone_index``     ``B + 1`` bits          0      blocks of the present zone before this one
``fd_kicks``          3 bits                  0      kicks since the acquisition started
====================  ======================  =====  ==============================================

In every cycle, with ``e`` from the filter stage:

1. ``n`` is ``count`` when ``e`` is ``total`` (neither sparse nor held), and
   0 otherwise.
2. ``pair = e + fd_error`` (14 bits signed) and ``pair_n = n + fd_count``
   (10 bits).
3. The threshold ``limit`` is ``pair_n``, with two exceptions that take
   ``cfg.mode`` from the bank of the block at s5. In ``nrz_26g`` it is
   ``floor(pair_n / 4)`` at ``B`` = 0 and ``floor(pair_n / 8)`` at larger
   ``B``. In ``pam4_53g`` at ``B`` = 0 it is ``pair_n - floor(pair_n / 4)``. The class is
   EARLY when ``pair > limit``, LATE when ``pair < -limit`` and NONE
   otherwise.
4. A change is seen when the class is not NONE, ``fd_lobe`` is not NONE and
   the class differs from ``fd_lobe``. A slip is a change with
   ``fd_gap < fd_span``, or in ``pam4_26g``, and in ``pam4_53g`` at ``B`` = 0,
   a change with ``fd_gap < fd_span`` or ``fd_gap < fd_last_gap``.
5. At the end of the cycle, for a class other than NONE, ``fd_span`` becomes
   ``min(fd_span + fd_gap + 1, R)`` if the class equals ``fd_lobe`` and 1
   otherwise, ``fd_lobe`` becomes the class and ``fd_gap`` becomes 0. For
   class NONE, ``fd_gap`` becomes ``min(fd_gap + 1, R)`` and ``fd_lobe`` and
   ``fd_span`` keep their values. ``R`` is 63 when ``cfg.mode`` (the bank of
   the block at s5) is ``pam4_26g`` or ``nrz_26g`` and 15 in ``pam4_53g``. ``fd_last_gap`` becomes 0 in an entry
   cycle (step 6), takes ``fd_gap`` in any other cycle with a change and
   otherwise keeps its value.
6. ``fd_vote`` becomes ``min(fd_vote + 1, 2^B)`` for class EARLY,
   ``max(fd_vote - 1, -2^B)`` for class LATE and keeps its value for NONE.
   ``fd_side`` becomes EARLY when the new ``fd_vote`` is ``2^B``, LATE when it
   is ``-2^B``, and keeps its value otherwise. A turn is a cycle in which
   ``fd_side`` is not NONE and takes another value. A return is a cycle in
   which the new ``fd_side`` equals the old one, is not NONE and equals the
   class, and ``fd_away`` is not 0. An entry into LATE is a cycle in which
   ``fd_side`` becomes LATE from another value, or a return to LATE with
   ``4 * fd_away >= fd_side_run``. A switch is an entry into LATE with
   ``fd_timed_late`` 0, ``fd_late_seen`` 1 and ``fd_strong_early`` 0. The
   timed lobe is LATE when ``fd_timed_late`` is 1 and EARLY otherwise. A
   rise is a cycle in which the new ``fd_side`` is the timed lobe, with
   either a return with ``4 * fd_away >= M`` or a turn with
   ``8 * fd_side_run >= fd_period``, and with ``fd_period >= 8 * 2^B`` and
   ``4 * fd_period >= fd_last_period``. ``M`` is ``fd_period`` when
   ``fd_armed`` is 1 and ``fd_side_run`` otherwise. The cycle
   is active when the gear is ``FREQ`` and the loop is not held. It is an
   entry cycle when it is active and ``fd_active`` is 0, and a rise is measured
   when ``fd_armed`` is 1 and the cycle is no entry cycle. In an
   entry cycle ``fd_period``, ``fd_last_period`` and ``fd_down`` become 0.
   Otherwise, on a measured rise, ``fd_down`` is inverted if
   ``fd_period < fd_last_period`` and ``fd_cut`` is 0, and
   ``fd_last_period`` takes ``fd_period``. On any rise outside an entry cycle ``fd_period`` becomes 0,
   and without a rise it becomes ``min(fd_period + 1, 2^(8 + B) - 1)``.
   ``fd_down`` and ``fd_last_period`` keep their values unless set here.
   On a switch outside an entry cycle ``fd_period`` becomes 0 as well.
   ``fd_armed`` becomes 0 in an entry cycle and 1 after any other rise or
   switch, and ``fd_active`` takes whether the cycle is active. ``fd_done``
   becomes 0 in an entry cycle, and otherwise 1 when
   ``fd_period`` is ``2^(8 + B) - 1``, and keeps its value. ``fd_side_run``
   becomes 0 in a cycle in which ``fd_side`` changes, and otherwise
   ``min(fd_side_run + 1, 2^(8 + B) - 1)``, entry cycles included.
   ``fd_away`` becomes 0 when the class is not NONE and equals the new
   ``fd_side``, and otherwise ``min(fd_away + 1, 2^(8 + B) - 1)``. In an
   entry cycle ``fd_strong_early``, ``fd_late_seen`` and ``fd_timed_late``
   become 0. Otherwise ``fd_strong_early`` becomes 0 on an entry into LATE,
   and else 1 when ``pair > pair_n``, ``fd_late_seen`` becomes 1 on an entry into
   LATE and ``fd_timed_late`` becomes 1 on a switch, and each keeps its
   value otherwise.
   ``fd_cut`` becomes 0 in an entry cycle and 1 in any other cycle in which
   step 7 cuts a step at the bound (under either rule). Otherwise it becomes
   0 on a measured rise and keeps its value.
7. The PAM4 rule applies when the gear is ``FREQ`` and ``cfg.mode`` (the
   bank of the block at s5) is not ``nrz_26g``, and also when the gear is
   ``PHASE``, ``cfg.mode`` is ``pam4_53g`` and ``B`` is 0. The NRZ rule
   applies when the gear is ``FREQ`` and ``cfg.mode`` is ``nrz_26g``. Under the PAM4 rule
   ``fd_step`` becomes ``+2^(19 - B)`` for a slip into EARLY and
   ``-2^(19 - B)`` for a slip into LATE. Under the NRZ rule it becomes, on a
   measured rise with ``fd_done`` 0 and ``fd_period`` below ``2^(8 + B) - 1``,
   ``2^(26 - max(floor(log2 fd_period), 4))`` with ``fd_period`` and
   ``fd_done`` the values before step 6, negated if ``fd_down`` as step 6
   sets it is 1.
   It becomes 0 in any other case. A positive step that would take ``freq``
   (the value of this cycle) above ``FD_FREQ_BOUND`` becomes
   ``FD_FREQ_BOUND - freq``, or 0 when ``freq`` is already there, and sets
   ``fd_down`` to 1 outside an entry cycle. A negative step below
   ``-FD_FREQ_BOUND`` is cut in the same way and clears ``fd_down``.
8. The zone sums are ``ze = fd_zone_error + e`` and
   ``zn = fd_zone_count + n``, and the zone ends when ``fd_zone_index`` is
   ``2^(B + 1) - 1``. A zone lobe is a zone end with ``|ze| > zn``. The
   dead-zone test sees a lobe when the class is not NONE at ``B`` = 0, and on
   a zone lobe at larger ``B``. At the end of the cycle ``fd_zone_error`` and
   ``fd_zone_count`` take ``ze`` and ``zn``, or 0 at a zone end, and
   ``fd_zone_index`` adds 1 modulo ``2^(B + 1)``. They run in every cycle.
9. ``fd_kick`` becomes 1 when the gear is ``FREQ``, the PAM4 rule applies,
   the loop is not held,
   the dead-zone test sees no lobe, ``fd_quiet`` is 63 and, at ``B`` > 0,
   ``fd_kicks`` is below 4, and 0 otherwise. ``fd_kicks`` becomes 0 in an
   entry cycle (step 6) and otherwise counts the kicks up to 4.
10. ``fd_quiet`` becomes 0 when the dead-zone test sees a lobe, the loop is
    held or the gear is not ``FREQ``, and ``(fd_quiet + 1) mod 64``
    otherwise.
11. ``fd_error`` takes ``e`` and ``fd_count`` takes ``n``.

The registers other than ``fd_step``, ``fd_kick`` and ``fd_quiet`` run in
every gear and mode. Only ``FREQ`` acts on them, apart from the steps of
``pam4_53g`` ``PHASE`` at 144 symbols and the class that the lobe hold of
``PHASE`` reads, so ``TRACK`` keeps exactly the loop of the
small-signal model below. NRZ has no kick because in lock it would only
move the phase, with no dead zone to leave. Summing two blocks and scaling
the threshold with the number of kept terms (about 108 per block in PAM4 at
144 symbols) keeps a dead-zone block from passing for a lobe at 21 dB. A
slip is recognised by comparing the gap with the span of the lobe before it
rather than with a fixed count, because both scale with the slip rate.

At 26.5625 GBd that comparison fails on the short channel. Until the levels
adapt, the error signs are taken against the reset targets, and the model's
S-curve at 144 symbols and 30 dB then leaves a LATE class only from about
+0.08 to +0.19 UI and an EARLY class from -0.33 to -0.13 UI. The NONE gap at
the lock crossing (0.2 UI) is wider than the late lobe, so a phase that
slips earlier shows ``fd_gap >= fd_span`` at most lock crossings. With the
span test alone ``FREQ`` then takes hardly a step and ends far from the
offset. Every slipped UI, however, passes the lock crossing and the
dead zone in turn, and the dead zone (about 0.48 UI there) is always the
longer gap. In ``pam4_26g`` a change therefore also counts as a slip when
its gap is shorter than the gap before the last change. The first change of
an acquisition finds ``fd_last_gap`` at 0 and needs the span test. At 16
symbols both gaps reach 63 blocks at 200 ppm, so the added test rarely fires
there, and ``pam4_53g`` keeps the span test alone.

At 26.5625 GBd the run counters go to 63 blocks because at 144 symbols a
UI at 200 ppm takes only about 35 blocks, and both gaps of a UI can be
longer than 15.
This is what happens in ``pam4_26g`` on the long channel from the bring-up
writes. There the lane's S-curve in ``FREQ`` is much flatter than the
model's, with lobes of only about 1.1 per kept term against the threshold
of 1. We measured this with a trace of ``hrx_lf`` in the 16-symbol
testbench (``long_bringup`` in ``pam4_26g`` at +/-200 ppm, seeds 5, 11 and
12). Each lobe classes over about 0.1 UI, and the lock crossing and the dead
zone each take about 0.4 UI. With 4-bit counters both gaps stopped at 15, so
``fd_gap < fd_last_gap`` compared 15 with 15, the span of 3 or 4 blocks
never passed the gap, and ``FREQ`` took one or two steps of 27 ppm in a
whole climb. ``PHASE`` then ran ``freq`` the wrong way and every
``long_bringup`` run of ``pam4_26g`` at +200 and -200 ppm in the 144-symbol
sweep missed its first climb (``make long_bringup BUILD_SIZE=full
TB_OPT=-O1 SEED=2000288 MODE=pam4_26g PPM=200 DETECT=mlse PRECODE=1 GRAY=0
PRBS=1``). The trace is a debug binding that is not kept in the
repository. In ``pam4_53g`` the counters still stop at 15. With 63 there the
span test fired on other noise at 16 symbols, and CI's
``lock_bit_relock_short`` (``relock_reload`` seed 7314 from the preset on
the short channel) hung after its timeout.

For example, take a block sequence whose ``pair`` values against ``pair_n``
give the classes LATE, LATE, LATE, NONE, EARLY in the ``FREQ`` gear, starting
from reset. The first LATE sets ``fd_span`` to 1, the next two raise it to 2
and 3, the NONE makes ``fd_gap`` 1, and the EARLY is a slip (1 < 3), so
``fd_step`` is 2^19 in the next cycle (at 144 symbols) and ``freq`` rises
by that much there.

Code generator (s6 to s7)
~~~~~~~~~~~~~~~~~~~~~~~~~

The generator keeps the tracking code and the eye-scan offset in separate
registers and shows their sum on ``pi_code``. The tracking code follows the
phase accumulator modulo 128, the short way round. The applied offset is a
plain signed number that ramps towards ``mon.pi_offset`` during a burst and
back to 0 after it, so it always returns along the path it came and the
burst cannot leave a whole UI behind.

=================  ==============  =====  ==============================================
Register           Width           Reset  Content
=================  ==============  =====  ==============================================
``pi_track``       7 bits          0      tracking code
``pi_applied``     7 bits, signed  0      applied eye-scan offset, -64 to 63, never wrapped
``pi_code``        7 bits          0      ``(pi_track + pi_applied) mod 128``
``eye_settle``     4 bits          0      cycles left in the post-burst hold
``eye_hold``       1 bit           0      ``lf_seq_eye_hold_s7``
``eye_offset``     1 bit           0      ``lf_out_eye_offset_s7``
=================  ==============  =====  ==============================================

With ``cfg`` the copy as it stands (the bank of the block at s6) and
``slew`` its ``cdr.slew``:

1. ``goal`` is ``cfg.pi_offset`` while ``seq_lane_ctrl.eye_active`` is high
   and 0 otherwise, and ``offset_diff = goal - pi_applied`` (-127 to 127).
2. ``track_diff = (phase[26:20] - pi_track) mod 128``, read as signed (-64
   to 63).
3. ``track_limit`` is ``slew - 1`` when ``offset_diff`` and ``slew`` are both
   non-zero, and ``slew`` otherwise. ``track_step`` is ``track_diff``
   clamped to ``-track_limit`` and ``+track_limit``.
4. ``offset_step`` is ``offset_diff`` clamped to ``+/-(slew - |track_step|)``.
5. ``pi_track`` becomes ``(pi_track + track_step) mod 128``, ``pi_applied``
   becomes ``pi_applied + offset_step`` and ``pi_code`` becomes
   ``(pi_code + track_step + offset_step) mod 128``.

Tracking is served first and the offset takes the rest of the slew, so
``pi_code`` never moves by more than ``slew`` in a cycle. One code is kept
back for a pending offset because tracking alone can take the whole slew
when ``freq`` is near the slew. The offset would then never return and the
hold below would never end. A wrap is an ordinary tracking step (127 to 0 is
+1, 0 to 126 is -2), and with the code at 125, a target of 3 and slew 4 the
code goes 125, 1, 3.

For example, take slew 8, ``freq`` at 3.75 codes per block and an offset of
-64. In each cycle of the burst the tracking step is 3 or 4 and the offset
takes the other 4 or 5, so ``pi_applied`` reaches -64 after 15 cycles while
``pi_code`` moves by 0 or -2 per cycle. At the end of the burst the offset
climbs back by 4 or 5 per cycle to exactly 0 in another 15 cycles, and
``pi_code`` meets the tracking code again. Slew 0 freezes all three
registers.

A block sampled under an offset must not reach the filter, so the loop is
held after a burst until those blocks have passed s5. ``eye_settle`` loads 9
at the end of every cycle in which ``pi_applied`` is not 0, and otherwise
counts down to 0. While it is not 0 the loop is held exactly as under
``cdr_hold`` (see the filter stage). A code shown in cycle ``c`` governs the
block at s5 in ``c + 7``. The FFE history and the detector's carried symbol
take those samples into the next block as well, and at 16 symbols into the
one after it, so the code still reaches s5 in ``c + 8`` and ``c + 9``. The
last held cycle is therefore nine cycles after the last code with an offset.
With the offset ramping back in ``R`` cycles after ``eye_active`` falls, the
loop is released ``R + 9`` cycles after the fall. ``R`` is ``ceil(|pi_offset| / slew)``
when ``freq`` is 0 and grows as tracking takes its share, so it is 8 for -64
at slew 8 and ``freq`` 0, and 15 at 3.75 codes per block (200 ppm at 144
symbols). An offset of 0 leaves ``pi_applied`` at 0 and adds no hold.

The sequencer must not start a burst, or end a scan, before that hold is
over. ``lf_seq_eye_hold_s7`` tells it: the register is high in a cycle
where ``pi_applied`` or ``eye_settle`` is not 0. After a burst it is high
from the first gap cycle up to and including the last held cycle, ``R + 9``
cycles in all, and it stays low until the next burst moves the offset. The
flag covers ``pi_applied`` as well as ``eye_settle`` because after a
one-block burst ``pi_applied`` is already non-zero in the first gap cycle
while ``eye_settle`` loads only at the end of it. That cycle runs the loop
(its block at s5 was sampled before the offset), but the hold still lies
ahead. Tracking leaves at least one code of the slew to the offset, so for
any non-zero slew ``R`` is at most 64 and the flag falls within 73 cycles of
the burst. With slew 0 a non-zero ``pi_applied`` stays where it is and so
does the flag.

``lf_out_eye_offset_s7`` goes to ``hrx_out``, which holds back from the PCS
every block decided near an offset. It is a register that is high exactly in
the cycles where ``pi_applied`` is not 0, so it marks each code on
``pi_code`` that carries an offset, from the first step towards the offset
to the last step back. A scan at offset 0 never sets it.

Sparse flag
~~~~~~~~~~~

A 4-bit hang-over counter (reset 0) loads 8 at the end of a cycle whose block
at s5 is sparse, and otherwise counts down to 0. ``lf_lvl_sparse`` is high
while the counter is non-zero, that is, while any of the last eight blocks to
reach s6 (the current one included) was sparse. ``hrx_lvl`` sees the flag two
cycles after it handled the same block at s4, so the hang-over also covers
that delay.

Status
~~~~~~

``lf_csr_status`` is registered. ``pi_code`` and ``freq`` are the two
registers, ``sparse`` is ``lf_lvl_sparse``, and ``ppm`` is the frequency
readout below.

Frequency readout
~~~~~~~~~~~~~~~~~

The readout averages ``freq`` over windows of ``2^P`` blocks, with
``P = 10 + B`` and ``B`` the detector's block shift, so 1,024 blocks at 144
symbols and 8,192 at 16, about 140,000 UI in either build. A window counts
the cycles with ``seq_lane_ctrl.lock`` high (LOCKED and EYE). A sum register
of ``24 + P`` bits adds ``freq`` in each of them, and a cycle with lock low
clears the sum and the count, so a window is always locked from end to end.
The first window after lock rises only sets a settled flag, which a cycle
with lock low clears. Every later window loads ``mean = sum >> P``
(arithmetic, so floored) in the cycle that completes it and sets a second
flag that only reset clears. Then, with ``x`` the mean once that flag is set
and ``freq`` of the previous cycle before that:

.. code-block:: text

   ppm = sat16((x * M + 2^23) >> 24)        M = round(2e6 / SYMBOLS)

``>>`` is an arithmetic shift (the result rounds half up) and ``sat16``
saturates to -32768 and 32767. One LSB of ``ppm`` is 1/16 ppm and positive
means the far-end transmitter is slower than the ADC clock. One code per block
is ``1e6 / (128 * SYMBOLS)`` ppm (54.25 ppm at 144 symbols), so
``freq / 2^20`` codes per block is ``freq * 1e6 / (SYMBOLS * 2^23)`` sixteenths
of a ppm. ``freq`` spans +/-8 codes per block, which is +/-434 ppm at 144
symbols. At 16 symbols that range reaches +/-3906 ppm and the readout
saturates above 2048 ppm.

With lock rising in cycle ``c``, the first mean is loaded at the end of
cycle ``c + 2^(P+1) - 1`` and ``ppm`` shows it from cycle ``c + 2^(P+1) + 1``.
The readout then holds until the next window ends, also while lock is low.
Before the first mean after reset it follows ``freq`` one cycle late, as the
loop has it, which is useful while a lane comes up but carries the dither
discussed next.

The error of a mean against the transmitter's offset averaged over the same
window has these parts:

* Rounding of ``ppm`` is at most 1/32 ppm.
* The floored mean is low by less than one LSB of ``freq``, 5e-5 ppm at 144
  symbols and 5e-4 ppm at 16.
* ``M`` is 13889 at 144 symbols against 13888.89 exact, a relative error of
  8e-6 (0.002 ppm at 200 ppm). At 16 symbols it is 125000 and exact.
* The loop itself. In the tracking gear the phase accumulator gains
  ``freq`` plus the proportional step in every block, and the proportional
  step is the integral step times ``2^(ki - kp)``, because both take the
  same detector total (a sparse block or a hold drops both). Over a window
  of ``N = 2^P`` blocks the accumulator follows the input phase except for
  the change of the sampling error, so the mean of ``freq`` differs from the
  mean input frequency by ``(dJ - dE - 2^(ki - kp) * dF) / N``. ``dJ`` is the
  change of the input's jitter phase across the window, ``dE`` that of the
  sampling error, and ``dF`` that of ``freq``.

The jitter term is the only large one. The 0.2 UIpp of the operating
conditions give ``dJ`` at most 0.2 UI, which is 0.2 UI over 147,456 UI
(1.36 ppm) at 144 symbols and over 131,072 UI (1.53 ppm) at 16, whatever the
mode, because the window is set in blocks and a block holds the same
number of UI at either rate. The other two terms are dither. They largely
cancel, since the dither of ``freq`` comes from that of the sampling phase.
``make model-readout`` runs the loop of ``simulate`` in
``dv/model/loop.py`` with the detector statistics and reset gains of each
build, in every mode at 0 and +/-200 ppm, for 40,000 blocks at 16 symbols
and 20,000 at 144 after settling. At 16 symbols it takes the short, mid and
long channels at 21 dB and the mid channel at 30 dB, and at 144 symbols the
short and mid channels at 30 dB and the long one at 21 dB. The window mean
of ``freq`` stayed within 0.15 ppm of the offset at 16 symbols and 0.02 ppm
at 144, where single blocks were up to 13.1 ppm and 1.0 ppm off. With the
jitter added the window mean stayed within 0.45 ppm at 16 symbols and
0.18 ppm at 144. A single block of ``freq`` at 16 symbols then swings by up
to 33 ppm, because the 2 MHz jitter lies inside the integral path's
bandwidth there.

The interface therefore promises 1 ppm for a static offset and 3 ppm with
the jitter. That leaves room for what the model lacks, the drift of the lock
point as the FFE, the levels and the targets adapt (0.1 UI across one window
would be 0.8 ppm at 16 symbols), and what is left of the integrator's
pull-in, which runs with a time constant of ``2^(ki - kp)`` blocks (256 at
the reset gains). Under a ramp the ``dF`` term becomes a lag. ``dF`` is then
the ramp over the window, so the mean reads the ramp ``2^(ki - kp)`` blocks
late, 8 ppm at 12 ppm/us in pam4_53g at 144 symbols and 17 ppm in the
26.5625 GBd modes.

Lock-point drift and pull-in are largest just after lock rises, which is why
the first window is dropped. Before it was, ``make tb-ppm-sweep
BUILD_SIZE=reduced PPM_SEEDS=8 PPM_SEED=200000`` read that window 9,000
cycles after lock and found it up to 0.81 ppm off in nrz_26g, and 2.1 ppm
with the jitter. The next window of the four worst runs (``make top_acquire
BUILD_SIZE=reduced MODE=nrz_26g DATA_CYCLES=17300`` with their seeds,
offsets and channels) was within 0.44 ppm.

The same sum covers a move of the lock point, after a commit of FFE taps
or DETECT for example. The integral path takes up the move, and in the
noise-free loop model on the mid channel at 30 dB (``make model-readout``)
a move of 0.1 UI takes ``freq`` up to 26 to 31 ppm away at 16 symbols
(more than 1 ppm away for 850 to 4,375 blocks) and up to 3.6 ppm away at
144. A readout of single blocks showed all of that. Over a window the move
adds only ``dE``, the 0.1 UI itself, which is 0.8 ppm over 131,072 UI.

The readout was measured in the closed loop at 16 symbols with
``make tb-ppm-sweep BUILD_SIZE=reduced PPM_SEEDS=8 PPM_SEED=200300`` and
again with ``PPM_SEED=200600``, 576 runs of ``top_acquire`` in all. Each
mode ran at the nine offsets of the table with 16 seeds, alternating the
short and mid channels at 30 dB, and at -200, 0 and +200 ppm with 0.2 UIpp
of jitter at 2 MHz. Every run locked, and CDR_PPM was read 17,300 cycles
after lock, so after the settling window and one full window. The table
gives the largest error at each offset.

==================  ==========  ==========  ==========
Offset              pam4_53g    pam4_26g    nrz_26g
==================  ==========  ==========  ==========
-200 ppm            0.06 ppm    0.13 ppm    0.38 ppm
-100 ppm            0.06 ppm    0.13 ppm    0.19 ppm
-20 ppm             0.06 ppm    0.13 ppm    0.44 ppm
-5 ppm              0.06 ppm    0.25 ppm    0.25 ppm
0 ppm               0.06 ppm    0.13 ppm    0.19 ppm
+5 ppm              0.06 ppm    0.13 ppm    0.19 ppm
+20 ppm             0           0.13 ppm    0.06 ppm
+100 ppm            0.06 ppm    0.13 ppm    0.19 ppm
+200 ppm            0.06 ppm    0.06 ppm    0.25 ppm
-200 ppm, jitter    0.19 ppm    0.38 ppm    0.38 ppm
0 ppm, jitter       0.31 ppm    0.44 ppm    0.38 ppm
+200 ppm, jitter    0.25 ppm    0.38 ppm    0.44 ppm
==================  ==========  ==========  ==========

The worst error was 0.44 ppm without jitter and 0.44 ppm with it, against
the 1 ppm and 3 ppm of the interface. This sweep did not run at 144
symbols.

The soak run of seed 5116 (``make soak BUILD_SIZE=reduced SEED=5116
MODE=pam4_26g PPM=200 SOAK_OPS=1000``, mid channel) relocks often. We ran
it once with a print of every CDR_PPM read and of the cycles since lock rose
added to the testbench, a change that was not kept. The 17 reads before the first mean followed ``freq`` and
were up to 5.4 ppm off. From the first mean on, all 84 reads were within
0.13 ppm, the 20 made after lock had been set for 16,385 cycles as well as
those that found the mean of an earlier lock held. With ``CHANNEL=short``
and ``CHANNEL=long`` the same reads were within 0.31 ppm and 0.06 ppm from
the first mean on, and up to 7.3 ppm and 5.5 ppm off before it.

At 144 symbols the release seed sweep read CDR_PPM outside the interface's
limit in 13 of 567 runs. We ran the same 567 seeds again on the RTL of
d4393fc with ``TB_OPT=-O1``, and 25 of them missed. These were 11 of the 27
``freq_step`` runs, all 9 ``relock_reload`` runs in nrz_26g, and 5 other
nrz_26g runs on the short channel at +200 ppm. The readout meets its own
contract in each of them, and every miss comes from the loop moving inside
the averaged window:

* After lock rises in nrz_26g, the lock point still moves while the FFE,
  the targets and the TI-ADC trims settle, and at 144 symbols on the short
  channel at +200 ppm that can outlast the dropped window of 1,024 blocks.
  ``reset_lane`` seed 2000234 (nrz_26g, short, +200 ppm) reads 2.25 ppm off
  after its relock. ``top_acquire`` with the same knobs, read after 2,200 to 6,200 data cycles in steps of 1,000, is
  0.19, 0.75, 2.00, 0.88 and 0.06 ppm off. With the FFE, the target or the
  TI-ADC adaptation off, the three middle reads stay within 0.25 ppm. At 16
  symbols the dropped window lasts 8,192 blocks, which is likely why the
  same settling has not shown there.
* After a frequency step the integrator pulls in with its time constant of
  256 blocks, and the window after the step carries that. In
  ``make model-readout`` a window must start at least 578 blocks after a
  step of 40 ppm to be within 1 ppm at 144 symbols, and 67 blocks at 16.
  The interface leaves out only the window that holds the step, so it gives
  no figure for the next one. ``freq_step`` seed 2000315 read 1.56 ppm off
  there, and the 11 runs 1.19 to 2.12 ppm.
* In pam4_26g with PRBS7, Gray coding and precoding the lock point can walk
  without bound while the lane stays locked, and it stops with the TI-ADC
  offset adaptation off. At 16 symbols ``commit_ffe_main`` seed 1000661 read
  1.06 ppm off after a walk of about 0.2 UI within the window.
* In nrz_26g the phase step of 0.55 UI in ``relock_reload``, outside the
  operating conditions, leaves the lane locked, and the test then reads a
  window that holds the step. The interface gives no figure for it.

The first and third cases run in CI as seed variants. Both pass on the
RTL that ships, the first because the NRZ lobe hold now ends at
``ADAPT_LVL`` and the lane locks at the cursor, the third because the climb
changed. The walk itself ended when the TI-ADC offsets were taken against
the decisions (hrx_tiadc: TI-ADC correction). The other two
cases are listed there as well.

Small-signal model
------------------

Let ``Kd`` be the detector gain, the mean ``total`` per UI of phase error
(sampling late is negative). It depends on the channel, the noise, the mask
and the share of kept transitions, so the model measures it. Per update, with
the phase in UI, the proportional gain is ``Kp = Kd * 2^-kp_eff / 128`` and
the integral gain ``Ki = Kd * 2^-ki_eff / 128``, both in UI per UI of error.
In the notation of the filter stage, with ``x`` the code in UI, ``y`` the
input phase and ``e[n] = Kd (y[n] - x[n - 7])``:

.. code-block:: text

   phase[n+1] = phase[n] + freq[n] + Kp/Kd * e[n]
   freq[n+1]  = freq[n] + Ki/Kd * e[n]
   x[n+2]     = phase[n+1]            (no slew limit, no rounding)

The open-loop gain is ``z^-9 (Kp + Ki z^-1 / (1 - z^-1)) / (1 - z^-1)``. Without the integral path the loop is stable for
``Kp < 2 sin(pi / 34) = 0.184`` and has 45 degrees of phase margin at
``Kp = 0.087`` (crossover 5.1 MHz at 53.125 GBd). The integral path costs
little margin while ``ki_eff - kp_eff >= 6`` (37 degrees at ``Kp = 0.087``
and a difference of 6, 45 degrees at 8, 8 degrees at 4).

=========  =====================  ========================
Gear       ``Kp`` per update      ``Ki`` per update
=========  =====================  ========================
``FREQ``   ``Kd 2^-kp / 128``     ``Kd 2^-(ki - g) / 128``
``PHASE``  ``Kd 2^-kp / 128``     ``Kd 2^-(ki - h) / 128``
``TRACK``  ``Kd 2^-kp / 128``     ``Kd 2^-ki / 128``
=========  =====================  ========================

``kp`` should be set so that ``Kd 2^-kp / 128`` is near 0.087 in
``pam4_53g``. The model's detector S-curve puts ``Kd`` at about 2,800 to
3,500 per UI on the short, mid and long channels at 24 dB SNR, which makes
``kp`` = 8 (``Kp`` about 0.09 to 0.11) and ``ki`` = 16 the tracking values.
These ``Kd`` come from direct calls of ``loop.s_curve``, because
``make model`` prints ``Kd`` of the mid channel only (3,897 per UI at
25 dB). With ``acq_gear`` = 2 the differences ``ki_eff - kp_eff`` are then
8, 7 and 6 in ``TRACK``, ``PHASE`` and ``FREQ``. These are also the register
defaults.

The slew limit adds a large-signal limit. At 200 ppm the code moves 3.7 codes
per block and the 2 MHz jitter adds up to 0.44, so tracking needs a slew of at
least 5. The default is 8.

Lock point
----------

The loop settles where the detector's mean output is zero. With correct
decisions the mean of ``s_k * L_{k-1}`` follows the first post-cursor of the
equalized pulse and that of ``s_{k-1} * L_k`` its first precursor, so the
output is zero where the two are equal. The lock point is defined from the
channel's pulse response by that rule, and the lane must settle there in
every mode.

The lock point ``phi_L`` of a channel in a mode is found as follows.

1. Take the channel's pulse response at the mode's baud rate, in steps of
   1/128 UI of the mode, with its cursor index ``c``. For the testbench's
   channels these are ``dv/tests/cases/channel/<channel>.txt`` in
   ``pam4_53g`` and ``<channel>_26g.txt`` in ``pam4_26g`` and ``nrz_26g``,
   and ``c`` is the file's ``cursor`` line. At a phase ``phi`` in UI of the
   mode (positive samples later) the UI-spaced samples are
   ``h[n] = p(c + 128 (n + phi))``, interpolated linearly between steps.
2. Equalize them with the 24 FFE taps that the climb starts from, FFE_MAIN,
   FFE_PRE1 and the free taps as firmware writes them, each divided by 128:
   ``q[k] = sum_j w_j h[k - j]`` with main position ``m``. ``q[m]`` is the
   cursor, ``q[m-1]`` the first precursor and ``q[m+1]`` the first
   post-cursor. The testbench writes the row for ``m`` = 4 of
   ``<channel>_taps.txt`` or ``<channel>_26g_taps.txt``. No DFE is assumed,
   because the branch targets start at plain levels and carry no
   post-cursor until ``ADAPT_TGT``.
3. ``D(phi) = q[m+1] - q[m-1]``. The lock point is the zero of ``D``
   nearest ``phi`` = 0 at which ``D`` falls as ``phi`` grows.

The rule above uses the taps the climb starts from and plain targets,
which is what the loop sees in ``FREQ`` and ``PHASE``. By the time the
lane locks, ``ADAPT_FFE`` has moved the free taps and ``ADAPT_TGT`` has
given the branch targets the first post-cursor, and the loop follows the
detector's zero under that equalization. The lock point that the lane must
settle at, ``phi_A``, is therefore found with the adapted equalization:

4. At each phase the free taps are the LMS solution (the fixed point of the
   adaptation, with FFE_MAIN and FFE_PRE1 as configured) and the targets
   are the equalized cursor and first post-cursor. The detector's mean
   output over random data at that phase is evaluated, with the decisions
   of the early DFE.
5. ``phi_A`` is the falling zero of that mean reached from ``phi_L`` by
   following the zero as the equalization moves from the start taps to the
   adapted ones.

From the first block after ``STATUS.lock`` rises, the mean sampling phase
must lie within 0.05 UI (of the mode) of ``phi_A``. The sampling phase of a
sample is its sampling instant less the cursor instant of the symbol whose
cursor it samples, in UI of the mode, and the mean is the circular mean over
every sample of at least 1,000 consecutive blocks. The peak excursions
about that mean belong to the tracking target. With every tap written from
the taps files the lane locks within 0.04 UI of the cursor on every reach
(``top_acquire`` at 16 symbols). A lane brought up by the bring-up writes
alone has FFE_PRE1 at 0, and its adapted targets remove the post-cursor, so
the detector then nulls the equalized first precursor and ``phi_A`` moves
late of the cursor on the mid and long reaches (``dv/known_issues.txt``,
``reach``). ``phi_L`` stays a check of the acquisition gears, and
``phi_A`` is the one the reach test checks.

``make model`` computes ``phi_L`` for the model's channels by this rule
(``loop.lock_point``) and finds the detector's zero crossing from its
S-curve at 30 dB beside it (``dv/tests/cases/model_report.txt``).

=========  ========  ==============  ======================
Mode       Channel   ``phi_L`` (UI)  Detector zero (UI)
=========  ========  ==============  ======================
pam4_53g   short     -0.0034         -0.0029
pam4_53g   mid       +0.0001         +0.0004
pam4_53g   long      -0.0028         -0.0014
pam4_26g   short     -0.0003         +0.0009
pam4_26g   mid       -0.0045         -0.0039
pam4_26g   long      +0.0014         +0.0020
nrz_26g    short     -0.0003         +0.0007
nrz_26g    mid       -0.0045         -0.0039
nrz_26g    long      +0.0014         +0.0016
=========  ========  ==============  ======================

Where the eye is closed the decisions are wrong, and the detector's mean can
cross zero again at phases that no rule of the pulse predicts. These false
zeros are not lock points. On the short channel at 26.5625 GBd the model's
S-curve falls through zero near +0.29 UI and again near half a UI, and both
hold the loop. A quarter-UI kick in ``pam4_26g`` would throw the lane from
lock into them during ``FREQ``, and a lane that locks there samples far from
the cursor with no bit error, because the short channel's eye is still open
there. Error counts alone therefore do not reveal such a lane. The kick of
an eighth of a UI (see the frequency detector) keeps the lane out of them.
In ``pam4_53g`` the dead zone holds such zeros too. Against the reset
targets at 16 symbols and 30 dB the model's mean on the mid channel falls
from +1.1 at -0.41 UI to -1.8 at -0.31 UI per block, a falling zero near
-0.34 UI with about a thirtieth of the slope at the lock point, and the
loop holds there until a kick moves it.

Acquisition
-----------

The loop model (``dv/model/loop.py``) measures the detector over a whole UI
and runs the gears in sequence (``FREQ`` for ``seq.t_freq`` blocks, then
``PHASE`` for ``seq.t_phase`` and then ``TRACK``) with the filter above, the
slew limit and the 9-cycle delay. Against the reset targets its
``pam4_53g`` S-curves peak at about +150 to +200 on the early side and -195
to -260 on the late side, with the dead zone between about 0.35 and 0.65 UI
where the mean stays within +/-40 and the noise is about 30 per block, at
21 and 30 dB. With ``kp`` = 8 the proportional path holds about 1 code per
block (54 ppm), so every larger offset needs the frequency detector.

No make target prints the S-curves. The lobe heights, zeros and dead-zone
widths quoted in this document come from direct calls of ``full_s_curve``
and ``s_curve``, and so do the single runs of ``acquire`` and ``run_track``
quoted outside the tables. The runs without the lobe hold are the exception,
because ``acquire`` has no switch for it.

``acquisition_report`` runs each channel at 21 and 30 dB with offsets of
-300, -250, -200, +200, +250 and +300 ppm, three seeds each, and starting
phases spread over the UI, the dead zone included. A run passes when
``freq`` ends within 20 ppm of the offset and the mean phase error over the
last 500 blocks is within 0.1 UI of the eye centre. The default gains
(``kp`` 8, ``ki`` 16, ``acq_gear`` 2, slew 8) and ``seq.t_phase`` = 512 were
used. Until ``ADAPT_LVL`` the lane decides and signs its errors against the
reset targets, so the model's detector does the same.

======================================  ==========  ========================
Case                                    Runs        Passed
======================================  ==========  ========================
without the detector, ``t_freq`` 1024   108         3
with the detector, ``t_freq`` 1024      108         108
with the detector, ``t_freq`` 512       108         108
``freq`` starting at minus the offset   108         108
======================================  ==========  ========================

The last case starts ``freq`` at the opposite offset (400 to 600 ppm away),
as after a restart that keeps a wrong value. With ``seq.t_freq`` = 512 only
76 of the runs end ``FREQ`` within 40 ppm of the offset, and the others
depend on ``PHASE`` to pull in the rest, so the default of 1024 blocks stays. Before the class
threshold, the gap test and the steps of ``PHASE`` at 144 symbols (see
Frequency detector) the last two cases passed 79 and 91 runs, and against
the transmitted levels, which the model took before that, 98 and 107. These ``pam4_53g`` figures come from
``acquisition_report()`` with ``detector=False``, ``t_freq=512`` and
``start_ppm=-1.0`` in ``dv/model/loop.py``, which ``make model-acquire``
does not print.

In ``nrz_26g`` the same report (``acquisition_report(nrz=True)``) runs the
channels at half the baud rate with NRZ data. Without the detector the
integrator follows the S-curve's mean over a UI, which the unequal lobes
make -48 on the mid channel and +9 on the short one at 25 dB, so one sign of
offset drifts to the wrong end on mid and long and short misses both (45 of
108 pass, measured against the transmitted levels before the loop was opened
in ``FREQ``, which needs the detector). The report also runs at 16 symbols, with the timers scaled by 9
and both shifts lowered by 3 as the testbench does, because the closed-loop
runs are made at that size. A run also counts as settled when ``freq`` is
within 40 ppm of the offset at the end of ``FREQ``, which is what a lock on
the first climb needs. ``make model-acquire`` prints these figures.

==========================================  ====  ===========  =======  ===========  =======
Case (``nrz_26g``, with the detector)       Runs  144 symbols  settled  16 symbols   settled
==========================================  ====  ===========  =======  ===========  =======
``t_freq`` 1024                             108   101          102      108          108
``t_freq`` 512                              108   91           78       108          107
``freq`` starting at minus the offset       108   99           103      105          104
-100, 0 and +100 ppm, short and mid         36    36           36       36           36
==========================================  ====  ===========  =======  ===========  =======

At 144 symbols the misses are on the short channel, except one run at
-300 ppm with ``t_freq`` 512 on each of the mid and long channels at each
SNR. The short channel's programmed taps leave an early lobe of only about
0.3 per kept term at 30 dB against the reset targets, so the proportional
path holds about 4 ppm there, and the integral path pulls in what ``FREQ``
leaves only slowly. At 30 dB with ``t_freq`` 1024 all three runs at -200 ppm end with ``freq``
within 7 ppm but with the mean phase 0.26 to 0.42 UI from the eye centre,
and the other four misses are at -250 and -300 ppm. At 16 symbols the three
misses are runs at -300 ppm on the short channel with ``freq`` starting at
minus the offset. At 144 symbols the reach matrix locks ``nrz_26g`` on the
first climb on every channel at both signs from the bring-up writes (``make
tb-reach-matrix BUILD_SIZE=full TB_OPT=-O1``), but ``nrz_acquire``, which
writes every tap, has not run at that size, and ``dv/known_issues.txt``
lists these model results (``nrz-144-model``).

The loop model has no sparse blocks, so it cannot show the lost steps
described under the filter stage.

NRZ acquisition bound
~~~~~~~~~~~~~~~~~~~~~

In ``nrz_26g`` on the short and mid channels, at offsets up to 200 ppm either
way and with ``freq`` starting at 0, the lane must lock on its first climb.
Signal detect to lock is then at most ``SD + 3 + TF + TP + 3 TA + 16 *
2^LW`` blocks (the sequencer's names), the climb that ``DETECT`` ends at its
last window plus two cycles of synchronizer and one of status. With the
reset values at 144 symbols this is 3,347 blocks (481,968 UI). With the
16-symbol testbench's timers (``TF`` 9,216, ``TP`` 4,608, ``TA`` 2,304,
``LW`` 9, ``SD`` 16) it is 28,947 blocks (463,152 UI).

``make tb-nrz-acquire BUILD_SIZE=reduced`` runs the closed-loop test
``nrz_acquire`` on the short and mid channels at +/-100 and +/-200 ppm with
seeds 1 to 3 and fails when a run misses its first climb or the bound. All
24 runs locked on the first climb after 348,464 UI (21,779 blocks), which is
a clean climb. The 144-symbol build has not run it. Under jitter the first
climb is not always met. With 0.2 UIpp at 2 MHz on the mid channel at +200
ppm and 144 symbols (``make top_sj BUILD_SIZE=full TB_OPT=-O1
MODE=nrz_26g``, seed 1) the lane locked only after 1,311,984 UI while the
lobe hold lasted through the adaptation steps. Since the hold ends at
``ADAPT_LVL`` it locks on the first climb in 352,944 UI.

The test writes every FFE tap, FFE_PRE1 included. With the bring-up writes
alone (``make tb-reach-matrix BUILD_SIZE=reduced``, seed 1, FFE_PRE1 at 0)
the lane locks in 348,464 UI on the first climb on every channel at both
signs, and so do seeds 2 and 3 on the short channel at +200 ppm (``make
reach BUILD_SIZE=reduced MODE=nrz_26g CHANNEL=short PPM=200 SEED=2``). There
``FREQ`` ends with ``freq`` at -183 ppm, within 17 ppm of the offset, in all
three seeds. This is the case that the lobe hold of ``PHASE`` (see the
filter stage) is for. Without the hold, the loop model with the reset
targets and the bring-up taps runs ``freq`` away in ``PHASE`` in 5 of 12
runs on that channel at 16 symbols, and with it in none. ``make
model-acquire`` prints these runs as the lines from the bring-up writes,
each of the 2 modes at 26.5625 GBd on 3 channels with 12 runs (seeds 1 to 6
at +/-200 ppm, 30 dB), and all 72 pass. The model ends the NRZ hold after the
first 512 blocks of ``PHASE`` (times 9 at 16 symbols), where the RTL enters
``ADAPT_LVL``, and all 72 still pass (the bring-up groups of
``dv/model/loop.py`` run alone, not the whole of ``make model-acquire``).

``PHASE`` has no kick, because in lock a kick would move the phase every 64
blocks while the adaptation starts in that gear. We checked the handover
instead. Over the 108 runs with the detector plus 18 at 0 ppm, ``FREQ`` ended
with the largest phase error of its last 16 blocks at 0.26 UI or less (a
recent kick), except seven runs at 30 dB and +200 to +300 ppm, which ended
at 0.39 to 0.50 UI. ``PHASE`` brought every one of the 126 runs to the eye
centre.

PAM4 acquisition at 26.5625 GBd
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``acquisition_report(slow=True)`` runs the 26.5625 GBd channels with PAM4
data under the ``pam4_26g`` rules (integral path open in ``FREQ``,
eighth-UI kick) at both block sizes, with the timers and shifts scaled at
16 symbols as above. ``make model-acquire`` prints these figures. At 16
symbols no run settles in ``FREQ`` by the 40 ppm test, because the
proportional path holds the offset on a lobe until ``PHASE`` pulls it in.

=====================================  ====  ============  ============  ===========  ===========
Case (``pam4_26g``)                    Runs  144, 21 dB    144, 30 dB    16, 21 dB    16, 30 dB
=====================================  ====  ============  ============  ===========  ===========
``t_freq`` 1024                        54    25            54            54           54
``freq`` starting at minus the offset  54    2             51            51           54
-100, 0 and +100 ppm                   27    19            27            27           27
=====================================  ====  ============  ============  ===========  ===========

The columns give the block size and the SNR, and the runs are per column.
At 16 symbols, the size of the closed-loop runs, the
three misses (offsets of +200, +250 and +300 ppm with ``freq`` starting at
minus the offset) are on the mid and long channels at 21 dB and run
``freq`` to its rail. At 144 symbols the
misses at 30 dB start at minus the offset, and at 21 dB most runs with
offsets of 200 ppm or more miss. The 26.5625 GBd lobes then hardly clear
the class threshold, and the lobe-order rule steps either way.
``dv/known_issues.txt`` lists the misses at 21 dB.

``make top_acquire BUILD_SIZE=reduced MODE=pam4_26g`` on every channel at
``PPM`` = +200 and -200 with seeds 1 to 3 locks all 18 runs on the first
climb at 348,464 UI, the clean climb, with no bit error. The data phase at
lock lies between -0.038 and +0.014 UI of the cursor, against lock points
within 0.005 UI of it. At 16 symbols the gap test rarely fires.

At 144 symbols ``make top_acquire BUILD_SIZE=full TB_OPT=-O1 MODE=pam4_26g
SEED=1`` locks on the first climb in 352,944 UI on the short, mid and long
channels at +200 and -200 ppm, within 0.019 UI of the cursor. The short
channel at -200 ppm is the case of the gap test (see the frequency
detector), and in the loop model with the reset targets seeds 1 to 8 of it
all end ``FREQ`` at -163 ppm and lock. With 0.2 UIpp of jitter at 2 MHz on
the mid channel at +200 ppm (``make top_sj BUILD_SIZE=full TB_OPT=-O1
MODE=pam4_26g``) the lane also locks on the first climb, but one of the
172,800 bits checked is wrong (``sj-26g-climb-rules`` in
``dv/known_issues.txt``). The loop model's misses at 21 dB stay listed there
as well (``pam4-26g-144``).

The short channel's tap preset is the exception at 144 symbols. Its early
lobe reaches only about 0.82 per kept term against the reset targets, below
the class threshold, so ``FREQ`` takes few steps, and at -200 ppm
``timeout_climb`` from the preset (FFE_MAIN 112, FFE_PRE1 6) times out on
every climb (``sweep-26g-144-preset-short``). The programmed taps of that
channel lock as above.

The testbench prints only the phase of the block before lock. For the mean
that the tolerance names, a copy of the testbench that also printed the
circular mean over the 4,000 data blocks after lock (``DATA_CYCLES=4000``)
was built and not kept. At 30 dB, seed 1 and +/-200 ppm the means were
-0.015 and -0.013 UI on the short channel, -0.033 and -0.026 UI on the mid
channel and +0.009 and -0.003 UI on the long channel in ``pam4_26g``, and
the worst of the further runs (seeds 2 and 3 at 30 dB, seed 1 at 21 dB) was
-0.039 UI, on the mid channel at 21 dB, 0.034 UI from its lock point.

Frequency steps
---------------

The operating conditions hold the far-end frequency within +/-200 ppm and
let it ramp by at most 12 ppm/us, which the loop follows at either block
size (``pi_wrap_ramp``). An instant step is outside them, and at 144
symbols the loop cannot follow a large one. In ``TRACK`` the proportional
path holds half a code per block (27 ppm) while the tracking bound acts, and
at most about one code per block (54 ppm) at the peak of the S-curve once a
run of 24 blocks has lifted the bound. The integral path needs several
hundred blocks to gather the rest. A larger step therefore runs the phase through the lobe. In the loop
model a 200 ppm step on the mid channel takes the phase past half a UI
about 20 blocks later, and the lane then keeps slipping, about one UI in 35
blocks, until the lock monitor drops it. ``dv/known_issues.txt`` gives the
closed-loop figures (``pi_wrap_full``).

No filter can keep that error small, because of the loop delay. A block
sampled in cycle ``s`` reaches the filter in ``s + 5``, and the first code
that answers it governs the samples from ``s + 9``. The nine blocks sampled
from the step onwards, 1,296 UI at 144 symbols, therefore see no correction
at all, and by their end a 200 ppm step has moved the phase by 0.26 UI. At
16 symbols the same nine blocks last 144 UI, or 0.03 UI at 200 ppm, so the
reduced build does not slip.

``make model-step`` (``dv/model/step.py``) measures this. It runs the locked
loop of the acquisition model in ``TRACK`` over a whole-UI S-curve of the
mid channel, steps the input frequency and takes the largest error of any
sample after the step, over both signs and two seeds. To bound what any
correction could do, an oracle sets ``freq`` to the new frequency in the
filter in the very cycle that the first block after the step reaches it
(delay 0), or two cycles later (delay 2). A second oracle sets the phase
to the input's as well, which at delay 0 changes nothing by more than
0.001 UI. A real detector cannot do as well, because one block cannot tell
a step from noise and jitter.

==================================  ===========  ===========  ===========  ===========
Peak error, 144 symbols             60 ppm       100 ppm      140 ppm      200 ppm
==================================  ===========  ===========  ===========  ===========
as built, 25 dB                     2 of 4 slip  4 of 4 slip  4 of 4 slip  4 of 4 slip
oracle, delay 0, 25 dB              0.080 UI     0.131 UI     0.184 UI     0.255 UI
oracle, delay 2, 25 dB              0.095 UI     0.161 UI     0.220 UI     0.401 UI
oracle with phase, delay 2, 25 dB   0.095 UI     0.161 UI     0.220 UI     0.307 UI
as built, 30 dB                     2 of 4 slip  4 of 4 slip  4 of 4 slip  4 of 4 slip
oracle, delay 0, 30 dB              0.094 UI     0.139 UI     0.192 UI     0.271 UI
oracle, delay 2, 30 dB              0.103 UI     0.161 UI     0.220 UI     0.395 UI
oracle with phase, delay 2, 30 dB   0.103 UI     0.161 UI     0.220 UI     0.315 UI
==================================  ===========  ===========  ===========  ===========

As built, a 60 ppm step slips in the two runs of one sign, and in the other
two the peak is 0.15 UI at 25 dB. The same script gives the symbol error
ratio of the FFE from the taps file and a plain slicer at a fixed sampling
offset on that channel at 25 dB. At 30 dB the figures from 0.20 UI on are
within a factor of 1.6 of these, and 0.15 UI late gives 7.1e-5.

=========  ========  ========  ========  ========  ========
Offset     0.10 UI   0.15 UI   0.20 UI   0.25 UI   0.30 UI
=========  ========  ========  ========  ========  ========
late       0         9.9e-4    1.9e-2    7.9e-2    1.6e-1
early      5.7e-4    3.0e-2    1.4e-1    2.8e-1    3.8e-1
=========  ========  ========  ========  ========  ========

A 200 ppm step therefore brings symbol errors whatever the loop does after
it. The oracle without the phase correction also ends up 0.40 UI out, beyond
the zeros that end the lobes (-0.23 and +0.34 UI), and stays locked only
because it sets ``freq`` exactly. The closed loop shows the same edge, with
no error after a 54 ppm step and two bit errors after 56 ppm (``make pi_wrap
BUILD_SIZE=full PPM=27`` and ``PPM=28``).

We also tried step assists that the filter could carry. A block counts when
its error lies beyond ``level`` times its kept terms, and after ``run`` such
blocks of one sign the assist either lowers ``ki_eff`` by 8 for 8 blocks or
by 4 for 32 blocks, or adds the frequency detector's 27 ppm step in each of
2, 4 or 8 blocks. It then ignores the detector for 64 blocks. We ran
``level`` 1.5 and 1.8 and ``run`` 2 and 4, 20 settings in all, at 25 and 30
dB. The S-curve peaks at 1.7 (early) and 2.3 (late) per kept term at 25 dB,
and the tracking target's jitter alone fires a ``level`` of 1.5 between 6
and 101 times in three runs of 2,500 blocks. Every setting with ``level``
1.5 or a ``run`` of 2 raised the SJ peak beyond 0.06 UI, and most of them
slipped under the jitter alone. Of the five with ``level`` 1.8 and a ``run``
of 4, the two larger assists (``ki_eff`` lowered by 8, or the step in 8
blocks) broke lock under jitter at 30 dB. The three that left the SJ peak
alone at both SNRs stop at most the 60 ppm slips and fire too late for
larger steps.

==================================  =====  =========  ======  =======  =======  =======
Setting (144 symbols)               SNR    SJ peak    60 ppm  100 ppm  140 ppm  200 ppm
==================================  =====  =========  ======  =======  =======  =======
as built                            25 dB  0.0607 UI  2 of 4  4 of 4   4 of 4   4 of 4
``ki_eff`` - 4 for 32 blocks        25 dB  0.0607 UI  2 of 4  4 of 4   4 of 4   4 of 4
detector step in 2 blocks           25 dB  0.0607 UI  2 of 4  2 of 4   4 of 4   4 of 4
detector step in 4 blocks           25 dB  0.0607 UI  4 of 4  2 of 4   4 of 4   4 of 4
as built                            30 dB  0.0594 UI  2 of 4  4 of 4   4 of 4   4 of 4
``ki_eff`` - 4 for 32 blocks        30 dB  0.0594 UI  0 of 4  2 of 4   4 of 4   4 of 4
detector step in 2 blocks           30 dB  0.0594 UI  0 of 4  2 of 4   4 of 4   4 of 4
detector step in 4 blocks           30 dB  0.0594 UI  4 of 4  2 of 4   4 of 4   4 of 4
==================================  =====  =========  ======  =======  =======  =======

The step columns count the runs that slipped. The SJ peak is the worst of
seeds 1 to 3 at 200 ppm with 0.2 UIpp at 2 MHz in this model, which is
not the closed-loop figure of the tracking target. The three settings have
``level`` 1.8 and a ``run`` of 4. At 16 symbols the loop as built takes
every step up to 200 ppm with no slip and a peak of 0.056 UI at 25 dB and
0.059 UI at 30 dB, and its SJ peak is 0.048 and 0.050 UI. The three
settings never fire there, neither under jitter nor after a step, so they
give the same figures.

We therefore keep the filter as it is. Following a 200 ppm step without
errors would need a loop several times shorter in UI than the nine cycles
of 144 symbols.

Checks
------

Bound checkers hold these assertions in simulation. ``hrx_pd_checker`` and
``hrx_lf_checker`` take the rules of their units, ``hrx_lf_fd_checker`` the
slip rules (``a_fast_slip``, ``a_slow_slip``, ``a_nrz_entry``) and
``hrx_lf_ppm_checker`` those
of the readout window.

=======================  ============================================================================
Assertion                Rule
=======================  ============================================================================
``a_side_follows``       ``pd_lf_cs_s5.side`` is the s4 sideband of the cycle before
``a_invalid_zero``       an invalid block at s5 has a zero sum and a zero count
``a_mask_empty``         an all-zero mask gives a zero count
``a_count_bound``        the count never exceeds ``SYMBOLS``
``a_total_bound``        the sum is even and its size is at most 6 times the count
``a_pi_slew``            ``pi_code`` moves by at most last cycle's slew, measured modulo 128
``a_freq_hold``          a held cycle leaves ``freq`` unchanged, unless it clears it
``a_freq_clear``         ``cdr_freq_clear`` leaves ``freq`` at 0 in the next cycle
``a_freq_rise``          a non-negative step (``f_step``, plus ``i_step`` unless sparse or a lobe
                         hold) never lowers ``freq`` (no wrap)
``a_freq_fall``          a non-positive step (``f_step``, plus ``i_step`` unless sparse or a lobe
                         hold) never raises ``freq`` (no wrap)
``a_step_gear``          ``f_step`` is zero outside ``FREQ``
``a_fast_slip``          in ``pam4_53g`` a frequency step follows a change with ``fd_gap < fd_span``
``a_slow_slip``          in ``pam4_26g`` a frequency step follows a change with ``fd_gap < fd_span``
                         or ``fd_gap < fd_last_gap``
``a_nrz_entry``          in ``nrz_26g`` a frequency step follows ``8 * fd_side_run >= fd_period``
                         or ``4 * fd_away >= fd_period`` with ``fd_away`` above 0
``a_kick_gear``          ``k_step`` is zero outside ``FREQ`` and while the loop is held
``a_kick_size``          ``k_step`` is 0, or 2^25 in ``pam4_53g`` and 2^24 at 26.5625 GBd
``a_nrz_open_phase``     in ``FREQ`` in ``nrz_26g`` the phase advances by ``freq`` and the kick
                         only, with no proportional step, outside ``cdr_freq_clear``
``a_nrz_open_freq``      ``i_step`` is zero in ``FREQ`` in ``nrz_26g``
``a_freq_open``          ``i_step`` is zero in ``FREQ`` at 26.5625 GBd and below 144 symbols
``a_lobe_hold_freq``     in ``PHASE`` with ``lvl_adapt`` low, in ``nrz_26g`` or below 144
                         symbols, a block whose class is EARLY or LATE leaves ``freq`` unchanged
``a_lobe_hold_scope``    the lobe hold acts only in ``PHASE`` with ``lvl_adapt`` low, in
                         ``nrz_26g`` or below 144 symbols
``a_freq_max``           an overflowing sum leaves ``freq`` at 2^23 - 1
``a_freq_min``           an underflowing sum leaves ``freq`` at -2^23
``a_freq_saturates``     a cycle without hold leaves ``freq`` at the saturated sum of ``freq``,
                         ``f_step`` and, unless sparse or a lobe hold, ``i_step``, never a
                         wrapped one
``a_hold_phase``         while the loop is held the phase advances by ``freq`` alone, unless
                         ``cdr_freq_clear`` is high
``a_timeout_phase``      ``cdr_freq_clear`` advances the phase by ``freq`` and half a UI
``a_code_sum``           ``pi_code`` equals ``(pi_track + pi_applied) mod 128``
``a_offset_range``       the next ``pi_applied``, formed in 8 bits, lies in -64 to 63
``a_offset_return``      with ``eye_active`` low, ``pi_applied`` never grows in size or changes sign
``a_offset_progress``    with ``eye_active`` low and a non-zero slew, a non-zero ``pi_applied``
                         shrinks in every cycle, so it returns to exactly 0
``a_offset_settle``      7, 8 and 9 cycles after a code with an offset the loop adds no
                         proportional step and holds ``freq``
``a_eye_hold_reported``  ``lf_seq_eye_hold_s7`` is high whenever ``pi_applied`` is not 0 or
                         the loop is held without ``cdr_hold``
``a_eye_hold_release``   with ``eye_active`` low, a low ``lf_seq_eye_hold_s7`` stays low
``a_track_bound``        in ``TRACK`` in ``pam4_53g`` the filter error is ``total`` limited to
                         ``-b`` and ``+b`` unless the bound is lifted
``a_track_lift``         the bound is lifted exactly on a block beyond ``+/-b`` that continues
                         24 such blocks of its sign, counted by the checker itself
``a_plain_error``        outside ``TRACK`` in ``pam4_53g`` or under the lift the filter error is
                         ``total``
``a_bound_scope``        the bound acts only in ``TRACK`` (gear value 3 too) in ``pam4_53g``
``a_lead_step``          in ``TRACK`` at 26.5625 GBd at 144 symbols an unheld, non-sparse block
                         adds the step of the led error, with the checker's own mean
``a_lead_scope``         everywhere else the proportional step is the plain one
``a_lead_integral``      under the lead the integral step is the plain one
``a_sparse_zero``        a sparse block adds no proportional step
``a_sparse_flag``        a sparse block raises ``lf_lvl_sparse`` in the next cycle
``a_sparse_rise``        ``lf_lvl_sparse`` rises only after a sparse block
``a_step_bound``         a frequency detector step never takes ``freq`` past the detector's bound
                         in its own direction (``hrx_lf_fd``)
``a_ppm_mean``           at a window end the readout holds the mean of ``freq`` over that window
                         (``hrx_lf_ppm``)
``a_ppm_held``           between window ends the readout and its valid flag do not move
                         (``hrx_lf_ppm``)
=======================  ============================================================================

The slew rule is also proved on ``hrx_lf`` alone with every input free,
``rst_n`` included (``dv/formal/pi_slew.sby``, run from the repository
root). For the proof it is written as an immediate assertion under
``FORMAL`` inside ``hrx_lf``, and ``abc pdr`` proves it without a depth
bound.
