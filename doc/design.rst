Hamina-RX design
================

The lane is a pipeline of fixed depth with one feedback loop, the clock
recovery, closed around it. The ports and registers are in the interface
specification, and each unit's arithmetic is in ``doc/units``.

Datapath
--------

Every clock the lane takes one block of ``SYMBOLS`` samples and moves it one
stage on. Nothing ever stalls, so a block keeps its place in the stream from
the ADC port to the PCS port, and a small sideband (valid, configuration
epoch, timestamp marker, detect setting) travels beside it.

::

    adc_sample -> tiadc -> ffe -> mlse early DFE -> pd -> lf -> pi_code
                    |      ^  |         |     \-> lvl (errors, targets) -> adapt (taps)
                    |      |  |         \-> delay / Viterbi -> out -> pcs_*
                  trims    taps (adapt)        mon observes y, decisions, errors, pcs_*
                                               seq controls gears, freezes and lock

======  ==============  ===============================================================
Stage   Unit            What happens
======  ==============  ===============================================================
s1      ``hrx_tiadc``   per-slice offset and gain correction, straight from the port
s2-s3   ``hrx_ffe``     24-tap FFE, 7x9 products into one carry-save sum, round to 8 bits
s4      ``hrx_mlse``    loop-unrolled 1-tap DFE with speculative error signs
s5      ``hrx_pd``      Mueller-Muller terms reduced to carry-save form
s5      ``hrx_lvl``     errors and target adaptation, the target table for s4
s6      ``hrx_lf``      final detector addition, PI filter, frequency integrator
s7      ``hrx_lf``      PI code generator with slew limit and wrap
s5-s53  ``hrx_mlse``    Viterbi engines, one trellis step per stage (mlse blocks only)
s56     ``hrx_mlse``    final decisions, 52 cycles after the early ones
s57-60  ``hrx_out``     precode inversion, Gray decode, NRZ packing, PCS registers
======  ==============  ===============================================================

The final decisions come 52 cycles after the early ones because that is what
the Viterbi engines need (a cycle for the next block's look-ahead, 12 warm-up,
24 decided and 12 look-ahead steps at one add-compare-select per stage, and
the best-state select), plus one pad register and the final select by the
block's detect setting. The reduced build's engines have 32 steps, so it pads
with 17 registers and keeps the same 52. The FFE adaptation engine (``hrx_adapt``) and the
monitor (``hrx_mon``) sit off the data path. The engine writes the FFE's
staged coefficient bank once a round of 32 cycles, and the monitor reads the
FFE output, the decisions, the errors and the PCS port.
In dfe1 mode the early decisions ride a delay line of the same length, and
in slicer mode the decisions of a plain slicer on the level means, taken at
s4 beside the early ones, so the PCS sees the same latency whatever the
detector. That makes LATENCY_UI a constant of the mode and the main position.

The CDR, the level adaptation and the lock monitor always work from the early
decisions, which come from the 1-tap DFE on the per-branch targets in every
detect setting. They see a block 4 cycles after the ADC, which is what keeps the
clock-recovery loop short.

Configuration epochs
--------------------

Software writes shadow registers and then COMMIT. The register file loads the
active bank and toggles the epoch bit on one edge, and the next block at the
ADC port is the first of the new epoch. Every unit keeps a copy of the fields
it uses in an ``hrx_cfg_copy`` and reloads it on the edge that captures the
first block of the new epoch, so each block meets exactly one bank on its
whole way through. We hold a second commit until the first has reached the
PCS port, which is what makes the copies safe to load from one shared active
bank.

Clock-recovery loop
-------------------

The tracking target (0.06 UI peak under 0.2 UIpp jitter at 2 MHz plus
200 ppm) is set by the loop delay, so the register stages of the loop are
fixed.

==============================================  ===============
Segment                                         Register stages
==============================================  ===============
``pi_code`` to the ADC samples (analog)         2
TI-ADC correction, straight from the port       1
FFE                                             2
early DFE with speculative error signs          1
detector terms in carry-save form               1
loop filter with the detector's final addition  1
PI code generator                               1
whole loop                                      9
==============================================  ===============

Three things add up to the tracking error. The PI code moves once per block,
so at 200 ppm the phase ramps by 0.0288 UI inside every block, a sawtooth of
+/-0.0144 UI that no loop removes. PI rounding adds about 0.004 UI and loop
dither a little more. The rest is the jitter the loop cannot follow through
9 cycles of delay, about 0.039 UI at 45 degrees of phase margin. 200 ppm is
3.7 codes per block and the 2 MHz jitter slope adds 0.44, so the slew limit
must allow at least 5 codes per update in tracking. In the 26.5625 GBd modes
the same 9 cycles last 49 ns, which alone costs about 0.06 UI, so the figure
there is measured and reported but the loop is not built to meet 0.06 UI.
The model's loop analysis (``doc/model.rst``) carries all three parts and
sets the default gains.

Those gains hold near 25 dB. The detector's error signs saturate once the
phase error moves the equalized error by more than the noise, so near the
quantization alone its output swings from about -260 to +260 within
0.01 UI of lock and the loop dithers by its largest proportional step, a
code per block. In TRACK in pam4_53g the filter therefore bounds the block
total to +/-128 (16 at 16 symbols), which halves that step and leaves the
small-signal gain near 25 dB alone. The clock-recovery document (Tracking
bound) gives the rule and the model's figures across the SNR range.

The same delay limits how far the proportional path can pull. The
detector's average output peaks at a few hundred per block, so at the
default gain the proportional step holds only about one code per block
(54 ppm), while 200 ppm needs 3.7. Frequency acquisition therefore cannot
rest on the PI filter alone. In the FREQ gear a rotational frequency
detector in ``hrx_lf`` (its submodule ``hrx_lf_fd``) watches which lobe of
the detector's S-curve each block falls on, steps the frequency integrator
by about 27 ppm on every slip through the lock point, and kicks the phase
by a quarter UI (an eighth in pam4_26g) when it sits in the dead zone
between the lobes. The
nrz_26g S-curve has no dead zone, so there FREQ opens the loop and the
detector steps by the rate at which the phase slips, and PHASE leaves the
integrator alone while a block pair sits in a lobe, until the levels start
to adapt. The TRACK gear is
untouched by it. ``doc/units/cdr.rst`` gives the rules and the model's
pull-in results.

Segment                                          Cycles after s1
===============================================  ==========================
block at s1, gain and skew statistics            0
errors of that block on ``lvl_tiadc_err_s5``     4
offset block sums, window sums, offset errors    5, 6 and 7
trims and residuals updated                      7 (on the closing edge)
first block corrected with the new residuals     8
===============================================  ==========================
=======
The branch targets must not take part in tracking. Their post-cursor term
settles within tens of blocks at the climb's rate, and in lock it would
follow any phase lag the loop holds and cancel the half of the detector that
looks at the post-cursor. That left too little of the detector to follow
the fastest ramp of the operating conditions at 26.5625 GBd and 144 symbols.
Once the lane is locked we therefore adapt the branches on one block in 256,
while the levels keep their rate (hrx_lvl: levels and branch targets, Branch
rate in lock). This costs jitter tracking at 26.5625 GBd, where the loop's
crossover lies near 2 MHz and the fast targets had given the detector some
phase lead there.

TI-ADC offset loop
------------------

The per-slice offset of the TI-ADC is calibrated against the early
decisions rather than from the sample mean, because a pattern whose symbols
are unbalanced within a slice (precoded PRBS7, for one) would otherwise be
taken for a slice offset, and the lock point walks with it. ``hrx_lvl``
already forms the error of every early decision against its branch target
for the tap adaptation, and the same register (``lvl_adapt_err_s5``) is
wired back to ``hrx_tiadc`` as ``lvl_tiadc_err_s5``. Each error is charged
to the ADC slice of the sample that the FFE main tap weighted for that
symbol. The rule, the step size and why the FFE's mixing of slices leaves
the loop stable are in the unit's own document (hrx_tiadc: TI-ADC
correction, Updates).

The errors are not on the clock-recovery loop and add no stage to it. The
path back takes 8 cycles, while a window takes at least 16, so the window
sets the speed of the loop.

Precision
---------

Each width was chosen in the reference model by analysis, with narrow
products summed into wider accumulators, and the results are in
``doc/model.rst``. In short, the FFE multiplies 7-bit samples by 9-bit taps
(1.0 is 128) and sums 24 products in a 21-bit carry-save tree, then shifts
by 6 with round-half-up and saturates to 8 bits, so the FFE output LSB is
half an ADC LSB. Targets and thresholds carry two more fraction bits than
the FFE output, which keeps threshold midpoints exact. The phase detector's
block sum fits 13 bits in carry-save form.

Resets
------

Each reset pin goes through its own ``hrx_reset_sync``. A pin that falls
alone is synchronized, the other domain stops loading from this one for a
cycle (no commit load, no event capture), and then the domain's clear is
driven from a flop. This keeps every reset edge on a timed path, and the
domain that keeps running never sees an asynchronous change. Both pins low
together clear everything at once, which is the power-up case.
