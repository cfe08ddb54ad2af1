Hamina-RX interface specification
=================================

Hamina-RX is the receive DSP of one 106.25 Gb/s PAM4 lane. Every clock it
takes one block of ``SYMBOLS`` ADC samples and, a fixed number of cycles
later, hands the PCS one block of ``SYMBOLS`` decided symbols. There is no
flow control. This document gives everything that can be seen at the ports
and registers, which is what the testbench and the reference model are built
from. The unit documents under ``doc/units`` give the arithmetic inside.

Parameters and builds
---------------------

===================  ===========  ==============  =======================================
Parameter            Full build   Reduced build   Meaning
===================  ===========  ==============  =======================================
``SYMBOLS``          144          16              symbols per block and per clock
``ADC_SLICES``       48           16              ADC slices; sample ``i`` is from slice ``i mod ADC_SLICES``
``MLSE_BLOCK``       24           8               decided symbols per Viterbi engine
``ACS_PER_STAGE``    1            1               trellis steps per register stage
===================  ===========  ==============  =======================================

Both builds come from the same RTL. The file lists are ``rtl/hrx_full.f``
and ``rtl/hrx_reduced.f``. The reset value of ``LOCK_CTRL.window`` follows
the build, so that a lock-monitor window holds about the same number of
symbols in both. It is 6 plus ``floor(log2(144 / SYMBOLS))``, which gives 6
(9,216 symbols) in the full build and 9 (8,192 symbols) in the reduced one.
The reset value of ``CDR_CTRL.min_trans`` follows the build by the same
shift, 8 in the full build and 1 in the reduced one. A 16-symbol NRZ block
keeps 8 detector terms on average, so with a limit of 8 about 40 % of the
blocks would be sparse and the adaptation would hold nearly all the time.
The sequencer's timers count blocks and their defaults suit 144 symbols, so
in the reduced build software multiplies them by 9 to keep the same times
in UI. The phase detector's gain grows with the symbols per block, and the
defaults of CDR_KP and CDR_KI suit 144 symbols, so in the reduced build
software lowers both by 3 (``floor(log2(144 / SYMBOLS))``) to keep the same
loop gain per update.

Clock
-----

There is one clock, ``clk``, divided from the recovered ADC clock. It runs at
baud/144, which is 368.9 MHz at 53.125 GBd and 184.4 MHz in the two
26.5625 GBd modes, and the design is constrained at 384 MHz. One clock cycle
is always one block time of the ADC. The APB interface is in the same domain.

Ports
-----

=================  =====  ========================  ==========================================================
Port               Dir    Width                     Function
=================  =====  ========================  ==========================================================
``clk``            in     1                         DSP clock
``rst_n``          in     1                         lane reset, active low, asynchronous to ``clk``
``presetn``        in     1                         APB reset, active low, asynchronous to ``clk``
``test_mode``      in     1                         holds clock gates open for scan, static in operation
``adc_sample``     in     7 x ``SYMBOLS``           one block of two's-complement samples, element 0 earliest
``adc_valid``      in     1                         the ADC is delivering blocks, sampled with the block
``sigdet_async``   in     1                         analog signal detect, asynchronous
``pi_code``        out    7                         phase-interpolator code, registered
``adc_rate``       out    1                         0 for 53.125 GBd, 1 for 26.5625 GBd, registered
``trim_offset``    out    6 x ``ADC_SLICES``        per-slice offset trim, two's complement, registered
``trim_gain``      out    6 x ``ADC_SLICES``        per-slice gain trim, two's complement, registered
``trim_skew``      out    6 x ``ADC_SLICES``        per-slice skew trim, two's complement, registered
``pcs_data``       out    2 x ``SYMBOLS``           decoded bits, bit 0 first in time
``pcs_lowconf``    out    ``SYMBOLS``               one low-confidence flag per symbol
``pcs_marker``     out    1                         symbol 0 of this block is the timestamp-marked symbol
``pcs_valid``      out    1                         the block carries locked data
``paddr``          in     12                        APB4 address (byte address, word aligned)
``psel``           in     1                         APB4 select
``penable``        in     1                         APB4 enable
``pwrite``         in     1                         APB4 write
``pwdata``         in     32                        APB4 write data
``pstrb``          in     4                         APB4 write strobes
``pprot``          in     3                         APB4 protection, ignored
``prdata``         out    32                        APB4 read data
``pready``         out    1                         APB4 ready
``pslverr``        out    1                         APB4 error
``irq``            out    1                         level interrupt, active high, registered
=================  =====  ========================  ==========================================================

Analog timing contract
----------------------

The ADC, the phase interpolator and the trims are outside the block, and the
testbench models them with exactly these rules.

* A value of ``pi_code``, ``adc_rate`` or any trim output registered in cycle
  ``c`` governs the samples delivered on ``adc_sample`` from cycle
  ``c + D`` on, where ``D`` is the register field ``TS_CTRL.pi_delay``
  (reset value 2). The RTL's own loop timing assumes ``D = 2``. The field
  exists so the timestamp logic can follow a different ADC.
* Sample ``k`` of the current mode is taken at ``k + P/128`` of that mode's
  UIs, where ``P`` is the unwrapped code in effect. A larger code samples
  later, and a step from 127 to 0 is a step of +1/128 UI. The code moves by
  less than 64 per cycle, so the unwrapped code is always defined.
* ``trim_offset`` code ``k`` subtracts ``k/4`` ADC LSB from that slice's
  samples. ``trim_gain`` code ``k`` scales that slice's samples by
  ``1 - k/256``. ``trim_skew`` code ``k`` moves that slice's sampling instant
  earlier by ``k/1024`` UI. Gain is applied before offset.
* ``adc_rate`` selects the symbol rate. The first block at a new rate is the
  block delivered ``D`` cycles after ``adc_rate`` changes. ``adc_rate``
  changes one cycle after the first block of the epoch that changes
  ``MODE`` is on ``adc_sample``, so with ``D = 2`` the fourth block of the new
  epoch is the first at the new rate.

Operating conditions
--------------------

Once the lane has locked it loses and repeats no symbol, and ``pcs_valid``
stays high outside the blocks that an eye scan holds back (Register map,
Lane side), as long as the far-end transmitter stays within these
conditions:

* a static frequency offset of up to +/-200 ppm against the ADC clock,
* sinusoidal jitter of 0.2 UIpp at 2 MHz on top of a 200 ppm offset,
* a frequency that changes by at most 12 ppm per microsecond and stays
  within +/-200 ppm. A triangle between +100 and -100 ppm at 30 kHz is such
  a ramp,
* a step of the frequency by at most 40 ppm, after which it stays within
  +/-200 ppm and changes only as the ramp above allows.

They hold with the reset values of CDR_KP, CDR_KI and CDR_CTRL in the full
build, and with the two shifts lowered by 3 in the reduced build as
described under Parameters and builds.

These conditions and the tracking figure (0.06 UI peak sampling-phase error
under the jitter above, in ``pam4_53g``) hold for a signal-to-noise ratio
at the ADC from 25 dB up to that of the 7-bit quantization alone, with no
noise before the quantizer. The SNR is the power of the received signal at
the cursor phase over the power of the noise and the quantization error
together, both in ADC LSBs. Quantization alone gives about 39.5 dB on the
mid channel of the testbench and 42 dB on a channel with levels at +/-16 and
+/-48 LSB. Note that the testbench's SNR sets the noise before the
quantizer only, so its 25 dB is 24.9 dB at the ADC on the mid channel.

A larger frequency step is outside these conditions. In the tracking gear
at 144 symbols the proportional path holds about 27 ppm while the tracking
bound acts, and about 54 ppm once 24 blocks in a row beyond the bound have
lifted it (Clock recovery, Tracking bound). The integral path follows only a
gradual change, so a step of 40 ppm takes the phase up to about 0.13 UI from
the lock point before the lifted bound brings it back. A larger step can
move the sampling phase through half a UI before the loop answers, because a
step of 200 ppm moves it by a quarter UI within the nine cycles of the loop
alone, and the lane slips a symbol. It then keeps slipping until the lock
monitor declares loss of lock (Start-up sequencer, Lock monitor).

We bound what the PCS receives in that case. The lock monitor does not see a
slip as such, only the large errors around it, so the bound holds when every
window from the slip on holds more than LOCK_LIMIT errors, which is what a
loop that keeps slipping gives. Take ``b`` as the first input block whose
symbols are off by one against the transmitted stream, ``LW`` as the window
of LOCK_CTRL and ``LF`` as its fail windows:

* The errors of block ``b`` reach the monitor in cycle ``b + 5``.
* The window they land in may still end good. Loss of lock is declared at
  the end of the ``LF``-th bad window after it, no later than cycle
  ``b + 4 + (LF + 1) * 2^LW``.
* ``pcs_valid`` is low from the second block after that window end, so from
  cycle ``b + 6 + (LF + 1) * 2^LW`` at the latest.
* Block ``b`` reaches the port in cycle ``b + 60``, so at most
  ``(LF + 1) * 2^LW - 54`` blocks carry slipped data with ``pcs_valid`` high.

Loss of lock starts a new climb at once, because signal detect is still
present. Under a static offset within the conditions the lane locks on that
climb. ``pcs_valid`` then returns ``TF + TP + 3 TA + LG * 2^LW`` blocks after
it fell when every ``DETECT`` window is good, and at most
``TF + TP + 3 TA + 16 * 2^LW`` blocks after it in any case, with the timer
names of the Start-up sequencer document. A climb that does not lock ends in
a timeout within the watchdog, and the next climb starts without software.

The climb that follows a timeout is held to the same bound. Under a static
offset within the conditions it locks on that climb, on every reach and
whether the free FFE taps start from their preset or from FFE_TAP, and
``pcs_valid`` rises within the relock bound of the table below, counted from
the cycle in which IRQ_STATUS.timeout is set. Signal detect is still present
after the timeout, so the climb starts at once. The count runs from the
timeout even when software changes SEQ_WATCHDOG during the climb.

After a bad ``DETECT`` window the lane locks, and ``pcs_valid`` rises, no
earlier than ``TA`` blocks after that window ended. The taps and targets
were then adapted while the loop sat at another phase, and this gives them
one adaptation step to follow it. This holds for the first lock after signal
detect too.

=====  ===  ===  ==========  =================  ====================  ====================
Build  LW   LF   LOCK_LIMIT  Slipped data,      Relock, clean climb   Relock, bound
                             at most
=====  ===  ===  ==========  =================  ====================  ====================
144    6    3    960         202 blocks,        2,432 blocks,         3,328 blocks,
                             29,088 UI          350,208 UI            479,232 UI
16     9    3    960         1,994 blocks,      21,760 blocks,        28,928 blocks,
                             31,904 UI          348,160 UI            462,848 UI
=====  ===  ===  ==========  =================  ====================  ====================

The lock-monitor fields are the reset values of LOCK_CTRL and LOCK_LIMIT at
both sizes. The relock figures take the reset timers at 144 symbols and the
timers multiplied by 9 at 16 symbols, as software programs them there. UIs
are those of pam4_53g.

A lone slip after which the loop tracks again could leave the windows good,
and it would then not be flagged at all.

Under the static offset of these conditions CDR_PPM reads the offset to
within 1 ppm, and to within 3 ppm with the sinusoidal jitter on top, as
described under Lane side. A window that holds a frequency step or part of
a ramp is not covered, and neither is one that starts less than ``2^P``
blocks after the step or the end of the ramp.

Lock criteria
-------------

The sequencer's lock monitor judges the lane in windows of ``2^LW`` blocks
(LOCK_CTRL.window) while it climbs through ``DETECT`` and while it is locked
in ``LOCKED``. A window is good when it passes all three checks below and bad
otherwise. In ``DETECT`` the lane locks at the end of the ``LG``-th good
window in a row, and in ``LOCKED`` it declares loss of lock at the end of the
``LF``-th bad window in a row (LOCK_CTRL). No window is judged in ``EYE``.
The counting rules are in ``doc/units/seq.rst`` (Lock monitor).

The checks use the early decisions of the 1-tap DFE and the adapted branch
targets ``t(a, p)`` that LVL_TARGET_LIVE reads, and only valid blocks count.

The error check passes when the window holds at most LOCK_LIMIT large
errors. A decision has a large error when its FFE output lies more than
LOCK_CTRL.lock_err_mag LSBs from the target of its branch.

The error check cannot see a lock whose targets have followed wrong
decisions, because the errors are taken against those same targets. The
level check looks for such a lock in the shape of the targets and in the
use of each level, with no pattern checker. It takes the level means
``m_a = floor((t(a, 0) + t(a, 1) + t(a, 2) + t(a, 3)) / 4)`` for the levels
``a`` = 0 to 3 (quarter LSBs of the FFE output, like LVL_TARGET), the outer
span ``S = m_3 - m_0``, and the number ``n_a`` of early decisions at level
``a`` in the valid blocks of the window, with ``N = n_0 + n_1 + n_2 + n_3``.
The window fails the level check when one of these rules fails.

=======  ========  =========================================  ======================
Rule     Modes     Passes when                                Judged
=======  ========  =========================================  ======================
span     all       ``S >= 1``                                 in every cycle of the
                                                              window
spacing  PAM4      ``8 (m_1 - m_0) >= S``,                    in every cycle of the
                   ``8 (m_2 - m_1) >= S`` and                 window
                   ``8 (m_3 - m_2) >= S``
use      PAM4      ``16 n_a >= N`` for every level            at the window end
use      nrz_26g   ``8 n_0 >= N`` and ``8 n_3 >= N``          at the window end
=======  ========  =========================================  ======================

The factors 8 and 16 are fixed, and no register changes them or turns the
check off. A linear transmitter gives inner spacings of ``S / 3``, so the
spacing rule leaves room for strong level compression. Random or scrambled
data decides each PAM4 level in a quarter of the symbols and each NRZ level
in half of them, so the use rule passes down to a quarter of that share. In
the reset window of the reduced build (8,192 symbols) a PAM4 level needs 512
decisions where 2,048 are expected. A window without a valid block passes
the use rule. A lock with a level missing, two levels merged, the levels out of
order or the decisions piled on one side fails. Traffic that leaves a level
unused for most of a window, such as a long idle run of one level, fails the
use rule too, so the lane needs scrambled or random data to lock and to stay
locked. A short run does no harm, and a run of 2,000 symbols of one level
inside a window of the reset size still leaves every level above its bound.

The margin check sees a lock whose levels are in place but whose decisions
are wrong now and then, again with no pattern checker. It estimates the raw
error rate from the share of early decisions that lie close to a threshold.
Take the previous early decision ``q`` of a decision as its branch. The
thresholds of branch ``q`` are those that the early DFE slices with,
``h(q, j) = floor((t(j, q) + t(j + 1, q)) / 2)`` for ``j`` = 0 to 2 in the
PAM4 modes and the single ``h(q) = floor((t(0, q) + t(3, q)) / 2)`` in
nrz_26g. Each threshold has a margin of a quarter of the gap it splits,
``M(q, j) = floor((t(j + 1, q) - t(j, q)) / 4)`` in PAM4 and
``M(q) = floor((t(3, q) - t(0, q)) / 4)`` in nrz_26g, which is half the
distance from either target to the threshold. A decision is near when its
FFE output ``y`` gives ``|4 y - h| <= M`` for a threshold of its branch. With
``c`` the number of near decisions in the valid blocks of the window and
``N`` as above, the window fails the margin check when this rule fails.

=======  ========  =========================================  ======================
Rule     Modes     Passes when                                Judged
=======  ========  =========================================  ======================
margin   all       ``2^K c <= N``                             at the window end
=======  ========  =========================================  ======================

``K`` is LOCK_CTRL.margin, 5 at reset, so that a window may hold one near
decision in 32. The factor 4 of the margin is fixed like those of the level
check. We designed the reset limit for a lock with 1e-4 of its early
decisions wrong. With Gaussian noise
of deviation ``s`` on the FFE output and ``d`` the distance from a target to
a threshold, a decision crosses a threshold it borders with probability
``Q(d / s)`` and is near it with probability ``Q(d / (2s)) - Q(3d / (2s))``. A
PAM4 decision borders 1.5 thresholds on average and an NRZ decision one.
Then 1e-4 of the decisions wrong means ``d / s = 3.82`` and a near share of
4.2 % in PAM4, and ``d / s = 3.72`` and 3.1 % in nrz_26g. The limit of 1/32
(3.1 %) is reached at 3.5e-5 wrong in PAM4 and at 1e-4 in nrz_26g. A PAM4
lock with 1e-5 of its decisions wrong (``d / s = 4.35``) gives 2.2 %, which
is 181 near decisions in the 8,192 of a reset window of the reduced build
against a limit of 256. The counts are large enough that their spread
within a window is small against the gap between these figures.

Good locks sit far below the limit. The table gives the near count per
window of the reduced build (8,192 decisions, limit 256) in top-level runs
with seed 1 at +200 ppm and the reset registers, measured before the check
was added. The SNR column is the testbench's noise knob, and 25.16 gives
25 dB at the ADC on the mid channel. The top_sj run writes FFE_MAIN with 193
at position 4.

==========  =======  ========  ===================  ============  ============  ================
Mode        Channel  SNR       Test                 Locked        Near count,   Near count,
                                                    windows       mean          largest
==========  =======  ========  ===================  ============  ============  ================
pam4_53g    short    25.16     top_acquire          32            4.8           12
pam4_53g    mid      25.16     top_acquire          32            10.3          19
pam4_53g    long     25.16     top_acquire          32            31.9          50
pam4_53g    mid      25.16     top_sj, 0.2 UIpp     32            71.3          118
pam4_26g    long     25.16     top_acquire          32            3.5           8
nrz_26g     long     25.16     top_acquire          32            0             0
pam4_53g    mid      21        top_acquire          39            214           265
pam4_53g    mid      20        top_acquire          39            356           398
pam4_53g    mid      17        top_acquire          32            1,077         1,152
==========  =======  ========  ===================  ============  ============  ================

The DETECT windows of the 25 dB runs held at most 93. Below the SNR range
the lane locked with the error check alone and passed wrong bits: 1.1e-5 of
them at SNR 21, 7.0e-5 at SNR 20 and 2.35e-3 at SNR 17. A Gray-coded PAM4
symbol error costs one of its two bits, so about twice these shares of the
decisions were wrong, and the counts agree with the Gaussian figures for
those error rates. Every window at SNR 20 and 17 was over the limit, and at
SNR 21 a few were.

The check judges a share, so a window must hold enough decisions for the
count to settle. With the 1.4 % of the jittered 25 dB lock above, a window
of 1,024 decisions goes over its limit of 32 by chance about once in 30,000
windows, one of 512 about once in 600, and one of 32 (LOCK_CTRL.window 1 at
16 symbols) in one window of 13. These are Poisson figures from the counts
in the table, not runs. Software that wants the margin check to hold a good
lock must therefore keep at least 1,024 decisions in a window, which is
LOCK_CTRL.window 6 or more at 16 symbols and 3 or more at 144. The reset
windows hold 8,192 and 9,216.

With the reset limit a locked lane whose noise rises until more than about
3.5e-5 of its PAM4 decisions are wrong loses lock. To hold a lock while it
measures a higher bit error rate, software lowers LOCK_CTRL.margin. Each
step down doubles the share of near decisions allowed, and 0 turns the
check off, because ``c`` never exceeds ``N``. On the long channel with the
trellis setup at 19 dB, for example, dfe1 passes about 5e-4 of its bits
wrong and the near count is about 7 % of the decisions, which needs
LOCK_CTRL.margin 3 or lower. A commit of the field takes effect like one
of the other fields of LOCK_CTRL (``doc/units/seq.rst``, Lock monitor).

A bad window in ``DETECT`` counts like any other bad window. It breaks the
good run and delays the lock by the settle time of Operating conditions.
A lane whose level check keeps failing never locks, and ``DETECT`` ends in
a timeout after 16 windows. In ``LOCKED`` the bad windows lead to loss of
lock as in Operating conditions, and the climb that follows starts from the
registers.

Take ``b`` as the first block of a commit that reloads the targets, for
example one with level and target adaptation off (Configuration, shadows
and commit). The level means of that block's targets are judged from cycle
``b + 8``, and the decisions made with them are counted from cycle
``b + 9``. If every window from then on fails the
level check, loss of lock is declared no later than cycle
``b + 8 + (LF + 1) * 2^LW``, and ``pcs_valid`` is low from cycle
``b + 10 + (LF + 1) * 2^LW`` at the latest. With the reset LOCK_CTRL that is
``b + 266`` blocks in the full build and ``b + 2,058`` in the reduced one.

Software can make the lane hold a wrong lock and so test the check with
register writes alone. On a locked lane it writes, and then commits in one
commit:

* LOCK_LIMIT to 65535 and LOCK_CTRL.lock_err_mag to 255, keeping the window,
  good and fail fields, so that the error check passes every window,
* ADAPT_CTRL with ``lvl_en`` and ``tgt_en`` both 0, so that the targets
  follow LVL_TARGET at the commit and stay there,
* all 16 LVL_TARGET entries to 0.

Every threshold of the early DFE is then 0, so only levels 0 and 3 are
decided and half of the PAM4 symbols are wrong. NRZ decisions stay right,
but the span is 0 in every mode. The level check therefore fails every
window, STATUS.lock falls within the bound above, IRQ_STATUS.lol is set, and
every later climb ends in a timeout until software writes usable targets. The same writes with LVL_TARGET loaded
from LVL_TARGET_LIVE instead keep the lock, because the targets then stay
where the lane adapted them.

Blocks, symbols and bits
------------------------

Symbol values are level indices 0 to 3 for the levels -3, -1, +1 and +3.
NRZ uses the outer levels only. In PAM4 modes each symbol gives two bits on
``pcs_data``, with ``pcs_data[2n]`` the MSB and ``pcs_data[2n+1]`` the LSB of
symbol ``n``. With Gray coding on (``LANE_CTRL.gray``), level 0 decodes to
00, level 1 to 01, level 2 to 11 and level 3 to 10. With it off the bits are
the binary level index. With ``LANE_CTRL.precode`` set, the 1/(1+D) mod 4
precoding of the transmitter is undone first, as
``g_k = (p_k + p_{k-1}) mod 4``, continuing across block edges. In
``nrz_26g`` the bits are packed in ``pcs_data[SYMBOLS-1:0]`` (1 for level 3)
and the upper half is zero. Precoding applies to the PAM4 modes only.

The FFE main position ``m`` (``FFE_MAIN.position``) sets the alignment of
output blocks to input blocks. Symbol ``n`` of output block ``b`` is sample
``n - m`` of input block ``b``, and for ``n < m`` that is sample
``SYMBOLS + n - m`` of block ``b - 1``.

Latency
-------

Output block ``b`` is on the PCS port exactly ``HRX_LANE_LAT = 60`` cycles
after input block ``b`` was on ``adc_sample``, in every mode and detect
setting. ``pcs_valid`` is high for a block when its input block had
``adc_valid`` high, the sequencer reported lock in the cycle before the
block appears on the port, and no eye-scan offset holds the block back
(Register map, Lane side). ``pcs_valid`` therefore falls with the sequencer's
lock. After a fall of ``sigdet_async`` or ``adc_valid`` it is low within 8
cycles, the time the two-flop synchronizer and the sequencer take to see the
loss, and after loss of lock from the block after it is declared. While ``pcs_valid`` is low, ``pcs_data``, ``pcs_lowconf`` and
``pcs_marker`` are zero.

A timestamp capture sets the read-only register ``LATENCY_UI`` to
``k * (60 * SYMBOLS + m)`` for the marked block, in UIs of 53.125 GBd, with ``k = 1`` in pam4_53g and ``k = 2`` in the
26.5625 GBd modes. It is the time from the sampling instant of a marked
symbol to the cycle in which its block is on the PCS port, and it depends
only on the mode and the main position. It reads zero until the first
capture after lane reset.

Modes and detectors
-------------------

=====  ============  =====================================
MODE   Name          Symbol rate and format
=====  ============  =====================================
0      pam4_53g      53.125 GBd PAM4
1      pam4_26g      26.5625 GBd PAM4
2      nrz_26g       26.5625 GBd NRZ
=====  ============  =====================================

=======  ========  ===================================================
DETECT   Name      Decisions on the PCS port
=======  ========  ===================================================
0        slicer    fixed thresholds between the four adapted levels
1        dfe1      loop-unrolled 1-tap DFE
2        mlse      4-state Viterbi detector, 1-tap DFE as early path
=======  ========  ===================================================

The clock recovery, the adaptation and the lock monitor always use the early
decisions of the 1-tap DFE, whatever ``DETECT`` says, so a commit that changes
only ``DETECT`` moves neither the sampling phase nor the adapted targets.

``pcs_lowconf`` marks symbols whose decision was close. In slicer and dfe1 a
symbol is flagged when its FFE output lies less than
``LANE_CTRL.lowconf_margin`` LSBs from a threshold of the slicer that decided
it. In mlse it is flagged when a trellis path whose metric is less than
``lowconf_margin`` above the best one decides the symbol differently. The
exact rules are in ``doc/units/mlse.rst``. With ``lowconf_margin`` zero no
symbol is flagged.

Resets
------

Each reset pin is synchronized in its own controller and asserts the
domain's reset from a flop, so neither domain ever sees an asynchronous edge
from the other's pin. The request is seen two rising edges after the pin
falls, the domain enters reset on the third, and it leaves reset on the
third rising edge after the pin rises. Only when both pins are low together
are both domains cleared at once, which covers power-up without a clock.

==============  ===================================================  ==============================================================
Reset           Scope                                                What it does alone
==============  ===================================================  ==============================================================
``rst_n``       the lane: every unit except the APB side of the      Datapath, loops, counters and the active configuration return
                register file, the shadow registers and the          to their reset values. Blocks on ``adc_sample`` are ignored
                interrupt state                                      and ``pcs_valid`` is low. Lane-side registers complete with
                                                                     PSLVERR and no effect. Lane events are not recorded in
                                                                     IRQ_STATUS. On release the shadow registers are loaded into
                                                                     the active configuration as an implicit commit (see below).
``presetn``     APB interface, shadow registers, interrupt status    The lane keeps running on its active configuration. No commit
                and enables, pending COMMIT                          loads while the request is seen. The shadow registers return
                                                                     to their defaults, IRQ_STATUS and IRQ_ENABLE clear, a pending
                                                                     commit request is dropped, and an APB transfer in progress is
                                                                     dropped. ``pready`` is low while the APB side is in reset, so
                                                                     no transfer is accepted.
==============  ===================================================  ==============================================================

An APB access in the first cycle after ``presetn`` rises is held with
``pready`` low until the APB side leaves reset and then completes normally.
For register accesses the lane counts as in reset from the cycle its reset
request is seen, one cycle before the lane reset asserts, until it leaves
reset, and STATUS.lane_reset shows the same window. A lane-side access is
judged in the first cycle of its access phase, the cycle in which read data
is sampled. Number the rising edges of ``clk`` after ``rst_n`` rises 1, 2
and 3, so the lane leaves reset on edge 3. An access whose first access
cycle ends on edge 3 or earlier completes with PSLVERR, and one whose first
access cycle begins on edge 3 or later completes normally. Both take the
usual one wait state.

=============================================  ===========================
Setup phase of a lane-side access              Response
=============================================  ===========================
the cycle in which ``rst_n`` rises             PSLVERR
the cycle that begins on edge 1                PSLVERR
the cycle that begins on edge 2, or later      normal
=============================================  ===========================

The implicit commit loads on the edge that ends the first cycle out of lane
reset. The block on ``adc_sample`` in that cycle still runs under
``HRX_CFG_DEFAULT``, and the next block is the first of the new epoch. If the
APB reset request is seen at that point, the implicit commit waits until
neither reset request is seen. It is in flight like any other commit and
raises IRQ_STATUS.commit_done when it leaves flight.

Register interface
------------------

The register file is an APB4 completer with 32-bit data and a 12-bit byte
address. Every transfer has one wait state (``pready`` is high in the second
cycle of the access phase), except the histogram data read, which adds two or
three more and never more than four. ``pprot`` is ignored. Write strobes select the bytes written.
A command bit acts only when its byte strobe is set.

* An access to an address that is not in the map completes with PSLVERR and
  no effect.
* A write to a read-only register completes with PSLVERR and no effect.
* A read of a write-only register returns zero without error.
* A write of a reserved encoding (MODE 3, DETECT 3, FFE_MAIN position above
  23) completes with PSLVERR and leaves the register unchanged.
* A read returns zero in the bits that are not listed.
* An access with ``paddr[1:0]`` not zero completes with PSLVERR and no effect.
* A reserved encoding is checked on the value after the byte strobes, so a
  write that leaves the field's byte unstrobed is not an error.

Write effects take place on the edge that completes the transfer, and read
data is sampled in the first cycle of the access phase. No new transfer is
accepted while the APB reset request is seen. An access held in the access
phase after ``pready`` is not answered again until ``penable`` falls. ``irq``
changes in the same cycle as the IRQ_STATUS bit that causes it. A
TS_CAPTURE write arms the capture in the cycle after the transfer completes.

Configuration, shadows and commit
---------------------------------

Every writable configuration field has a shadow copy on the APB side and an
active copy in the lane. Software writes the shadows and then writes COMMIT.
At the next block boundary, if no earlier commit is still in flight, the
active copy is loaded from the shadows and an epoch bit that travels with
every block toggles. Each unit keeps its own copy of the fields it uses and
reloads it when the block at its input carries the new epoch, so every block
runs from end to end under one bank. A commit is in flight from its load
until its epoch reaches the PCS port, which is ``HRX_LANE_LAT`` cycles.
A COMMIT that completes on edge E while no commit is in flight or held
loads on edge E + 1, and the next block on ``adc_sample`` is the first of
the new epoch. A commit is in flight for the 60 cycles after its load,
while STATUS.commit_busy reads 1. A held request loads on the edge that ends
the first cycle in which commit_busy reads 0, the edge that sets
IRQ_STATUS.commit_done.

A commit that changes MODE or the FFE main position restarts the start-up
sequence at that block, and ``pcs_valid`` stays low until lock. The same
commit reloads the adapted targets and FFE taps from LVL_TARGET and FFE_TAP
(or the FFE taps from their preset, see Register map).
Other commits keep the adapted values, except that a unit whose adaptation
is disabled in ADAPT_CTRL follows its registers at every commit. Blocks
already in flight finish under the old bank.

Every climb that follows a loss of lock, a loss of signal or a timeout
also starts from the registers. The targets and taps that the lane adapted before the
fall may have been adapted on wrong decisions, for example after a
transmitter phase step that the loop did not pull in, and a climb from them
can fail or lock with errors. The reload is complete before the climb leaves
``FREQ``, so from then until its own adaptation step begins LVL_TARGET_LIVE
reads LVL_TARGET and FFE_TAP_LIVE reads the start taps that a MODE commit
would load. The TI-ADC trims keep their values, and the frequency
integrator follows its own rule (Start-up sequencer). Note that the offset
trims are taken against the early decisions, so wrong decisions before the
fall can have moved them, at the slow rate of their loop.

A timeout also moves the sampling phase by half a UI, so the climb after
it does not repeat the start that has just failed to lock within the
watchdog. A climb can fail because the loop rested on a false zero of the
clock-recovery detector, where the decisions are wrong, and the targets and
taps adapted there are then wrong as well. Half a UI from such a phase the
detector pulls the loop towards the lock point, and the reload removes what
the failed climb adapted. ``pi_code`` moves the 64 codes at the programmed
slew in the cycles after the timeout.

Where requests meet on one resource, the outcome is fixed as follows.

======================================================  ===============================================================
Case                                                    Outcome
======================================================  ===============================================================
COMMIT while a commit is in flight                      The request is held (STATUS.commit_pending) and fires in the
                                                        first cycle after the earlier commit leaves flight.
COMMIT while a request is already held                  The two merge into one commit.
COMMIT that completes on the edge of a load             Not merged into that load. It is held for the next commit.
Shadow write that completes on the edge of a load       Not part of that load. It is taken by the next commit.
Shadow write while a commit is in flight or held        Captured by the held commit if one is held, else by the next.
COMMIT during lane reset                                Held, and merged into the implicit commit at lane release.
COMMIT during APB reset                                 Not accepted (``pready`` low), pending requests dropped.
COMMIT that loads while a climb that starts from the    The reload runs in every FREQ cycle and each unit takes the
registers after a fall is in FREQ                       registers of the block it holds, so the climb starts from
                                                        a commit that loads at least six cycles before it leaves
                                                        FREQ. The FFE taps also follow one that loads two to five
                                                        cycles before, the targets do not. A later commit keeps
                                                        the reloaded values unless it reloads them by its own
                                                        rule. A commit and the reload on one block give one reload.
IRQ_STATUS write-one-to-clear on the cycle an event     The event wins and the bit stays set.
sets the same bit
TS_CAPTURE while a capture is armed                     Re-arms. One capture results.
TS_CAPTURE in the cycle the armed capture marks its     A second capture. Both marked blocks reach the PCS, and
block, or while a marked capture is in flight           ts_valid and ts_done wait for the report of the second.
TS_CAPTURE during lane reset                            PSLVERR, not armed.
TS_CAPTURE that completes as the lane reset request     OKAY, and the arm is cleared by the lane reset on the same
is first seen                                           edge, so no capture results.
Histogram read while accumulating                       The read waits for a free RAM cycle (at most four extra wait
                                                        states) and returns the value current in that cycle.
Histogram read during the clear sweep                   Completes with the usual one wait state, PSLVERR and zero
                                                        data.
Histogram read waiting when the lane reset request      Completes in the next cycle with PSLVERR and zero data.
is first seen
Histogram sample and APB read on the same RAM slot      The APB read takes the slot and the sample is dropped.
Histogram sample meeting the clear sweep                The sample is dropped and the bin reads zero after the sweep.
CNT_CTRL snapshot and an update on the same edge        The snapshot holds the value before that edge's update.
CNT_CTRL clear and an update on the same edge           The update is kept, so the counter restarts at its amount.
======================================================  ===============================================================

Interrupts
----------

``irq`` is high while any bit of IRQ_STATUS is set with its IRQ_ENABLE bit.
Events set IRQ_STATUS bits whether or not they are enabled. Software clears a
bit by writing one to it. IRQ_SET sets bits for a software test of the
interrupt path.

====  =============  ==========================================================
Bit   Name           Set when
====  =============  ==========================================================
0     lock           the sequencer enters lock
1     lol            loss of lock (the lock monitor failed)
2     los            loss of signal while climbing or locked
3     timeout        a sequencer wait or the acquisition watchdog expired
4     commit_done    a commit left flight
5     ts_done        a timestamp capture completed
6     eye_done       EYE_ERR and EYE_COUNT took the result of a completed scan
====  =============  ==========================================================

IRQ_STATUS.eye_done sets on the edge at the end of the tenth cycle after the
sequencer returns to LOCKED from a completed scan (STATUS.seq_state), on
the same edge as EYE_ERR and EYE_COUNT.
The other bits set on the edge that ends the first cycle in which the
event shows in STATUS: lock, lol, los and timeout when STATUS.seq_state
first reads the new state, commit_done when STATUS.commit_busy first reads 0
after a commit, and ts_done when STATUS.ts_valid first reads 1.

Register map
------------

Addresses are byte offsets. Access types are RO (read-only), WO (write-only),
RW (read-write), W1C (write one to clear) and RW-S (read-write shadow,
reset by ``presetn``, taken by the next commit). Registers at 0x200 and above
are lane-side and complete with PSLVERR while the lane is in reset.

APB side
~~~~~~~~

======  =================  ======  ======================================================  ================
Offset  Name               Type    Fields                                                  Reset
======  =================  ======  ======================================================  ================
0x000   ID                 RO      [31:0] identification                                   0x4852_5801
0x004   BUILD              RO      [7:0] SYMBOLS, [15:8] ADC_SLICES, [23:16] MLSE_BLOCK,   build dependent
                                   [27:24] ACS_PER_STAGE
0x008   COMMIT             WO      [0] request a commit
0x00C   STATUS             RO      [0] lock, [1] sigdet, [2] commit_busy,                  0
                                   [3] commit_pending, [4] timeout, [5] lane_reset,
                                   [6] eye_active, [7] ts_valid, [11:8] seq_state,
                                   [12] epoch
0x010   IRQ_STATUS         W1C     bits as in Interrupts                                   0
0x014   IRQ_ENABLE         RW      bits as in Interrupts                                   0
0x018   IRQ_SET            WO      [6:0] set IRQ_STATUS bits
======  =================  ======  ======================================================  ================

STATUS reads the live lane state. While the lane is in reset it reads
``lane_reset`` = 1 and zero in the lane fields (lock, sigdet, timeout,
eye_active, ts_valid, seq_state, commit_busy, epoch). ``timeout`` is sticky until the next lock.
``eye_active`` is high only in the bursts of an eye scan, while ``seq_state``
reads EYE for the whole scan, its settle gaps included.
``seq_state`` uses the encoding of ``hrx_seq_state_e`` in ``hrx_pkg``.

Shadowed configuration
~~~~~~~~~~~~~~~~~~~~~~

======  =================  ======  ========================================================  ================
Offset  Name               Type    Fields                                                    Reset
======  =================  ======  ========================================================  ================
0x040   MODE               RW-S    [1:0] mode                                                0 (pam4_53g)
0x044   DETECT             RW-S    [1:0] detect                                              1 (dfe1)
0x048   LANE_CTRL          RW-S    [0] precode, [1] gray, [15:8] lowconf_margin              0x0802
0x04C   FFE_MAIN           RW-S    [4:0] position, [24:16] main tap value                    0x0080_0004
0x050   FFE_PRE1           RW-S    [8:0] first-precursor value                               0
0x054   CDR_KP             RW-S    [4:0] proportional shift                                  8
0x058   CDR_KI             RW-S    [4:0] integral shift                                      16
0x05C   CDR_CTRL           RW-S    [3:0] acq_gear, [11:8] slew, [23:16] min_trans            0x0008_0802,
                                                                                             0x0001_0802 at
                                                                                             16 symbols
0x060   CDR_PDMASK         RW-S    [15:0] transition pattern mask                            0x7BDE
0x064   ADAPT_CTRL         RW-S    [0] tiadc_offset_en, [1] tiadc_gain_en,                   0x303B
                                   [2] tiadc_skew_en, [3] lvl_en, [4] ffe_en, [5] tgt_en,
                                   [8] ffe_sign_sign, [15:12] decim
0x068   ADAPT_MU           RW-S    [3:0] mu_tiadc, [7:4] mu_lvl, [11:8] mu_ffe,              0x0C9A8A
                                   [15:12] mu_tgt, [19:16] mu_skew, [23:20] leak
0x06C   SEQ_SD             RW-S    [15:0] signal-detect debounce, blocks                     16
0x070   SEQ_FREQ           RW-S    [19:0] frequency acquisition time, blocks                 1024
0x074   SEQ_PHASE          RW-S    [19:0] phase acquisition time, blocks                     512
0x078   SEQ_ADAPT          RW-S    [19:0] time per adaptation step, blocks                   256
0x07C   SEQ_WATCHDOG       RW-S    [23:0] acquisition watchdog, blocks                       16384
0x080   LOCK_CTRL          RW-S    [3:0] window (log2 blocks), [7:4] good windows,           0x0512_0326,
                                   [11:8] fail windows, [23:16] error magnitude,             0x0512_0329 at
                                   [27:24] margin                                            16 symbols
0x084   LOCK_LIMIT         RW-S    [15:0] errors allowed per window                          960
0x088   TS_CTRL            RW-S    [2:0] pi_delay                                            2
0x08C   EYE_PI_OFFSET      RW-S    [6:0] signed PI offset                                    0
0x090   EYE_LVL_OFFSET     RW-S    [7:0] signed level offset, FFE output LSBs                0
0x094   EYE_CTRL           RW-S    [0] enable, [15:8] burst, blocks, [31:16] dwell, blocks   0x0400_1000
0x098   MON_CTRL           RW-S    [1:0] PRBS (0 off, 1 PRBS7, 2 PRBS15, 3 PRBS31),          0x80
                                   [2] raw symbols, [7:4] SNR window (log2 blocks)
0x100   FFE_TAP[j]         RW-S    [8:0] free tap j, j = 0..23 at 0x100 + 4j                  0
0x180   LVL_TARGET[i]      RW-S    [9:0] target t(a, p), i = 4a + p at 0x180 + 4i             see below
======  =================  ======  ========================================================  ================

The fields map one to one onto ``hrx_cfg_t`` in ``hrx_pkg``. Its function
``hrx_cfg_default(SYMBOLS)`` gives the reset values of a build, which are
``HRX_CFG_DEFAULT`` except for ``LOCK_CTRL.window`` and ``CDR_CTRL.min_trans``
(see Parameters and builds). A signed field alone in its
register is read back sign-extended to 32 bits, and FFE_MAIN reads back its
main tap value sign-extended in bits 31:25. The reset targets are -384, -128, +128 and +384 for
levels 0 to 3 (quarter LSBs of the FFE output), the same for every
previous-symbol hypothesis ``p``. FFE_TAP entries at the main position and the
first precursor are ignored by the FFE, because FFE_MAIN and FFE_PRE1 set
those taps, but a change in them still counts as a change of the start taps
and reloads the adapted taps.
The meaning of each field is given in the unit documents.

While FFE adaptation is on and every free FFE_TAP entry is zero, as after
reset, the free taps do not start from zero. They start from a preset that
follows FFE_MAIN. In pam4_53g the three taps after the main position are
``-floor(value / 2)``, ``floor(value / 8)`` and ``-floor(value / 8)`` of the
main tap value, and in the 26.5625 GBd modes the first post-cursor tap is
``-floor(value / 8)``. The others are zero. So FFE_TAP_LIVE reads -64, 16
and -16 at taps 5 to 7 after reset, and a bring-up that writes FFE_MAIN with
199 at position 4 starts those taps at -99, 24 and -24. The preset
lets the lane lock on a long reach from the registers' reset values and
the bring-up writes alone. Programming any free entry, or turning FFE
adaptation off, loads FFE_TAP as written. The exact rule is in
``doc/units/ffe.rst``.

Lane side
~~~~~~~~~

======  ===================  ======  ======================================================
Offset  Name                 Type    Fields
======  ===================  ======  ======================================================
0x200   TS_CAPTURE           WO      [0] arm a timestamp capture
0x204   UI_COUNT_LO          RO      captured UI count [31:0]
0x208   UI_COUNT_HI          RO      captured UI count [63:32]
0x20C   PI_PHASE             RO      [6:0] captured PI code
0x210   LATENCY_UI           RO      [15:0] captured latency in 53.125 GBd UIs
0x220   CDR_FREQ             RO      frequency integrator, sign-extended
0x224   CDR_PPM              RO      windowed frequency offset in 1/16 ppm, sign-extended
0x228   PI_CODE              RO      [6:0] live PI code, [8] sparse block flag
0x300   FFE_TAP_LIVE[j]      RO      [8:0] tap j as applied, sign-extended, at 0x300 + 4j
0x380   LVL_TARGET_LIVE[i]   RO      [9:0] live target t(a, p), i = 4a + p, sign-extended, at 0x380 + 4i
0x3C0   LVL_THR_LIVE[i]      RO      [9:0] live threshold i = 3p + j, sign-extended, at 0x3C0 + 4i
0x400   TRIM_LIVE[s]         RO      [5:0] offset, [13:8] gain, [21:16] skew of slice s,
                                     at 0x400 + 4s, s < ADC_SLICES, not sign-extended
0x500   CNT_CTRL             WO      [0] snapshot the counters, [1] clear the counters
0x504   PRBS_ERR_LO/HI       RO      PRBS bit errors at the last snapshot (0x504, 0x508)
0x50C   PRBS_BITS_LO/HI      RO      bits checked at the last snapshot (0x50C, 0x510)
0x514   LOWCONF_COUNT        RO      low-confidence symbols at the last snapshot
0x518   SYMERR_COUNT         RO      lock-monitor errors at the last snapshot
0x51C   PRBS_STATUS          RO      [0] PRBS checker locked
0x520   SNR                  RO      [15:0] SNR estimate, signed dB in 8.8 fixed point
0x524   EYE_ERR              RO      eye-scan errors of the last dwell
0x528   EYE_COUNT            RO      symbols counted in the last dwell
0x600   HIST_CTRL            RW      write [0] clears the histograms, read [0] clearing
0x604   HIST_ADDR            RW      [7:0] bin, [9:8] level
0x608   HIST_DATA            RO      count of the addressed bin
======  ===================  ======  ======================================================

The monitor registers are kept by ``hrx_mon`` and their exact arithmetic is
in ``doc/units/mon.rst``. All of them are lane-side, so the lane reset
returns them to zero (HIST_CTRL reads 1 while the sweep that follows the
reset runs) and they answer PSLVERR while the lane is in reset.

The counters (PRBS_ERR, PRBS_BITS, LOWCONF_COUNT, SYMERR_COUNT) run
continuously and saturate at all ones. A read returns the value captured by
the last CNT_CTRL snapshot, so the 64-bit halves always belong together.
Bit 0 of CNT_CTRL copies every live counter into its snapshot and bit 1
clears the live counters, both on the edge that completes the write. With
both bits set the snapshot takes the values before the clear, and no block
is lost or counted twice between two such writes. The lane reset clears
the live counters and the snapshots.

SNR reads the estimate of the last completed window of ``2^W`` blocks
(MON_CTRL bits 7:4). It is sign-extended to 32 bits like other signed
fields, and it reads zero until the first window after lane reset. A window
only collects blocks under lock, and the open window is dropped whenever lock
falls, so after a restart (a MODE commit, say) the next estimate comes from
the new mode alone. PRBS counts are taken only while PRBS_STATUS shows lock.

CDR_PPM reads the frequency offset of the far-end transmitter against the
ADC clock in sixteenths of a ppm, positive when the transmitter is slower. It
is the mean of the clock recovery's frequency integrator over a window of
``2^P`` blocks, where ``P`` is 10 plus ``floor(log2(144 / SYMBOLS))``. That
is 1,024 blocks (147,456 UI) in the full build and 8,192 blocks (131,072 UI)
in the reduced one. A window counts only cycles with STATUS.lock set, and the
open window is dropped whenever lock falls. The first window after lock
rises gives no mean, because the loop is still settling then. CDR_PPM takes
the mean of every later window ``2^P + 1`` cycles after the first cycle of
that window and holds it until the next window ends, through a loss of lock
as well. Until the first mean after lane reset, CDR_PPM follows the
integrator block by block, and no accuracy is given for that value.

A read made after STATUS.lock has been set for ``2^(P+1) + 1`` cycles in a
row (2,049 cycles in the full build, 16,385 in the reduced one) therefore
returns a mean taken under the present lock. With a static offset
within +/-200 ppm that mean is within 1 ppm of the offset, and within 3 ppm
when the sinusoidal jitter of the operating conditions (0.2 UIpp at 2 MHz)
is added. This holds in every mode and in both builds, with the reset values
of CDR_KP and CDR_KI (lowered by 3 in the reduced build). While the
frequency ramps, the integrator lags the transmitter by about
``2^(CDR_KI - CDR_KP)`` blocks (256 at those values). A window that holds
a frequency step, part of a ramp or a loss of signal is not covered. The
integrator then still pulls in for a few hundred blocks, so a window that
starts less than ``2^P`` blocks after a step or the end of a ramp is not
covered either. A read made once the frequency has been static, and
STATUS.lock set, for ``3 * 2^P + 1`` cycles in a row (3,073 cycles in the
full build, 24,577 in the reduced one) returns a covered mean. A move
of the lock point by ``d`` UI within a window (after a commit of FFE taps or
DETECT, say) adds up to about ``d`` divided by the window's length in UI,
0.8 ppm for 0.1 UI in the reduced build. The error budget is in
``doc/units/cdr.rst``.

EYE_ERR and EYE_COUNT change only when an eye scan completes. They take the
scan's totals on the edge that sets IRQ_STATUS.eye_done and keep them until
the next completed scan.

A scan counts EYE_CTRL.dwell blocks (``D``, at least 1) in bursts of
EYE_CTRL.burst blocks (``B``, at least 1), with a settle gap before the
first burst and after every burst. EYE_PI_OFFSET and EYE_LVL_OFFSET may go
in the same commit as the enable, because the leading gap lasts at least 3
blocks and until every configuration copy holds them. Every later gap lasts
at least ``B`` blocks and until the PI code is back on the tracking code and
the loop has run for a block, which takes ``R + 10`` blocks after a burst at
offset ``o``. ``R`` is ``ceil(|o| / slew)`` with the loop at rest, grows
with the frequency offset and never exceeds 64. With ``B >= 3`` and
``B > R + 9`` a scan reads EYE in ``STATUS.seq_state`` for
``D + (ceil(D / B) + 1) * B`` cycles. The exact schedule is in
``doc/units/seq.rst``. A commit of slew 0 during a scan stops the offset
where it is, and the scan then waits in its gap until a later commit
restores the slew or clears the enable.

An eye scan moves the phase of the whole data path, not of a separate
sampler. The scan adds an applied offset to the tracking code on
``pi_code``. It ramps from 0 towards EYE_PI_OFFSET during a burst and back to
0 after it, by at most the slew per block (``pi_applied`` in Clock
recovery, Code generator). A block decided near a non-zero applied
offset is not locked data, so it reaches the PCS port with ``pcs_valid`` low
and, as for every invalid block, with zero data, zero flags and no marker.
The PCS then sees a gap in the stream instead of wrong symbols. No symbol is
moved, so the blocks after the gap continue the stream in their own places.

Take input block ``b`` on ``adc_sample`` in cycle ``b``, sampled under the
code of cycle ``b - 2``. Output block ``b`` is held back when any of the input
blocks ``b - T`` to ``b + 1`` was sampled under a code with a non-zero applied
offset, that is, when the applied offset was non-zero in any cycle from
``b - T - 2`` to ``b - 1``. ``T`` is 1 at 144 symbols and 3 at 16 symbols
(``ceil(35 / SYMBOLS)``). The block after covers the detector's look-ahead,
and the ``T`` blocks before cover the FFE history and the detector's warm-up.
``pcs_valid`` is then low in cycle ``b + 60``. Every other locked block keeps
``pcs_valid`` high, so a scan with EYE_PI_OFFSET zero holds back no block.

For example, a burst of 16 blocks at +40 codes with slew 8 and no frequency
offset applies a non-zero offset in 20 consecutive cycles (five to reach 40,
eleven more while the burst lasts, and four on the way back). It holds back
22 consecutive output blocks at 144 symbols and 24 at 16 symbols. A burst of
fewer than ``R`` blocks ends before the code reaches the offset, and EYE_ERR
then counts blocks sampled on the way. A one-block burst at slew 8, for
instance, is sampled about 8 codes off whatever the offset. A commit of slew
0 while the offset is applied keeps ``pcs_valid`` low until a later commit
lets the offset return.

The histograms count one symbol of the early decisions every second cycle
(symbols 0, 1, 2 and so on of successive blocks at the odd cycles) while the
lane is locked, outside eye-scan bursts and outside the hold that follows
every burst while the PI code slews back (``|pi_offset| + 8`` blocks). The
SNR takes the same blocks. A write of 1 to HIST_CTRL bit 0
starts a 256-cycle clear sweep on the edge that completes the write, and one
runs after every lane reset. HIST_CTRL bit 0 reads 1 during the sweep.
HIST_ADDR selects the bin read by HIST_DATA. A HIST_DATA read returns the
count as it stands when the read reaches the RAM, in the second or third
cycle of the access phase, and ``pready`` is high in the fourth or fifth
(two or three extra wait states). A
HIST_DATA read accepted during the sweep completes with the usual one wait
state, PSLVERR and zero data. Counts saturate at 2^32 - 1.

A timestamp capture is armed by TS_CAPTURE. The next block ``B`` on
``adc_sample`` with ``adc_valid`` high is the marked block. The marked symbol
is sample ``SYMBOLS - m`` of block ``B`` for ``m > 0`` (it becomes symbol 0 of
output block ``B + 1``) and sample 0 for ``m = 0``, and ``pcs_marker`` is high
on the output block whose symbol 0 it is. UI_COUNT is the UI count of that
sample and PI_PHASE the code in effect for block ``B``. The sampling instant
of the marked symbol, in 53.125 GBd UIs after lane reset, is
``UI_COUNT + PI_PHASE/128`` in pam4_53g and ``UI_COUNT + PI_PHASE/64`` in the
26.5625 GBd modes. STATUS.ts_valid is set and IRQ_STATUS.ts_done raised when
the capture completes, and the next TS_CAPTURE clears ts_valid. Both refer
to the latest TS_CAPTURE only, so while a later capture is armed or in
flight, ts_valid stays low and an earlier capture that completes raises no
ts_done.

The UI counter counts 53.125 GBd UIs in every mode. It is zero for the block
on ``adc_sample`` in the first cycle after the lane leaves reset, and it
advances in every cycle, whether ``adc_valid`` is high or not, by
``SYMBOLS`` at 53.125 GBd and ``2 * SYMBOLS`` at 26.5625 GBd (the rate in
effect for the block, that is ``adc_rate`` delayed by ``TS_CTRL.pi_delay``),
plus 1 (2 at the slow rate) when the code in effect has wrapped forward since
the previous cycle, or minus that when it has wrapped back.
