Reference model
===============

The reference model is a Python package in ``dv/model`` (NumPy and SciPy).
It generates the channel pulse responses that the closed-loop testbench
samples, open-loop ADC sample vectors, and bit-exact expected values for the
unit tests. It is written from the unit documents and the interface
specification only. Every file it writes starts with a comment line naming
``make model`` and the script, and the output is deterministic (fixed seeds).

.. code-block:: sh

   make model                     # all default cases, about two minutes
   make model CH=long SNR=21      # ADC vectors for one channel and SNR

``make model`` writes the channel files, the ADC vectors (all three channels
at 25 dB unless ``CH`` and ``SNR`` are given), the unit vectors at both block
sizes, and ``dv/tests/cases/model_report.txt`` with the float-twin, precision
and loop figures quoted below.

Channels
--------

We model three reaches. Each is a lossy line, a 3-tap transmitter FIR, a
CTLE and a receiver front end. The line loss in dB at frequency ``f`` is
``L * (0.3 * sqrt(f/fN) + 0.7 * f/fN)`` with ``fN = 26.5625 GHz`` and its
phase is minimum phase (folded real cepstrum). The CTLE has a zero below its
first pole at ``fN`` by the peaking, and a second pole at ``2.5 fN``. The
front end is a 4th-order Bessel low-pass at ``0.75 * 53.125 GHz``. The
transmitter holds each symbol for one UI through its FIR.

.. list-table::
   :header-rows: 1

   * - Channel
     - Loss at Nyquist
     - Transmitter FIR (pre, main, post)
     - CTLE peaking
   * - short
     - 10 dB
     - -0.05, 0.85, -0.10
     - 3 dB
   * - mid
     - 20 dB
     - -0.10, 0.75, -0.15
     - 8 dB
   * - long
     - 30 dB
     - -0.125, 0.70, -0.175
     - 12 dB

The transmitter compresses the outer levels by 4 %, so the levels sent are
-2.88, -1, +1 and +2.88. The cursor is the sampling phase at which a 24-tap
MMSE FFE with main position 4 reaches the lowest error, searched over
+/-0.5 UI around the pulse peak in 1/64 UI steps. The pulse is scaled so that
the received signal at the cursor phase, for random PAM4 data, exceeds 60 ADC
LSBs in magnitude with a probability of 1e-5.

Pulse file format
~~~~~~~~~~~~~~~~~

``dv/tests/cases/channel/<name>.txt`` (``short``, ``mid``, ``long``) is text.
The files ``<name>_26g.txt`` hold the same channels at 26.5625 GBd, where the
transmitter holds a symbol for one UI of that rate and every UI in the file
(``ui_steps``, ``cursor``, the span) is a 26.5625 GBd UI.
Lines that begin with ``#`` are header lines of the form ``# key value ...``
and every other line is one sample of the pulse response, in ADC LSBs per
unit of transmitted level.

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``format``
     - ``hrx_pulse 1``
   * - ``channel``
     - channel name
   * - ``baud``
     - symbol rate in Bd (5.3125e+10 or 2.65625e+10)
   * - ``loss_db``
     - line loss at Nyquist
   * - ``ui_steps``
     - samples per UI (128)
   * - ``samples``
     - number of samples (5120, that is 40 UI)
   * - ``cursor``
     - index of the main cursor (1024, 8 UI after the first sample)
   * - ``levels``
     - the four transmitted levels for symbols 0 to 3
   * - ``signal_power``
     - mean square of the received signal at the cursor phase, in LSB^2

A symbol sent at UI ``n`` with level ``levels[a]`` adds
``levels[a] * pulse[cursor + 128 * (t - n)]`` to the signal at time ``t``
(in UIs), and nothing outside the 40 UI span. Sampling symbol ``n`` at its
cursor means ``t = n``. Noise for a given SNR (in dB) is white Gaussian with
variance ``signal_power / 10^(SNR/10)``, added before the ADC. The ADC model
rounds to the nearest integer (halves away from zero) and saturates to
-64..63.

Programmed taps
~~~~~~~~~~~~~~~

``dv/tests/cases/channel/<name>_taps.txt`` (and ``<name>_26g_taps.txt``)
holds, for every main position ``m`` from 0 to 23, one line ``m tap0 tap1 ... tap23`` in decimal, with the
coefficient being the value divided by 128. ``tap[m]`` is the FFE_MAIN value,
``tap[m-1]`` the FFE_PRE1 value (absent for ``m = 0``) and the other 22 go
to FFE_TAP. The taps are the MMSE solution at the cursor phase for a
full-response target of 32 FFE output LSBs per unit level (the reset targets
of +/-32 and +/-96 LSBs), at 25 dB SNR plus the ADC quantization noise,
rounded to integers and saturated to -256..255.

ADC vectors
-----------

``dv/tests/cases/adc/<channel>_snr<SNR>_s<SYMBOLS>.vec`` holds open-loop ADC
blocks at the cursor phase with random PAM4 data, white noise at the given
SNR, 7-bit quantization as above, and a fixed slice mismatch (per slice, an
offset of 0.5 LSB rms, a gain error of 1 % rms and a skew of 0.004 UI rms,
seed 1005). Each line is one block with two hex tokens, ``adc_sample``
packed as on the port (element 0 in the LSBs) and the transmitted symbols
(2 bits each, same order). There are 200 blocks at 144 symbols and 400 at 16
symbols, with 48 and 16 slices.

Unit vectors
------------

Each unit model is a cycle model written from its unit document. The
configuration reset values are read from ``HRX_CFG_DEFAULT`` in
``rtl/common/hrx_pkg.sv`` at run time, so the vectors follow the package. A call
returns the outputs seen in a cycle and then applies that cycle's clock
edge, so row 0 of a vector file is the first cycle after reset release and
holds the reset values of the registered outputs. Files follow the unit-test
format (``# columns:`` names the ports, inputs first). A ``# widths:`` line
gives each column's width in bits so the testbench can check it against the
port. An output is ``-`` where the unit document calls it undefined, for
example ``mlse_pd_dec_s4`` in cycle 0 and ``mlse_out_dec_s56`` in cycles 0
to 52. Structs are packed as in ``hrx_pkg`` (first field in the MSBs) and
arrays with element 0 in the LSBs.

Every case exists as ``<case>_s144.vec`` and ``<case>_s16.vec`` (ADC_SLICES
48 and 16). ``hrx_seq`` does not depend on ``SYMBOLS``, so its two files are
the same.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cases
   * - ``hrx_tiadc``
     - ``default`` (mismatched short channel, fast steps, skew on, an invalid
       gap), ``residual`` (integrators past the trim range, enables and
       ``tiadc_adapt`` toggled by commits), ``saturate`` (full-scale inputs)
   * - ``hrx_ffe``
     - ``default`` (mid channel, programmed taps), ``main_pos`` (long channel,
       commits to positions 4, 0, 23, 1 and 9 under traffic, detect values and
       invalid blocks), ``swap`` (bank swaps, back to back and across
       commits), ``saturate`` (full-scale samples, extreme taps)
   * - ``hrx_mlse``
     - ``default`` (reset table), ``dfe_post`` (post-cursor table that drifts
       every 10 cycles, margin commits 0, 255 and 20), ``slicer_nrz``
       (slicer table, then NRZ thresholds), ``extreme`` (full-scale samples,
       unordered and saturated tables, exact threshold hits)
   * - ``hrx_lvl``
     - ``default`` (levels, then branch targets, a sparse hang-over),
       ``commits`` (slicer form, reload with adaptation off, NRZ restart,
       main-position restart, eye freeze), ``saturate`` (step size 0 at full
       scale). The decisions come from the early-DFE model closed around the
       ``hrx_lvl`` model.
   * - ``hrx_pd``
     - ``default``, ``masks`` (masks 0xFFFF, 0, 0x1248 and 0x8421, single-level
       blocks), ``nrz``
   * - ``hrx_lf``
     - ``track``, ``gears`` (all gears, holds, extreme shifts, slew 1 to 15,
       ``min_trans`` 0 and 255), ``saturate`` (frequency integrator at both
       limits, slew 0), ``eye`` (offsets -40, 63 and -64 through the clamp),
       ``acquire`` (frequency-detector slips, kicks and holds in the FREQ gear),
       ``acquire_nrz`` (NRZ slip-rate steps with shorter, equal and longer
       periods, the 255 hold, rises outside FREQ, across mode commits)
   * - ``hrx_out``
     - ``default``, ``precode_gray`` (precode and Gray commits, lock and valid
       gaps), ``mode_switch`` (NRZ and 26.5625 GBd modes, main positions 0, 23
       and 1, ``ts_pi_delay`` 5 and 0), ``ts_wrap`` (forward and backward
       wraps at both rates), ``ts_rearm`` and ``ts_every`` (arms every third
       cycle and every cycle), ``ts_collide`` (arms that meet a marker or a
       capture in flight)
   * - ``hrx_seq``
     - ``default`` (reset timers), ``climb_eye`` (climb, eye scan, a scan ended
       by a commit, loss of lock), ``flap_restart`` (signal-detect and
       ``adc_valid`` drops, restarts, watchdog 0), ``detect_timeout``
       (``DETECT`` runs out of windows, then locks)

Float twin
----------

The float twin filters the same ADC samples with the same integer taps and
no rounding. Over 400 blocks of 144 symbols per channel at 25 dB (main
position 4, programmed taps) the fixed-point FFE stays within 0.500 LSB of
it, the rounding bound, and no output saturates. Against the unquantized
MMSE coefficients the largest difference is 3.3 LSB, which is the tap
quantization measured below (``make model``).

Stage precision
---------------

``dv/model/precision.py`` works out each width from bounds or from the
channel model and compares it with ``hrx_pkg`` and the unit documents. No
width falls short. All figures come from ``make model``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Needed
     - Given
     - Basis
   * - TI-ADC correction accumulator
     - 20 bits
     - 21 bits
     - extremes of ``x``, the residuals and the rounding constant
   * - FFE product, 7 x 9 bits
     - 16 bits
     - 16 bits
     - -64 x -256 = 16384
   * - FFE sum of 24 products and rounding
     - 20 bits
     - ``HRX_FFE_SUM_W`` = 21
     - 24 x 16384 + 32
   * - FFE taps
     - 9 bits
     - ``HRX_TAP_W`` = 9
     - slicer SNR loss on long at 25 dB against float taps: 0.88 dB at 7
       bits, 0.25 dB at 8, 0.08 dB at 9, 0.01 dB at 10
   * - FFE output
     - 8 bits
     - ``HRX_Y_W`` = 8
     - rounding loss below 0.01 dB, saturation rate 3.5e-5 on long at 21 dB
   * - Targets and thresholds
     - 10 bits, 2 fraction bits
     - ``HRX_TGT_W`` = 10
     - must span the 8-bit output, threshold step 1/8 LSB against a noise of
       4 to 8 LSB rms
   * - Error ``4y - t``
     - 11 bits
     - ``HRX_ERR_W`` = 11
     - -1023 to 1020
   * - Phase-detector total and count
     - 11 and 8 bits
     - ``HRX_PD_W`` = 13, ``HRX_PD_CNT_W`` = 9
     - 144 terms of at most 6
   * - Frequency integrator
     - 24 bits
     - ``HRX_FREQ_W`` = 24
     - 200 ppm plus the jitter slope is 4.13 codes per block, with 20
       fraction bits
   * - Branch metric (Viterbi, later)
     - 8 bits
     - not yet in the package
     - ``min(|e| >> 4, 15)^2`` differs from a float Viterbi on 0 of 40,028
       symbols on long at 21 dB with a 1 + 0.5D target. At 6 bits 1 to 6
       symbols differ.
   * - Path metric (Viterbi, later)
     - 9 bits
     - not yet in the package
     - modulo, the spread of a fully connected 4-state trellis is at most one
       branch metric

Clock-recovery loop
-------------------

``dv/model/loop.py`` measures the phase detector and then runs the loop in
time. The detector curve (mean block total against a fixed sampling offset,
in 1/128 UI steps) comes from the mid channel with ADC noise and
quantization, the programmed FFE taps at main position 4, slicer decisions
against the ideal targets and the default mask 0x7BDE. ``Kd`` is its slope
at the lock point and the detector noise is the standard deviation of the
block total there. The loop model then uses that curve with Gaussian
detector noise, the exact filter arithmetic of ``hrx_lf`` (20 fraction bits,
power-of-two shifts, saturating integrator), integer PI codes with slew 8,
the 9-cycle delay, and a phase that moves within every block, so the
200 ppm ramp shows as the in-block sawtooth. The input is 200 ppm plus
0.2 UIpp sinusoidal jitter at 2 MHz, both in UIs of the mode. The error is
taken per sample over 20,000 blocks after 6,000 blocks of settling, about
its mean (the lock point).

The detector gain is far higher than the 700 per UI that the earlier reset
value ``kp`` = 6 was chosen for, and it grows with SNR because the sign of
the error gets sharper as the noise falls. At ``kp`` = 6 the pam4_53g loop
is unstable. The reset gains in ``hrx_pkg`` are now ``kp`` = 8 and
``ki`` = 16, which the analysis confirms.

.. list-table::
   :header-rows: 1

   * - Mode (mid, 25 dB)
     - ``Kd`` per UI
     - Gains
     - ``Kp``
     - Peak error
   * - pam4_53g
     - 3897
     - kp 6, ki 14
     - 0.476
     - unstable
   * - pam4_53g
     - 3897
     - kp 8, ki 16 (reset)
     - 0.119
     - 0.064 UI
   * - pam4_26g
     - 2158
     - kp 8, ki 16 (reset)
     - 0.066
     - 0.154 UI
   * - pam4_26g
     - 2158
     - kp 7, ki 16
     - 0.132
     - 0.117 UI
   * - nrz_26g
     - 2513
     - kp 8, ki 16 (reset)
     - 0.077
     - 0.151 UI
   * - nrz_26g
     - 2513
     - kp 7, ki 16
     - 0.153
     - 0.114 UI

In pam4_53g ``Kd`` is 2714 per UI at 21 dB and 6579 at 30 dB. A sweep at
25 dB gives the peak error below (``make model``). ``kp`` = 8 is the only
usable proportional shift, because at 7 the loop rings and at 9 it is too
slow for the jitter.

.. list-table::
   :header-rows: 1

   * - kp
     - ki = kp + 5
     - kp + 6
     - kp + 7
     - kp + 8
     - kp + 9
   * - 7
     - 0.140
     - 0.133
     - 0.127
     - 0.131
     - 0.128
   * - 8
     - 0.059
     - 0.067
     - 0.064
     - 0.064
     - 0.065
   * - 9
     - unstable
     - 0.136
     - 0.111
     - 0.102
     - 0.098

At the reset gains the error splits as 0.033 UI from 200 ppm alone (the
sawtooth, PI rounding and dither), 0.051 UI from the jitter alone, and
0.016 UI with neither (rounding and dither). Across SNR the peak is
0.082 UI at 21 dB and 0.067 UI at 30 dB. ``ki`` = 13 gives 0.059 UI at
25 dB but rings at 30 dB, so we keep ``ki`` = 16.

The 0.06 UI target is therefore missed by a few thousandths of a UI at
25 dB and by about 0.02 UI at 21 dB, so the tracking test should state its
SNR, and the loop has no gain setting with margin left. In the
26.5625 GBd modes ``kp`` = 7 is better (0.12 UI against 0.15 UI at 8), which
firmware can set per mode.

Lock-monitor thresholds
-----------------------

``dv/model/lockmon.py`` chooses the reset values of ``seq.lock_err_mag`` and
``seq.lock_limit``. It runs the ADC model, the FFE with the programmed taps at
main position 4, the early DFE and the ``hrx_lvl`` errors block by block, with
the level and branch-target adaptation running at the reset step sizes as in
``LOCKED``. The sampling phase is set per sample, so a fixed offset and a
frequency offset (a phase ramp that slips through whole UIs) use the same
code. The slice mismatch of the ADC vectors stays uncorrected and the FFE taps
are not re-adapted at an offset phase. Each run settles for 57,600 symbols and
then counts, per window of 64 blocks, the symbols with ``|e_k| > 4 m`` for
every ``m`` from 0 to 64. The lock point is the detector's zero crossing from
the loop model, within 0.003 UI of the cursor on every channel. Offsets below
are from that point, and the bit error rate is that of the Gray-decoded
decisions.

The earlier values (``err_mag`` 48, ``limit`` 64) cannot work. A decision
error on an interior level is at most half the level spacing, 32 LSBs, so only
outer-level overshoot reaches 48. In the model no bad window at 144 symbols
holds more than 128 such symbols out of 9,216 and only 3 % of them exceed the
limit of 64. At 16 symbols none does.

A useful magnitude lies below half the spacing, where the count becomes a
pseudo-error count of the symbols that land near a decision threshold. The
table gives the window counts at ``err_mag`` = 18 (``make model``). Good rows
include a static offset of 0.08 UI, the loop's peak tracking error at 21 dB,
held for a whole window.

.. list-table::
   :header-rows: 1

   * - Case
     - Bit error rate
     - Count, 144 symbols, 64 blocks
     - Count, 16 symbols, 512 blocks
   * - long 21 dB, lock point
     - 3.6e-5 to 1.1e-4
     - 217 to 279
     - 209 to 235
   * - long 21 dB, -0.08 and +0.08 UI
     - 2.6e-4 to 4.4e-4
     - 332 to 539
     - 302 to 448
   * - mid 25 dB, 0 and +/-0.08 UI
     - 0
     - 0 to 19
     - 1 to 16
   * - short 30 dB, 0 and +/-0.08 UI
     - 0
     - 0
     - 0
   * - long 20 dB, +0.08 UI (margin only)
     - 1.0e-3 to 1.1e-3
     - 692 to 753
     - 619 to 690
   * - short 30 dB, +0.25 UI
     - 3.4e-4 to 6.3e-4
     - 1683 to 1914
     - 1669 to 1790
   * - mid 25 dB, +0.25 UI
     - 5.3e-3 to 8.4e-3
     - 1993 to 2236
     - 1948 to 2047
   * - -0.25 UI (mid, long) and +0.25 UI (long)
     - 0.065 to 0.11
     - 2049 to 3422
     - 2325 to 3048
   * - +/-0.375 and +0.5 UI, every channel
     - 0.16 to 0.39
     - 1722 to 3468
     - 1742 to 3141
   * - slips of 200, 1000 and 5000 ppm, every channel
     - 0.09 to 0.12
     - 1867 to 3035
     - 1561 to 2582
   * - short 30 dB, -0.25 UI
     - 3.6e-5 to 4.6e-5
     - 0 to 263
     - 0 to 133

We therefore propose ``err_mag`` = 18 and ``limit`` = 960 with the window
left at 2^6 blocks. At 144 symbols every correctly locked window stays at
least 1.78 times below the limit and every window 0.25 UI or more off, or
slipping, lies at least 1.75 times above it, except on the short channel
0.25 UI early. There the eye is still open, the bits are nearly all right
and the counts overlap those of the long channel at its lock point, so no
error count can tell the two apart. At -0.375 UI the same channel fails
every window. Long at 20 dB with the 0.08 UI offset still passes. A larger
magnitude moves the short-channel +0.25 UI case below the good ones (at 22
the margin shrinks to 1.18, at 24 the two overlap) and a smaller one brings
the good counts up faster than the bad ones (1.51 at 16).

One pair cannot serve both builds at the same window. A window of 2^6 blocks
holds 9,216 symbols at 144 symbols per block but only 1,024 at 16, so the
limit would have to fall between the largest good count of the first and the
smallest bad count of the second, and no magnitude from 0 to 64 gives even
1.5 times margin on both sides. At 16 symbols a 64-block window also spans
only 0.2 UI of a 200 ppm slip, so windows near the lock point pass. The
monitor should count over a fixed number of symbols rather than blocks. With
``LOCK_CTRL.window`` = 9 in the 16-symbol build (8,192 symbols) the same
``err_mag`` and ``limit`` fail every bad window, slips included, except the
short channel's 0.25 UI early case, and pass every good one, with the good counts 2.14 times below the limit and the bad
ones 1.63 times above it (last column).

The analysis adds about 100 s to ``make model`` and its figures are the
``lockmon`` lines of ``model_report.txt``.
