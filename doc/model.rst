Reference model
===============

The reference model is a Python package in ``dv/model`` (NumPy and SciPy).
It generates the channel pulse responses that the closed-loop testbench
samples, open-loop ADC sample vectors, and bit-exact expected values for the
unit tests. It is written from the unit documents and the interface
specification only. Every file it writes starts with a comment line naming
``make model`` and the script, and the output is deterministic (fixed seeds).

.. code-block:: sh

   make model                     # all default cases
   make model CH=long SNR=21      # ADC vectors for one channel and SNR
   python3 dv/model/hrx_model.py --unit tiadc   # one unit's vectors alone

``make model`` writes the channel files, the ADC vectors (all three channels
at 25 dB unless ``CH`` and ``SNR`` are given), the unit vectors at both block
sizes, and ``dv/tests/cases/model_report.txt`` with the float-twin, precision
and loop figures quoted below. With ``--unit`` (``cdr`` holds ``hrx_pd``
and ``hrx_lf``) the script writes only that unit's vectors, the same files
that ``make model`` writes for it.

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

Clean channel
~~~~~~~~~~~~~

The clean channel is the high-SNR end of the lane's range, where the reach
channels cannot go because their residual ISI alone keeps the FFE output
near 20 dB. Its pulse is a raised cosine with a roll-off of 0.6 plus a copy
one UI later at 0.2 of the cursor, so sampled at the cursor it has exactly
two nonzero UI samples, the cursor and a first post-cursor of 0.2. The
levels are not compressed and the scale is fixed at 16 ADC LSBs per unit
level, so the levels land at +/-16 and +/-48 LSB. The received signal at the cursor
phase peaks at 57.6 LSB, inside the ADC's range of -64 to 63. The signal power at the cursor is 1,331.2 LSB^2. Noise of 0.25 LSB rms
(``SNR=43.28`` in the testbench) therefore gives 43.3 dB before the ADC and
39.6 dB with the quantization.

.. list-table::
   :header-rows: 1

   * - Channel
     - Pulse
     - Levels
     - Cursor, first post-cursor
   * - clean
     - raised cosine, roll-off 0.6
     - -3, -1, +1, +3 at 16 LSB each
     - 16 LSB, 3.2 LSB

The channel is written at both rates with the same pulse in the UI of each
(``clean.txt`` and ``clean_26g.txt``), so the levels, the post-cursor of 0.2
and the signal power are the same in every mode. The pulse that the
testbench would derive from the 53.125 GBd file, as it does for a channel
without a ``_26g`` file, has a cursor of 20.3 LSB and almost no
post-cursor, and the outer levels come near the ADC's rails.

Pulse file format
~~~~~~~~~~~~~~~~~

``dv/tests/cases/channel/<name>.txt`` (``short``, ``mid``, ``long``,
``clean``) is text.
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
     - line loss at Nyquist (reach channels)
   * - ``rolloff``, ``post1``
     - raised-cosine roll-off and first post-cursor against the cursor (clean
       channel)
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
rounded to integers and saturated to -256..255. The clean channel's taps are
its zero-forcing inverse instead, ``128 * (-0.2)^k`` rounded for ``k`` taps
after the main one. At main position 4 that is FFE_MAIN 128 and FFE_TAP[5..7]
-26, 5 and -1, with every other tap zero, which is also the MMSE solution at
high SNR.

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
48 and 16). ``hrx_seq`` does not depend on ``SYMBOLS``, so its two files
differ only in their header, except in ``eye_short``, where the ``hrx_lf``
model of each size gives ``lf_seq_eye_hold_s7``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cases
   * - ``hrx_tiadc``
     - ``default`` (mismatched short channel, fast steps, skew on, an invalid
       gap), ``residual`` (integrators past the trim range, enables and
       ``tiadc_adapt`` toggled by commits, main position moved to 9 and 0),
       ``saturate`` (full-scale inputs and errors). The errors on
       ``lvl_tiadc_err_s5`` are 8 quarter LSBs for every LSB of slice offset
       that the offset integrator of a twin of the unit has not yet taken,
       charged through the main position, plus noise, so the offset loop
       closes as on the lane
   * - ``hrx_ffe``
     - ``default`` (mid channel, programmed taps), ``main_pos`` (long channel,
       commits to positions 4, 0, 23, 1 and 9 under traffic, detect values and
       invalid blocks), ``swap`` (bank swaps, back to back and across
       commits), ``saturate`` (full-scale samples, extreme taps), ``reload``
       (commits that keep the bank, such as a new first precursor or the same
       FFE_TAP values again, and commits that reload it, by new FFE_TAP values,
       ``ffe_en`` off, a mode change and a new main position, with swaps in
       and next to the reload cycles), ``preset`` (no free tap programmed:
       new main values that reload the post-cursor preset, ignored entries
       at ``m`` and ``m - 1``, the 26.5625 GBd preset, ``ffe_en`` off and on,
       one programmed tap and back to none, main positions 22, 23 and 0),
       ``seq_reload`` (the sequencer's reload in single cycles and a run,
       swaps in and next to reload cycles, reloads in the load cycles of
       commits that keep the bank and of commits that reload it, and the
       preset reloaded after swaps moved the bank)
   * - ``hrx_mlse``
     - ``default`` (reset table), ``dfe_post`` (post-cursor table that drifts
       every 10 cycles, margin commits 0, 255 and 20), ``slicer_nrz``
       (slicer forms, then an NRZ commit), ``extreme`` (full-scale samples,
       unordered and saturated tables, exact threshold hits, forms that
       differ), ``tables_commits`` (commits of DETECT through all three
       settings and of MODE to pam4_26g, nrz_26g and back, the sideband
       detect changing with the epoch, so each block is sliced in its own
       form), ``vit_long``
       (mlse blocks of long-channel traffic at 16 dB, branch targets that
       move every cycle, invalid gaps), ``vit_epochs`` (commits of
       ``lowconf_margin`` 0, 8, 255, 20, 62, 63 and 1 and of DETECT between
       dfe1, mlse and slicer under traffic at 18 dB, gaps next to epoch
       edges), ``vit_nrz`` (nrz_26g mlse blocks at 6 dB, margins 255 and 0,
       ``test_mode`` high for a stretch), ``vit_nrz_mid`` (nrz_26g mlse
       blocks with samples near the midpoint, which the PAM4 metric scale
       would saturate), ``vit_heavy`` (a post-cursor of 0.7
       in heavy noise, so that the trellis and the DFE often disagree,
       margins 8 and 3), ``vit_fullscale`` (10,000 blocks at
       16 symbols and 1,000 at 144 of rails held at +127 and -128,
       alternating extremes and rail-heavy samples, reset and trellis
       tables, margins 8, 255 and 0). The ``vit_`` files write ``-`` for an
       input equal to the line above, which the replay leaves as it is.
   * - ``hrx_lvl``
     - ``default`` (levels, then branch targets, a sparse hang-over),
       ``commits`` (DETECT slicer, reload with adaptation off, NRZ restart,
       main-position restart, eye freeze), ``saturate`` (step size 0 at full
       scale), ``tables`` (DETECT and MODE commits under traffic, and commits
       with only ``lvl_en`` or only ``tgt_en`` off, which do not reload),
       ``seq_reload`` (the sequencer's reload while the targets adapt and
       while they hold, in the cycles where a commit of new LVL_TARGET values
       is at s4 and at s5), ``lock_rate`` (lock high over more than two counts
       of 256 ready blocks, low and high again, with invalid and sparse blocks
       and an eye burst while locked), ``margin_check`` (samples spread over
       the thresholds and their margins with the targets frozen at the reset
       table, at targets whose gaps differ by branch, and in nrz_26g at those
       targets and with the outer targets crossed, where no sample is near). The
       decisions come from the early-DFE model closed around the ``hrx_lvl``
       model, which picks the form of each block from its detect field and
       mode. All four forms, the register view and ``lvl_adapt_err_s5`` are
       compared.
   * - ``hrx_adapt``
     - ``lms`` (long channel from the post-cursor preset, coarse then fine gear,
       ``decim`` 4, an invalid gap), ``sign_sign`` (sign-sign LMS, leakage 6
       and 15, ``decim`` 3, 8, 15 and 5, a load in the middle of a round),
       ``freeze`` (mid channel, ``ffe_adapt`` low, ``eye_active``, the sparse
       flag, ``ffe_en`` off and on again, invalid blocks and a 50-block run of
       one level that fails the occupancy test), ``saturate`` (step shift 0
       against full-scale samples until both rails hold, then commits that
       reload or keep the taps, among them a reload in phase 31 and main
       positions 0, 9 and 23), ``seq_reload`` (a run of reload cycles with the
       adaptation held, as after a fall, then reloads into live rounds in
       phases 0, 12 and 31 and in the load cycles of commits that bring new
       taps, keep them, or bring the preset back). The inputs come from the
       FFE, early-DFE and
       ``hrx_lvl`` models closed around the ``hrx_adapt`` model, so the FFE
       applies every swap the engine requests.
   * - ``hrx_pd``
     - ``default``, ``masks`` (masks 0xFFFF, 0, 0x1248 and 0x8421, single-level
       blocks), ``nrz``
   * - ``hrx_lf``
     - ``track``, ``gears`` (all gears, holds, extreme shifts, slew 1 to 15,
       ``min_trans`` 0 and 255), ``saturate`` (frequency integrator at both
       limits, slew 0, the sequencer's clear after a timeout at the high rail
       and on the way down), ``eye`` (offsets -40, 63 and -64 through the
       clamp), ``eye_wrap`` (offsets at the ends of the range with the phase
       running),
       ``acquire`` (frequency-detector slips, kicks and holds in the FREQ gear,
       the ``pam4_26g`` integral path and kick across rate commits, and slips
       found by the gap test in ``pam4_26g`` only),
       ``acquire_nrz`` (NRZ slip-rate steps with shorter, equal and longer
       periods, the 255 hold, rises outside FREQ, across mode commits, and
       the lobe hold of PHASE with pairs on either side of the class
       threshold, and its end once the levels adapt, steps run into the
       bound and the shorter period after the cut, and a turn with a short
       LATE side inside a long period),
       ``eye_short`` and ``eye_long_return`` (the scans of the ``hrx_seq``
       cases of those names, with the controls from the sequencer model)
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
       (``DETECT`` runs out of windows, then locks), ``detect_settle`` (a
       clean lock, then a bad ``DETECT`` window that holds the next lock
       until ``TA`` blocks after it), ``eye_schedule`` (scans
       with dwell and burst of 0, one-block bursts and gaps, burst and dwell
       commits during a scan, a scan ended in its leading gap), ``eye_hold``
       (a loop hold longer than the gaps, a hold in the leading gap, loads
       in the leading gap), ``fall_reload`` (the reload after a loss of lock
       with a restart in its ``FREQ``, after a loss of signal from ``LOCKED``
       with a restart in ``WAIT_SD``, and none after a restart from
       ``LOCKED``), ``margin_check`` (the margin rule with four-block
       windows of 64 decisions: near counts at the bound of 2 that lock and
       hold, one over it for a single bad window, a run over it that loses
       the lock and holds off the next one in ``DETECT``, the same in NRZ, and
       invalid blocks of 16 near decisions that do not count), ``margin_shift``
       (the limit from ``seq.lock_margin``: a lock with every decision near
       at ``K`` 0, a lock held at ``K`` 3 with 8 near decisions in 64 and
       lost at 12, a relock after a commit of ``K`` 0, and the loss of that
       lock after a commit of ``K`` 5). ``eye_short`` (one-commit scans with bursts of 1
       and 2 blocks) and ``eye_long_return`` (bursts of 16 at offsets of
       -64, 56, 8 and 63) run the sequencer model together with the
       ``hrx_lf`` model, which gives ``lf_seq_eye_hold_s7`` and sees each
       commit four cycles after the sequencer
   * - ``hrx_mon``
     - ``hist`` (blocks around the four reset levels with a lock gap, an eye
       burst and invalid blocks, about 80 reads of the bins in use, a second
       clear sweep halfway), ``snr_pam4`` and ``snr_nrz`` (error spread
       changed every 60 cycles, windows of 4, 8, 1 and 16 blocks by commits, a
       stretch of zero errors, new targets, a reversed table, an eye burst),
       ``prbs7``, ``prbs15`` and ``prbs31`` (six segments of 70 cycles with
       Gray and precoding in every combination under raw clear and raw set,
       then nrz_26g and pam4_26g, each with single errors, M/8 and M/8 + 1
       errors, a burst, a two-block gap in ``pcs_valid`` and snapshots,
       PRBS15 and PRBS31 inverted), ``counters`` (snapshots every 9 cycles,
       clears alone and together with a snapshot, invalid blocks at the port
       and at s5), ``eye`` (three scans of 8-block bursts, the second ended
       early by a loss of lock, level offsets 6 and -9), ``hold`` (bursts
       at ``pi_offset`` 40, -64, 24, -3 and -64 with histogram reads and
       4-block SNR windows across the end of each burst and hold, a scan
       whose gaps are shorter than the hold, a commit during a hold, and
       commits just before the last flagged cycle that reach s4 on it or
       after it), ``snr_lock`` (lock drops with a window open, one across a
       MODE commit to nrz_26g, one right after a window closes), and
       ``prbs31_stale`` (PRBS31 in nrz_26g around ``pcs_valid`` gaps, with
       the stream continued, spliced onto the old history or restarted,
       single blocks between gaps, a lost lock, PRBS off and on, and a
       wrong bit in the first block after a gap)

The ``hrx_mon`` files split ``csr_mon_req``, ``mon_csr_rsp`` and
``mon_csr_status`` into one column per field (``csr_mon_req.hist_read`` and
so on), so they do not depend on the packing of ``hrx_mon_pkg``.
``hist_data`` is ``-`` while ``hist_valid`` is low. The PRBS stimulus is
built like a transmitter would send it. With raw clear the PCS bits carry
the pattern and the levels come from Gray mapping and the 1/(1+D) precoder,
and with raw set the levels carry it and ``pcs_data`` is what ``hrx_out``
decodes. The s56 decisions lead the port by four cycles. In ``hold`` the
epoch reaches s4 four cycles after ``csr_lane_cfg`` changes, so the s4 copy
and ``csr_lane_cfg`` differ in those cycles. Errors go into
distinct bits, so every block's count is known exactly. For every SNR window
the model also computes ``10 log10(num / den)`` in floating point, and
``cases_mon.py`` stops without writing if the table value is more than
13 LSBs (0.05 dB) away. The vectors are written by ``python3
dv/model/cases_mon.py --out dv/tests/cases``. The unit test cannot reach the
saturation of the 32-bit and 64-bit counters, so it checks exact counts
only. The saturation is proved by ``make formal PROP=mon_counters``.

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
   * - Branch metric
     - 9 bits, quarter-LSB distance
     - ``HRX_BM_W`` = 9
     - 3 of 1,000,080 symbols differ from a full-length float Viterbi on long
       at 18.81 dB (see Viterbi engines below)
   * - Path metric
     - 11 bits
     - ``HRX_PM_W`` = 11
     - modulo, every path metric stays within one branch metric (508) of
       the smallest

Viterbi engines
---------------

``dv/model/viterbi.py`` models the Viterbi engines of ``hrx_mlse`` bit for
bit and measures what they buy. The unit model calls it for every block
whose ``detect`` is mlse, with the two neighbouring blocks, their liveness
and the table of the cycle in which the block is at s4.

We run all windows of a stream together, one trellis step at a time across
an array of windows, so a million symbols take a few seconds. The path
metrics are kept as integers rebased to the smallest metric after every
step. While every metric stays within one branch metric (508) of the
smallest this gives the same decisions as the 11-bit modulo compare, and the
model checks that bound on every step. Survivors are traced back from every state at the end of the
window, which gives the same paths as register exchange. As a guard on this
rewrite, ``make model`` also decides 300 random windows with a literal
reading of ``doc/units/mlse.rst`` (modulo metrics, the compare on the top
bit of the difference, register exchange), with full-scale samples, unordered tables, dead edges,
NRZ and margins from 0 to 255. None differs.

The float twin runs one Viterbi over the whole sequence with squared-error
metrics against float targets (the mean of ``y`` for each branch), with no
window and no quantization.

Detection figures
~~~~~~~~~~~~~~~~~

The figures use the long channel with the ADC model of the vectors but no
slice mismatch, 2,000,000 symbols per SNR point. The slicer gets the
full-response MMSE FFE. dfe1 and mlse share the MMSE FFE that leaves the
first post-cursor to the detector, designed at each SNR. It aims at 28 LSB
per unit level rather than 32, because with the post-cursor left in, 32 LSB
puts the outer branch targets at full scale and saturates 10 % of the
outputs. Taps are rounded to 9 bits. The targets are the mean of ``4y`` over
each branch rounded to quarter LSBs, which is where the adaptation settles,
and the thresholds are their midpoints. dfe1 runs the early-DFE recurrence
and mlse the bit-exact engines at 144 symbols per block. Bits are
Gray-decoded, and the SNR at BER 1e-4 is interpolated linearly in log BER
between the two points that bracket it.

=========  ========  ========  ========  ====================
SNR (dB)   slicer    dfe1      mlse      mlse, float metrics
=========  ========  ========  ========  ====================
17.5       3.39e-3   1.94e-3   7.52e-4   7.48e-4
18.0       2.20e-3   1.10e-3   3.91e-4   3.92e-4
18.5       1.32e-3   5.64e-4   1.65e-4   1.67e-4
19.0       7.70e-4   2.91e-4   7.25e-5   7.25e-5
19.5       4.28e-4   1.45e-4   3.02e-5   3.00e-5
20.0       2.20e-4   6.97e-5   1.02e-5   1.10e-5
20.5       1.04e-4   2.32e-5   2.75e-6   2.75e-6
21.0       5.80e-5   1.12e-5   1.50e-6   1.50e-6
=========  ========  ========  ========  ====================

BER 1e-4 is reached at 20.54 dB by the slicer, 19.75 dB by dfe1 and
18.81 dB by mlse, with or without quantized metrics, so mlse needs 0.95 dB
less than dfe1. That is 0.05 dB short of the 1.0 dB required, about the
statistical spread of the two crossings at 2,000,000 symbols per point. The
engines lose nothing to their metric here, and a fixed ``1 + aD`` target for
the trellis FFE (``a`` from 0.5 to 1.0) instead of the free post-cursor does
no better at 19 dB, so the shortfall is that of the 4-state trellis on this
channel.

Branch-metric quantization
~~~~~~~~~~~~~~~~~~~~~~~~~~

At 18.81 dB, over 1,000,080 symbols, the engines differ from the
full-length float Viterbi on 3 symbols (3.0e-6, against 1e-5 required) and
make 190 bit errors where the float Viterbi makes 189. The same 48-step
windows with float metrics differ on none, so the window is long enough and
what is left comes from the metric. The table gives the constants we tried
on the same samples (``u = min(|d| >> shift, max)``, ``BM = u * u >> square``).
The first row is the package.

=====  =====  ======  =======  ===========  ==========
shift  max    square  BM bits  differences  bit errors
=====  =====  ======  =======  ===========  ==========
0      255    7       9        3            190
2      63     6       6        47           212
2      63     4       8        34           193
1      127    6       8        15           188
1      127    5       9        10           189
0      255    8       8        10           189
0      255    6       10       2            189
=====  =====  ======  =======  ===========  ==========

Truncating the distance to whole LSBs (shift 2, the constants first
proposed) is the main cost. It shifts every metric by the fraction bits of the target, and no
square shift repairs that: that metric put the engines at 4.7e-5. Keeping
the quarter-LSB distance and dropping seven bits of the square gives 9-bit
metrics, which is where the package now stands (``HRX_BM_DIST_SHIFT`` = 0,
``HRX_BM_DIST_MAX`` = 255, ``HRX_BM_SQ_SHIFT`` = 7, ``HRX_BM_W`` = 9,
``HRX_PM_W`` = 11). A second seed gave 9 differences for it. The model reads
these constants and ``HRX_LOWCONF_PM_SHIFT`` from ``hrx_pkg.sv``, so the vectors
follow the package.

Trellis taps for the testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The closed-loop detection tests need an FFE that leaves the post-cursor to
the detector. The model writes
``dv/tests/cases/mlse/<channel>_trellis_taps.txt`` for every channel at
53.125 GBd and ``<channel>_26g_trellis_taps.txt`` for the same channel at
26.5625 GBd: the FFE above designed at 19 dB for every main position, in the
format of the programmed taps, and one line ``targets 99 t0 .. t15`` with
the 16 branch targets (``i = 4a + p``) that the adaptation settles on at main
position 4, padded with zeros to 24 fields so that the taps reader of the
testbench takes it.

The slower channel keeps little of its first post-cursor after the FFE, so
its targets differ by only a few quarter LSBs across ``p`` (on the long
channel -326 to -312 at level 0, where the 53.125 GBd file spans -461 to
-175). The two designs are not interchangeable. Applied to the long
channel at 26.5625 GBd, the row for main position 4 of the 53.125 GBd file
puts ``phi_L`` at +0.340 UI and ``phi_A`` at +0.375 UI (Clock recovery, Lock
point), and its own file puts them at +0.022 and +0.046 UI. On the mid
channel the figures are +0.153 and +0.231 UI against -0.067 and +0.020 UI,
and on the short channel +0.056 and +0.084 UI against -0.093 and +0.001 UI.
These come from ``rule_curve`` and ``adapted_lock_point`` of
``dv/model/reach.py`` called with the file's row, which no make target
prints.

The figures of this section are the ``mlse`` lines of ``model_report.txt``,
except three that no make target prints: the 4.7e-5 of the first proposed
metric, the 9 differences of the second seed and the ``1 + aD`` comparison.
With them and the Viterbi vectors a whole ``make model`` run used 3.7
minutes of CPU time (224 s on the 8-core build machine, under load).

Clock-recovery loop
-------------------

``dv/model/loop.py`` measures the phase detector and then runs the loop in
time. The detector curve (mean block total against a fixed sampling offset,
in 1/128 UI steps) comes from the mid channel with ADC noise and
quantization, the programmed FFE taps at main position 4, slicer decisions
against the transmitted levels and the default mask 0x7BDE. ``Kd`` is its
slope at the lock point and the detector noise is the standard deviation of
the block total there. The loop model then uses that curve with Gaussian
detector noise, the exact filter arithmetic of ``hrx_lf`` (20 fraction bits,
power-of-two shifts, saturating integrator, and in pam4_53g the tracking
bound of +/-128 on the block total), integer PI codes with slew 8,
the 9-cycle delay, and a phase that moves within every block, so the
200 ppm ramp shows as the in-block sawtooth. The input is 200 ppm plus
0.2 UIpp sinusoidal jitter at 2 MHz, both in UIs of the mode. The error is
taken per sample over 20,000 blocks (8,000 in the gain sweep) after 6,000
blocks of settling, about its mean (the lock point).

The detector gain is far higher than the 700 per UI that the earlier reset
value ``kp`` = 6 was chosen for, and it grows with SNR because the sign of
the error gets sharper as the noise falls. At ``kp`` = 6 the pam4_53g loop
rings at the tracking bound. The reset gains in ``hrx_pkg`` are now ``kp`` = 8 and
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
     - 0.181 UI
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
     - 0.109
     - 0.107
     - 0.099
     - 0.099
     - 0.098
   * - 8
     - 0.059
     - 0.067
     - 0.064
     - 0.064
     - 0.065
   * - 9
     - 0.199
     - 0.152
     - 0.133
     - 0.122
     - 0.116

At the reset gains the error splits as 0.032 UI from 200 ppm alone (the
sawtooth, PI rounding and dither), 0.051 UI from the jitter alone, and
0.016 UI with neither (rounding and dither). Across SNR the peak is
0.084 UI at 21 dB and 0.057 UI at 30 dB. ``ki`` = 13 gives 0.061 UI at
25 dB but rang at 30 dB without the tracking bound, so we keep ``ki`` = 16.

The 0.06 UI target is therefore missed by a few thousandths of a UI at
25 dB and by about 0.02 UI at 21 dB, so the tracking test should state its
SNR, and the loop has no gain setting with margin left. In the
26.5625 GBd modes ``kp`` = 7 is better (0.12 UI against 0.15 UI at 8), which
firmware can set per mode.

The acquisition model of the same file (``make model-acquire``) runs the
gears over a whole-UI S-curve with the frequency detector of the bit-exact
``hrx_lf`` model. Its detector decides and takes its error signs against the
reset targets (+/-96 and +/-32 LSB), because the levels adapt only from
``ADAPT_LVL``, after ``FREQ`` and the first part of ``PHASE``. Against the
transmitted levels, which earlier runs took, the outer targets sat 4 % lower
and the S-curves of the 26.5625 GBd modes had stronger late lobes than the
lane sees, so those runs passed cases that the closed loop failed. The
figures are in the clock-recovery unit document (Acquisition).

``make model-track`` runs the same loop across the lane's SNR range with
the plain and the bounded error, on the clean, short, mid and long
channels. Near the quantization alone the detector's swing lies within
about 0.01 UI, so this model takes the curve in 1/512 UI steps and each
block's mean and spread over the phases of its own samples. Its figures are
in the clock-recovery unit document (Tracking bound).

``dv/model/step.py`` (``make model-step``) runs the loop of the acquisition
model locked in ``TRACK``, over a whole-UI S-curve so that the phase can
slip, and steps the input frequency. It also holds the step assists that were tried and an
oracle that bounds them. Its figures are in the clock-recovery unit
document (Frequency steps).

Tap adaptation
--------------

``dv/model/adapt.py`` holds the cycle model of ``hrx_adapt`` and the float
solution that the engine should approach. The unit vectors come from a
closed loop of the FFE, early-DFE, ``hrx_lvl`` and ``hrx_adapt`` models, all
bit-exact, so every swap the engine requests is applied by the FFE model
and changes the errors the engine sees next.

The float solution minimizes the mean squared error at the FFE output
against adapted branch targets. Because the targets absorb the cursor and
the first post-cursor of the equalized response, those two lags carry no
error, and the error is the residual intersymbol interference at every other
lag plus the noise through the taps (the channel noise at the given SNR and
the ADC quantization). The main tap and the first precursor stay at their
programmed values and only the 22 free taps are solved for, by linear least
squares over the UI-spaced pulse at the chosen sampling phase.

For the long channel at main position 4 (main tap 199, first precursor -2)
and 30 dB the solution leaves 7.6 LSB^2 at the cursor phase, against
223 LSB^2 with the free taps at 0 and 9.5 LSB^2 with the programmed taps of
the taps file, which equalize the first post-cursor as well. The solution
moves quickly with the phase (the first post-cursor tap goes from -102 at
-0.1 UI to -34 at the cursor and +128 at +0.1 UI) while the error hardly
changes, because that tap trades against the branch targets. These figures
come from direct calls of ``lms_solution`` and ``error_power``, and no make
target prints them.
``dv/tests/cases/adapt/converged_long.txt`` holds the solution and the pulse
for every phase from -0.25 to +0.25 UI in 1/128 UI steps, for the
``adapt_converge`` test. Its header gives the level power and the received
signal power, from which the test computes the noise at its own SNR.

Lock point on each reach
------------------------

``dv/model/reach.py`` gives the lock points ``phi_L`` and ``phi_A`` of every
channel and mode for a lane brought up with the specification's bring-up
writes, by the rules of ``doc/units/cdr.rst`` (Lock point). It reads the pulse and its cursor from
``dv/tests/cases/channel/<channel>.txt`` (``<channel>_26g.txt`` at
26.5625 GBd) and the row for main position 4 of the matching taps file, as
the testbench does. The taps are those the climb starts from:

* FFE_MAIN from the taps file row and FFE_PRE1 at its reset value 0,
  because the bring-up writes no first precursor,
* on the short reach the free taps of the row, because ``doc/units/ffe.rst``
  asks firmware to write FFE_TAP there,
* elsewhere the post-cursor preset, which ``pkg.ffe_start_taps`` derives from
  FFE_MAIN as ``doc/units/ffe.rst`` describes.

``rule_lock_point`` then equalizes the UI-spaced pulse with these taps,
without a DFE, and takes the falling zero of ``D = q[m+1] - q[m-1]``
nearest the cursor. ``D`` is linear between the pulse's 1/128 UI steps, so a
1/1024 UI grid and linear interpolation give the zero exactly. With every
tap of the row written instead (``--whole-taps``), the same code gives the
``loop.lock_point`` figures of ``doc/units/cdr.rst`` to within 1e-6 UI.

Beside ``phi_L`` the table gives ``phi_A``, the lock point the reach test
checks, by steps 4 and 5 of the same section. At each phase the model sends
32,768 random symbols through the channel with the testbench's noise (30 dB
against the power of the levels sent, which for NRZ is that of the outer
levels) and quantizes as the ADC model does. The FFE runs in its integer
arithmetic. FFE_MAIN and FFE_PRE1 stay as configured and the free taps are
the least-squares LMS solution for that phase, with the cursor and first
post-cursor left to the branch targets. The early DFE decides every symbol
with the speculative slicers of ``doc/units/mlse.rst``, and each of the 16
branch targets settles on the median of its branch, as sign-error LMS leaves
it. The detector's mean output per symbol is then averaged over the
stream, with masked terms counted as zero.

``adapted_lock_point`` follows the zero from ``phi_L``. The free taps are
blended from the start taps to the LMS solution in 16 equal steps, rounded
to integers. At every step the phase walks from where the previous step
left it, in 1/256 UI steps in the direction the mean pulls it (later while
the mean is positive), until the sign changes, and the last step is bisected
four times and interpolated. A walk that finds no zero within half a UI
gives no point, and the test then fails ``reach_phase``. The table also
lists every falling zero of the fully adapted curve, from a 1/64 UI scan
refined to 1/512 UI, which shows the other zeros the loop could hold. The
noise and data are drawn once, so every phase sees the same stream, and
``phi_A`` and the scan's nearest zero agree to within 0.003 UI.

``dv/tests/cases/reach/lock_points.txt`` holds both, and ``make model``
writes it. ``python3 dv/model/reach.py`` (with ``dv/model`` on
``PYTHONPATH``) writes it alone in about five minutes, and ``--point mid
pam4_26g`` prints one reach.

=========  =======  ==========  ==============  ==============
Mode       Channel  Free taps   ``phi_L`` (UI)  ``phi_A`` (UI)
=========  =======  ==========  ==============  ==============
pam4_53g   short    programmed  +0.0097         +0.0298
pam4_53g   mid      preset      -0.0556         +0.0907
pam4_53g   long     preset      -0.0024         -0.0095
pam4_26g   short    programmed  +0.0862         +0.1042
pam4_26g   mid      preset      +0.1489         +0.2831
pam4_26g   long     preset      +0.2677         +0.3845
nrz_26g    short    programmed  +0.0862         +0.1036
nrz_26g    mid      preset      +0.1489         +0.2835
nrz_26g    long     preset      +0.2677         +0.3835
=========  =======  ==========  ==============  ==============

The two differ by more than the 0.05 UI the lane is allowed on the mid
reach in every mode (0.15 UI in pam4_53g, 0.13 UI at 26.5625 GBd) and on
the long reach at 26.5625 GBd (0.12 UI). The rule assumes targets without a
post-cursor, as at the start of the climb. Once the targets carry the first
post-cursor, the error of a symbol no longer depends on the symbol before
it, and the detector drives the first precursor alone to zero. With FFE_PRE1
at 0 only the phase can do that, and at 26.5625 GBd the precursor of the
mid and long reaches reaches zero only 0.28 and 0.38 UI late. On the mid
reach and at 26.5625 GBd ``phi_L`` is also far from the whole-row figures of
``doc/units/cdr.rst`` (up to 0.27 UI on the long reach), because the preset
and FFE_PRE1 at 0 leave a different pulse to the rule.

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
