Top-level verification
======================

The closed-loop testbench runs the whole lane (``hrx_top``) against a
behavioural transmitter, channel, phase interpolator and TI-ADC written in
C++ and called through DPI-C. The lane's own ``pi_code``, ``adc_rate`` and
trim outputs steer the ADC model, so the clock recovery, the adaptation and
the sequencer run as they would on silicon. The firmware bring-up runs over
APB, and a scoreboard checks every bit of every valid PCS block against what
the transmitter sent. The testbench and its model are written from
``doc/interface.rst``, the unit documents and ``doc/model.rst``.

Testbench
---------

The testbench top is ``dv/tb/hrx_tb.sv``. It is built by Verilator with
``--binary --timing --assert``, with ``--x-assign unique --x-initial unique``
and run with ``+verilator+rand+reset+2``, so nothing may rely on initial
values. The bound checkers ``rtl/*/hrx_*_checker.sv`` are compiled in, and an
assertion failure counts as a test failure. One binary is built per size and
the test is picked by plusargs. Every test ends with ``N passed, M failed``
on its last line and exits non-zero on a failure, and a cycle watchdog
(``WATCHDOG``, 60,000 cycles by default) ends a hung test as a failure.

The model and the DUT exchange everything at the falling clock edge, where
every DUT output of the cycle has settled.

=========================  ====================================================
Part                       Function
=========================  ====================================================
``hrx_tb_model.cpp``       transmitter, channel, phase interpolator and ADC
``hrx_tb_dpi.cpp``         DPI-C entry points, scoreboard, phase and timestamp
                           measurements
``hrx_tb_apb.svh``         APB4 requester tasks
``hrx_tb_lane.svh``        resets, bring-up, lock wait, checked traffic
``hrx_tb_tests.svh``       the tests
``tb.mk``                  build and run rules, included by the Makefile
=========================  ====================================================

ADC and channel model
~~~~~~~~~~~~~~~~~~~~~

The transmitter sends PAM4 (with optional Gray coding and 1/(1+D) mod 4
precoding) or NRZ symbols from random data or PRBS7/15/31, at an offset of
``PPM`` from the ADC clock. The received signal is the sum of the symbols'
pulse responses, read from ``dv/tests/cases/channel/<name>.txt`` and
``<name>_26g.txt`` with the levels (and so the nonlinearity) given in the
file. Sinusoidal jitter (``SJ_UIPP``, ``SJ_MHZ``) moves the data edges, random
jitter (``RJ_UI``) moves each sampling instant, and white noise sets the SNR
(``SNR``, 30 dB by default) against the signal power at the cursor phase.
Every slice has its own offset (up to 1.5 LSB) and gain (up to 2 %) error and
may have a skew error.

The ADC follows the analog timing contract. The code and the rate
registered in cycle ``c`` and the trims of that cycle govern the block
delivered in cycle ``c + 2``. Sample ``k`` of a block is taken at
``k + P/128`` UIs of the mode with ``P`` the unwrapped code, the trims act
as the contract states (offset ``k/4`` LSB subtracted, gain scaled by
``1 - k/256``, instant moved earlier by ``k/1024`` UI), and the result is
rounded and clipped to 7 bits. The model keeps the true sampling instant of
every sample (in 53.125 GBd UIs, counted like the UI counter) and the symbol
its main cursor belongs to, as a continuous symbol coordinate.

Bring-up and scoreboard
~~~~~~~~~~~~~~~~~~~~~~~

Every test starts from power-up (both reset pins low together) and runs the
firmware bring-up: MODE, DETECT, LANE_CTRL (precoding and Gray), the FFE
taps, FFE_MAIN and FFE_PRE1, CDR_KP and CDR_KI where given, IRQ_ENABLE.lock
and COMMIT. The taps come from ``<name>_taps.txt`` (``<name>_26g_taps.txt``
in the 26.5625 GBd modes). The signal and ``sigdet_async`` then arrive, and
the test waits for the lock interrupt and confirms STATUS.lock.

Output block ``b`` is the decision of input block ``b`` delayed by
``HRX_LANE_LAT`` cycles, with symbol ``n`` from sample ``n - m``. The
scoreboard maps each symbol to its sample, and the sample to its transmitted
symbol through the coordinate. The channel's delay leaves an unknown integer
offset, which is found by correlation over +/-12 symbols on the first valid
block after each lock and then held. Every bit of every valid block is
compared, and a slip shows as errors. While ``pcs_valid`` is low, the data,
low-confidence flags and marker must be zero. The expected bits are derived
from the transmitted levels under the bank the block should have used, so a
commit of LANE_CTRL changes the expectation at the epoch edge, and every
block must match one bank completely.

Tests
-----

``make test TEST=<name> BUILD=<dir> [BUILD_SIZE=full|reduced] [knobs]`` runs
one test, for example ``make test TEST=top_acquire MODE=pam4_53g PPM=200
SEED=3``. ``make test`` runs the unit tests and every top-level test at its
short default, as CI does, and
``make tb-acquire-seeds SEEDS=20`` runs the acquisition target over seeds 1
to 20 at +200 and -200 ppm and prints the slowest lock. Without knobs a test
runs pam4_53g on the mid channel at 30 dB SNR, main position 4, dfe1, Gray
coding without precoding, random data, seed 1 and 100 ppm (200 ppm for
``top_acquire`` and ``top_sj``, which also defaults to 0.2 UIpp at 2 MHz).

=================  ==================================================================
Knob               Meaning
=================  ==================================================================
``MODE``           mode of transmitter and lane (``FROM`` for ``mode_switch``)
``TO``             mode after the switch in ``mode_switch``
``PPM``            transmitter offset, positive for a faster transmitter
``SEED``           model seed (data, noise, start phase, slice mismatch)
``CHANNEL``        short, mid or long, from ``dv/tests/cases/channel``
``SNR``            signal-to-noise ratio in dB at the ADC input
``SJ_UIPP``        sinusoidal jitter, UI peak to peak, at ``SJ_MHZ``
``RJ_UI``          random jitter, UI rms
``MISMATCH``       scale of the slice offset and gain errors (1 by default)
``SKEW_UI``        largest slice skew error in UI (0 by default)
``DETECT``         slicer, dfe1 or mlse
``MAIN``           FFE main position (``MAIN2`` is the second one of ``ts_relock``)
``PRECODE``        1/(1+D) precoding at both ends, ``GRAY`` Gray coding
``PRBS``           0 random data, 1 to 3 for PRBS7, PRBS15 and PRBS31
``DATA_CYCLES``    length of the checked stretches, 600 blocks by default
``RELOCKS``        relocks per mode and main position in ``ts_relock``
``TS_MODES``       one mode for ``ts_relock`` instead of all three
``CDR_KP``         CDR_KP and CDR_KI to program, reset values if not given
``ADAPT_CTRL``     ADAPT_CTRL to program (hex), reset value if not given
``FAST_TIMERS``    shorter sequencer timers (512, 256, 128 blocks)
``SEQ_WATCHDOG``   acquisition watchdog of ``sigdet_flap`` (3,000 blocks)
``WATCHDOG``       testbench cycle limit
``VERBOSE``        1 or 2 prints STATUS, the code and the data phase while waiting
``PI_SIGN``        -1 turns the interpolator around, to diagnose a loop that
                   settles on the wrong side of the eye; tests never use it
=================  ==================================================================

====================  ==========================================================================
Test                  What it checks
====================  ==========================================================================
``top_acquire``       Lock from signal detect, in UI, against 400,000 UI in pam4_53g at 144
                      symbols. Then error-free data, the live FFE taps (equal to the
                      programmed ones when FFE adaptation is off), the CDR_PPM readout,
                      LATENCY_UI and one timestamp.
``top_sj``            Peak sampling-phase error after lock under ``SJ_UIPP`` at ``SJ_MHZ``,
                      against 0.06 UI in pam4_53g and reported in the 26.5625 GBd modes.
``pi_wrap``           Error-free data while ``pi_code`` wraps through 127 to 0 at ``+PPM``
                      and back at ``-PPM``, the transmitter frequency stepping in traffic.
``single_level``      2,000-symbol runs of each level inside traffic. No loss of lock and
                      error-free data after each run. CDR_FREQ around the run is reported.
``los_relock``        Signal detect and the signal drop while locked, then ``adc_valid``
                      drops. ``pcs_valid`` falls within 8 cycles and the lane relocks.
``sigdet_flap``       A signal that arrives after the acquisition watchdog still locks.
                      Signal detect dropping for 2 to 10 cycles every 24 to 324 cycles ends
                      in lock or timeout within the watchdog, and the lane locks once it
                      settles.
``reset_lane``        Lane reset in traffic. ``pcs_valid`` low, lane registers and
                      TS_CAPTURE give PSLVERR, STATUS.lane_reset, shadows kept, a lane
                      access in the first cycle after release, relock, data and a timestamp
                      counted from the new origin.
``reset_apb``         APB reset in traffic. Lock and data undisturbed, shadows at their
                      defaults, IRQ state cleared, an access in the first cycle after release.
``commit_back2back``  Three COMMITs in a row: STATUS.commit_busy and commit_pending, one
                      held commit fires after the first leaves flight, the rest merge.
``commit_inflight``   A LANE_CTRL write and COMMIT during a commit in flight. The held commit
                      carries the write and its blocks decode with it.
``commit_detect``     DETECT commits to slicer and back to dfe1 under traffic, no errors.
``commit_precode``    PRECODE commits under traffic. Blocks of the old epoch decode without,
                      the new with, and the edge is ``HRX_LANE_LAT`` after the commit.
``commit_ffe_main``   A new main position restarts the climb, relocks, and LATENCY_UI
                      follows the new position.
``mode_switch``       ``FROM`` to ``TO`` under traffic, relock, data in the new mode and a
                      timestamp.
``ts_relock``         ``RELOCKS`` relocks per mode (all three) and main position (``MAIN`` and
                      ``MAIN2``). Arrival time within 2 PI steps of the model, PI_PHASE,
                      the marked block, LATENCY_UI equal to its formula and constant.
``ui_pause``          ``adc_valid`` low for 1,000 cycles while locked, relock, and a
                      timestamp still within 2 PI steps.
====================  ==========================================================================

Measurements
------------

Lock time is counted from the cycle ``sigdet_async`` rises to the cycle the
lock interrupt is seen, times the symbols per block, in UIs of the mode.

The sampling-phase error is measured per sample. For every sample the model
knows its data-relative position, the sampling instant minus the sinusoidal
jitter of the data, in symbol periods. We remove the mean offset of the lock
point (a circular mean over the window) and report the peak magnitude over
at least three jitter periods after lock. The sawtooth of the code steps
inside a block is part of the error. Random jitter and the static slice skew
are left out.

BER is the scoreboard's bit errors over bits checked.

A timestamp is checked on the block that carries ``pcs_marker``. The marked
block ``B`` is ``HRX_LANE_LAT`` cycles before it (one more for ``m > 0``) and
the marked symbol is sample ``SYMBOLS - m`` (or 0). The report
``UI_COUNT + PI_PHASE/128`` (``/64`` in the slow modes) is compared with the
model's sampling instant of that sample, counted from the block on
``adc_sample`` in the first cycle after the lane left reset (the third rising
edge after ``rst_n`` rose), and must agree within 2 PI steps. LATENCY_UI must
equal ``k * (60 * SYMBOLS + m)`` and must not change across relocks.

Results
-------

These runs used the full build (144 symbols) on the RTL of the working tree
when this table was written, each from power-up with
``+verilator+rand+reset+2``. The lane did not yet contain the tap
adaptation engine, so the free FFE taps stayed at the programmed values.

=====================================================  ============================================================
Run                                                    Result
=====================================================  ============================================================
``top_acquire``, pam4_53g, mid, +200 ppm, seeds 1-20   Lock 352,944 UI after signal detect in every seed (target
                                                       400,000). Error-free data in 16 seeds, bit errors in seeds
                                                       7, 10, 12 and 13 (1 to 26,576 of 172,800), with lock points
                                                       0.03 to 0.25 UI from the cursor.
``top_acquire``, pam4_53g, mid, -200 ppm, seeds 1-20   Fails in every seed. Lock is declared at 352,944 UI but
                                                       CDR_PPM reads about -182 ppm against +200 expected and 12 to
                                                       25 % of the bits are wrong.
``top_acquire`` on short, long, and mid at 22 dB       Fails. CDR_PPM reads -49, -33 and -118 ppm against -200,
                                                       lock is declared, bit error ratio 0.15 to 0.17.
``top_acquire`` with slicer, mlse, precoding, no       Error-free, 172,800 bits each.
Gray, PRBS31, 0.02 UI slice skew, pam4_26g, nrz_26g
``top_sj``, 0.2 UIpp at 2 MHz, +200 ppm                Peak phase error 0.0528 UI in pam4_53g (limit 0.06, rms
                                                       0.0208). 0.1353 UI in pam4_26g and 0.0927 UI in nrz_26g,
                                                       reported only. Data error-free in all three.
``ts_relock``, ``RELOCKS=50``                          306 captures over three modes and main positions 4 and 9,
                                                       worst arrival error 0.00 PI steps, LATENCY_UI constant. Data
                                                       errors after the pam4_26g relocks at position 9.
``mode_switch``                                        pam4_53g to nrz_26g and to pam4_26g pass with an exact
                                                       timestamp. From nrz_26g or pam4_26g to pam4_53g the loop
                                                       settles 0.36 UI from the cursor and the lane never relocks.
``pi_wrap``                                            Fails. After the transmitter steps from +100 to -100 ppm the
                                                       code never wraps forward and the data has errors.
Other tests at their defaults                          ``single_level``, ``los_relock``, ``sigdet_flap``,
                                                       ``reset_lane``, ``reset_apb``, all ``commit_*`` and
                                                       ``ui_pause`` pass.
LATENCY_UI before the first capture                    Reads 0 instead of ``60 * SYMBOLS + m``.
=====================================================  ============================================================

The reduced build (16 symbols) gives the same picture: lock after 2,451
blocks, exact timestamps, and the same failures at negative offsets and
after restarting commits.
