Design review
=============

The plan was reviewed before design work by readers who had no part in it
and who worked concrete cases through it. Every fault they could show is
listed below with its fix and the test or run that covers it. A second
reading of the plan added rows 12 to 15. The changes made while the Viterbi
engines, the tap adaptation and the monitor were built (table forms, branch
metrics computed per use, the NRZ state set, the eye-scan code path) had the
same kind of review, and rows 16 to 22 are its findings. Row 23 came from the
reference model's analysis of the branch-metric precision. Rows 24 to 28 are
faults that probes, the reach matrix, the frequency-step tests and the
eye-scan tests found in the built lane, worked through in the same way. Where no test
exercises the failing case, the last column says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Timestamp with main position 4. Capturing the first sample of ADC
       block B reports a symbol that starts no output block, so the arrival
       time is off by 4 or 140 UI.
     - high
     - The marked symbol is sample ``SYMBOLS - m`` of block B and becomes
       symbol 0 of output block B + 1. UI_COUNT includes its position and
       PI_PHASE is block B's code.
     - ``ts_relock`` at two main positions in each mode, and the unit test
       of ``hrx_out``
   * - 2
     - Tracking at 200 ppm. One PI code per block leaves a +/-0.0144 UI
       sawtooth, and with rounding and dither a 10-cycle loop reaches 0.062
       to 0.066 UI against 0.06 UI. A one-stage detector with a full
       144-term sum needs about 4.4 ns.
     - high
     - Loop of 9 cycles. TI-ADC correction straight from the port, error
       signs computed beside the early DFE, the detector's final addition
       folded into the loop filter.
     - Loop analysis of ``make model``, and ``top_sj`` in pam4_53g at 144
       symbols. The timing of each stage in the loop is measured per unit by
       ``make synth``, and the figures are in ``doc/synthesis.rst``.
   * - 3
     - Tracking in the 26.5625 GBd modes. The same 9 cycles last 49 ns, and
       that delay alone leaves about 0.06 UI of error.
     - medium
     - The tracking target applies to pam4_53g. The slow modes are measured
       and reported, and the loop is not built to meet 0.06 UI there.
     - ``top_sj`` with ``MODE=pam4_26g`` and ``MODE=nrz_26g``, which
       reports the peak error without a limit. CI runs ``top_sj`` in
       pam4_53g only.
   * - 4
     - Commit that switches modes between blocks B and B + 1. The last
       Viterbi window of B traces back through branch metrics of B + 1
       under the new targets, so B is decided under two banks.
     - medium
     - No Viterbi window crosses an epoch edge. The last window before the
       edge decides without look-ahead and the first after it starts from
       equal metrics.
     - Formal ``one_bank`` on the register file, ``mode_switch``, commits of
       DETECT and PRECODE under traffic, ``unit_mlse`` case ``vit_epochs``
       (epoch edges and gaps on both sides of a window), ``detect_switch``
   * - 5
     - Commit of a new FFE_MAIN during acquisition. With the main tap in the
       adaptation bank, blocks of the new epoch ran with the old main tap.
     - medium
     - The FFE takes the main tap and the first precursor from its own
       epoch-tracked configuration. Adaptation owns only the free taps.
     - Unit test of ``hrx_ffe`` (commit under traffic), ``commit_ffe_main``
   * - 6
     - Mode switch from pam4_53g to nrz_26g. The UI counter kept adding 144
       per block, so the UI changed size and later timestamps were wrong.
     - medium
     - The counter counts 53.125 GBd UIs in every mode, 288 per block and
       2 per wrap in the slow modes.
     - ``ts_relock`` in each mode, ``mode_switch`` followed by a capture
   * - 7
     - Signal detect drops just before every wait timer expires. Each wait
       restarts its own timer, so neither lock nor timeout ever comes.
     - medium
     - One acquisition watchdog bounds the whole climb, not restarted by
       loss of signal.
     - Formal ``seq_bound``, ``sigdet_flap``
   * - 8
     - Eye scan at a PI offset of 24. Data errors trip the lock monitor,
       reacquisition cancels the offset and adaptation re-equalizes at the
       offset phase.
     - medium
     - An eye-scan state masks the lock monitor and freezes adaptation while
       the loop holds its P and I updates.
     - ``unit_seq`` (case ``climb_eye`` and the directed scans: lock held,
       adaptation frozen and the loop held in bursts), ``unit_lf`` eye
       cases, ``unit_mon`` eye case, ``mon_bringup``, which scans at PI
       offsets of 0 and +/-20 and checks that ``pcs_valid`` never falls and
       no symbol is lost or gained, and ``eye_lock_mask``. That test scans
       the locked 16-symbol lane at PI offsets of +48 and -48 codes, where
       every lock-monitor window of the scan holds about 1,700 large errors
       against the 961 that fail a window (``make eye_lock_mask
       BUILD_SIZE=reduced``). It checks that the lane stays locked in
       ``EYE`` and ``LOCKED`` with no loss-of-lock or lock event and
       ``pcs_valid`` high, that blocks at the normal phase stay clean with
       no symbol lost or gained, that the taps, targets, thresholds and
       trims do not move during the scan, and EYE_ERR, EYE_COUNT and
       eye_done. On a copy of the RTL whose lock monitor also ran in
       ``EYE`` it failed with a loss of lock in the first scan.
   * - 9
     - Histogram after power-up or lane reset. The RAMs have no reset, so
       the first update reads unknown data and old counts survive a reset.
     - medium
     - A clear sweep of all histogram RAMs after every lane reset and on
       command, with reads during the sweep answered with PSLVERR.
     - ``unit_mon`` case ``hist`` (sweep after reset from random RAM contents
       and a commanded sweep under traffic, with the bins around each level
       read after both and compared with the model) and the ``hist_clearing``
       status of every ``unit_mon`` case. ``unit_csr`` reads ``HIST_DATA``
       during a sweep and expects PSLVERR. ``mon_hist_snr`` clears and reads
       the histograms at the top level. The reset check of ``make gate``
       reads ``HIST_DATA`` during the sweep after reset from unknown values and
       expects PSLVERR. It passes on the reduced build's netlist of the RTL
       that ships, and so does ``hist_after_reset``. The small build's
       netlist passed it on earlier RTL (``dv/gate/README.md``).
       ``hist_after_reset`` resets the
       lane in traffic at 16 symbols, reads ``HIST_DATA`` in every eighth
       cycle of the sweep and in its last one and expects PSLVERR each time,
       then finds every bin it read before the reset empty until relock and
       holding no more than the samples taken since the new lock after it.
   * - 10
     - Viterbi at 384 MHz. One add-compare-select step takes about 2.3 ns,
       so two per stage do not fit.
     - medium
     - One step per stage, which fixes the detector latency at 52 cycles
       and the lane latency at 60. The step's branch metrics are formed and
       registered in the stage before it, because metrics and
       add-compare-select together missed the cycle by 973 ps.
     - ``make synth`` maps the trellis step, the engine, the window and the
       unit's own level as units of their own, and the figures are in
       ``doc/synthesis.rst``.
   * - 11
     - Layout of the reduced build and of the full-width FFE and MLSE.
       The machine routes about 80,000 cells, and the estimates exceed it.
     - high
     - The FFE output slice and the trellis step are modules of their own
       that can be laid out alone.
     - ``make pnr UNIT=<unit>`` lays out one unit, with sub-units as
       macros from their own abstracts. The units laid out so far are
       listed in ``doc/synthesis.rst``.
   * - 12
     - The signal first arrives 5,000 blocks after reset with a watchdog of
       4,000 blocks. A watchdog started at reset has already expired, so
       the lane either never locks or loses its bound on later climbs.
     - medium
     - The watchdog starts at the first signal detect after reset, loss of
       lock or a timeout, keeps running through later drops, and clears on
       lock and on every timeout.
     - Formal ``seq_bound``, ``sigdet_flap`` with a late signal
   * - 13
     - Eye-scan dwell of 7,000 blocks with the frequency frozen 1 ppm off.
       The phase drifts by a whole UI during the dwell and the loop can
       close on the neighbouring symbol, slipping the PCS stream.
     - medium
     - The dwell is split into bursts at the offset, with the loop closed
       at zero offset between bursts, so the drift stays bounded. A gap
       ends only after ``hrx_lf`` has returned the offset and ended its
       post-burst hold (``lf_seq_eye_hold_s7``), so every gap runs the loop
       closed for at least one block, also when the hold outlasts ``B``
       (the reset burst of 16 at an offset of 56 or more at slew 8).
     - ``unit_seq`` cases ``climb_eye`` for the burst schedule and
       ``eye_long_return`` (bursts of 16 at offsets of -64 and 56, run with
       the ``hrx_lf`` model) and ``eye_hold``, the same ``unit_lf`` case,
       the checkers' ``a_eye_burst_released``, ``a_eye_done_released`` and
       ``a_eye_hold_reported``, formal ``seq_bound`` (a gap that is long
       enough ends in its first cycle without the hold), and
       ``mon_bringup``, whose dwells of 1,024 blocks run in bursts of 128 at
       +100 ppm with no symbol lost or gained. ``eye_long_dwell`` runs a
       dwell of at least 7,000 blocks at 16 symbols while the transmitter
       ramps 18.75 ppm away from the frequency the loop holds, which a loop
       held for the whole dwell would turn into more than a UI of drift
       (1.444 UI in ``make eye_long_dwell BUILD_SIZE=reduced``). No symbol
       may be lost or gained, ``pcs_valid`` must stay high and the lane must
       stay locked.
   * - 14
     - ``adc_valid`` low for 1,000 cycles while locked, or a mode switch.
       A counter that advances per valid block misses 144,000 UI, and
       nothing tells the ADC which block is the first at the new rate.
     - medium
     - The UI counter advances every cycle. A registered ``adc_rate``
       output follows the analog contract, so the first block at the new
       rate is defined and the counter step changes there.
     - ``ui_pause``, ``mode_switch`` followed by a capture
   * - 15
     - ``presetn`` falls just before the edge on which a commit loads the
       active bank. The shadows change inside the setup window of the
       active flops and the lane runs on a configuration nobody wrote.
     - medium
     - Each reset pin is synchronized and the domain's clear is driven
       from a flop, after commit loads and event capture are blocked for a
       cycle. Only both pins low clear at once.
     - ``reset_apb`` and ``reset_lane`` in mid-traffic, the unit test of
       ``hrx_csr``
   * - 16
     - Eye scan at EYE_PI_OFFSET = -64. The code moves the short way round
       toward phase plus offset, and -64 reads as -64 both on entry and on
       return, so every burst moves sampling one UI earlier and duplicates a
       symbol with lock high. Offsets of +61 to +63 do the same at 200 ppm.
     - high
     - The applied offset is a register of its own, linear and not modulo,
       that ramps with what the tracking step leaves of the slew and
       retraces its way back. ``pi_code`` is the tracking code plus the
       applied offset.
     - ``unit_lf`` eye cases, formal ``pi_slew``, the checker of ``hrx_lf``
   * - 17
     - mlse in nrz_26g on the reset table, samples 96, 96, 20, 96, 96 LSB
       (all level 3). With the PAM4 distance scale both branches of the
       middle sample saturate at 508, the tie goes to state 0, and the
       symbol is decided 0 where the slicer is right.
     - high
     - In nrz_26g the distance is halved before saturation, so every sample
       between the two NRZ levels keeps its information.
     - ``unit_mlse`` case ``vit_nrz_mid`` (146 of 1,920 symbols wrong with
       the PAM4 scale in the model, none with the NRZ scale)
   * - 18
     - End of an eye-scan burst at offset +20. The loop is released while
       the blocks sampled at the offset are still on their way to the
       detector, so each burst end kicks the phase by up to 0.07 UI.
     - medium
     - ``hrx_lf`` keeps the detector out of the loop for a stated number of
       cycles after a burst, covering the path delay and the slew back.
     - ``unit_lf`` eye cases
   * - 19
     - Eye scan at offset 40. Blocks sampled during the slew back after a
       burst are taken into the histograms and the SNR window, so the SNR
       reads several dB low during a scan.
     - medium
     - The monitor's exclusion after a burst is stretched over the same
       blocks.
     - ``unit_mon`` cases ``hold`` (bursts at offsets from -64 to +63,
       with large errors in the blocks after each burst) and ``eye``
   * - 20
     - NRZ acquisition at +30 ppm. The frequency detector's first step uses
       a period counted from reset rather than over one UI, so it can step
       217 ppm the wrong way.
     - low
     - The detector's period, last period and direction clear on every
       entry into frequency acquisition, and the first rise takes no step.
     - ``unit_lf`` NRZ acquisition cases
   * - 21
     - PRBS31 at 16 symbols in nrz_26g. Two 16-bit blocks make the
       checker's 31-bit history, half of it stale from before a gap, and
       the checker can lock on it and then count about 50 % errors.
     - low
     - The checker counts valid history bits and tests for lock only once
       the history is full.
     - ``unit_mon`` PRBS31 cases
   * - 22
     - A MODE commit from pam4_53g to nrz_26g with a half-filled SNR
       window. The next SNR report mixes PAM4 error energy with the NRZ
       scale.
     - low
     - The SNR window empties when lock falls.
     - ``unit_mon`` SNR cases
   * - 23
     - The first branch-metric quantization (distance in whole LSBs,
       saturating at 63, six-bit metrics) on the long channel at the
       detection target's SNR. The windowed detector differed from the
       full-length float Viterbi on 4.7e-5 of symbols, against a limit of
       1e-5.
     - medium
     - The distance keeps its quarter-LSB fraction and saturates at 255,
       with nine-bit branch metrics and eleven-bit path metrics.
     - ``make model``: 3 differences in 1,000,080 symbols
   * - 24
     - pam4_26g on the short channel at +200 ppm, taps written. The
       quarter-UI kick of ``FREQ`` throws the phase past the short late lobe
       into false zeros near +0.29 and +/-0.49 UI, and the integral path
       follows the biased mean of the unequal lobes while the phase slips.
       The lane locked after several climbs, 0.40 UI early, with clean data.
     - medium
     - At 26.5625 GBd ``FREQ`` keeps the integral path open, so only the
       frequency detector moves ``freq``, and pam4_26g kicks by an eighth of
       a UI.
     - ``make tb-reach-matrix BUILD_SIZE=reduced``, CI run
       ``reach_pam4_26g_short``, ``unit_lf`` acquisition vectors, the
       checker's ``a_freq_open`` and ``a_kick_size``
   * - 25
     - nrz_26g at 16 symbols from the bring-up writes alone, short and mid
       channels at +200 ppm. About 40 % of blocks are sparse, a sparse block
       held ``freq`` and lost the frequency detector's step, the slip-rate
       rule then turned the wrong way and ``freq`` ran to its rail. Every
       later climb started from the rail, so the lane never locked.
     - high
     - A sparse block drops only the integral step. ``TIMEOUT`` raises
       ``cdr_freq_clear``, on which ``hrx_lf`` clears ``freq``, so a climb
       after a timeout starts from 0. The reset
       ``min_trans`` shrinks with the block size (1 at 16 symbols), and NRZ
       lobes are classed against a quarter of the threshold.
     - ``make tb-reach-matrix BUILD_SIZE=reduced``,
       ``make tb-nrz-acquire BUILD_SIZE=reduced``, ``unit_lf`` and
       ``unit_seq`` vectors, the checkers' ``a_freq_clear``,
       ``a_timeout_clears`` and ``a_clear_only_timeout``, formal
       ``seq_bound``
   * - 26
     - The transmitter steps from +100 to -100 ppm while locked at 144
       symbols. The tracking loop cannot follow, the lane slips, and the PCS
       receives slipped data with ``pcs_valid`` high until the lock monitor
       fails.
     - medium
     - No change to the loop. The interface document states the operating
       conditions (static offset, the tracking jitter, ramps up to 12 ppm
       per microsecond), and beyond them bounds the slipped data by the
       lock monitor and the relock by the climb. Listed as ``pi_wrap_full``.
     - ``pi_wrap`` at both sizes (slip to the fall of ``pcs_valid`` and
       relock against the bounds), ``pi_wrap_ramp`` at both sizes at the
       fastest stated ramp
   * - 27
     - pam4_26g and nrz_26g on the mid and long channels from the bring-up
       writes alone. With FFE_PRE1 at 0 and targets that carry the
       post-cursor, the detector nulls the equalized first precursor and
       the lane settles 0.28 and 0.38 UI late of the cursor, with clean
       data at 30 dB.
     - medium
     - None in this release. The lock point under the adapted equalization
       is specified and checked, and firmware for these modes should write
       FFE_PRE1 and FFE_TAP. Listed as ``reach``.
     - ``make tb-reach-matrix BUILD_SIZE=reduced``
   * - 28
     - Eye scan whose offsets go in one commit with ``EYE_CTRL.enable``. The
       sequencer enters ``EYE`` at s1, but ``hrx_lf`` loads ``pi_offset``
       from its own copy at s6, so a scan that opens with a burst starts it
       at the previous scan's offset and counts those blocks in
       ``EYE_ERR``.
     - low
     - Every scan opens with a settle gap of at least three cycles and one
       burst length, and its first burst waits until four cycles after the
       last load, when the copy of ``hrx_lf`` holds the new offsets
       (``doc/units/seq.rst``, Eye scan).
     - ``unit_seq`` cases ``eye_schedule`` and ``eye_short`` (one-commit
       scans with bursts of 1 and 2 blocks, run with the ``hrx_lf`` model),
       the same ``unit_lf`` case, the directed ``eye_hold`` sequence with a
       load in the leading gap, the checker's ``a_eye_opens_with_gap``,
       ``a_eye_lead_gap`` and ``a_eye_first_burst_copied``, the top
       checker's ``a_first_burst_bank`` in every top-level run, and the
       third scan of ``eye_lock_mask``, which commits the offsets with the
       enable and checks its first burst block by block.
