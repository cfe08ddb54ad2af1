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

=============================  ====================================================
Part                           Function
=============================  ====================================================
``hrx_tb_model.cpp``           transmitter, channel, phase interpolator and ADC
``hrx_tb_dpi.cpp``             DPI-C entry points, scoreboard, phase and timestamp
                               measurements
``hrx_tb_apb.svh``             APB4 requester tasks
``hrx_tb_lane.svh``            resets, bring-up, lock wait, checked traffic
``hrx_tb_tests.svh``           the main tests and the test list
``hrx_tb_tests_<area>.svh``    the tests of one area and their dispatcher
``tb.mk``                      build and run rules, included by the Makefile
=============================  ====================================================

Every test is a task ``test_<name>``. The test list at the end of
``hrx_tb_tests.svh`` starts each test in a process of its own with a line
``HRX_TB_TEST(<name>)``, and each file of tests that keeps its own
``run_<area>_test(name, found)`` dispatcher (``mlse``, ``adapt``, ``mon``)
with a line ``HRX_TB_GROUP(<area>)``. The processes wait until power-up is
done. Then the process that owns the name given by ``+TEST`` runs the test
and ends the run, and an unknown name fails. A new test is one line in the
list, or one line in its area's dispatcher, and its name in ``TB_TESTS`` of
``tb.mk`` if CI is to run it.

We keep one process per test because Verilator inlines every task a process
calls into that process's coroutine. With all tests behind one dispatcher
the coroutine had about 218,000 lines of C++, which gcc took more than half
an hour to optimize at -O1. Split, the largest is the dispatcher of one area
(fewer than 50,000 lines). The reduced build is compiled at -O1. The full
build stays at -O0 unless ``TB_OPT=-O1`` is given, because at -O1 its C++
took about 540 s more CPU time than its CI runs saved.

ADC and channel model
~~~~~~~~~~~~~~~~~~~~~

The transmitter sends PAM4 (with optional Gray coding and 1/(1+D) mod 4
precoding) or NRZ symbols from random data or PRBS7/15/31, at an offset of
``PPM`` from the ADC clock. A test can step the offset in traffic
(``ppm_live``) or let it follow a triangle from its present value to the
negative and back (``ppm_ramp_ui``, the length of one leg in UI), updated
once per block with the symbol phase kept continuous. It can also move the
live stream by a fraction of a symbol period without restarting it
(``phase_step``), so that every later sample lands that much later in its
symbol. The received signal is the sum of the symbols'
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
blocks after each lock and then held. The scoreboard keeps those blocks until
they hold at least 64 bits and one offset fits them better than every other,
and then checks them with that offset. One block can be too short to tell. An
nrz_26g block at 16 symbols has 16 bits, and on random data one of the 24
wrong offsets matches a clean block exactly in about one lock in 2,700. When
the search took the first best offset of a single block, a match below the
right offset won in about one lock in 5,500 and read as BER 0.5 on a lane
whose every bit was right (``top_acquire`` seeds 48001 and 38147, offsets -11
and -6). Kept blocks that no single offset fits to within a quarter of their
bits, or that are still tied at 256 bits or at a fall of ``pcs_valid``, count
as unaligned and wrong. Every bit of every valid block is
compared. The coordinate follows the sampling instant, so a slipped symbol
would match its own transmitted symbol. The scoreboard therefore also keeps
the shift between transmitted and sample index that the alignment found, and
counts a slip on the first valid block in which any symbol comes from
another transmitted symbol. It also counts the valid blocks of a lock that
hold any symbol off against that lock's alignment, which are the blocks
with slipped data of ``doc/interface.rst``. While ``pcs_valid`` is low, the data,
low-confidence flags and marker must be zero. The expected bits are derived
from the transmitted levels under the bank the block should have used, so a
commit of LANE_CTRL changes the expectation at the epoch edge, and every
block must match one bank completely.

A reconfiguration that restarts the lane (a new MODE or FFE main position,
as in ``mode_switch`` and ``ts_relock``) is done receiver first. The bring-up
writes and COMMIT go out while the transmitter keeps its stream, and the
transmitter starts its new stream only once the restart has dropped
``pcs_valid``. That fall must come within ``HRX_LANE_LAT + 2`` cycles of the
COMMIT write, because the restart block is loaded at the next block boundary
and is invalid when it reaches the port. We switch the transmitter last
because its new stream starts at a random symbol phase, which is a phase
step outside the operating conditions of ``doc/interface.rst``. With the
transmitter first, the valid blocks of the old lock between the step and the
fall carried errors that the specification does not rule out (up to 84 of
the 88 such blocks of a reconfiguration in ``ts_relock`` at 16 symbols). The
scoreboard keeps the old bank until the first block with ``pcs_valid`` low,
because blocks in flight at the commit finish under the old bank
(Configuration, shadows and commit). This holds for ``commit_ffe_main`` as
well, where the transmitter keeps its stream. With the new bank taken at the
COMMIT write, the 4 valid blocks between the write and the fall were counted
as errors.

Tests
-----

``make test TEST=<name> BUILD=<dir> [BUILD_SIZE=full|reduced] [knobs]`` runs
one test, for example ``make test TEST=top_acquire MODE=pam4_53g PPM=200
SEED=3``. ``make test`` runs the unit tests and the top-level tests of the
CI lists (``make tb-tests-full`` and ``make tb-tests-reduced`` print them,
and ``dv/run_tests.sh`` adds ``commit_tables`` in pam4_26g, ``reach`` in
pam4_26g on the short channel, ``freq_step`` at -40 ppm, ``false_zone``,
``wrong_lock`` and ``commit_detect_all`` in the two 26.5625 GBd modes,
``top_acquire`` at
-200 ppm, and the seeds that fail inside the operating conditions and are
listed, as in Faults inside the operating conditions) at their short
defaults, as CI does, and
``make tb-acquire-seeds SEEDS=20`` runs the acquisition target over seeds 1
to 20 at +200 and -200 ppm and prints the slowest lock.
``make tb-sj-seeds SEEDS=5`` runs ``top_sj`` in pam4_53g on the mid channel
(0.2 UIpp at 2 MHz, +200 ppm) for seeds 1 to 5, prints the peak phase error
of each and the worst, and fails if a run fails or the worst is above
0.06 UI.
``make tb-sj-range`` runs the same target across the lane's SNR range, at
+200 and -200 ppm for seeds 1 to ``SEEDS``, on five points (``SJ_POINTS``):
the clean channel with no noise before the quantizer (42.0 dB at the ADC),
with 0.25 LSB of noise (39.6 dB with the quantization) and at 32.0 dB, the
mid channel at 29.5 dB (``SNR=30``) with its taps file, and the mid channel
at 25.0 dB (``SNR=25.16``, 1.50 LSB of noise) with FFE_MAIN 193 at position
4 written alone. It prints every peak and the worst, and fails above
0.06 UI.
``make tb-nrz-acquire`` runs the test ``nrz_acquire`` in nrz_26g on the short
and mid channels at +/-100 and +/-200 ppm with seeds 1 to 3 (``NRZ_SEEDS``),
two runs at a time (``TB_JOBS``). The test counts the sequencer's climbs from
signal detect to lock through the top's hierarchy, and each run must lock on
its first climb and within the NRZ acquisition bound of
``doc/units/cdr.rst``. The target prints every lock time and is not in CI.
``NRZ_CHANNELS``, ``NRZ_PPMS`` and ``NRZ_KNOBS`` change the case. ``make
tb-nrz-filed`` runs the filed case of the short channel with it, every tap
written as filed (FFE_MAIN 113 at position 4, FFE_PRE1 6 and FFE_TAP[5..11]
of -2, -4, -2, -1, -1, -1 and -1) at 31 dB, at the four offsets on seeds 1
to 4 (``NRZ_FILED_SEEDS``). Its bound at 144 symbols is 3,347 blocks from
signal detect. On the RTL of 8fb9c60 all 16 runs lock on the first climb
2,451 blocks (352,944 UI) after signal detect with no bit error after lock,
in 5 s of wall time each at ``TB_OPT=-O1``, and so do all 16 on the RTL of
296c243, before the NRZ rise guards, so the filed misses do not show here
(``nrz-144-short-climb``).
Without knobs a test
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
``CHANNEL``        short, mid, long or clean, from ``dv/tests/cases/channel``
``SNR``            signal-to-noise ratio in dB at the ADC input
``SJ_UIPP``        sinusoidal jitter, UI peak to peak, at ``SJ_MHZ``
``SJ_BOUND``       bound in UI that ``top_sj`` also holds its peak to (``sj_peak_bound``)
``SJ_ERRORS``      wrong bits that ``top_sj`` allows under the jitter (``sj_error_bound``)
``RJ_UI``          random jitter, UI rms
``MISMATCH``       scale of the slice offset and gain errors (1 by default)
``ADC_OFFSET``     offset in LSB added to every slice's own offset (0 by default, -2.0 for
                   ``tiadc_offset``)
``SKEW_UI``        largest slice skew error in UI (0 by default)
``DETECT``         slicer, dfe1 or mlse
``MAIN``           FFE main position (``MAIN2`` is the second one of ``ts_relock``)
``MAIN_TAP``       main tap written to FFE_MAIN alone, with no FFE_TAP or FFE_PRE1 write,
                   so the free taps start from their preset (taps file if not given)
``PRECODE``        1/(1+D) precoding at both ends, ``GRAY`` Gray coding
``PRBS``           0 random data, 1 to 3 for PRBS7, PRBS15 and PRBS31
``DATA_CYCLES``    length of the checked stretches, 600 blocks by default
``RELOCKS``        relocks per mode and main position in ``ts_relock``
``TS_MODES``       one mode for ``ts_relock`` instead of all three
``CDR_KP``         CDR_KP and CDR_KI to program, reset values (3 lower at 16 symbols) if
                   not given
``ADAPT_CTRL``     ADAPT_CTRL to program (hex), reset value if not given
``FAST_TIMERS``    shorter sequencer timers (512, 256, 128 blocks)
``SEQ_WATCHDOG``   acquisition watchdog of ``sigdet_flap`` (3,000 blocks, times 9 at 16 symbols)
``WATCHDOG``       testbench cycle limit
``VERBOSE``        1 or 2 prints STATUS, the code and the data phase while waiting
                   for lock (``reach``: the sequencer state, the code, the data
                   phase and CDR_PPM), every 500 or 50 cycles
``RAMP_US``        length of one leg of the ``pi_wrap_ramp`` triangle in us
                   (``2 * PPM / 12``, 16.7 at the default 100 ppm)
``PI_SIGN``        -1 turns the interpolator around, to diagnose a loop that
                   settles on the wrong side of the eye; tests never use it
``STEP_UI``        phase step of ``phase_step`` in symbol periods, positive for later
                   sampling (0.25 by default)
``STEP_PPM``       frequency step of ``freq_step``, positive for a faster transmitter
                   (40 by default). ``PPM`` is then the offset before the step,
                   ``-STEP_PPM / 2`` if not given
``START_UI``       one start phase of ``false_zone`` from the lock point, in UI of the mode,
                   instead of its four
``MAIN_TAP``       main tap to program instead of the taps file's (``PRE1`` the first
                   precursor)
``FFE_TAPS``       comma list of the taps from ``MAIN + 1`` on, every other free tap 0.
                   ``timeout_climb`` writes FFE_TAP only with it and FFE_PRE1 only with
                   ``PRE1``, so without them the free taps start from the preset
``CLIMBS``         climbs that ``timeout_climb`` watches for a lock (4 by default)
``FORCE_TIMEOUT``  1 makes ``timeout_climb`` end its first climb with a short
                   SEQ_WATCHDOG and commit the reset watchdog once the timeout shows
``KEEP_WATCHDOG``  1 skips that restore, so every climb times out and the relock
                   check must fail. Tests never use it
``RAMP_PPM``       peak of the ``ramp_hold`` triangle (100 by default)
``ADC_SNR``        SNR at the ADC in dB, quantization included, in place of ``SNR``
``NOISE_SNR``      raised noise of ``lock_margin_noise``, as ``SNR`` (see Lock-margin tests)
=================  ==================================================================

=======================  ==========================================================================
Test                     What it checks
=======================  ==========================================================================
``top_acquire``          Lock from signal detect, in UI, against 400,000 UI in pam4_53g at 144
                         symbols. Then error-free data, the live FFE taps (equal to the
                         programmed ones when FFE adaptation is off), the CDR_PPM readout
                         (checked at every lock of every test, see CDR_PPM readout check),
                         LATENCY_UI and one timestamp.
``top_sj``               Peak sampling-phase error after lock under ``SJ_UIPP`` at ``SJ_MHZ``,
                         against 0.06 UI in every mode, and against ``SJ_BOUND`` and
                         ``SJ_ERRORS`` where they are given.
``pi_wrap``              Error-free data without a slip while ``pi_code`` wraps through 127
                         to 0 at ``+PPM``. The transmitter then steps to ``-PPM`` in traffic,
                         a step outside the operating conditions. Where the lane slips, the
                         test measures the time from the first slipped block on the PCS
                         port to the fall of ``pcs_valid`` and from the fall to its rise,
                         and checks both against the bounds of the interface
                         specification (Operating conditions). Then error-free data and
                         wraps back at ``-PPM``.
``pi_wrap_ramp``         After lock at ``+PPM`` the transmitter offset ramps linearly to
                         ``-PPM`` and back, each leg ``RAMP_US`` long, by default at the
                         fastest ramp of the operating conditions (12 ppm/us, legs of
                         16.7 us at 100 ppm, a 30 kHz triangle). No bit error, no slip, no
                         drop of ``pcs_valid``, wraps of ``pi_code`` in both directions, and
                         the model's offset reached both ends. The peak sampling-phase error
                         over the ramp is reported.
``freq_step``            The transmitter offset steps by ``STEP_PPM`` at a seeded cycle after
                         lock. A step within the operating conditions must pass with no slip,
                         no bit error and no fall of ``pcs_valid``, and a larger one within
                         the bounds for a slipping lane. See Frequency-step test
                         (``make freq_step STEP_PPM=40``).
``single_level``         See Adaptation tests.
``los_relock``           Signal detect and the signal drop while locked, then ``adc_valid``
                         drops. ``pcs_valid`` falls within 8 cycles and the lane relocks.
``sigdet_flap``          Without signal for longer than the acquisition watchdog, IRQ_STATUS
                         holds only commit_done, because the watchdog starts on signal detect.
                         A signal that arrives after that still locks.
                         Signal detect dropping for 2 to 10 cycles every 24 to 324 cycles ends
                         in lock or timeout within the watchdog, and the lane locks once it
                         settles.
``reset_lane``           Lane reset in traffic. ``pcs_valid`` low, lane registers and
                         TS_CAPTURE give PSLVERR, STATUS.lane_reset, shadows kept. A lane access
                         set up in the cycle ``rst_n`` rises or the next one gives PSLVERR, and
                         one set up a cycle later completes normally, each with one wait state.
                         Then relock, data and a timestamp counted from the new origin.
``reset_apb``            APB reset in traffic. Lock and data undisturbed, shadows at their
                         defaults (LOCK_CTRL with the build's window), IRQ state cleared, an
                         access in the first cycle after release.
``commit_back2back``     Three COMMITs in a row: STATUS.commit_busy and commit_pending, one
                         held commit fires after the first leaves flight, the rest merge.
``commit_inflight``      A LANE_CTRL write and COMMIT during a commit in flight. The held commit
                         carries the write and its blocks decode with it.
``commit_detect``        DETECT commits to slicer and back to dfe1 under traffic, no errors.
``commit_precode``       PRECODE commits under traffic. Blocks of the old epoch decode without,
                         the new with, and the edge is ``HRX_LANE_LAT`` after the commit.
``commit_ffe_main``      A new main position restarts the climb, relocks, and LATENCY_UI
                         follows the new position. Every valid block is checked (see below).
``mode_switch``          ``FROM`` to ``TO`` under traffic, relock, data in the new mode and a
                         timestamp. Every valid block is checked (see below).
``ts_relock``            ``RELOCKS`` relocks per mode (all three) and main position (``MAIN`` and
                         ``MAIN2``). Arrival time within 2 PI steps of the model, PI_PHASE,
                         the marked block, LATENCY_UI equal to its formula and constant.
                         Every valid block is checked (see below).
``ui_pause``             ``adc_valid`` low for 1,000 cycles while locked, relock, and a
                         timestamp still within 2 PI steps.
``false_zone``           Four climbs that start -0.42, -0.35, -0.49 and +0.5 UI from the lock
                         point, the first from power-up and the others after a loss of
                         signal. Each must lock on that climb within the acquisition bound
                         and carry every bit, and a climb after a timeout within the relock
                         bound. See False-zone and DETECT-commit tests.
``commit_detect_all``    DETECT commits through every ordered pair of detectors, with the
                         tables adapting and then frozen. The sampling phase must stay
                         within 0.06 UI of the lock point, the lock and ``pcs_valid`` must
                         hold, and no bit may be wrong.
``relock_reload``        The climbs after a loss of lock, a loss of signal and a timeout start
                         from the registers.
                         Each time the live taps and targets are first shown to differ from
                         the start values, and then read in ``PHASE`` of the next climb. After
                         a fall every FFE_TAP_LIVE must equal the start tap that the test
                         works out from its own writes (see Relock reload test) and every
                         LVL_TARGET_LIVE the LVL_TARGET it wrote or the reset value.
                         The loss of lock must relock within the relock bound of the
                         interface specification, the climb after the timeout within the
                         same bound counted from the timeout, and the data after each
                         relock must be error-free.
``timeout_climb``        The bring-up registers are written while ``rst_n`` holds the lane in
                         reset, and signal detect is high when it leaves reset, so the first
                         climb starts at the implicit commit. Every climb must end in lock
                         or a timeout within SEQ_WATCHDOG, and after each timeout
                         ``pcs_valid`` must rise within the relock bound counted from the
                         cycle in which ``irq`` shows IRQ_STATUS.timeout. In nrz_26g on the
                         short and mid reaches within 200 ppm the first climb must also lock
                         within the NRZ acquisition bound, counted from the cycle the lane
                         leaves reset. Then error-free data without a slip. Only a variant
                         runs it (``TB_TESTS_LOOP``). With ``FORCE_TIMEOUT`` see Forced
                         timeout from the preset.
``ramp_hold``            After lock at ``PPM`` the transmitter follows a triangle between
                         ``+RAMP_PPM`` and ``-RAMP_PPM`` at 12 ppm/us for ``DATA_CYCLES``,
                         joined on its rising leg at the locked offset. No slip, no bit
                         error, no fall of ``pcs_valid``, and both ends of the triangle
                         reached. Only a variant runs it (``TB_TESTS_LOOP``).
``lol_relock``           A loss of lock forced through LOCK_LIMIT and LOCK_CTRL about 300
                         blocks into a lock from the bring-up written in reset. The climb
                         after it must lock with no timeout first, ``pcs_valid`` must be back
                         within the relock bound of its fall, CDR_PPM must read the offset
                         and no valid bit may be wrong. Only variants run it
                         (``TB_TESTS_LOL``). See Forced loss-of-lock test.
``tiadc_trims``          After lock and ``DATA_CYCLES`` blocks of error-free data, every
                         offset trim must lie within 1.5 codes of four times its slice's
                         offset in the ADC model, ``ADC_OFFSET`` included. Only variants
                         run it (``TB_TESTS_TRIM``).
``wrong_lock``           A lock on wrong decisions made by register writes
                         (``dv/tb/hrx_tb_tests_lock.svh``, ``TB_TESTS_LOCK``), in each mode
                         (``wrong_lock_pam4_26g``, ``wrong_lock_nrz_26g``). With LOCK_LIMIT
                         and the error magnitude opened and level and target adaptation off,
                         a commit of the live targets must keep the lock with clean data, and
                         a commit of zero targets must take ``pcs_valid`` low within
                         ``12 + (LF + 1) * 2^LW`` blocks of the COMMIT write, clear
                         STATUS.lock, set IRQ_STATUS.lol and leave the next climb to time
                         out. Written back, the registers must let the lane relock.
``lock_margin_noise``    Noise raised on a locked lane to a bit error rate of about 1e-3, then
                         lowered at the first timeout. See Lock-margin tests.
``lock_margin_low_snr``  A lock at 25 dB at the ADC on its first climb, then a hold of 128 lock
                         windows with no bit error and no loss of lock. See Lock-margin tests.
=======================  ==========================================================================

``ts_relock``, ``mode_switch`` and ``commit_ffe_main`` compare every block
that ``doc/interface.rst`` promises to be correct. That is every block with
``pcs_valid`` high from the first lock to the end of the run, and a single
bit error among them fails the test (``<test>_all_data``). The rule rests on
three sections of that document:

* Operating conditions. The transmitter keeps a static offset (100 ppm by
  default) while any valid block is sampled, so no symbol may be wrong, lost
  or repeated within a lock (``<test>_no_slip``).
* Latency. At a loss of signal the signal and ``sigdet_async`` drop
  together, and the blocks that stay valid for up to 8 cycles were sampled
  before the drop. While ``pcs_valid`` is low, the data, flags and marker
  must be zero (``<test>_idle_outputs``).
* Configuration, shadows and commit. At a restart the blocks in flight finish
  under the old bank, and ``pcs_valid`` stays low until the new lock, which
  is why the transmitter may switch once it has fallen.

Blocks with ``pcs_valid`` low are the only ones not compared.

Detector tests
~~~~~~~~~~~~~~

The detector tests run on the long channel unless ``CHANNEL`` is given. They
need an FFE that leaves the first post-cursor to the detector, so their
bring-up programs the trellis taps and branch targets that the model writes
into ``dv/tests/cases/mlse/<channel>_trellis_taps.txt``, and in pam4_26g
into ``<channel>_26g_trellis_taps.txt``, the design for the channel at that
rate. ``TRELLIS_53G=1`` makes pam4_26g program the 53.125 GBd design
instead, which locks the long channel near +0.34 UI and lies outside what
the interface covers (``detect-switch-26g``). nrz_26g still programs the
53.125 GBd design. The targets go into
LVL_TARGET with a commit that has level and target adaptation off, because
only then does a commit without a restart reload them. A second commit
brings the trellis taps and the programmed ADAPT_CTRL. The lane then locks at
the run's ``SNR`` (30 dB by default) and the tests change the noise in
traffic. DETECT is switched by commits, so dfe1 and mlse are measured on the
same adapted lane. Once locked, ``detect_short`` and ``detect_ber`` write
LOCK_CTRL.margin 0 with a commit before they raise the noise. With the reset
limit a lock is dropped once more than about 3.5e-5 of the PAM4 decisions
are wrong, and these tests hold the lane near 1e-4 and above.

==================  ============================================================================
Test                What it checks
==================  ============================================================================
``detect_short``    dfe1 and mlse at 19.0 dB (``SNR`` overrides it), twice each, 100,000 bits
                    per turn. dfe1 must make at least 10 bit errors and mlse fewer than half as
                    many. The model's figures at 19.0 dB are 2.9e-4 and 7.3e-5, a ratio of 4.0.
``detect_ber``      dfe1 and mlse each stepped by 0.5 dB from ``BER_START_DFE1`` (19.5 dB) and
                    ``BER_START_MLSE`` (18.5 dB) until two points bracket BER 1e-4, at least
                    2,000,000 symbols per point. Reports the SNR of each at 1e-4 by log-linear
                    interpolation and requires mlse to need at least 1.0 dB less. Run by
                    ``make tb-detect-ber``, not in CI.
``mlse_fullscale``  DETECT mlse at 30 dB with rounds of 10,000 symbols of level 3 held (the
                    trellis FFE output at full scale), 10,000 of level 0 and 20,000 of
                    alternating levels 0 and 3, with 5,000 random symbols after each, until
                    10,000 blocks of these patterns have passed. No bit error and no
                    ``pcs_valid`` drop, the engine checker's assertions on throughout. The
                    held runs are limited because without transitions the sampling phase
                    drifts with the residual frequency error.
``detect_switch``   DETECT dfe1 to mlse, back, and again, by commits under traffic at 30 dB. No
                    bit error in any 360-cycle stretch across an epoch edge, so the first mlse
                    block is decided in full, no ``pcs_valid`` drop, and the scoreboard's
                    alignment offset and alignment count unchanged, so the latency did not
                    move.
==================  ============================================================================

We ran ``detect_ber`` with ``make tb-detect-ber SEED=<n>`` at both sizes
for seeds 1 to 3, with the start-tap preset of ``doc/units/ffe.rst``, the
full build compiled with ``TB_OPT=-O1``. Every run in the table is on the
RTL of d661745. Only seed 1 at 16 symbols reaches the target, by 0.01 dB,
which is well inside the spread between seeds. On the RTL of 2a9ee1e the
gains were 1.01, 0.80 and 0.84 dB at 144 symbols and 1.02, 0.86 and 0.90 dB
at 16, so seed 1 at 144 symbols has dropped below the target. The reference
model predicts 0.95 dB (``doc/model.rst``).

=====================================================  ====  ============  ============  =======
Build                                                  Seed  mlse at 1e-4  dfe1 at 1e-4  Gain
=====================================================  ====  ============  ============  =======
``make tb-detect-ber BUILD_SIZE=full``                 1     18.92 dB      19.85 dB      0.93 dB
``make tb-detect-ber BUILD_SIZE=full SEED=2``          2     19.02 dB      19.80 dB      0.77 dB
``make tb-detect-ber BUILD_SIZE=full SEED=3``          3     18.94 dB      19.81 dB      0.88 dB
``make tb-detect-ber BUILD_SIZE=reduced``              1     18.83 dB      19.84 dB      1.01 dB
``make tb-detect-ber BUILD_SIZE=reduced SEED=2``       2     18.94 dB      19.80 dB      0.86 dB
``make tb-detect-ber BUILD_SIZE=reduced SEED=3``       3     18.94 dB      19.87 dB      0.93 dB
=====================================================  ====  ============  ============  =======

At 144 symbols in seed 1 the points were 2.18e-4 and 8.65e-5 for mlse at
18.5 and 19.0 dB, and 1.84e-4 and 7.72e-5 for dfe1 at 19.5 and 20.0 dB, each
over 4,000,032 bits. No run dropped ``pcs_valid`` at any point. Before the
preset the same runs gave 0.98 dB at 144 symbols (seed 1) and 0.84 to
0.99 dB at 16 symbols (seeds 1 to 3). At 16 symbols ``detect_short`` passes
with 80 dfe1 and 17 mlse bit errors in 200,000 bits each at 19.0 dB,
``mlse_fullscale`` passes with no bit error in 441,856 bits over 10,000
blocks of held rails and alternating extremes, and ``detect_switch`` passes.

Adaptation tests
~~~~~~~~~~~~~~~~

These tests are in ``dv/tb/hrx_tb_tests_adapt.svh`` and their names in
``TB_TESTS_ADAPT``, except ``single_level``, which keeps its place in the
main list.

``adapt_converge`` loads the long channel itself, whatever ``CHANNEL`` says,
programs the main tap and the first precursor from ``long_taps.txt`` and
writes the 22 free taps as 0, so they start from the post-cursor preset of
``doc/units/ffe.rst``. After lock it runs four
quarters of 6,000 blocks at 144 symbols (54,000 at 16, the same time in UI)
with every setting at its reset value. The reference is
``dv/tests/cases/adapt/converged_long.txt``, written by ``make model``. For
every sampling phase from -0.25 to +0.25 UI in 1/128 UI steps it holds the
float LMS solution of the free taps and the UI-spaced pulse at that phase.
The test takes the row nearest the mean sampling phase of the last quarter
and computes, for the solution and for FFE_TAP_LIVE, the error power at the
FFE output against adapted branch targets (residual intersymbol interference
at every lag except the cursor and the first post-cursor, plus the noise
through the taps, at the run's SNR).

From the post-cursor preset the FFE keeps most of the first post-cursor
(tap 5 ends near -97, against -34 in the solution) instead of handing it to
the branch targets, because the error surface is almost flat along that
trade. The larger taps carry more input noise, which is most of the excess
in the runs below.

We measure the distance as this excess error power rather than tap by tap.
The first post-cursor tap trades against the branch targets, so the error
surface is almost flat along some directions and the taps can sit tens of
LSBs from the solution at nearly the same error. In the model's closed loop
the steady state lies 1.9 LSB^2 above the solution on the long channel
(from the programmed taps), 0.9 on mid and 1.1 on short.

================================  =========================================================  =========
Check                             Rule                                                       Limit
================================  =========================================================  =========
``adapt_converge_taps``           excess error power of FFE_TAP_LIVE                         4.0 LSB^2
``adapt_converge_phase_walk``     mean phase of the last quarter minus the third             2/128 UI
``adapt_converge_after``          bit errors in ``DATA_CYCLES`` blocks after the run         0
``single_level_*_freq``           change of CDR_FREQ across one run                          see below
``single_level_*_taps``           FFE_TAP_LIVE entries read twice inside the run             unchanged
``single_level_*_levels``         LVL_TARGET_LIVE entries read twice inside the run          unchanged
``single_level_*_data``           bit errors while the run passes the lane                   0
``commit_tables_*_edge``          bit errors and ``pcs_valid`` falls across a DETECT commit  0
``commit_tables_*_first_blocks``  bit errors in the valid blocks after a MODE commit         0
================================  =========================================================  =========

The phase limit separates a walk from noise. A walk is a steady drift, and
over a quarter (864,000 UI) the PI dither and the noise of the adapted taps
average to well below one PI step, so two steps between the last two
quarters mean the loop and the adaptation pull each other along.

``single_level`` locks on the default channel and then, twice for every
level, forces a 2,000-symbol run of that level into the traffic. A block
with fewer kept detector terms than ``min_trans`` is sparse. From the
documented timing of the sparse flag the values hold as follows:

* the levels (LVL_TARGET_LIVE) from 9 cycles after the first block that
  lies wholly inside the run to 14 cycles after the last one, through the
  sparse flag and its 8-block hang-over,
* the applied taps (FFE_TAP_LIVE) from 10 cycles after the first such block
  to 45 cycles after the last, because a swap needs a whole round of 32
  cycles without a hold.

The run starts within two blocks of the request, so the test reads a set of
entries at the start of each window and again at its end and requires them
equal. A read takes 4 cycles. At 16 symbols one run covers 7 taps and 12
levels. At 144 symbols a run lasts only 14 blocks and covers one tap and one
level. The eight runs rotate through the entries.

CDR_FREQ is read before the request and after the run has passed s5. Sparse
blocks hold the integrator, so only the other blocks between the two reads
can move it, each by at most ``|total| * 2^(20 - ki)`` in TRACK. The loop
model's largest block total at lock on the mid channel at 30 dB is 264 at
144 symbols and 54 at 16 (9,000 and 60,000 blocks at -0.03, 0 and
+0.03 UI), and the test allows 330 and 70 per block, times 16 for the
default ``ki``, times the number of blocks in the read window that are not
wholly inside the run.

``commit_tables`` locks in dfe1 and commits DETECT through every ordered
pair of slicer, dfe1 and mlse, then MODE to nrz_26g together with DETECT
slicer, the three settings again, and back to pam4_53g with mlse. Each
DETECT commit is followed for two flight times plus 16 cycles, and every
valid block in that time, the first blocks of the new epoch included, must
decode without error. A MODE commit restarts the climb. The valid blocks
from the commit to 76 cycles after lock must be free of errors.

Convergence figures
~~~~~~~~~~~~~~~~~~~

In the model's closed loop from zero free taps with the earlier coarse gear
(``mu_ffe - 2``) (144 symbols, 30 dB, phase fixed at the cursor, the climb of
``doc/units/seq.rst``, no clock recovery)
the taps converge by 1,200 blocks on the short channel at the reset step size
(``mu_ffe`` 10). On mid they need ``mu_ffe`` 7 to converge within 1,800
blocks, and at 10 they still leave 17 % of early decisions wrong after
5,400. On the long channel this loop does not converge within 9,000 blocks
from zero free taps, because the early-DFE eye is closed before the branch
targets have learned the first post-cursor (35 % of early decisions wrong
when the FFE step begins). That is why the free taps start from the
post-cursor preset when none is programmed. From the preset the lane locks
on the long channel on its first climb, as the table shows.

==================================================================  ================================================
Run                                                                 Result
==================================================================  ================================================
``make adapt_converge BUILD_SIZE=reduced``                          lock after 21,779 cycles (348,464 UI) from
                                                                    signal detect, on the first climb, excess 1.67
                                                                    LSB^2 over the LMS solution (7.94 LSB^2) at
                                                                    -0.0078 UI, largest tap difference 53.8 LSB,
                                                                    mean phase by quarter -0.0007, -0.0047, -0.0053
                                                                    and -0.0049 UI (walk 0.0004 UI), no bit error
                                                                    after
``make adapt_converge BUILD_SIZE=reduced SEED=2``                   lock after 21,779 cycles, excess 1.31 LSB^2,
                                                                    largest tap difference 54.8 LSB, mean phase by
                                                                    quarter -0.0012, -0.0040, -0.0058 and -0.0055
                                                                    UI (walk 0.0003 UI), no bit error after
``make single_level BUILD_SIZE=reduced``                            59 checks pass. In 8 runs no FFE_TAP_LIVE or
                                                                    LVL_TARGET_LIVE entry changed (56 tap and 96
                                                                    level read pairs) and CDR_FREQ moved by 256 to
                                                                    9,984 against a limit of 51,520
``make commit_tables BUILD_SIZE=reduced``                           43 checks pass, no bit error across 11 DETECT
                                                                    commits and 2 MODE commits, relock after 21,760
                                                                    cycles in both nrz_26g and pam4_53g (50,690 in
                                                                    nrz_26g before the NRZ loop was opened in FREQ)
==================================================================  ================================================

These runs are at 16 symbols, the size at which CI runs them, with seed 1
unless given. None has been run at 144 symbols.

Long-channel bring-up
~~~~~~~~~~~~~~~~~~~~~

``long_bringup`` is in ``dv/tb/hrx_tb_tests_long.svh`` and its name in
``TB_TESTS_LONG``. CI runs it at both sizes with seed 1. It loads the long
channel itself and programs only what the specification's firmware bring-up
writes: MODE, DETECT, LANE_CTRL with the precoding bit, FFE_MAIN (the main
tap of ``long_taps.txt``, 199 at position 4), CDR_KP and CDR_KI at their
reset values, IRQ_ENABLE.lock and COMMIT. At 16 symbols it lowers CDR_KP and
CDR_KI by 3 and multiplies the sequencer timers and the watchdog by 9, as
``doc/interface.rst`` asks of the software of the reduced build. Every other
register keeps its reset value, so the free FFE taps start from the
post-cursor preset. The transmitter runs at 200 ppm unless ``PPM`` is
given, and the scoreboard checks every valid block from the first one.

==============================  ===============================================================
Check                           Rule
==============================  ===============================================================
``long_bringup_idle``           STATUS shows WAIT_SD and no lock before signal detect
``long_bringup_lock``           the lock interrupt within the first climb: ``TF + TP + 3 TA``
                                blocks and 16 DETECT windows from signal detect, plus 64 cycles
``long_bringup_first_climb``    no loss of lock, loss of signal or timeout in IRQ_STATUS
``long_bringup_after_*``        ``DATA_CYCLES`` times ``144 / SYMBOLS`` blocks after lock without
                                a bit error or a ``pcs_valid`` drop
``long_bringup_no_relock``      STATUS.lock still set, and no second lock, loss of lock, loss of
                                signal or timeout since
``long_bringup_all_data``       no bit error in any valid block since signal detect
==============================  ===============================================================

``make tb-long-seeds`` runs it for seeds 1 to ``LONG_SEEDS`` (3) at the
build's size and prints each lock time.

======================================================================  ===========================================
Run                                                                     Result
======================================================================  ===========================================
``make tb-long-seeds BUILD_SIZE=full`` and the same with ``PPM=-200``   every seed locks on its first climb after
                                                                        352,944 UI (2,451 cycles) from signal
                                                                        detect, no bit error (6 runs)
``make tb-long-seeds BUILD_SIZE=reduced`` and the same with             every seed locks on its first climb after
``PPM=-200``                                                            348,464 UI (21,779 cycles), no bit error
                                                                        (6 runs)
======================================================================  ===========================================

Both lock times are those of a clean climb: the sequencer's timers and two
DETECT windows after signal detect is debounced. Before the preset the lane
locked on the long channel only after several climbs. With a first
post-cursor tap of half the main tap alone it locked on the first climb at
16 symbols, but at 144 symbols and 200 ppm the frequency detector did not
pull in and the climb timed out.

Reach tests
~~~~~~~~~~~

``reach`` (``dv/tb/hrx_tb_tests_reach.svh``) brings the lane up on any
channel and mode with the specification's bring-up writes alone, as ``long_bringup``
does, and compares its mean sampling phase after lock with the lock point
``phi_A`` of ``doc/units/cdr.rst`` (Lock point), the detector's zero under
the adapted equalization followed from ``phi_L``. The writes are MODE,
DETECT, LANE_CTRL, FFE_MAIN (the main tap of the channel's taps file),
CDR_KP, CDR_KI, the scaled timers at 16 symbols, IRQ_ENABLE and COMMIT. On
the short reach FFE_TAP is written from the same file as well, because
``doc/units/ffe.rst`` tells firmware to program it there. FFE_PRE1 keeps its
reset value 0 everywhere. ``phi_L`` and ``phi_A`` come from
``dv/tests/cases/reach/lock_points.txt`` (``doc/model.rst``, Lock point on
each reach), computed from the taps these writes start the climb from, and
the table also says which reaches get FFE_TAP, so the test and the model
cannot disagree on it. A run at another SNR, main position or detector fails
``reach_model``, because the table holds no point for it.

The climbs are counted at the ports. IRQ_ENABLE has the lock, loss of
lock, loss of signal and timeout bits, and every loss of lock, loss of
signal or timeout before the lock event ends a climb. The test notes the
data phase and CDR_PPM at each such event. The mean sampling phase is the
circular mean of the ADC model's sampling coordinate over every sample from
the block in which ``irq`` is first seen high with the lock event to the end
of the two data runs. With the default ``DATA_CYCLES`` of 600 that is about
10,800 blocks at 16 symbols and 1,200 at 144, and ``reach_phase_span``
fails below 1,000. ``irq`` rises in the cycle IRQ_STATUS.lock sets, so the
window starts no earlier than the first block after STATUS.lock rises. The
test does not measure how many blocks later it starts, which by the
sequencer's timing example should be one at most. The samples are read from
the ADC model's history two cycles behind, so the test's own register
accesses do not delay the window. The tolerance is the specification's
0.05 UI of the mode (``ReachTolerance``). The mean over the second data run
alone and ``phi_L`` are printed beside it, but nothing is checked against
them.

================================  ========================================================================
Check                             Rule
================================  ========================================================================
``reach_model``                   the table has the mode and channel and was made at the run's SNR, main
                                  position and detector
``reach_idle``                    STATUS shows WAIT_SD and no lock before signal detect
``reach_lock``                    lock before the testbench's watchdog leaves too little time for the
                                  data runs
``reach_first_climb``             no loss of lock, loss of signal or timeout before the lock event
``reach_timeout_relock_bound``    after a timeout, ``pcs_valid`` up within ``TF + TP + 3 TA + 16 * 2^LW``
                                  blocks of the cycle in which IRQ_STATUS.timeout sets
``reach_bound``                   signal detect to lock within ``SD + 3 + TF + TP + 3 TA + LG * 2^LW``
                                  blocks (the clean climb) in the PAM4 modes, and within the NRZ
                                  acquisition bound of ``doc/units/cdr.rst`` in nrz_26g, both from the
                                  registers as programmed
``reach_settle_*``                ``DATA_CYCLES`` times ``144 / SYMBOLS`` blocks after lock without a bit
                                  error or a ``pcs_valid`` drop
``reach_settled_*``               the same again
``reach_no_relock``               no lock, loss of lock, loss of signal or timeout event since lock
``reach_idle_outputs``            zero data, flags and marker in every block with ``pcs_valid`` low
``reach_all_data``                no bit error in any valid block since signal detect
``reach_phase_span``              the mean covers at least 1,000 blocks from lock and every sample of each
``reach_phase``                   mean sampling phase from lock within ``ReachTolerance`` of ``phi_A``
================================  ========================================================================

The NRZ acquisition bound is stated for the short and mid reaches only, and
the test applies it to the long reach as well. Every run prints one line
``RESULT reach`` with the mode, channel, offset, lock time in UI of the mode,
climbs, bound, mean sampling phase, ``phi_A``, their distance, the second
run's mean and ``phi_L``. ``make reach MODE=<mode>
CHANNEL=<channel> PPM=<ppm>`` runs one case. ``make
tb-reach-matrix`` runs every mode on the three reaches at +200 and -200 ppm
with seed 1 (``REACH_SEED``), ``TB_JOBS`` runs at a time, prints a line per
run and fails when a run fails. CI runs pam4_26g on the short reach at
+200 ppm as ``reach_pam4_26g_short``.

At 144 symbols the test writes neither the timers nor lowered gains, so the
climb runs on the reset values. The bound is then 2,451 blocks (352,944 UI)
in the PAM4 modes and 3,347 blocks (481,968 UI) in nrz_26g, the testbench's
watchdog is 60,000 cycles, and the two data runs give the mean 1,200 blocks.
Less the data runs, the watchdog leaves a little under 56,800 cycles to lock
in, room for three climbs that the acquisition watchdog ends and a clean fourth.
Nothing else in the target or the test depends on the size. Its logs go to
``tb_full/logs`` without the seed in their names, so a run with another
``REACH_SEED`` overwrites them. On the RTL of d661745 ``make
tb-reach-matrix BUILD_SIZE=full TB_OPT=-O1`` (seed 1) locks all 18 runs on
the first climb in 352,944 UI with no bit error, and the NRZ runs well
inside their bound of 481,968 UI. Every run settles within 0.036 UI of
``phi_A``. pam4_53g settles early of it by 0.036 and 0.026 UI on the mid
channel at +200 and -200 ppm and by 0.025 UI on the long channel at
-200 ppm, where on the RTL of 6d6636a no run lay further than 0.014 UI.
With the taps files written, ``make top_acquire BUILD_SIZE=full TB_OPT=-O1
MODE=pam4_26g`` (seed 1) locks on the first climb in 352,944 UI
on the short, mid and long channels at +200 and -200 ppm, within 0.019 UI
of the cursor. The short channel at -200 ppm is the case of the gap test of
the lobe-order rule (``doc/units/cdr.rst``, Frequency detector). Without it
``FREQ`` stepped ``freq`` once in 1,024 blocks there, and the lane locked only
on its fifth climb, after 2,271,024 UI and 0.085 UI early of the cursor
(``make top_acquire BUILD_SIZE=full MODE=pam4_26g CHANNEL=short PPM=-200``).
In the loop model at 144 symbols and 30 dB (``make model-acquire``) the
runs without the gap test passed 37 of 54 with ``t_freq`` 1024, the short
channel 6 of 18, and 21 of 54 with ``freq`` starting at minus the offset,
against 54 and 51 with it.

``make tb-reach-matrix BUILD_SIZE=reduced`` gave the table below, on the
RTL of d661745. Lock times are in UI of the mode, and 348,464 UI (21,779
cycles) is the clean climb. Phases are in UI of the mode, positive late. Mean is the checked mean
sampling phase from lock and Late the mean over the second data run.

=========  =======  =====  =========  ======  ========  =======  =======  ========  =======  =======
Mode       Channel  ppm    Lock UI    Climbs  Bound UI  Mean     phi_A    Distance  Late     phi_L
=========  =======  =====  =========  ======  ========  =======  =======  ========  =======  =======
pam4_53g   short    +200   348,464    1       348,464   +0.024   +0.030   -0.006    +0.024   +0.010
pam4_53g   short    -200   348,464    1       348,464   +0.029   +0.030   -0.001    +0.029   +0.010
pam4_53g   mid      +200   348,464    1       348,464   +0.057   +0.091   -0.034    +0.057   -0.056
pam4_53g   mid      -200   348,464    1       348,464   +0.056   +0.091   -0.034    +0.057   -0.056
pam4_53g   long     +200   348,464    1       348,464   -0.016   -0.009   -0.006    -0.016   -0.002
pam4_53g   long     -200   348,464    1       348,464   -0.009   -0.009   +0.001    -0.009   -0.002
pam4_26g   short    +200   348,464    1       348,464   +0.104   +0.104   -0.001    +0.104   +0.086
pam4_26g   short    -200   348,464    1       348,464   +0.103   +0.104   -0.001    +0.103   +0.086
pam4_26g   mid      +200   348,464    1       348,464   +0.283   +0.283   +0.000    +0.283   +0.149
pam4_26g   mid      -200   348,464    1       348,464   +0.283   +0.283   -0.001    +0.282   +0.149
pam4_26g   long     +200   348,464    1       348,464   +0.384   +0.385   -0.001    +0.384   +0.268
pam4_26g   long     -200   348,464    1       348,464   +0.383   +0.385   -0.001    +0.383   +0.268
nrz_26g    short    +200   348,464    1       463,152   +0.103   +0.104   +0.000    +0.103   +0.086
nrz_26g    short    -200   348,464    1       463,152   +0.104   +0.104   +0.000    +0.104   +0.086
nrz_26g    mid      +200   348,464    1       463,152   +0.284   +0.283   +0.000    +0.284   +0.149
nrz_26g    mid      -200   348,464    1       463,152   +0.284   +0.283   +0.001    +0.284   +0.149
nrz_26g    long     +200   348,464    1       463,152   +0.383   +0.384   +0.000    +0.385   +0.268
nrz_26g    long     -200   348,464    1       463,152   +0.385   +0.384   +0.001    +0.385   +0.268
=========  =======  =====  =========  ======  ========  =======  =======  ========  =======  =======

All 18 runs pass. Every run settles within 0.034 UI of ``phi_A``
(pam4_53g mid, the largest, against 0.016 UI on the RTL of f09be69), and its
mean from lock differs from the second run's by 0.002 UI at most, so the lane
is already where it settles when it locks.
On the mid reach and at 26.5625 GBd on the long reach, ``phi_L`` lies 0.112
to 0.135 UI from where the lane settles (``doc/model.rst``, Lock point on
each reach). Before the lobe hold of NRZ phase acquisition, nrz_26g short
at +200 ppm failed ``reach_first_climb`` and ``reach_bound``. Its first climb
ended with the timeout event 28,947 cycles after signal detect, with the
data phase at -0.309 UI, and the second climb locked after 811,344 UI
against the NRZ acquisition bound of 463,152 UI (``make reach
BUILD_SIZE=reduced MODE=nrz_26g CHANNEL=short PPM=200``). There ``PHASE``
ran ``freq`` from -183 ppm past +2,000 ppm within about 3,200 blocks,
because the integral path gathered more while the early lobe pulled the
phase in than the weak late lobe could hold. Every run carried every bit after lock, no
block with ``pcs_valid`` low carried a set bit, and every run read the
sparse flag in PI_CODE set in 0 of 64 reads after lock. With the earlier
reset ``min_trans`` of 8 at 16 symbols, nrz_26g read it set in 62 to 64 of
64 reads, and the adaptation held about 98 % of the time, which is why
``min_trans`` now resets to 1 there.

No start value of FFE_PRE1 has been chosen to bring these lock points back
to the cursor. In the reach model, FFE_PRE1 at main/8 moved the pam4_26g lock
point to 0.10 UI on the mid and 0.24 UI on the long channel and main/16 to
0.22 and -0.26 UI, and on the short channel neither gave a stable zero. The
script was not kept and ran before ``phi_A`` was defined.

Other rules of ``hrx_lf`` for the first climb (``doc/units/cdr.rst``) also
come from runs that failed without them. Each run below was made on the RTL
of its time, before the rule.

========================================  ========================================================
Rule                                      Run without it
========================================  ========================================================
A sparse block takes ``f_step``           With ``min_trans`` 8 at 16 symbols about 40 % of nrz_26g
                                          blocks were sparse and dropped the step. The slip-rate
                                          rule lost about as many steps as it took, turned the
                                          wrong way and ran ``freq`` up to about 2,000 ppm (``make
                                          reach BUILD_SIZE=reduced MODE=nrz_26g CHANNEL=mid
                                          PPM=200``).
No ``i_step`` in ``FREQ`` at 26.5625 GBd  ``make top_acquire BUILD_SIZE=reduced MODE=pam4_26g
                                          PPM=-200`` on the mid and long channels drove CDR_PPM to
                                          its -2,048 ppm limit instead of +200, and no climb
                                          locked.
NRZ class below the PAM4 threshold        Against the full threshold the side never turned LATE in
                                          ``FREQ`` and the detector took no step (``make reach
                                          BUILD_SIZE=reduced MODE=nrz_26g CHANNEL=short
                                          PPM=200``).
NRZ threshold an eighth at 16 symbols     At a quarter the loop model missed a late lobe now and
                                          then and ended ``FREQ`` 475 ppm or more from the offset
                                          in 2 of the 12 runs at +/-200 ppm on the short channel
                                          from the bring-up writes (``make model-acquire``).
NRZ threshold a quarter at 144 symbols    At an eighth the loop model ended ``FREQ`` up to 24 ppm
                                          short of +100 ppm on the short channel, more than the
                                          weak early lobe of that channel's taps holds (``make
                                          model-acquire``).
Eighth-UI kick in ``pam4_26g``            With a quarter-UI kick the lane was thrown into the false
                                          zeros during ``FREQ``, and ``make top_acquire
                                          BUILD_SIZE=reduced MODE=pam4_26g CHANNEL=short PPM=200
                                          SEED=1`` locked only after several climbs, 0.40 UI from
                                          the cursor, with no bit error after lock.
========================================  ========================================================

The last run shows that a lane can lock far from the cursor on the short
channel with clean data, so error counts alone do not reveal it, and
``reach`` checks the phase.

Monitor tests
~~~~~~~~~~~~~

Most of the monitor is checked below the top level. ``dv/unit/mon`` replays
the model's ``hrx_mon`` vectors (``doc/model.rst``) at both sizes and
compares every status field in every cycle, and the histogram answer
whenever ``hist_valid`` is high. ``dv/unit/csr`` checks the register side
against its own cycle model of ``hrx_csr``. There a small stand-in for
``hrx_mon`` answers a histogram read in the cycle after the request or one
later, which gives three or four wait states in all, and random counter
values stand behind the status reads. The test checks the requests of
CNT_CTRL, HIST_CTRL and HIST_ADDR writes cycle by cycle, reads during the
clear sweep (PSLVERR), and a lane reset while a read waits.

The top-level monitor tests are in ``dv/tb/hrx_tb_tests_mon.svh`` and their
names in ``TB_TESTS_MON``.

=================  ===========================================================================
Test               What it checks
=================  ===========================================================================
``mon_prbs_los``   The transmitter sends ``PRBS`` (PRBS31 when the knob is 0) and MON_CTRL
                   selects the same polynomial with raw clear. After lock PRBS_STATUS must show
                   lock, and between two CNT_CTRL snapshots 400 cycles apart PRBS_BITS must grow
                   by exactly M bits per cycle between the two writes (2 * SYMBOLS in PAM4,
                   SYMBOLS in nrz_26g) and PRBS_ERR by the scoreboard's bit errors over the
                   same stretch. Signal detect and the signal then go away for 160 cycles. The
                   checker must drop lock, and after the lane relocks the same counts are
                   checked again.
``mon_hist_snr``   After lock on the mid channel, with an SNR window of 2^10 blocks, the
                   histograms are cleared and collect for 24,000 cycles. Each level's mean and
                   spread, and the SNR register, are compared with the channel model. The
                   channel SNR then drops by 5 dB and the comparison is repeated after two
                   whole windows.
``mon_bringup``    Step 4 of the firmware bring-up on a locked lane. Each point commits
                   EYE_PI_OFFSET, EYE_LVL_OFFSET and EYE_CTRL (burst 128, dwell 1024 blocks),
                   waits for the eye_done interrupt and reads EYE_ERR and EYE_COUNT. The
                   points run vertically at the centre (0, 8, 20, 26, 30 and -26 LSB) and
                   horizontally at 24 LSB (-20, 0 and +20 codes). Every scan must complete
                   with EYE_COUNT equal to the dwell times SYMBOLS, and each eye fraction is
                   compared with the model's. The fractions must rise away from the centre
                   in both directions. The scoreboard must see no bit error and no fall of
                   ``pcs_valid`` across the scans at PI offset zero. From before the first
                   scan to after the last it must see no bit error, no offset change, no
                   slip, and exactly one new alignment per gap in ``pcs_valid``, which the
                   bursts at a PI offset leave.
``eye_lock_mask``  Three eye scans on the locked lane, each of 32 bursts. A burst is 64 blocks
                   or half a lock-monitor window if that is shorter, which gives bursts of 64
                   and a dwell of 2,048 blocks at 16 symbols, and 32 and 1,024 at 144. The
                   first two scans run at PI offsets of +48 and -48 codes with level offsets
                   of 0 and 12 LSB, and commit the offsets with eye_en at 0 before the commit
                   that starts the scan. The third runs at +48 codes and -12 LSB and commits
                   both offsets with eye_en in one commit. Every lock-monitor window of a scan
                   holds far more large errors than LOCK_LIMIT allows. The test prints the
                   count that fails a window (LOCK_LIMIT + 1) beside the counts per window
                   from the model and SYMERR_COUNT. STATUS must show EYE and then LOCKED with
                   lock high, for the length of the schedule in ``doc/units/seq.rst`` (4,160
                   cycles at 16 symbols and 2,080 at 144) within the 3-cycle poll, and
                   IRQ_STATUS must end with eye_done set no later than 11 cycles after LOCKED
                   and no lock, lol, los or timeout event. The model's phase must show as
                   many bursts as the schedule, every block of the first burst on the ramp
                   towards the scan's own offset, and the last counted block of every burst
                   at the offset. ``pcs_valid`` must be low on the blocks that the scan holds
                   back, found in ``pi_code`` with a block forgiven at either end of a run
                   (see ``eye_pcs``), no block with it high may carry a bit
                   error, and the scoreboard must see no slip and one new alignment per gap,
                   always to the same offset. FFE_TAP_LIVE, LVL_TARGET_LIVE, LVL_THR_LIVE and TRIM_LIVE must read
                   the same from scan cycle 64 as in a second read that is timed to end 48
                   cycles before the scan and must end inside it. EYE_COUNT must be the dwell
                   times SYMBOLS, and EYE_ERR must be 0 at level offset 0, because the table
                   is frozen and the second slicer then repeats the early decisions, and must
                   match the model at 12 and -12 LSB. After the scans the lane must keep lock
                   and clean data for four windows.
``eye_pcs``        Step 4 of the bring-up on the clean channel at 0 ppm and 0.25 LSB of
                   noise, checked at the PCS port. Four scans at EYE_PI_OFFSET +40, -40, +24
                   and -24 codes, each with EYE_LVL_OFFSET 0 and EYE_CTRL 0x0080_1001
                   (dwell 128, burst 16, enable) and a COMMIT. Every scan must raise
                   eye_done, and the applied offset read in ``hrx_lf`` must follow the
                   code generator and show one run that reaches the offset per scheduled
                   burst. No block with ``pcs_valid`` high may carry a bit error,
                   ``pcs_valid`` must be low exactly on the blocks that the scan holds back,
                   and no symbol may be lost or repeated. The test prints the wrong symbols
                   that reached the port as valid and how many of them had ``pcs_lowconf``
                   clear.
=================  ===========================================================================

The counts of ``mon_prbs_los`` are exact because the checker is locked
throughout the stretch and ``pcs_valid`` never falls, so every block adds M
bits on the edge two cycles after it reaches the PCS port, and the two
snapshot writes take the same number of cycles.

The expected histogram, SNR and eye figures come from the testbench's
channel model. It sends 32,768 random symbols at the measured data phase
through the same pulse, noise, ADC slice errors and present trims as the
live lane, and filters them with the taps read from FFE_TAP_LIVE in the
FFE's integer arithmetic. The phase is the model's circular mean over the
collection. So the model knows the true level of every output and needs
nothing from the design but the taps and, for the eye scan, the thresholds
of LVL_THR_LIVE. Its SNR is the square of half the mean level spacing over
the mean square error about the mean of each (level, previous level) pair,
which is where the adapted targets settle. The loop moves the sampling
phase from block to block, and the targets cannot follow it, so the SNR
register sees the error of every phase the lane sampled at about the mean
over all of them. The model therefore takes its SNR over the phases of the
newest 2^11 blocks before the read, two SNR windows, which hold the window
the register shows. It runs its 32,768 symbols at each phase of those
blocks, to 1/512 UI, weighted by the number of blocks. The test also prints
the figure at the mean phase alone and the phases' spread.

On the 16-symbol build the phases spread by 0.012 to 0.015 UI rms at 30 dB
and 0.010 to 0.012 UI at 25 dB. With seeds 1 to 7 of ``make mon_hist_snr
BUILD_SIZE=reduced SEED=<n>`` the register reads 0.04 to 0.23 dB below the
model at 30 dB and 0.01 to 0.17 dB at 25 dB. Taken at the mean phase alone,
as the test did before, the model lies 0.44 to 0.68 dB and 0.08 to 0.31 dB
above the register, which made the 30 dB check fail in four of the seven.

For the eye scan we do not assume how the code ramps into a burst. The
model's phase of every block sampled during the scan is kept, and the blocks
furthest from the phase before the scan, as many as EYE_COUNT holds, stand in
for the counted ones. The expected fraction is the mean of the model's eye
fraction over them.

The tolerances are as follows, with ``n`` the samples of a level, ``N`` the
symbols of a scan and ``f`` the model's fraction.

================  ==========================================================================
Figure            Allowed difference from the model
================  ==========================================================================
Level mean        0.5 LSB + 4 sigma / sqrt(n)
Level spread      0.3 LSB + 0.1 sigma + 3 sigma / sqrt(2 n)
Level share       every level holds 20 % to 30 % of the samples read
Samples read      at least 98 % of one per two collecting cycles
SNR               0.5 dB
Eye fraction      0.2 f + 3 sqrt(f (1 / N + 1 / 32768)) + 2 / N
Eye centre        below 1e-4 at 0 LSB and below 1e-3 at 8 LSB
================  ==========================================================================

The terms in sigma are the counting errors of a sample mean and a sample
deviation, on four standard errors for the mean and three for the spread.
The 0.5 LSB of the mean is the output step of one offset trim step (a
quarter ADC LSB through an FFE gain of two). It allows for trims that move
while the histograms collect, because the model takes the trims of a single
cycle. The 10 % of the spread allows for the same movement of trims and
taps. The
SNR register itself is within 0.05 dB of the exact figure and a window of
16,384 symbols adds about 0.05 dB of counting error, so most of the 0.5 dB
is left for targets that sit a step or two off the model's means. The eye
fraction allows both counting errors on three standard errors, and 20 % for
the first blocks of every burst, which are sampled while the code still
ramps and are matched to model blocks by phase only.

For ``eye_lock_mask`` the model sends the same outputs through the early
DFE's chain. Each symbol is sliced under the previous decision and compared
with the target of its own and the previous decision, as ``hrx_lvl`` counts
large errors and ``hrx_mon`` counts eye errors. At a large offset many
decisions are wrong, so the true previous level would give other figures.
Every settle gap is as long as a burst, so a burst of at most half a window
puts one whole burst in every lock-monitor window, wherever the window
falls. At 144 symbols the window is only 64 blocks, and with bursts of 64
blocks a window could lie almost wholly in a gap and hold far fewer large
errors than fail it.

The expected ramp follows the code generator of ``doc/units/cdr.rst``.
During a burst and the hold after it the loop is held, so the tracking code
moves by the held frequency alone. The test reads that frequency from
CDR_PPM just before the scan. We write ``f`` for its size in codes per block
(``|ppm| * SYMBOLS * 128e-6``) and ``d`` for the transmitter's offset less
the held one in the same unit, which is how far the data phase drifts in a
held block. Tracking is served first and takes ``floor(f)`` or
``floor(f) + 1`` codes a block, and the offset gains what is left of the
slew. The loop integrates between the read and each burst, so we allow 0.1
code per block either way and take ``t_max = floor(f + 0.1) + 1`` and
``t_min = max(0, ceil(f - 0.1) - 1)``. The offset then gains between
``slew - t_max`` and ``slew - t_min`` codes a block and reaches ``|P|``
within ``R = floor(|P| / (slew - t_max)) + 2`` blocks. At 100 ppm ``f`` is
about 0.2 at 16 symbols, which gives 7 to 8 codes a block and ``R = 8`` as
the earlier fixed bound did, and about 1.84 at 144 symbols, which gives 6 to
7 codes a block and ``R = 10``.

The bursts are found in the model's sampling phase. A burst begins with a
step of 3 codes or more towards the offset, and its first ``B`` blocks are
the counted ones. Against the block before the burst, with ``d`` times the
blocks since then taken off, the phase of the last of them must be within 4
codes of the offset, and ``R + 1`` blocks later within 4 codes of zero. The
first burst of a scan is also checked block by block from the first step of
3 codes or more, either way, after the commit. Block ``k`` (from 0) must
have moved towards the offset ``P`` by at least ``min(|P|, (k + 1) (slew -
t_max)) - 4`` and at most ``min(|P|, (k + 1) (slew - t_min)) + 4`` codes
against the block before it, both with ``(k + 1) d`` added in the direction
of ``P``. A PCS block counts as decided at the normal phase when neither its
input block nor the four before it lies in a burst or in the ``R`` blocks
after it. EYE_ERR at 12 LSB is held to the eye-fraction tolerance above, in
symbols. The model's emptiest window must hold at least 1.5 times the
failing count, so that a monitor left running would fail every window of the
scan.

The step that opens a burst is usually most of the slew. When the offset
runs against the tracking, though, the data phase moves by the offset step
less the surplus of the tracking step ``t`` over ``f``, which is ``slew -
2|t| + f`` codes. In the first cycle of a burst ``|t|`` can be a code larger
than in the rest of it, because the code generator still follows the
proportional step of the last update before the hold. With the earlier
threshold of 4 codes, the 24th burst of the third scan of ``make
eye_lock_mask BUILD_SIZE=full`` opened with ``pi_code`` 2 codes up and the
phase 3.8 codes later, which by the rules of the code generator is a
tracking step of -3 and an offset step of 5. The burst was found a block
late and failed the check of its last counted block by 10.8 codes, so the
threshold is now 3. A step of 3 codes or more towards the offset outside a
burst would be found as an extra burst and fail the count. The test prints
the largest step outside the bursts, which was 1.2 codes in every scan at
144 symbols and at most 2.2 codes at 16, over seeds 1 to 3.

The state is read twice, 100 registers at 144 symbols and 68 at 16. The
second read is started so that it would end 48 cycles before the scan does,
from the length of the first read, and it must end inside the scan. A start
at a fixed cycle of the scan does not work at both sizes, because the 100
reads at 144 symbols take longer than the 68 at 16.

The first two scans commit the offsets with eye_en at 0 and start the scan
with a second commit. The third commits the offsets and eye_en together, as
firmware would. ``hrx_lf`` takes ``mon.pi_offset`` from its own copy at s6,
which loads a few cycles after the sequencer has entered ``EYE`` at s1. A
scan opens with a settle gap (``doc/units/seq.rst``, Eye scan), so the copy
holds the new offset before the first burst. With the earlier schedule,
which opened with a burst, the third scan's first burst began with three
blocks at -7.8, -15.6 and -23.4 codes, towards the -48 of the scan before,
and reached +48 only near its tenth block.

The blocks a scan holds back follow the interface's rule. Output block
``b`` has ``pcs_valid`` low when ``pi_code`` carried a non-zero applied
offset in any cycle from ``b - T - 2`` to ``b - 1``, with ``T`` 1 at 144
symbols and 3 at 16. The ports show only ``pi_code``, which is the tracking
code plus the offset, and a tracking step in the same cycle as an offset step
hides part of it. For example, when the tracking code steps by -1 as the
offset steps back from 8, the offset can only fall to 1 (tracking is served
first), and ``pi_code`` is then within a code of the tracking code one cycle
before the offset is 0.

``eye_pcs`` therefore reads the tracking code, the applied offset and
``eye_active`` inside ``hrx_lf`` in every cycle of a scan, and first checks
them against the code generator of ``doc/units/cdr.rst``. ``pi_code`` must
equal the tracking code plus the offset modulo 128, and from one cycle to the
next the tracking step must stay within its limit while the offset takes
exactly what is left of the slew towards its goal, which is EYE_PI_OFFSET
after a cycle with ``eye_active`` high and 0 otherwise (``_offset_rule``).
Every scan must show one run of non-zero offset per scheduled burst, and
every run must reach EYE_PI_OFFSET (``_bursts``). The rule then gives the
expected ``pcs_valid`` of every output block whose cycles were all recorded,
and it must match the port in every one (``_valid``). A burst at +40 codes
with slew 8 and no tracking step, for instance, has offsets 8, 16, 24, 32 and
40, then 40 for the rest of the burst and 32, 24, 16 and 8 on the way back,
and holds back 22 output blocks at 144 symbols. A burst whose offset returns
through 8 and 1 holds back 23. A netlist keeps none of these registers, so
the three checks fail in a gate-level build. With ``VERBOSE=1`` the test
prints a line for every cycle near a run, with ``pi_code``, the tracking
code, the offset and ``eye_active`` of that cycle beside ``pcs_valid`` and
the rule of the block then on the port.

``eye_lock_mask`` finds the runs in ``pi_code`` instead. Through a burst and
the slew back the tracking code moves by the held frequency alone, ``f``
codes a block in the direction the code drifts over the whole recording. A
run starts at the first code 4 codes or more (half the slew) towards the
offset from the tracking code, carried forward by ``f`` from the cycle
before, and lasts until the code is back within a code of the tracking code.
A run counts when it comes within one slew of the offset. One that has not
done so after ``ceil(|P| / slew) + 2`` cycles is taken as tracking. Every
counted run's cycles carry an applied offset, and the number of runs must
equal the scheduled bursts. Because a run found this way can be a cycle off
at either end, a block whose expected ``pcs_valid`` differs from the port is
forgiven when the rule changes between it and a neighbour, and the test
prints how many were forgiven. A lane that held back one block too many or
too few at the end of a run would therefore pass ``eye_lock_mask``.

The unit results on the working tree at the time of writing were:

==========================================  ==================================================
Run                                         Result
==========================================  ==================================================
``make unit_mon``                           65,602 compares at 144 and at 16 symbols, 0 failed
``make unit_csr``                           286,284 checks at 144 and 286,535 at 16, 0 failed
``python3 dv/model/cases_mon.py``           448 SNR windows over both sizes, table value within
                                            4.5 LSBs (0.02 dB) of the exact figure, exact
                                            figures 6.0 to 37.0 dB
``make mon_prbs_los BUILD_SIZE=reduced``    15 checks passed. PRBS_BITS grew by 13,440 bits
                                            over 420 cycles before and after the loss of signal,
                                            PRBS_ERR and the scoreboard both 0, relock after
                                            21,779 cycles
``make eye_lock_mask BUILD_SIZE=reduced``   61 checks passed. Per window of 512 blocks the
                                            model gives 1,738 to 1,758 large errors at +48
                                            codes, 1,691 to 1,737 at -48 and 1,743 to 1,762 in
                                            the third scan, SYMERR_COUNT 1,669 to 1,806,
                                            against 961 to fail. EYE_ERR 0 at +48 codes and
                                            0 LSB, 5,513 of 32,768 at -48 codes and 12 LSB
                                            (model 5,508) and 5,677 at +48 codes and -12 LSB
                                            (model 5,645). No bit error in 1,778, 1,778 and
                                            1,786 blocks at the normal phase. SEED=2 and
                                            SEED=3 also pass all 61
``make eye_lock_mask BUILD_SIZE=full``      61 checks passed. Bursts of 32 blocks and a dwell
                                            of 1,024. Per window of 64 blocks the model gives
                                            1,907 to 1,967 large errors at +48 codes, 1,971 to
                                            2,060 at -48 and 1,870 to 1,985 in the third scan,
                                            SYMERR_COUNT 1,845 to 2,113, against 961 to fail.
                                            Held frequency 99.81 to 100.31 ppm against 100,
                                            ramps of 6 to 7 codes a block. EYE_ERR 0 at +48
                                            codes and 0 LSB, 23,859 of 147,456 at -48 codes
                                            and 12 LSB (model 24,064) and 23,248 at +48 codes
                                            and -12 LSB (model 23,120). The 100-register state
                                            reads took 400 cycles, the last ending inside the
                                            2,080-cycle scan. No bit error in 658, 658 and 666
                                            blocks at the normal phase. SEED=2 and SEED=3 also
                                            pass all 61
==========================================  ==================================================

The ``mon_prbs_los`` figure predates the post-burst hold of ``hrx_lf``, and
the ``eye_lock_mask`` figures the hold-back rule. On the RTL of 296c243,
which has no hold-back yet, the eye-scan tests as they stand now gave:

==========================================  ==================================================
Run                                         Result
==========================================  ==================================================
``make eye_pcs BUILD_SIZE=full``            32 passed, 8 failed (every ``_data`` and
                                            ``_valid`` check). Lock in 352,944 UI. Each scan
                                            shows its 8 bursts in ``pi_code``, and the rule
                                            holds back 176 blocks at +/-40 codes and 160 at
                                            +/-24, on none of which ``pcs_valid`` is low.
                                            4,721, 5,049, 156 and 279 wrong symbols reach the
                                            port as valid at +40, -40, +24 and -24 codes,
                                            2,765, 3,119, 0 and 1 of them with ``pcs_lowconf``
                                            clear. No symbol lost or repeated. 39 to 46 s of
                                            CPU at ``-O0`` (55 to 158 s of wall time)
``make eye_pcs BUILD_SIZE=reduced``         32 passed, 8 failed, the same checks. 192 and 176
                                            blocks held back by the rule, 489, 456, 33 and 53
                                            bit errors on valid blocks, 3 s of wall time
``make mon_bringup BUILD_SIZE=reduced``     40 passed, 1 failed: ``mon_bringup_stream`` with
                                            803 bit errors from the scans at +/-20 codes
``make eye_lock_mask BUILD_SIZE=reduced``   56 passed, 6 failed (``_valid`` and
                                            ``_offset_data`` of each scan). 32 runs in
                                            ``pi_code`` per scan, 2,342 to 2,370 blocks held
                                            back by the rule, 9,046 to 16,281 bit errors on
                                            valid blocks decided near the offset
==========================================  ==================================================

Design-review tests
~~~~~~~~~~~~~~~~~~~

Two cases of ``doc/design_review.rst`` need a lane reset in traffic or a scan
far longer than the unit tests run, so they are tested at the top level in
``dv/tb/hrx_tb_tests_review.svh``. The file ends with their
``HRX_TB_TEST`` lines, and their names are in ``TB_TESTS_REVIEW``. Both run
in CI at 16 symbols in a few seconds each, and both have been run by hand at
144 symbols (results below).

====================  ==========================================================================
Test                  What it checks
====================  ==========================================================================
``hist_after_reset``  Row 9. After lock the histograms are cleared and collect for 24,000
                      cycles, and the bins of each level within 8 sigma and 8 bins of the
                      model's mean are read and compared with the model as in
                      ``mon_hist_snr``. ``rst_n`` then falls for 8 cycles with the signal on.
                      Counting from the first cycle out of lane reset as sweep cycle 0,
                      HIST_DATA is read in sweep cycles 0, 8 to 248 in steps of 8, and 255,
                      and every read must end with PSLVERR, zero data and one wait state.
                      HIST_CTRL must read 1 between them and 0 in cycle 258, and a HIST_DATA
                      read in cycle 262 must return 0 without PSLVERR after three or four
                      wait states. STATUS must then show FREQ without lock, and signal detect
                      is taken low. Every bin read before the reset must read 0, after which
                      STATUS must show WAIT_SD without lock and ``irq`` must not have risen
                      since the reset. After signal detect returns, the lane relocks, and
                      after 200 cycles of checked data and 6,000 cycles of collection the
                      bins are read again and compared with the model. Their sum must lie
                      between 98 % of one sample per two cycles from the rise of ``irq`` to
                      the end of the collection and one per two cycles up to the last read
                      plus 8.
``eye_long_dwell``    Row 13. After lock the test reads the frequency the loop holds
                      (CDR_PPM) and commits a scan at EYE_PI_OFFSET +20 and EYE_LVL_OFFSET 24
                      with bursts of 128 blocks. From the commit on, the transmitter ramps at
                      12 ppm/us by ``300 / SYMBOLS`` ppm (18.75 ppm at 16 symbols) away from
                      the held frequency, or the other way where that would pass 200 ppm,
                      and stays there. The dwell is 7,000 blocks, or a quarter more
                      than the blocks in which a loop held from the commit would drift one UI
                      if that is longer. The test prints that block count and the drift over
                      the dwell and over the whole scan. The scan must complete with EYE_COUNT
                      equal to the dwell times SYMBOLS and the lane in LOCKED. After
                      ``(LF + 1) * 2^LW`` cycles of checked data (2,048 at 16 symbols) the
                      scoreboard must show no slipped symbol and no unaligned block, and after
                      every gap it must align with the shift it had before. ``pcs_valid`` must
                      be low in exactly one run per burst, from ``HRX_LANE_LAT`` cycles after
                      the commit to as long after the scan's end, each run lasting from
                      ``128 + T + 1`` to ``128 + 64 + T`` cycles (the burst, up to 64 blocks of
                      slew back and the hold span), and high at the end. STATUS must still
                      show lock. The held-back blocks carry no data, and the bit errors of the
                      bursts are printed.
====================  ==========================================================================

The level comparison of ``hist_after_reset`` uses the share, mean and
spread tolerances of the monitor tests, so it runs in the PAM4 modes only.
Signal detect is low while the bins are read, because at 144 symbols a clean
climb locks 2,451 cycles after signal detect, while the sweep and the reads
of the 261 bins end 2,885 cycles after the release. The bins read after the
new lock would then hold its samples. The lock cycle is the one in which the
testbench saw ``irq`` rise, not the one in which ``wait_lock`` next looked.

The printed drift of ``eye_long_dwell`` is worked out from the ramp the test
drives and the CDR_PPM reading, so it shows that the stimulus is strong
enough and is not a check of the design. Each burst sees about 0.04 UI of
it (``300e-6`` UI per block over 128 blocks), which the gaps pull back.

We ran each test once against a copy of the RTL outside the repository
with a fault planted for it, before ``hist_after_reset`` took signal detect
low for its reads. With the sweep flag of ``hrx_mon_hist`` reset
to 0, so that no sweep follows a lane reset, ``hist_after_reset`` failed 5
checks (the PSLVERR reads, HIST_CTRL, the first read after the sweep, the
empty bins and the sum after relock). With ``cdr_hold`` of ``hrx_seq`` high
through the gaps of a scan as well as the bursts, ``eye_long_dwell``
failed its stream check with 47 slipped symbols counted by the
scoreboard, while ``pcs_valid`` stayed high and the lane stayed locked.

==================================================  =========================================================
Run                                                 Result
==================================================  =========================================================
``make hist_after_reset BUILD_SIZE=reduced``        35 checks passed. 33 HIST_DATA reads in sweep cycles 0
                                                    to 255 all PSLVERR, the 274 bins read before the reset
                                                    empty until the last read 3,015 cycles after the
                                                    release, 3,779 samples in 295 bins after relock against
                                                    a bound of 4,659 (12,627 before the reset)
``make eye_long_dwell BUILD_SIZE=reduced``          13 checks passed. Dwell of 7,263 blocks, one UI of held
                                                    drift after 5,811 blocks, -1.444 UI over the dwell and
                                                    -3.721 UI over the scan, no slip
``make hist_after_reset BUILD_SIZE=full``           35 checks passed. 33 HIST_DATA reads in sweep cycles 0
                                                    to 255 all PSLVERR, the 261 bins read before the reset
                                                    empty until the last read 2,885 cycles after the
                                                    release, relock 2,451 cycles after signal detect
                                                    returned, 3,775 samples in 287 bins after relock
                                                    against a bound of 4,619 (12,604 before the reset)
``make eye_long_dwell BUILD_SIZE=full``             13 checks passed. Dwell of 7,000 blocks, one UI of held
                                                    drift after 3,267 blocks, 2.154 UI over the dwell and
                                                    4.373 UI over the scan, no slip
==================================================  =========================================================

Both tests also pass with ``SEED=2`` and ``SEED=3`` at both sizes. At 16
symbols ``eye_long_dwell`` ramps the other way in seed 2 and chooses dwells
of 7,000 and 7,216 blocks. At 144 symbols it ramps the other way in seeds 2
and 3 and keeps the dwell of 7,000 blocks.

Soak test
~~~~~~~~~

The directed tests take one feature each. ``soak`` (``dv/tb/hrx_tb_tests_soak.svh``)
brings the lane up as the other tests do and then runs a random sequence of
firmware operations on it in traffic, drawn from a generator seeded by
``SEED``. The first 15 operations are every kind once in a random order, and
the rest are weighted draws. CI runs the default of 120 operations at 16
symbols, and ``SOAK_OPS=<n>`` sets a longer run, for example
``make soak BUILD_SIZE=reduced SEED=21 PPM=200 SOAK_OPS=5000``. The
transmitter keeps its mode and a static offset (``PPM``, 100 ppm by default)
and sends PRBS31 unless ``PRBS`` is given. Each operation is printed with its
cycles, so a failure can be replayed from its seed and cut down.

==============  ===================================================================================
Operation       What it does
==============  ===================================================================================
status          Reads every status, live and counter register (see the checks below).
readback        Reads up to eight shadowed or RW registers that were written.
detect          Commits a random DETECT, now and then with a second COMMIT during the flight.
lane_ctrl       Commits Gray, precoding and ``lowconf_margin``. Half the commits return to the
                transmitter's coding and the others draw it at random.
adapt           Commits ADAPT_CTRL (decimation 1 to 6, random TI-ADC enables) and ADAPT_MU within
                one step of the reset values.
tables          Writes the live taps and targets to FFE_TAP, FFE_MAIN, FFE_PRE1 and LVL_TARGET with
                FFE, level and target adaptation off, or moves one free tap at least four places
                after the main position by one LSB, or turns adaptation back on.
lock            Commits LOCK_CTRL (window within one of the build's reset value, 1 to 3 good and 2
                to 4 fail windows, error magnitude 16 to 24) and a LOCK_LIMIT of 3/8 to 6/8 of
                twice the reset value, scaled with the window.
eye             One scan with EYE_PI_OFFSET of -32 to 32 (0 in a quarter of the scans), a level
                offset of -40 to 40 (or 0), a burst of ``|pi_offset| / 6 + 12`` to 64 blocks and a
                dwell of 1 to 400 blocks, with the offsets committed ahead of or together with the
                enable. A quarter of the scans are ended at a random point by a commit of
                ``eye_en`` = 0, unless they complete first.
ts              One timestamp capture, checked as in ``ts_relock``.
hist            A histogram clear with reads during the sweep, or a read of one bin.
counters        CNT_CTRL snapshots, with the clear bit in a quarter of them.
los             Signal and ``sigdet_async`` drop together for 1 to 3,000 cycles.
bad_access      An access that the register interface answers with PSLVERR (unmapped, write to a
                read-only register, misaligned, reserved encoding), or one it must not (a reserved
                value in an unstrobed byte, a COMMIT without byte 0).
irq             Random IRQ_ENABLE, IRQ_SET and write-one-to-clear.
mon             MON_CTRL with a random SNR window, mostly PRBS31, sometimes another pattern or raw.
==============  ===================================================================================

Every valid block of the run is compared with the transmitter, as in
``check_every_block``, except the blocks that the interface specification
lets an eye-scan burst spoil (Lane side, eye scan). The test records the
model's data phase of every input block. An output block is exempt when an
input block from four before to one after its own, inside a scan with a
nonzero EYE_PI_OFFSET, was sampled 2 codes or more from the circular mean of
the 64 blocks before that scan. The span covers the FFE history and the
early DFE (two blocks at 16 symbols), two blocks of error propagation and the
MLSE traceback. Exempt blocks still count for slips. We keep EYE_PI_OFFSET
within 32 codes, because the scoreboard finds a slip from the nearest
transmitted symbol and cannot judge a sample near half a UI.

Where ``pcs_valid`` is low comes from the schedule of each scan instead,
because the data phase cannot show an offset of a code or two against the
tracking noise. A scan holds back output block ``b`` when the applied offset
on ``pi_code`` was non-zero in any cycle from ``b - T - 2`` to ``b - 1``
(``T`` is 1 at 144 symbols and 3 at 16, Lane side of the interface
specification). A burst that keeps ``eye_active`` high from cycle ``S`` to
cycle ``E`` applies a non-zero offset from ``S + 1`` to ``E + R``, where
``R`` is the cycles of the ramp back (Clock recovery, Code generator).

We place the bursts of every scan with a non-zero EYE_PI_OFFSET once the
scan has ended. A COMMIT write that completes in testbench cycle ``w`` loads
at the end of ``w + 1``, its first block reaches s1 in ``w + 3``, ``EYE``
starts two cycles later, and the leading gap of ``max(B, 3)`` cycles puts
the first burst at ``S = w + B + 5`` (``doc/units/seq.rst``, Eye scan).
Bursts of ``B`` blocks, the last one shorter, follow with gaps of
``max(B, R + 10)``. An aborting COMMIT held behind the scan's own flight
loads at the end of ``w + 62``, and the scan ends in the sequencer's load
cycle two cycles after the load. A burst in progress there stops in that
cycle, and no later burst starts.

``R`` depends on the tracking steps during the ramp back, which the
specification leaves open. Each
step moves the offset by the slew less the tracking step, so ``R`` lies
between ``ceil(|a| / slew)`` and ``ceil(|a| / (slew - t))`` for an offset
``a`` reached in the burst and a tracking step ``t`` of at most ``ceil(f)``
codes, where ``f`` is the transmitter's offset in codes per block and ``t``
is at least 1. The end of a run keeps that range, so the blocks whose hold
depends on the exact ``R`` may be low or valid. An offset of at most
``slew - t`` codes (7 at 16 symbols with the reset slew of 8) has ``R = 1``
exactly. Where ``R + 10`` may exceed ``B`` (large offsets at 144 symbols)
the next burst is found by its opening steps on ``pi_code`` within the
range, and a gap longer than ``B`` then gives ``R`` exactly. With the reset
slew every 16-symbol scan of soak has gaps of exactly ``B``.

For example, a scan at EYE_PI_OFFSET -2 with ``B`` 15 and ``D`` 312 at 16
symbols, written in cycle ``w``, has 21 bursts from ``w + 20`` on that start
30 cycles apart, 15 blocks each but the last of 12. The first applies the
offset from ``w + 21`` to ``w + 35`` and holds back the 19 output blocks
``w + 22`` to ``w + 40`` (on the port 60 cycles later). At an offset of 8
codes the run ends in ``w + 35`` or ``w + 36``, and block ``w + 41`` may be
low or valid.

``SOAK_DROP=n`` shows that the rule still catches a lane that holds back
too much. The record then sees ``pcs_valid`` low in the ``n``-th cycle after
every low run during a scan. ``SOAK_TRACE=1`` notes ``pi_code`` over every
scan with the placed bursts and the largest ``R`` of each.

=================  ===============================================================================
Check              Rule
=================  ===============================================================================
``all_data``       No bit error in a valid block outside the exempt spans.
``no_slip``        No slipped symbol and no block that fails alignment.
``idle_outputs``   Blocks with ``pcs_valid`` low carry no set bit.
``valid``          ``pcs_valid`` is low only after a loss of signal or on a block that a scan
                   may hold back, that is one whose cycles of ``pi_code`` from ``T + 2`` before
                   to one before meet a run of the scan at its largest ``R``. Every cycle of
                   such a run of ``pcs_valid`` must qualify, from the fall to the rise.
``eye_held``       ``pcs_valid`` is low on every block that a run at its smallest ``R`` holds
                   back.
``eye_schedule``   At an offset of at least the slew, the offset steps at both ends of the
                   placed bursts match ``pi_code`` to at least half of what the ramps give.
``eye_stream``     After each gap of a scan hold the scoreboard aligns again with the same
                   shift between transmitted and output symbols as before the gap, so no symbol
                   is lost or repeated across it.
``los_fall``       ``pcs_valid`` falls within 8 cycles of the drop of ``sigdet_async``.
``relock``         ``pcs_valid`` is back within ``SD + 3 + TF + TP + 3 TA + 16 * 2^LW + 8`` cycles
                   of the return of signal detect, with the window as last committed.
``apb_response``   PSLVERR exactly where the register interface lists it, one wait state for every
                   access except a HIST_DATA read (three to five), no access without ``pready``.
``readback``       Shadows and RW registers read what was written, masked to their fields and
                   sign-extended where the register map says so. The adapt, lock and mon
                   operations read their registers back after the commit.
``bank_switch``    After a Gray or precoding change the scoreboard takes the new bank between
                   ``HRX_LANE_LAT`` and ``HRX_LANE_LAT + 4`` cycles after the COMMIT write.
``irq_cause``      Every IRQ_STATUS bit read as set has a cause since it was last cleared: a cycle
                   with ``pcs_valid`` low for lock and timeout, a fall for loss of lock (neither
                   on a block that a scan may hold back), the
                   signal drop, COMMIT, TS_CAPTURE or scan for the others, or IRQ_SET.
``irq_pin``        ``irq`` in the first access cycle of an IRQ_STATUS read equals the OR of the
                   read bits with IRQ_ENABLE.
``irq_*``          commit_done after every commit, ts_done after a capture, eye_done after a
                   completed scan, los and lock after a loss of signal. Bits set by IRQ_SET read
                   as set, and bits written with one read as clear.
``commit_*``       A commit leaves flight within its flight time (two with a held second COMMIT),
                   and a second COMMIT during a flight shows commit_busy and commit_pending.
``eye_*``          A completed scan raises eye_done within its schedule plus 32 cycles, with
                   EYE_COUNT equal to the dwell times SYMBOLS, EYE_ERR at most EYE_COUNT and 0 at
                   level offset 0. A scan ended early leaves EYE_ERR and EYE_COUNT as they were,
                   and both keep their values between scans. The lane stays in LOCKED, and
                   ``pcs_valid`` is not low outside the holds during the scan.
``tables_follow``  With FFE, level and target adaptation off, once the commit has left flight,
                   FFE_TAP_LIVE equals the registers and LVL_TARGET_LIVE and LVL_THR_LIVE equal
                   the per-branch form of ``doc/units/lvl.rst`` worked out from LVL_TARGET, in
                   every detect setting.
``lowconf_count``  LOWCONF_COUNT between two snapshots equals the flags the scoreboard saw on the
                   port blocks that the counter rules assign to them.
``prbs_*``         With the checker on PRBS31 and LANE_CTRL as the transmitter encodes, at least
                   200 cycles after a change and with clean blocks, PRBS_STATUS shows lock,
                   PRBS_BITS grows by the bits of a block per cycle and PRBS_ERR by nothing.
``hist_*``         HIST_CTRL reads 1 for 256 cycles after a clear, HIST_DATA answers PSLVERR and 0
                   during the sweep, and a bin never holds more than one sample per two cycles
                   since the sweep nor less than at its previous read.
status reads       ID, BUILD, STATUS consistent with the lane, LATENCY_UI 0 before the first
                   capture and its formula after it, UI_COUNT and PI_PHASE as the last capture
                   left them, CDR_PPM within 5 ppm plus 5 % of the offset, unlisted bits zero,
                   live taps, targets, thresholds and SNR sign-extended, TRIM_LIVE equal to the
                   trim ports, write-only registers 0.
=================  ===============================================================================

The test does not reset either domain, does not change MODE or the FFE main
position, and leaves the CDR gains, the sequencer timers, TS_CTRL, CDR_CTRL
and CDR_PDMASK at their bring-up values, because the operating conditions
and the relock bound are stated for those. It makes no loss-of-signal gap
during a climb and no other operation during a scan except STATUS and
IRQ_STATUS polls. SYMERR_COUNT and SNR are read but only their form is
checked, and CDR_FREQ is not read.

We checked that the checks can fail by planting one fault at a time at the
ports of the DUT, in a copy of the testbench outside the repository, and
running that copy at seed 1 with 200 operations. Each fault failed the
checks in the table and no other.

=========================================================  =====================================================
Planted fault                                              Failed checks
=========================================================  =====================================================
One ``pcs_data`` bit inverted in cycle 50,000              ``all_data`` (1 bit error in 1 block)
Bit 4 of every MON_CTRL read inverted                      ``readback`` (12 of 162)
``irq`` seen low in every IRQ_STATUS read                  ``irq_pin`` (81 of 181)
One ``pcs_lowconf`` flag inverted in cycle 47,800          ``lowconf_count`` (1 of 24)
PSLVERR never seen                                         ``apb_response`` (7), ``apb_waits`` (1, the HIST_DATA
                                                           read in a sweep), ``strobes`` (2)
EYE_COUNT read 16 too high                                 ``eye_result`` (11 of 11), ``eye_kept`` (1)
=========================================================  =====================================================

Every run below ended with no failed check and no bit error outside the
exempt spans. The counts are the testbench's result lines, where each of
the checks above prints one line for all its instances. The times are wall
times on the shared machine at a load average of 4 to 8, and a run keeps one
core busy.

=============================================================================  ==============================================
Run                                                                            Result
=============================================================================  ==============================================
``make soak BUILD_SIZE=reduced SEED=1``                                        131 passed in 14.0 s, 135,841 cycles,
                                                                               4 losses of signal, 8 scans
``make soak BUILD_SIZE=reduced SEED=2``                                        140 passed in 18.7 s, 195,756 cycles,
                                                                               7 losses of signal, 16 scans
``make soak BUILD_SIZE=reduced SEED=3``                                        84 passed in 18.9 s, 184,225 cycles,
                                                                               6 losses of signal, 9 scans
``make soak BUILD_SIZE=reduced SEED=<1,2,3> SOAK_OPS=200``                     189, 161 and 141 passed in 11 to 21 s
``make soak BUILD_SIZE=reduced SEED=<4,5> SOAK_OPS=2000``                      1,093 and 953 passed in 3.0 minutes each,
                                                                               about 2.1 million cycles and over 200 scans
                                                                               each
``make soak BUILD_SIZE=reduced SEED=6 PPM=-200 DETECT=mlse SOAK_OPS=500``      288 passed in 49 s
``make soak BUILD_SIZE=reduced SEED=7 MODE=nrz_26g PPM=150 SOAK_OPS=500``      343 passed in 60 s
``make soak BUILD_SIZE=reduced SEED=8 MODE=pam4_26g PPM=200 SOAK_OPS=500``     224 passed in 65 s
``make soak BUILD_SIZE=reduced SEED=9 CHANNEL=short PPM=200 SOAK_OPS=1000``    540 passed in 116 s
``make soak BUILD_SIZE=reduced SEED=21 PPM=200 SOAK_OPS=5000``                 2,598 passed in 12.8 minutes, 5.8 million
                                                                               cycles, 185 losses of signal, 460 scans, 123
                                                                               PRBS count checks
``make soak BUILD_SIZE=reduced SEED=22 PPM=-200 DETECT=mlse SOAK_OPS=5000``    2,311 passed in 13.0 minutes, 6.1 million
                                                                               cycles, 197 losses of signal, 524 scans, 104
                                                                               PRBS count checks
=============================================================================  ==============================================

No run has shown a fault of the design. At 144 symbols with the bursts
placed from the schedule, three soak runs at +/-200 ppm have run, and one
fails in a scan whose gaps the schedule leaves open (``soak-eye-ramp``).

In the 16-symbol sweep from seed 9000000, 46 soak runs failed
``soak_valid``, ``soak_eye_schedule`` or ``soak_eye_lock`` while the test
placed the bursts by matching the offset's steps on ``pi_code``. With the
bursts placed from the schedule, on the RTL of 6ced2af, all 46 pass every
check (each with its sweep knobs and ``SOAK_OPS=400``, ``make soak
BUILD_SIZE=reduced SEED=<seed>``), and so do 30 soak runs that passed in the
sweep. Thirteen of the 46 ran on a build whose ``eye_schedule`` still
expected a full ramp from a burst shorter than its ramp, and the placement
and every other check were the same. The five soak runs of CI pass,
``nrz_relock_lobe_hold`` with 177 checks. With ``SOAK_DROP=1`` and
``SOAK_DROP=2`` that run fails ``soak_valid`` (93 and 105 low runs outside
the holds) and ``soak_eye_lock`` (17 and 19 of 24 scans).

Phase-step test
~~~~~~~~~~~~~~~

A transmitter that restarts its stream at a new symbol phase while the lane
is locked makes a phase step. ``doc/interface.rst`` does not list phase
steps among its operating conditions and gives no rule for one, so
``phase_step`` (``dv/tb/hrx_tb_tests_phase.svh``, named in
``TB_TESTS_PHASE``) measures what the lane does and checks only the bounds
that the specification gives for slipped data and for the relock after a
loss of lock (Operating conditions).

After lock and ``DATA_CYCLES`` of checked data, the test takes the mean
sampling phase as the lock point and moves the live stream by ``STEP_UI``
symbol periods. The stream and its frequency offset carry on, so a step of
0.25 makes every later sample land a quarter UI late. The test then watches
for twice the time the lock monitor needs to flag a lane that keeps slipping
(4,108 cycles at 16 symbols, ``DATA_CYCLES`` at 144), or until ``pcs_valid``
falls. It checks the following:

* The valid blocks with slipped data must number at most
  ``(LF + 1) * 2^LW - 54`` (1,994 at 16 symbols, 202 at 144). A lone slip
  that the lock monitor never flags therefore fails.
* When ``pcs_valid`` falls, it must be back within
  ``TF + TP + 3 TA + 16 * 2^LW`` blocks of the fall (28,928 at 16 symbols,
  3,328 at 144).
* Once the lane has settled or relocked, ``DATA_CYCLES`` of checked data
  must have no bit error, no slip and no fall of ``pcs_valid``.

The RESULT line gives the slipped symbols (as the scoreboard counts them,
and the net shift), the valid blocks with slipped data, the bit errors on
valid blocks, the fall of ``pcs_valid`` and the relock in UI, and the settle
time. The settle time runs from the step to the last block in which a sample
lay more than 0.06 UI (the tracking target) from the old lock point, taken
to the nearest symbol, and it is given only when at least 64 blocks inside
follow it. Whether a step below half a UI was tracked without a slip is
printed but not checked, because the specification has no such rule.
CDR_PPM, LVL_TARGET_LIVE and FFE_TAP_LIVE are printed before the step and
after the watch, and ``VERBOSE=1`` adds the code and the data phase every 64
blocks after the step (every 8 with ``VERBOSE=2``).

These runs used the RTL of 3151835 (8ad56a4 at 144 symbols, the same RTL)
and the testbench as ``make tb-build`` makes it, pam4_53g on the mid
channel at 100 ppm, each a
``make phase_step BUILD_SIZE=<size> STEP_UI=<step> SEED=<seed>``. Every
run had clean data and no slip before the step. CI runs the default step at
16 symbols, which takes about 2 s there (21 to 26 s at 144).

=======================  ===========================================================
Run, 16 symbols          Result
=======================  ===========================================================
0.25, seeds 1 to 3       Passes. No slip and no fall. The phase is back within
                         0.06 UI after 592 to 720 UI (37 to 45 blocks), and 8 to
                         19 valid blocks carry 12 to 34 bit errors on the way.
0.45, seeds 1 to 3       The loop does not pull in. The largest error is 0.49 UI
                         in seed 1, and in seeds 2 and 3 the phase wanders across
                         half a UI (42 and 64 slips counted, none net). All 1,216 valid
                         blocks between the step and the fall carry bit errors.
                         ``pcs_valid`` falls 20,416 UI after the step, 0 to 233
                         blocks carry slipped data (bound 1,994), and the lane
                         relocks after 348,160 UI. Passes.
0.55, seeds 1 and 2      As 0.45, with 413 and 258 blocks of slipped data. Passes.
0.55, seed 3             As 0.45 up to the relock, which takes 372,736 UI. The
                         data after it carry 4 bit errors in 19,200 bits, so
                         ``phase_step_after_data`` fails.
0.75, seeds 1 to 3       As 0.45, with 415 to 696 blocks of slipped data, relock
                         after 348,160 UI. Passes.
=======================  ===========================================================

=======================  ===========================================================
Run, 144 symbols         Result
=======================  ===========================================================
0.25, seed 1             Passes. No slip and no fall. The phase is back within
                         0.06 UI after 5,328 UI (37 blocks), and 20 valid blocks
                         carry 123 bit errors on the way.
0.45, seed 1             The loop does not pull in (largest error 0.49 UI) and no
                         symbol slips. All 128 valid blocks between the step and
                         the fall carry bit errors. ``pcs_valid`` falls 27,072 UI
                         after the step and the lane relocks after 350,208 UI.
                         Passes.
0.55 and 0.75, seed 1    As 0.45, except that one symbol slips and all 128 of
                         those blocks carry slipped data (bound 202). Passes.
=======================  ===========================================================

At both sizes a step of a quarter UI late is pulled in, and the larger
steps are not. The lock monitor then drops ``pcs_valid`` well inside the
slipped-data bound, but the specification gives no rule for the blocks up
to the fall, and every one of them carries bit errors with ``pcs_valid``
high (1,216 blocks or 19,456 UI at 16 symbols and 128 blocks or 18,432 UI
at 144 in these runs).

A quarter UI late is near the edge of what the locked loop pulls in. We
probed further steps at 16 symbols and seed 1. A step of 0.30 is tracked
(settled after 1,248 UI, 112 bit errors, no slip). Steps of 0.35, 0.40, 0.65, 0.70, -0.25,
-0.35 and -0.45 all end like 0.45, with ``pcs_valid`` falling 20,416 UI
after the step. Three of them break a bound or the data check after the
fall. At 0.70 the first climb after the fall times out in ``DETECT`` and the
second locks, 811,040 UI after the fall (bound 462,848 UI). At 0.40 and
-0.45 the lane relocks after 356,352 UI and the data after it carry 3 bit
errors in 19,200 bits.

In every run that fell, the live targets read just after the fall had
shrunk by about a tenth (the outer ones from 361 to 373 in magnitude before
the step to 317 to 340), because ``LOCKED`` keeps every adaptation running
and the targets followed wrong decisions until the lock monitor gave up. CDR_PPM
still read within 9 ppm of the offset. On that RTL the next climb
started from these targets, from that frequency and from the phase where
the old lock left it. With ``VERBOSE=1`` at 0.40 the data phase stayed 0.41
to 0.50 UI from the cursor through ``FREQ``, ``PHASE`` and the adaptation
steps, and left that region only in ``DETECT``.

The climb after a loss of lock or a loss of signal now starts from the
registers (``doc/units/seq.rst``, Reload after a fall). We ran the steps
that failed above and the CI case again on that RTL at 16 symbols, each a
``make phase_step BUILD_SIZE=reduced STEP_UI=<step> SEED=<seed>`` with the
testbench as ``make tb-build`` makes it. Up to the fall every run is the same
as before, and after it every run read LVL_TARGET_LIVE at the reset targets
(-384, -128, 128 and 384) and relocked on its first climb.

==========================  ===========================================================
Run, 16 symbols, reload     Result
==========================  ===========================================================
0.25, seed 1                Passes. No slip and no fall, settled after 688 UI, 14
                            valid blocks carry 25 bit errors on the way.
0.40, seed 1                ``pcs_valid`` falls 20,416 UI after the step, 7 blocks of
                            slipped data, relock after 348,160 UI, then no bit error
                            in 19,200 bits. Passes.
0.55, seed 3                As 0.40, with 225 blocks of slipped data. Passes.
-0.45, seed 1               As 0.40, with 980 blocks of slipped data. Passes.
0.70, seed 1                As 0.40, with 1,216 blocks of slipped data. The first
                            climb locks, where the earlier RTL timed out in
                            ``DETECT`` and needed 811,040 UI. Passes.
==========================  ===========================================================

The relocks are the clean climb of the interface specification (21,760
blocks), against 356,352 to 811,040 UI before.

A step of a whole UI (``STEP_UI=1.0``) moves the stream by one symbol with
no phase error at all, which is the lone slip that the specification says
may go unflagged. The lane carries on with one symbol lost, ``pcs_valid``
stays high, and the test fails its slipped-data check with 4,048 blocks
against the bound of 1,994, as it should.

Relock reload test
~~~~~~~~~~~~~~~~~~

``relock_reload`` (``dv/tb/hrx_tb_tests_relock.svh``, named in
``TB_TESTS_RELOCK``) runs three falls on one lane in pam4_53g on the mid
channel. Every climb that follows a loss of lock, a loss of signal or a
timeout must start from the registers, and from the end of ``FREQ`` to the
start of ``ADAPT_LVL`` the live registers show exactly the start values
(``doc/interface.rst``, Configuration, shadows and commit). The test polls
STATUS until ``seq_state`` reads ``PHASE``, reads the 24 taps and 16 targets
and reads STATUS again, which must still show ``PHASE``.

The expected values come from what the test wrote. A free tap starts at its
FFE_TAP value, unless FFE adaptation is on and every free entry is zero,
in which case it starts from the preset of the register map (for a main tap
of 168 at position 4, -84, 21 and -21 at taps 5 to 7). The main tap and the
first precursor are FFE_MAIN and FFE_PRE1. A target starts at LVL_TARGET,
which is -384, -128, 128 and 384 for levels 0 to 3 until the test writes it.

=================  ===============================================================
Fall               Stimulus and expected start values
=================  ===============================================================
Loss of lock       A transmitter phase step of 0.55 UI, which the locked loop does
                   not pull in (see Phase-step test). Taps of the channel's taps
                   file, reset targets. IRQ_STATUS must show lol alone, and
                   ``pcs_valid`` must be back within ``TF + TP + 3 TA + 16 * 2^LW``
                   blocks of its fall (28,928 at 16 symbols).
Loss of signal     New targets committed while locked (-372, -124, 124 and 372
                   for the four levels, plus -3, -1, 1 and 3 for ``p`` = 0 to 3),
                   then signal detect and the signal drop for 100 cycles.
                   IRQ_STATUS must show los alone.
Timeout            Without signal, every free FFE_TAP entry is written to zero
                   and SEQ_WATCHDOG to the climb's timers plus one and a half lock
                   windows, so the climb times out in ``DETECT`` before its second
                   good window. The climb after the timeout must show the preset
                   taps of the zeroed entries and the targets committed before the
                   loss of signal.
                   The bring-up's watchdog is then committed in its ``PHASE``, so
                   that this climb can lock. ``pcs_valid`` must be back within the
                   relock bound of the loss of lock, counted from the rise of
                   ``irq`` with only the timeout interrupt enabled, which is the
                   cycle IRQ_STATUS.timeout sets, and not from the restored
                   watchdog (``relock_reload_timeout_relock_bound``).
=================  ===============================================================

Before each fall the test checks that at least one live tap and one live
target differ from the start values, so that a climb that kept the adapted
state after any of the three would fail. Before the loss of lock and the
loss of signal they are read in lock. In the climb that times out the taps
are read from ``ADAPT_TGT`` on and the targets in ``DETECT``, because at 144
symbols ``DETECT`` lasts only 96 cycles before the shortened watchdog, which
holds the 16 target reads but not all 40. STATUS is then read again until
the timeout flag shows or the watchdog and 64 more cycles have passed since
the signal returned, and the last read must show the flag without lock.
After each relock, ``DATA_CYCLES`` of checked data and every valid block
since the fall must have no bit error.

With ``make relock_reload BUILD_SIZE=reduced`` (seed 1) all 43 checks
pass. The lane relocks 348,160 UI after the fall that the phase step causes
and 348,464 UI after signal detect returns, and ``pcs_valid`` is back
348,192 UI after the timeout, against the bound of 462,848 UI, with no bit
error after any relock. On the short channel the timeout climb starts from
the tap preset, and there the climb after the timeout often misses the
bound, in 3 of 4 sweep seeds in ``pam4_53g`` and 2 of 8 in ``pam4_26g``.
``lock_bit_relock_short`` (seed 7314) is back only after 3,125,472 UI, so
it fails in CI (``dv/known_issues.txt``, ``preset-short-kicks``, which
lists the seeds). Before the reload was in the RTL, the six
comparisons after the falls failed, and in seed 3 the data after the relock
that follows the loss of lock carried 4 bit errors in 19,200 bits. A run at
16 symbols takes about 114,000 cycles and 7 to 10 s of wall time.

The climb after a timeout reloads and starts half a UI from where the
timed-out climb ended (``doc/units/seq.rst``, Reload after a fall). On the
RTL before the NRZ lobe hold, where nrz_26g on the short reach at +200 ppm
timed out its first climb (see Reach tests), a reload after the timeout
without the half UI made every climb time out again from the registers, 19
in all, until the testbench gave up after 8,430,304 UI (``make reach
BUILD_SIZE=reduced MODE=nrz_26g CHANNEL=short PPM=200``). That run has not
been repeated with the half UI.

Forced loss-of-lock test
~~~~~~~~~~~~~~~~~~~~~~~~

``lol_relock`` (``dv/tb/hrx_tb_tests_lol.svh``, named in ``TB_TESTS_LOL``)
checks the climb that follows a loss of lock under a static offset. The
interface specification (Operating conditions) asks that the lane lock on
that climb, on every reach and whether the free taps start from their preset
or from FFE_TAP, and that ``pcs_valid`` return within
``TF + TP + 3 TA + 16 * 2^LW`` blocks of its fall. We force the loss with
register writes alone, so the climb starts from a lane that was locked well.

The bring-up registers are written while ``rst_n`` holds the lane in reset,
as in ``timeout_climb``, and signal detect and ``adc_valid`` are high when it
leaves reset. IRQ_ENABLE holds lock, lol and timeout. About 300 blocks after
the lock (2,700 at 16 symbols) the test writes LOCK_LIMIT 0 and LOCK_CTRL
with the window field alone, and commits. Every window is then bad and the
fail count is 0, so the first window that ends under the new values ends the
lock. Both registers are read after the lock, ahead of that data run, and
once ``pcs_valid`` has fallen the values read are written back and committed,
which loads in ``FREQ`` of the new climb.

============================  ==================================================================
Check                         Rule
============================  ==================================================================
``lol_relock_first_lock``     the lane locks from reset, within four climbs
``lol_relock_locked_*``       no wrong bit, slip or fall of ``pcs_valid`` before the forced commit
``lol_relock_fall``           ``pcs_valid`` falls within ``2 * 2^LW + 16`` blocks of the COMMIT
                              write. The window in progress when the new values arrive may still
                              end good, the next one cannot.
``lol_relock_lol_event``      IRQ_STATUS after the fall shows lol, and no lock, los or timeout
``lol_relock_one_climb``      the first interrupt after the fall is the lock, with no timeout or
                              lol in IRQ_STATUS and STATUS.lock set
``lol_relock_bound``          ``pcs_valid`` back within the relock bound of its fall (3,328
                              blocks at 144 symbols, 28,928 at 16)
``lol_relock_after_*``        ``DATA_CYCLES`` blocks of checked data with no wrong bit, slip or
                              fall
``lol_relock_ppm_readout``    CDR_PPM within 1 ppm of the offset, read once the lock is old
                              enough for a covered read (interface specification, Register map,
                              Lane side). A run that cannot make a covered read fails.
``lol_relock_since_relock``   no wrong bit or slip in any valid block since the fall, and no fall
                              of ``pcs_valid`` after the relock
============================  ==================================================================

The filed case is nrz_26g on the long channel with FFE_MAIN 139 at position
4 written alone, so the free taps start from the preset, at +74 ppm with
0.8 LSB rms of noise before the quantizer. The model's NRZ signal power on
that channel is 1,489.8 LSB^2, so this is ``SNR=33.67``. CI runs it at both
sizes (``lol_relock_nrz_long``). For the other reaches the taps file's main
tap is written alone (132 on the mid channel, 112 on the short one) with
0.8 LSB of noise (``SNR=34.85`` and ``SNR=36.32``), and the PAM4 runs use
the taps file's main tap alone at the default 30 dB.

Every run below locks on its first climb 2,451 blocks after the lane leaves
reset, ``pcs_valid`` falls 9 blocks after the forced COMMIT, and the climb
after the loss of lock is a clean climb of 2,432 blocks against the bound of
3,328, with no wrong bit after it and CDR_PPM within 0.06 ppm of the offset.
At 16 symbols the filed case (``make lol_relock BUILD_SIZE=reduced MODE=nrz_26g
CHANNEL=long PPM=74 SNR=33.67 MAIN_TAP=139``, ``TB_OPT=-O1``) locks after
21,779 blocks, falls 361 blocks after the COMMIT and relocks 21,760 blocks
after the fall against the bound of 28,928, with CDR_PPM at -74.00 ppm and
no wrong bit. The test does not show the fault that the frequency
detector's last change mends (``dv/known_issues.txt``,
``lol-relock-filed``). The loop filter's unit vectors do: the model's
``acquire_nrz`` case at 144 symbols reaches a switch of the timed lobe after
the NRZ steps have ended, and against ``acquire_nrz_s144.vec`` the RTL of
64bef71, which cleared ``fd_done`` on that switch, fails 431 checks from
``pi_code`` on, while main passes all 40,156 (``make unit_lf``).

=====================================================================================  ===================================
Run (144 symbols, ``BUILD=build_full TB_OPT=-O1``, seed 1 unless given)                Result
=====================================================================================  ===================================
``make lol_relock MODE=nrz_26g CHANNEL=long PPM=74 SNR=33.67 MAIN_TAP=139``            passes, CDR_PPM -74.00 ppm
the same with ``SEED=2`` and ``SEED=3``                                                pass, -74.00 ppm
the same with ``SNR=31.15`` (1.07 LSB)                                                 passes, -74.00 ppm
the same with ``MAIN_TAP=147 PRE1=27`` and ``FFE_TAPS`` of the taps file               passes, -74.00 ppm
``MODE=nrz_26g CHANNEL=long SNR=33.67 MAIN_TAP=139`` at ``PPM=-200``, ``0``, ``200``   pass, 200.06, 0.00 and -199.94 ppm
``MODE=nrz_26g CHANNEL=mid SNR=34.85`` at ``PPM=-200``, ``0``, ``200``                 pass, 200.06, 0.00 and -199.94 ppm
``MODE=nrz_26g CHANNEL=short SNR=36.32`` at ``PPM=-200``, ``0``, ``200``               pass, 200.06, 0.00 and -199.94 ppm
``MODE=pam4_53g CHANNEL=mid PPM=200``                                                  passes, -199.94 ppm
``MODE=pam4_26g CHANNEL=mid PPM=200``                                                  passes, -199.94 ppm
=====================================================================================  ===================================

Lock-margin tests
~~~~~~~~~~~~~~~~~

``lock_margin_noise`` and ``lock_margin_low_snr``
(``dv/tb/hrx_tb_tests_margin.svh``, named in ``TB_TESTS_LOCK``) check the
margin check of the lock criteria (``doc/interface.rst``, Lock criteria)
from the ports alone. The first makes a lane deliver wrong decisions now and
then, and the second makes sure that good locks at the bottom of the SNR
range are left alone.

``lock_margin_noise`` locks at 30 dB on the mid channel with dfe1, runs
``DATA_CYCLES`` of checked data and then raises the noise before the
quantizer to ``NOISE_SNR``. The testbench changes the noise ahead of the
block of a chosen cycle, so we know the first noisy input block ``b``
exactly. The defaults (18.0 dB in pam4_53g, 17.0 dB in pam4_26g and 10.5 dB
in nrz_26g) give a bit error rate of about 1e-3 at the PCS port, far above
the rate at which the margin rule fails a window and one that the error
check alone lets through. The test measures the rate itself, from the
scoreboard over the valid blocks sampled under the raised noise, and checks
it, so a change of the channel or of the noise model cannot leave the test
running on a stimulus that no longer means anything. The checks, with the
figures of the reduced build and the reset LOCK_CTRL, are:

====================================  =================================================================
Check                                 Rule
====================================  =================================================================
``lock_margin_noise_stimulus``        bit error rate of the valid blocks sampled under the raised
                                      noise from 3e-4 to 3e-3, over at least 10,000 bits
``lock_margin_noise_fall``            ``pcs_valid`` low no later than cycle ``b + 6 + (LF + 1) * 2^LW``
                                      (2,054 cycles after ``b``), the loss-of-lock bound of Operating
                                      conditions, because every window from ``b`` on fails the margin
                                      rule
``lock_margin_noise_status``          STATUS.lock clear and IRQ_STATUS.lol set after the fall
``lock_margin_noise_no_relock``       with the noise still high, the climb after the loss of lock ends
                                      in a timeout within ``TF + TP + 3 TA + 16 * 2^LW`` blocks of the
                                      fall (one window of slack), and ``pcs_valid`` never rises
``lock_margin_noise_relock``          the noise returns to 30 dB once the test has read the timeout
                                      from IRQ_STATUS, and ``pcs_valid`` rises within the relock bound
                                      counted from the cycle in which ``irq`` showed it (28,928 blocks)
``lock_margin_noise_after_*``         then ``DATA_CYCLES`` of error-free data with no slip
``lock_margin_noise_off_readback``    LOCK_CTRL reads back with margin 0 after the write and commit
``lock_margin_noise_off_stimulus``    as ``lock_margin_noise_stimulus``, over ``4 (6 + (LF + 1) * 2^LW)``
                                      cycles of the raised noise with margin 0
``lock_margin_noise_off_kept``        no fall of ``pcs_valid``, STATUS.lock set and IRQ_STATUS.lol
                                      clear at the end of that noise
``lock_margin_noise_off_after_*``     the noise and LOCK_CTRL restored, then ``DATA_CYCLES`` of
                                      error-free data with no slip
====================================  =================================================================

The ``_off`` checks run in the PAM4 modes only, after the relock. There the
test writes LOCK_CTRL.margin 0 with a commit and raises the noise again to
show that the field turns the margin check off at the top level. In nrz_26g
the raised noise also fails windows on the error check, so the lane cannot
keep its lock there.

The climb after the timeout starts a few cycles before the noise is
lowered, which the relock bound leaves room for. We chose the defaults with
seed 1 on a lane that kept its lock through the noise, measured over the
2,054 cycles of the bound:

=========  ==========  ==========
Mode       NOISE_SNR   Bit error
                       rate
=========  ==========  ==========
pam4_53g   18.0        8.9e-4
pam4_53g   18.5        4.1e-4
pam4_26g   17.0        8.6e-4
pam4_26g   18.0        2.0e-4
nrz_26g    10.0        1.7e-3
nrz_26g    10.5        9.1e-4
nrz_26g    11.0        4.6e-4
=========  ==========  ==========

``lock_margin_low_snr`` sets the noise so that the SNR at the ADC is 25 dB,
the bottom of the range of Operating conditions, with the quantization's
1/12 LSB^2 counted (``ADC_SNR``). On the mid channel in pam4_53g that is the
noise knob's 25.16 dB of the ``sj_mid_25db`` runs. The lane must lock on its
first climb (the climbs are counted through the hierarchy, as in
``nrz_acquire``), then hold for 128 lock windows (65,536 blocks at 16
symbols) with no bit error, no slip, no fall of ``pcs_valid``, STATUS.lock
set and IRQ_STATUS.lol clear. ``DATA_CYCLES`` replaces the hold when it is
given. CI runs it in each mode on the mid channel with its taps file and on
the long channel with its own, and in pam4_53g on the mid channel with
FFE_MAIN 193 at position 4 alone. The runs below are seed 1, dfe1 and
100 ppm.

======================================  ========  =======  ==========  =========
Run                                     Mode      Channel  Noise knob  Wall time
======================================  ========  =======  ==========  =========
``lock_margin_low_snr``                 pam4_53g  mid      25.16 dB    10.4 s
``lock_margin_low_snr_preset``          pam4_53g  mid      25.16 dB    6.1 s
``lock_margin_low_snr_long``            pam4_53g  long     25.19 dB    6.5 s
``lock_margin_low_snr_pam4_26g``        pam4_26g  mid      25.11 dB    10.4 s
``lock_margin_low_snr_pam4_26g_long``   pam4_26g  long     25.14 dB    9.1 s
``lock_margin_low_snr_nrz_26g``         nrz_26g   mid      25.06 dB    6.8 s
``lock_margin_low_snr_nrz_26g_long``    nrz_26g   long     25.08 dB    4.8 s
======================================  ========  =======  ==========  =========

Each of them locked on its first climb, 348,464 UI after signal detect, and
held with every bit right, 2,097,152 bits in the PAM4 modes and 1,048,576 in
nrz_26g, with and without the margin check in the RTL. The wall times are
those without it.

With the margin check in the RTL, every ``lock_margin_noise`` run of seed 1
passes. ``pcs_valid`` falls 1,431 cycles after ``b`` in each mode, the climb
that follows times out 28,928 cycles after the fall, and the lane relocks
21,762 cycles after the timeout with clean data. Without it the two PAM4
runs keep their lock through the noise, while nrz_26g loses it 1,431 cycles
after ``b`` on the error check alone. Each run takes 3 to 8 s.

With the RTL that reads LOCK_CTRL.margin (4ad4c7b), seed 1 at 16 symbols
passes every check in pam4_53g and pam4_26g. With margin 0 the lane keeps
its lock over the 8,216 noisy cycles, with 194 wrong bits in 262,912
(7.4e-4) in pam4_53g and 226 (8.6e-4) in pam4_26g. Each of these runs takes
about 5 s in a 16-symbol build at the default optimization.

Frequency-step test
~~~~~~~~~~~~~~~~~~~

The operating conditions of ``doc/interface.rst`` allow the transmitter
frequency to step by up to 40 ppm as long as it stays within +/-200 ppm,
and the locked lane must then lose and repeat no symbol and keep
``pcs_valid`` high. A larger step is outside them, and for a lane that keeps
slipping the specification bounds the slipped data, the fall of
``pcs_valid`` and the relock. ``freq_step`` (``dv/tb/hrx_tb_tests_freq.svh``,
named in ``TB_TESTS_FREQ``) checks both sides in pam4_53g on the mid channel.
One run is ``make freq_step BUILD_SIZE=<size> STEP_PPM=<step> [PPM=<start>]
[SEED=<seed>]``.

The lane locks at ``PPM``, by default ``-STEP_PPM / 2`` so that the step is
centred on zero as in ``make model-step``, and runs ``DATA_CYCLES`` of
checked data. Their mean sampling phase is taken as the lock point. The test
then waits a number of cycles drawn from the seed over one lock-monitor
window (0 to 63 at 144 symbols, 0 to 511 at 16), because where the step
lands in the window moves the fall of ``pcs_valid``, and steps the offset by
``STEP_PPM`` with the symbol phase kept continuous.

It then watches the lane for ``5 * 2^(ki - kp) + (LF + 1) * 2^LW + 6``
blocks, which is 1,542 blocks at 144 symbols and 3,334 at 16 with the
register defaults. The first term is the settling time of the loop. In
``TRACK`` the proportional path answers within a few tens of blocks
(``Kp`` is about 0.1 per update) and holds the phase error that the step
needs. The integral path then takes over the new frequency and the error
decays. With ``Kp`` much larger than ``Ki``, the slow pole of the loop of
``doc/units/cdr.rst`` (Small-signal model) has a time constant just under
``Kp / Ki = 2^(ki - kp)`` updates, 256 blocks at either size because the
reduced build lowers both shifts by the same 3. Five time constants leave
less than 1 % of the phase error that the proportional path held. The second
term is the longest the lock monitor may take to drop ``pcs_valid`` after
errors in the last of those blocks. After a slip the watch runs on to twice
the fall bound, so that a late fall is measured as well.

===========================  =======================================================================
Check                        Rule
===========================  =======================================================================
``freq_step_lock_clean``     no symbol slipped from lock to the step
``freq_step_slip``           no symbol lost or repeated, no valid block with slipped data and no new
                             alignment over the watch
``freq_step_data``           no bit error over the watch
``freq_step_valid``          ``pcs_valid`` high over the whole watch
``freq_step_settle``         the phase within 0.06 UI of the lock point over at least the last 64
                             blocks of the watch, which shows that the loop settled within it
``freq_step_slipped_data``   at most ``(LF + 1) * 2^LW - 54`` valid blocks with slipped data (202 at
                             144 symbols, 1,994 at 16)
``freq_step_fall``           after a slip, ``pcs_valid`` low from cycle ``b + 6 + (LF + 1) * 2^LW``
                             at the latest, with ``b`` the first input block with slipped data
                             (``b + 262`` at 144 symbols, ``b + 2,054`` at 16)
``freq_step_relock``         after a fall, ``pcs_valid`` back within ``TF + TP + 3 TA + 16 * 2^LW``
                             blocks (3,328 at 144 symbols, 28,928 at 16), when the offset after the
                             step is within +/-200 ppm
``freq_step_after_*``        ``DATA_CYCLES`` of data at the new offset after the watch or relock,
                             with no bit error, no slip and no fall of ``pcs_valid``
===========================  =======================================================================

A step within the conditions (at most 40 ppm, both offsets within
+/-200 ppm) is held to the first five checks and the data after it. A larger
step may pass clean as well, and otherwise it is held to the slipped-data,
fall and relock bounds, which are also checked after a slip within the
conditions. Bit errors before a fall are only reported outside the
conditions, since the specification has no rule for them, but the data
after the relock must be clean. The RESULT line gives the offsets, the
outcome (``clean``, ``errors_only``, ``slip_then_fall``,
``slip_without_fall`` or ``fall_without_slip``), the seeded wait, the
largest phase error after the step, the slipped symbols, the valid blocks
with slipped data, the bit errors, the fall and the relock in UI, and the
bit errors after the watch or relock.

``make tb-freq-step`` runs the test for every step of ``FREQ_STEPS`` (20, 30,
40, -40, 50, 60, 100 and 200 ppm by default) at the build's size, two runs at
a time (``TB_JOBS``), and prints one line per step. CI runs ``freq_step`` at
its default of +40 ppm and ``freq_step_down`` (``STEP_PPM=-40``) at 16
symbols, and the four steps on the clean channel below at 144.

These runs used the testbench as ``make tb-build`` makes it at 16 symbols,
pam4_53g on the mid channel at 30 dB with seed 1 unless a seed is given.
Every run had clean data and no slip before the step.

======================================================  ===========================================================
Run, 16 symbols                                         Result
======================================================  ===========================================================
``make tb-freq-step BUILD_SIZE=reduced``                Every step from 20 to 200 ppm is clean: no slip, no
                                                        bit error in the 106,688 bits of the watch and none in
                                                        the 19,200 after it, no fall of ``pcs_valid``. The
                                                        largest phase error is 0.036 to 0.045 UI up to 100 ppm
                                                        and 0.068 UI at 200 ppm, where it is back within
                                                        0.06 UI after 384 UI.
``make tb-freq-step``, ``BUILD_SIZE=reduced``           Clean in all 8 runs, largest phase error 0.036 to
``FREQ_STEPS="40 -40" SEED=<n>``, seeds 2 to 5          0.044 UI.
``make tb-freq-step``, ``BUILD_SIZE=reduced``           Clean, largest phase error 0.040 to 0.046 UI. These
``FREQ_STEPS=40 PPM=<start>`` from 160 and -200 ppm,    steps end at or start from the edge of the conditions.
and ``FREQ_STEPS=-40`` from -160 and 200 ppm
======================================================  ===========================================================

At 16 symbols the loop updates nine times as often per UI with about the
same gain per update, so the proportional path alone holds several hundred
ppm and no step of the sweep comes near a slip. We also ran a step of
800 ppm from -400 ppm, far outside the conditions
(``make freq_step BUILD_SIZE=reduced STEP_PPM=800 PPM=-400``). The lane
slipped 7 symbols in 505 blocks with 2,642 bit errors and then tracked again
at +400 ppm, with the lock monitor's windows good. ``pcs_valid`` never fell,
and 3,989 valid blocks carried slipped data against the bound of 1,994, so
``freq_step_slipped_data`` and ``freq_step_fall`` fail. This is the case the
specification leaves open, a slip after which the loop tracks again.

At 144 symbols, where the loop is slowest in UI, ``make tb-freq-step
BUILD_SIZE=full TB_OPT=-O1`` (seed 1) gave the table below. Every check
passed. The steps within the conditions are clean with a largest phase
error of 0.036 to 0.076 UI, and the steps of 100 and 200 ppm slip and are
held to the bounds, with clean data after the relock.

=========  ==============  ============================================================
Step       Outcome         Figures
=========  ==============  ============================================================
+20 ppm    clean           largest phase error 0.036 UI
+30 ppm    clean           0.061 UI, back within 0.06 UI after 2,304 UI
+40 ppm    clean           0.076 UI, back after 22,752 UI
-40 ppm    clean           0.073 UI, back after 44,352 UI
+50 ppm    clean           0.100 UI, outside the conditions
+60 ppm    clean           0.135 UI, outside the conditions
+100 ppm   slip, then      2 slipped symbols, 121 valid blocks of slipped data (bound
           fall            202), 5,032 bit errors, ``pcs_valid`` low 17,424 UI after the
                           slip, relock after 350,208 UI (bound 479,232 UI), no bit
                           error in the 172,800 bits after it
+200 ppm   slip, then      3 slipped symbols, 88 valid blocks of slipped data, 3,581 bit
           fall            errors, low after 12,672 UI, relock after 350,208 UI, no bit
                           error after it
=========  ==============  ============================================================

The clean channel at 25.6 dB at the ADC (1.9 LSB of noise, ``ADC_SNR=25.57``)
with FFE_TAP[5..7] written as -26, 5 and -1 is harder. CI runs four steps of
40 ppm there at 144 symbols, as variants of ``freq_step`` with seed 1, and
each must pass every check of a step within the conditions. One run is
``make freq_step BUILD_SIZE=full CHANNEL=clean FFE_TAPS=-26,5,-1
ADC_SNR=25.57 PPM=26 STEP_PPM=-40``. On the RTL of 097f4df all four fail
``freq_step_data``, ``freq_step_valid`` and ``freq_step_settle`` and are
listed in ``dv/known_issues.txt``. None of them slips a symbol, but wrong
bits reach the PCS with ``pcs_valid`` high until the lock monitor drops it
230 blocks after the step, and the lane relocks after 350,208 UI with
clean data after it. The same four steps on the 16-symbol testbench are
clean, with a largest phase error of 0.029 to 0.033 UI.

===========================  ==================  ===========  ===============
CI run                       Offsets             Wrong bits   Largest phase
                                                 (of 66,240)  error
===========================  ==================  ===========  ===============
``freq_step_clean_26_down``  +26 to -14 ppm      133          0.188 UI
``freq_step_clean_22_up``    +22 to +62 ppm      242          0.190 UI
``freq_step_clean_m20_up``   -20 to +20 ppm      292          0.196 UI
``freq_step_clean_23_down``  +23 to -17 ppm      164          0.185 UI
===========================  ==================  ===========  ===============

False-zone and DETECT-commit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A seed sweep of ``top_acquire``, ``relock_reload`` and ``soak`` at 16
symbols found lanes that, inside the operating conditions, stalled in a
climb with the sampling phase 0.34 to 0.49 UI early of the lock point, where
the detector's mean crosses zero without a lock point (Clock recovery, Lock
point). Two directed tests in ``dv/tb/hrx_tb_tests_zone.svh`` and
``dv/tb/hrx_tb_tests_detect.svh`` (``TB_TESTS_ZONE``) put the lane there
and into the DETECT commits on purpose, in every mode.

``false_zone`` starts four climbs on one lane, at 0 ppm unless ``PPM`` is
given. Before each climb the test moves the transmitter's stream (the
model's ``phase_step``) so that the climb starts -0.42, -0.35, -0.49 and
then +0.5 UI from the lock point, the last in the dead zone half a UI away.
The RTL is left alone. The first climb follows power-up, with the lock point
taken as the cursor, because the model's lock points lie within 0.005 UI of
it on every reach. Each later climb follows a loss of signal of 64 cycles,
and its lock point is the mean sampling phase of the data after the previous
lock. ``START_UI`` runs one climb from that phase instead. For each climb:

* the phase of the first ``FREQ`` block must lie within 0.02 UI of the
  planned start, so that the test cannot pass from somewhere else,
* the lane must lock on that climb and within ``SD + 3 + TF + TP + 3 TA +
  16 * 2^LW`` blocks of signal detect, the climb that ``DETECT`` ends at its
  last window (28,947 blocks, 463,152 UI, at 16 symbols), which is the NRZ
  acquisition bound of ``doc/units/cdr.rst`` and the relock bound of
  ``doc/interface.rst`` seen from signal detect,
* 300 cycles of checked data must follow with no bit error, no slip and no
  fall of ``pcs_valid``, and the CDR_PPM readout must pass its check,
* if a climb ends in a timeout, the one after it must bring ``pcs_valid``
  up within ``TF + TP + 3 TA + 16 * 2^LW`` blocks of the cycle in which
  IRQ_STATUS.timeout sets (``<climb>_timeout_relock_bound``). The test waits
  for the watchdog and that bound, so that a first climb that the watchdog
  ends is followed far enough to be measured. ``reach`` makes the same
  check.

``commit_detect_all`` locks the lane and commits DETECT six times, which
takes it from the bring-up's detector through each of the six ordered pairs
of slicer, dfe1 and mlse and back. It does this once with the adaptation
running and once with the tables frozen, that is with the live taps and
targets written to FFE_TAP, FFE_MAIN, FFE_PRE1 and LVL_TARGET and
``lvl_en``, ``ffe_en`` and ``tgt_en`` cleared in ADAPT_CTRL. The lock point
is the mean phase over 256 blocks before each set. For 400 cycles after
each commit the peak sampling-phase error of every block against that lock
point must stay within the tracking target of 0.06 UI, and at the end
STATUS.lock must be set, IRQ_STATUS.lol clear, ``pcs_valid`` must not have
fallen, and every bit must be correct. The clock recovery and the lock
monitor use the early decisions whatever DETECT says
(``doc/interface.rst``, Modes and detectors), so a DETECT commit must not
move the phase at all.

The runs below used the RTL of a4f9d99 and the 16-symbol testbench as
``make tb-build`` makes it, each as ``dv/run_tests.sh`` runs it (Verilator
seed 1, model seed 1). Apart from CDR_PPM, every check passed. The climbs
started within 0.01 UI of the planned phase, and every one locked on its
first climb after 348,464 UI against the bound of 463,152 UI. The largest
phase error after a DETECT commit is the worst of the twelve commits of a
run, against the lock point of its set. The times are CPU seconds.

==============================  ===========================================================
Run, 16 symbols                 Result
==============================  ===========================================================
``false_zone``                  4 of 4 climbs lock on the first climb with clean data.
                                CDR_PPM reads 2.25, -4.31, -1.69 and -3.94 ppm at 0 ppm,
                                so the 4 readout checks fail. 35 checks, 4.0 s.
``false_zone_pam4_26g``         As above, CDR_PPM -2.12, -1.56, 2.50 and 1.19 ppm. 3.9 s.
``false_zone_nrz_26g``          As above, CDR_PPM 3.94, 3.56, -2.12 and 1.44 ppm. 4.0 s.
``commit_detect_all``           Every commit check passes, largest phase error 0.0429 UI.
                                CDR_PPM reads -101.69 ppm at +100 ppm and fails. 1.2 s.
``commit_detect_all_pam4_26g``  As above, 0.0435 UI, CDR_PPM -98.56 ppm. 1.2 s.
``commit_detect_all_nrz_26g``   As above, 0.0539 UI, CDR_PPM -94.75 ppm. 1.4 s.
==============================  ===========================================================

On the RTL of d4393fc, ``false_zone`` and its two variants again lock every
climb on the first climb, so none of them reaches the check of the climb
after a timeout, and neither do ``false_zone`` with ``CHANNEL=short`` in the
three modes or ``reach`` in nrz_26g on the short reach at +200 and -200 ppm
(``make false_zone BUILD_SIZE=reduced CHANNEL=short MODE=<mode>``, ``make
reach BUILD_SIZE=reduced MODE=nrz_26g CHANNEL=short PPM=<ppm>``).
The check does fire when the climbs cannot lock. With ``SNR=14``, far
outside the conditions, ``false_zone`` with ``START_UI=0`` times out six
climbs and fails ``false_zone_0_timeout_relock_bound`` (``make false_zone
BUILD_SIZE=reduced SNR=14 START_UI=0``).

Neither test reproduces a fault of the sweep at seed 1. ``false_zone``
with ``SEED=53149 PRBS=2``, and with ``START_UI=-0.341``, the phase from
which seed 53149 of ``top_acquire`` starts its first climb, also locked on
every climb, so the stall of that seed does not follow from its start
phase alone. In nrz_26g the dither alone leaves a margin of only 0.006 UI
to the tracking target.

CDR_PPM readout check
^^^^^^^^^^^^^^^^^^^^^

The readout gives the mean of the frequency integrator over a window of
``2^P`` locked blocks (8,192 at 16 symbols, 1,024 at 144), the first window
after lock giving no mean, and ``doc/interface.rst`` holds it to 1 ppm of a
static offset and to 3 ppm with the sinusoidal jitter of the operating
conditions. A read is covered once STATUS.lock has been set for
``2^(P+1) + 1`` cycles in a row (16,385 at 16 symbols). The testbench sees
lock at the port, so it counts that span from the rise of ``pcs_valid``,
which comes ``HRX_LANE_LAT`` cycles later. It also requires no COMMIT write
in the span, because the specification adds the move of the lock point that
a commit of taps or DETECT can bring to the limit, and the testbench does
not measure that move. After the model's offset changes (a step, the end of
a ramp or the step of ``pi_wrap``) a window that starts less than ``2^P``
blocks after it is not covered, so a read also waits until the offset has been
static for ``3 * 2^P + 1 + HRX_LANE_LAT`` cycles (24,637 at 16 symbols and
3,133 at 144). The specification asks for lock over the same cycles, but a
lock that rose after the change drops its first window, so the lock span
already keeps such a read off the early windows. The tolerance is one
constant (``PpmReadoutTolerance``, with ``PpmReadoutJitterTolerance`` for
runs with ``SJ_UIPP``) and the coverage rule one function
(``ppm_readout_valid``), both in
``dv/tb/hrx_tb_lane.svh``.

Every test that waits for lock through ``wait_lock`` or the reach tests'
``reach_wait_lock`` calls ``check_ppm_readout`` there, and so does
``top_acquire`` after its data. A covered read is checked at once. Otherwise
the check is armed, and when the test has ended the testbench waits on the
lock until the read is covered and checks it then, so that the wait does not
move the test's own steps. That adds up to about 16,500 cycles to a run at
16 symbols, and up to about 24,700 after a change of the offset. A lock
that falls during that wait, as in the soak seeds that lose lock, or an
offset that moves, leaves the read uncovered, and the run notes it.
We first tried the wait at the lock itself, and it hid the wrong bit of
``lock_bit_acquire``, which then fell before the test's data check, and it
overran the phase history of ``reach``. ``false_zone`` waits and checks
after each of its climbs, ``commit_detect_all`` after its last commit, and
``soak`` checks every covered read of its status operations.

Faults inside the operating conditions
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each seed below that was reproduced runs in CI at 16 symbols as a variant
of ``dv/run_tests.sh``, and every one of them passes on the RTL of d7c684b
(each run with the arguments that ``dv/run_tests.sh`` gives it). The soak
seeds run only up to the operation that failed.
The variants give the Verilator seed that ``make`` gives a run, which is
the model seed, because several of them pass with the values that
``+verilator+rand+reset+2`` draws under seed 1.
Three further variants reproduce readout misses of the release sweep:
``ppm_readout_walk_26g`` and ``walk_26g_prbs7`` at 16 symbols and
``ppm_readout_settle_nrz`` at 144 (``doc/units/cdr.rst``, Frequency
readout). On that RTL the first and the last pass, the last because the
NRZ lobe hold now ends at ``ADAPT_LVL``. ``walk_26g_prbs7``
passes since the TI-ADC offsets are taken against the decisions.

=============================  ==============================  ==============================  ===============================
Case                           Cause                           Fix                             Test (variant)
=============================  ==============================  ==============================  ===============================
pam4_53g, mid, 0 ppm, dfe1,    The detector's mean crosses     Below 144 symbols the quiet     ``acquire_hang_0ppm``,
PRBS15, seed 53149: every      zero near -0.34 UI inside the   count restarts only on a lobe   ``false_zone``
climb times out in ``DETECT``  dead zone, and at 16 symbols    of a sum of 16 blocks, with at
at -0.34 to -0.40 UI           noise classed 7 to 12 % of      most four kicks per climb. A
                               blocks as lobes, so the kick    timeout reloads the start
                               (64 quiet blocks) fired once    presets and turns the phase by
                               in 9,216. Targets adapted       half a UI (``hrx_lf``,
                               there shrank the cursor         ``hrx_seq``)
                               target from 128 to 85 LSB,
                               and the next climb kept them
Relock after a loss of signal  pam4_53g: as above. nrz_26g:    pam4_53g: as above. nrz_26g:    ``los_relock_late_pam4``,
misses its bound: soak seeds   the phase stands still in       the detector's steps are        ``los_relock_late_nrz``,
45106 (op 101) and 53142       ``FREQ`` with freq kept, and                                    ``false_zone``
(op 47)                        the NRZ lobe votes turn on      bounded to +/-300 ppm. The
                               noise, stepping freq by 2^20    seed passed on the RTL before
                               four times beyond what the      the bound too, so the runaway
                               NRZ rule can count back         is not shown again
nrz_26g reads BER 0.5 with     No lane fault. The scoreboard   The scoreboard aligns on at     ``nrz_valid_garbage``,
``pcs_valid`` high: seeds      aligned on one 16-bit block,    least 64 bits and one best      ``nrz_valid_garbage_short``
48001 and 38147                which a wrong offset matched    offset
                               too (-11 and -6)
A DETECT commit of slicer      The early DFE sliced with the   The early DFE slices with the   ``soak_slicer_lol``,
with the tables frozen walks   table form of the block's       dfe1 form in every setting,     ``commit_detect_all``
the phase and loses lock:      detect field, so in slicer      slicer blocks are decided
soak seed 33130                mode the error signs came       again at s4 from the level
                               from level means that hold      means, and the branch targets
                               the first post-cursor           adapt in every setting
One wrong bit right after      The loop walked off the false   Lock waits TA blocks after the  ``lock_bit_acquire``,
``pcs_valid`` rises: seeds     lock point inside ``DETECT``    last bad window of ``DETECT``   ``lock_bit_relock_short``,
516, 7314 and 58126            and locked two windows later,   (``hrx_seq``). 58126 passes     ``lock_bit_relock_mid``
                               while the targets adapted       once the climb no longer rests
                               there still drifted             on the false point (above)
CDR_PPM up to 8.25 ppm off     The readout showed ``freq``     A window mean of ``freq``       every lock
below 20 ppm                   of one block, which dithers     over locked blocks, with its    (``check_ppm_readout``),
                               by up to 13 ppm at 16 symbols   contract in                     ``acquire_minus_200ppm``
                                                               ``doc/interface.rst``
pam4_26g, long, +200 ppm,      In ``FREQ`` the PAM4 slip rule  The frequency detector's steps  ``long_26g_first_climb``
bring-up writes alone: the     counted more slips against the  end at +/-300 ppm
first climb times out (sweep   sign of the error, and freq
seeds 901169, 901736)          ran to +1,100 ppm
pam4_53g, short, -39 ppm,      From the tap preset after the   The bound above, and below 144  ``timeout_relock_short``,
relock after a timeout hangs   timeout, four kicks and the     symbols ``FREQ`` keeps the      ``lock_bit_relock_short``
(sweep seed 902893)            closed integral path ran freq   integral path open in
                               to its negative rail in         pam4_53g too. Both runs now
                               ``FREQ``, in every climb        lock on the first climb after
                                                               the timeout. Late climbs at
                                                               negative offsets remain
                                                               (``preset-short-kicks``)
nrz_26g, mid, +154 ppm, dfe1:  The NRZ lobe hold of ``PHASE``  The lobe hold ends when the     ``nrz_relock_lobe_hold``
bit errors with ``pcs_valid``  also held through the           levels start to adapt
high in slicer blocks, soak    adaptation steps. A residue of  (``hrx_lf``)
seed 1005120 (op 228). At 144  ``FREQ`` (17 ppm in seed
symbols nrz_26g locks 0.23 to  2000292) kept the phase in a
0.46 UI early of the cursor    lobe, so freq was never
at +200 ppm (``top_acquire``   corrected there, and the taps
seed 2000292)                  and targets adapted around
                               that phase and held it after
                               lock
pam4_26g, long, +/-200 ppm,    The lobes hardly clear the      The span and gap counters run   ``long_26g_climb_plus``,
bring-up writes, 144 symbols:  class threshold, so both gaps   to 63 blocks                    ``long_26g_climb_minus``
every first climb misses       of a UI passed 15 blocks and                                    (144 symbols)
(sweep seeds 2000225 to        the slip tests compared
2000540)                       saturated counts
pam4_53g, short, tap preset,   The early lobe of the preset's  At 144 symbols pam4_53g         ``timeout_climb_preset``
144 symbols: climbs after a    S-curve (about 0.85 per kept    classes against three quarters  (144 symbols),
timeout do not lock, 3 of 6    term) never clears the full     of the kept terms, counts a     ``timeout_relock_short``
runs not locked after four     class threshold, so the         short gap as a slip and steps
climbs                         detector does not step while    in ``PHASE`` and the
                               the closed integral path adds   adaptation steps too
                               the lobes' mean over every      (``hrx_lf_fd``, ``hrx_lf``)
                               slipped UI
A lock with its levels in      The error check allows about    The margin check counts the     ``lock_margin_noise``
place passes wrong decisions   a tenth of a window's           early decisions within a        (3 modes),
now and then: detect_switch    decisions to be large, and the  quarter of the gap of a         ``lock_margin_low_snr``
seed 455039 at +0.351 UI,      level check sees only the       threshold and fails a window    (7 runs), ``detect_short``
top_acquire at SNR 17 and 20   shape and use of the levels     with more than ``N / 2^K``,
with 2.35e-3 and 7.0e-5 of                                     ``K`` = LOCK_CTRL.margin, 5 at
its bits wrong                                                 reset (``hrx_lvl``,
                                                               ``hrx_seq``)
=============================  ==============================  ==============================  ===============================

Loop faults at 144 symbols
^^^^^^^^^^^^^^^^^^^^^^^^^^

Five runs at 144 symbols check the loop faults that the release's cases
name, each with the register values and a seed of its case. The climb runs
write their registers while the lane is in reset, so the first climb starts
at the implicit commit with signal detect already high. A run that fails is
listed in ``dv/known_issues.txt`` with the checks it fails, and none of the
five is listed now.

===========================  ===============================================  ==============================  =====================
Run (``_full``)              Rule                                             Knobs                           Result (seed)
===========================  ===============================================  ==============================  =====================
``timeout_climb_preset``     climb after a timeout locks, ``pcs_valid``       pam4_53g, short, preset from    locks on the first
                             within the relock bound of the timeout           ``MAIN_TAP=150``, +200 ppm      climb, so no timeout
                                                                                                              is checked (2)
``timeout_climb_nrz``        first climb within the NRZ acquisition bound,    nrz_26g, short, every tap,      locks on the first
                             and the timeout rule above                       -200 ppm                        climb (1)
``ramp_hold_pam4_26g``       no slip, no bit error, ``pcs_valid`` high        pam4_26g, short, every tap,     passes, CDR_PPM 19.38
                             under the ramp of the operating conditions,      12,000 ramp blocks              ppm with the far end
                             CDR_PPM after it                                                                 19.4 ppm slow (1)
``ramp_hold_nrz_26g``        as above                                         nrz_26g, 6,000 ramp blocks      passes, 9.69 ppm at
                                                                                                              9.7 ppm slow (1)
``walk_26g_prbs7_taps``      no slip and no bit error after lock              pam4_26g, short, every tap,     passes (11)
                                                                              precoded Gray PRBS7, 20,000
                                                                              data blocks
===========================  ===============================================  ==============================  =====================

Every run uses 31 dB. "Every tap" is FFE_MAIN 113 at position 4, FFE_PRE1 6
and FFE_TAP[5..11] of -2, -4, -2, -1, -1, -1 and -1. The NRZ case did not
show on this testbench. At -200 ppm seeds 1 to 40 locked on the first climb,
and so did seeds 1 to 6 at -100, +100 and +200 ppm and with the preset at
-157 ppm. The preset case did not show at +123 ppm (seeds 1 to 30) or at
+80 ppm (seeds 1 to 6) either. At +200 ppm seeds 2 to 6 missed the relock
bound, and seed 1 relocked within it but then passed 16 wrong bits in
172,512, as seed 3 at +150 ppm passed 7 after a lock on its first climb. At
16 symbols the same climbs locked first time (seeds 1 to 13 at +123 ppm and
1 to 8 at +200 ppm), and the ramp is known to pass there. At -123 ppm
seeds 1 and 9 of 10 timed out on the first climb and locked on the next
within the relock bound, so ``timeout_climb_preset_minus`` runs seed 1 at
16 symbols, where it passes and checks a climb after a timeout. The walk
has a run at 16 symbols already (``walk_26g_prbs7``).

Forced timeout from the preset
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

At 144 symbols the preset climbs now lock first time, so ``timeout_climb_preset``
no longer reaches a climb after a timeout. With ``FORCE_TIMEOUT=1`` the
bring-up also writes SEQ_WATCHDOG in reset to the climb's timers plus one and
a half lock windows (2,400 blocks at 144 symbols, 21,504 at 16), so the first
climb times out in ``DETECT`` before its second good window. Once ``irq``
shows the timeout the test commits the reset watchdog, which lands in
``FREQ`` of the next climb. The relock still counts from the timeout.

The first climb must reach ``ADAPT_TGT`` with at least one live tap and one
live target away from the start values (``timeout_climb_forced_adapted``) and
end in IRQ_STATUS.timeout (``timeout_climb_forced``). In ``PHASE`` of the next
climb every FFE_TAP_LIVE must read the preset of FFE_MAIN and every
LVL_TARGET_LIVE its reset value (``timeout_climb_reload_taps``,
``_targets``). ``pcs_valid`` must then be back within the relock bound, and
no valid block may carry a bit error from the timeout on.

=====================================  ============  =========================  ===========
Run                                    Offset        Relock after the timeout   Wall time
=====================================  ============  =========================  ===========
``preset_timeout_plus123_full``        +123 ppm      2,434 of 3,328 blocks      108 s
``preset_timeout_minus200_full``       -200 ppm      2,434 of 3,328 blocks      57 s
``preset_timeout_minus123_reduced``    -123 ppm      21,762 of 28,928 blocks    84 s
=====================================  ============  =========================  ===========

Every run uses pam4_53g on the short channel, ``MAIN_TAP=150``, 31 dB and seed
1, and passes all 14 checks with no bit error after the relock. The wall
times come from builds whose objects were compiled mostly at ``-O0`` (the
144-symbol one partly at ``-O1``) on the loaded machine, so they only bound
the CI figures roughly. With ``KEEP_WATCHDOG=1`` the -123 ppm run at 16
symbols fails ``timeout_climb_relock`` on each of climbs 2 to 4, and with
``ADAPT_CTRL=302B``, which makes the test expect FFE_TAP as written,
``timeout_climb_reload_taps`` fails on taps 5 to 7.

NRZ first climb across the SNR range
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The NRZ first climb on the short channel with every tap written as filed
misses at the low-noise end of the SNR range. It shows only with an ADC
without slice mismatch (``MISMATCH=0``), as the filed case had. With the
default mismatch of the testbench all 96 runs of seeds 1 to 12 at -200,
-100, +100 and +200 ppm, with no noise and at 0.8 LSB, lock on the first
climb. ``timeout_climb`` checks the first climb against the NRZ acquisition
bound (``timeout_climb_first``, 3,347 blocks from signal detect at 144
symbols) and every climb after a timeout against the relock bound
(``timeout_climb_relock``, 3,328 blocks). With ``FORCE_TIMEOUT=1`` the
first climb is ended by the short watchdog, so only the relock is judged.
``make tb-nrz-climb-range BUILD_SIZE=full`` runs the case at the four
offsets, on seeds 1 and 2, at each SNR plusarg of ``NRZ_CLIMB_SNRS``.

On the RTL of 097f4df, at 144 symbols and ``TB_OPT=-O1``, seeds 1 and 2 gave
the misses below. Every run at -100 ppm locked first time, and so did every
run at 1.1, 0.95, 0.8 and 0.6 LSB (SNR 31.04, 32.31, 33.8 and 36.3),
although the filed case saw 4 of 8 miss at 0.8 LSB. Seeds 1 to 6 with no noise
missed every run at -200, +100 and +200 ppm.

=========  =========  ==================================  ===================================
SNR        Noise      First climbs missed (of 8)          Runs in CI (``_full``)
=========  =========  ==================================  ===================================
39.82      0.4 LSB    5 (-200 and +200 ppm, +100 seed 2)  ``nrz_climb_04lsb_minus200``,
                                                          ``nrz_climb_04lsb_plus200``
45         0.22 LSB   6 (every run at -200, +100, +200)   ``nrz_climb_022lsb_minus200``,
                                                          ``nrz_climb_022lsb_plus200``
50         0.12 LSB   6 (every run at -200, +100, +200)   ``nrz_climb_012lsb_plus100``
200        none       6 (every run at -200, +100, +200)   ``nrz_climb_noiseless_minus200``,
                                                          ``_plus100``, ``_plus200``
=========  =========  ==================================  ===================================

A missed climb times out, and the climbs after it either lock within the
relock bound or time out again, up to four climbs. From the preset
(``MAIN_TAP=114`` alone) at +148 ppm and 0.8 LSB, the climb after a forced
timeout timed out again in seeds 1 and 2 (``nrz_preset_timeout_plus148``).
These runs took 0.8 to 4.7 s of CPU each at ``-O1``, and the CI build's
``-O0`` times have not been measured.

TI-ADC offset trims
^^^^^^^^^^^^^^^^^^^

``tiadc_offset`` (``TB_TESTS_TIADC``) checks that every slice's offset trim
cancels that slice's offset, the part common to all slices included. It
runs pam4_53g on the clean channel with its taps file (FFE_TAP[5..7] of
-26, 5 and -1) at 0.25 LSB of noise, and by default adds ``ADC_OFFSET=-2.0``
LSB to every slice's own offset. After lock it checks 12,000 blocks of data
at 144 symbols and 40,000 at 16, then reads every TRIM_LIVE. The trim that
cancels an offset of ``o`` LSB is ``4 o`` (``doc/interface.rst``, Analog
timing contract), and a trim may leave at most half of that plus 1.5 codes
(``tiadc_offset_trims``).

That limit is the precision the trims reach on the differences between the
slices on the RTL of 097f4df, which loses only the common part. With
``MISMATCH=2`` (random offsets of up to 3 LSB) the trims left at most 0.49 of
each slice's difference from the mean plus one code, in seed 1 at 144
symbols and seeds 1 and 2 at 16. At ``mu_tiadc`` 10 the loop's time
constant, from the gains of ``doc/units/tiadc.rst``, is about 65,536 / (N F)
blocks with ``N`` samples of a slice per block, so an offset is only about
half taken within the test's run. Note that by this estimate the filed
expectation of about -8 at -2.0 LSB is more than these gains can reach in
12,000 blocks.

On the RTL of 097f4df every run below fails ``tiadc_offset_trims`` and
passes every other check, with no bit error. ``tiadc_offset_mismatch`` is
the CI variant of the random case.

==================================  =======  ==================================  =========
Knobs                               Symbols  Trims                               CPU
==================================  =======  ==================================  =========
``ADC_OFFSET=-2.0 MISMATCH=0``      144      every trim -1, cancelling trim -8   6.1 s
``ADC_OFFSET=-2.0 MISMATCH=0``      16       every trim -1                       2.6 s
``ADC_OFFSET`` of -1.5, +1.5        16       every trim -1, -1 and 0             not timed
and +2.0, ``MISMATCH=0``
``ADC_OFFSET=0 MISMATCH=2``         144      mean error -3.22 codes, worst       6.4 s
                                             8.88 codes
``ADC_OFFSET=0 MISMATCH=2``         16       mean error -4.44 codes, 9 of 16     2.9 s
                                             over the limit
==================================  =======  ==================================  =========

The default run of the CI list (-2.0 LSB on top of the default mismatch of
up to 1.5 LSB) has 9 of 16 trims over the limit at 16 symbols, with a mean
error of +4.87 codes, in 1.8 s of CPU. Seed 2 of the random case at 16
symbols, whose common part is only -0.40 LSB, passes.

Seed sweep
----------

CI runs each top-level test with one seed and one set of knobs. The seed
sweep runs 21 of the tests over many seeds instead, and each seed draws its
own mode, reach, offset and coding inside the operating conditions of
``doc/interface.rst``. It finds the faults that a few fixed seeds miss, and
it is a make target outside CI::

    make tb-sweep BUILD_SIZE=reduced SWEEP_FIRST=1000000 SWEEP_RUNS=3000 SWEEP_JOBS=3

``dv/sweep.sh`` does the work. Seed ``s`` runs the test at entry
``s mod 21`` of the list below, so any 21 consecutive seeds run every test
once. The knobs come from a 32-bit hash of the seed, so a seed gives the
same run on every machine, and the testbench gets the seed both as ``SEED``
and as Verilator's seed, as ``make <test>`` gives it. The runs go
``SWEEP_JOBS`` at a time, each under a time limit of ``SWEEP_TIMEOUT``
seconds (900 at 16 symbols and 14,400 at 144). ``make tb-sweep-list`` with
the same variables prints the commands without running them.

The tests, in the order of ``s mod 21``, are ``top_acquire``,
``pi_wrap_ramp``, ``freq_step``, ``los_relock``, ``sigdet_flap``,
``reset_lane``, ``reset_apb``, ``commit_back2back``, ``commit_inflight``,
``commit_detect``, ``commit_precode``, ``commit_ffe_main``, ``mode_switch``,
``ui_pause``, ``detect_switch``, ``commit_tables``, ``mon_prbs_los``,
``long_bringup``, ``soak``, ``relock_reload`` and ``eye_long_dwell``. Each
of them checks behaviour that must hold for any seed inside the conditions.
The other twelve are left out. ``top_sj`` and ``detect_short`` measure the
tracking and detection targets. ``adapt_converge``, ``single_level``,
``mon_hist_snr``, ``mon_bringup``, ``eye_lock_mask``, ``hist_after_reset``
and ``ts_relock`` compare a figure with the model or a loop-model bound,
with tolerances set for their default knobs. ``pi_wrap`` and ``phase_step``
step the transmitter outside the conditions, and ``mlse_fullscale`` sends
long runs of one level, which the conditions do not cover.

==============  ==============================================================
Knob            Draw
==============  ==============================================================
``MODE``        pam4_53g, pam4_26g or nrz_26g. ``commit_tables``,
                ``commit_precode`` and ``commit_inflight`` take a PAM4 mode,
                because the first commits MODE to nrz_26g and expects a
                restart, and the other two commit precoding, which changes
                nothing in NRZ. ``mode_switch`` draws ``FROM`` and a
                different ``TO``.
``CHANNEL``     short, mid or long (``long_bringup`` loads long itself)
``PPM``         0 in one seed of eight, +200 or -200 in one of eight, and
                otherwise a whole number from -200 to +200. ``pi_wrap_ramp``
                needs at least 20 ppm to wrap at and takes 100 where 0 was
                drawn.
``STEP_PPM``    ``freq_step`` only, 1 to 40 ppm either way, turned round
                where the offset after the step would pass 200 ppm
``DETECT``      slicer, dfe1 or mlse (``detect_switch`` sets its own)
``PRECODE``     0 or 1, PAM4 only
``GRAY``        1 in three seeds of four, PAM4 only
``PRBS``        0 to 3. ``soak`` takes 0 or 3, because its PRBS checks expect
                PRBS31 from the transmitter.
``SOAK_OPS``    400 for ``soak``
==============  ==============================================================

The SNR stays at 30 dB, the main position at 4 and every other knob at the
testbench's default. The jitter condition is left to ``top_sj`` and
``make tb-sj-seeds``.

At 144 symbols (``BUILD_SIZE=full``) the sweep uses the same draws, except
that mode, reach and offset step through 27 cells: cell
``floor(s / 21) mod 27`` gives the mode as ``cell mod 3``, the reach as
``floor(cell / 3) mod 3`` and the offset as ``(floor(cell / 9) - 1) * 200``
ppm. So 567 consecutive seeds run every test once in each of the three
modes, the three reaches and -200, 0 and +200 ppm. Its testbench is best built with ``TB_OPT=-O1``, which runs
several times faster than the CI's ``-O0`` build.

Each run gets a class from its exit code and its log. A failing run whose
FAIL lines fit more than one class takes the first of data, hang, late and
other.

=======  ====================================================================
Class    Rule
=======  ====================================================================
pass     exit code 0, the last line ``N passed, 0 failed`` with ``N`` above
         0, and no FAIL line
data     a failed check that reports a nonzero count of bit errors or of
         slipped or lost symbols, or of errors in a check whose name ends
         in ``_data``, ``_slip``, ``_no_slip``, ``_first_blocks``,
         ``_edge``, ``_stream``, ``_clean`` or ``_since_relock``. The
         check ``_offset_data``, which asks for errors, is left out. The
         scoreboard only compares blocks with ``pcs_valid`` high, so this
         is wrong data with ``pcs_valid`` high.
hang     the testbench's cycle watchdog, or a failed lock or relock check
         (a name ending in ``_lock`` or ``_relock``, except the PRBS
         checker's lock, the lock after an eye scan in ``soak`` and the
         data check ``_since_relock``, and ``flap_late_signal`` and
         ``flap_recover``)
late     a relock that came after its bound (a name ending in
         ``_relock_bound``), such as the climb after a timeout
other    any other failure, shown with its first FAIL line
crash    no final count line, a count that disagrees with the exit code or
         the FAIL lines, an exit by a signal, or the time limit
=======  ====================================================================

The target prints a line per failing run with its class, the make command
that repeats it and the FAIL line that decided the class, then a table of
runs per test and class with the run time, and it fails when any run is
not a pass. The logs of the failing runs and ``results.tsv``, one line per
run, stay in ``$(BUILD)/tb_<size>/sweep_<first>_<runs>``.

Seeds are kept apart so that a release sweep runs seeds that no fix or test
has been tuned on.

======================  ==================================================
Seeds                   Use
======================  ==================================================
below 200,000           CI, the measurement targets and the first sweep,
                        whose seeds ``dv/known_issues.txt`` names
200,000 to 399,999      fixes and their tests, never in a release sweep
900,000 to 909,999      the pilot sweep below
1,000,000 to 1,099,999  the release sweep at 16 symbols
2,000,000 to 2,000,999  the release sweep at 144 symbols
9,000,000 to 9,007,999  the release range at 16 symbols on 7921d76
9,500,000 to 9,500,566  the release range at 144 symbols on 7921d76
9,900,002 to 9,905,273  ``detect_switch`` in pam4_26g, every 21st seed
======================  ==================================================

Pilot sweep
~~~~~~~~~~~

We ran 3,000 runs from seed 900,000 at 16 symbols on the RTL of a4f9d99,
three at a time, in five parts: ``make tb-sweep BUILD_SIZE=reduced
SWEEP_FIRST=900000 SWEEP_RUNS=1000 SWEEP_JOBS=3``, then ``SWEEP_FIRST`` of
901000, 901500, 902000 and 902500 with ``SWEEP_RUNS=500``. They took 14,633 s
of run time. The first part ran before ``commit_inflight`` was kept to PAM4
and before epoch-edge errors of ``detect_switch`` counted as data, so the
table below classes its failing runs again by the rules above. Its own tally
had one data run fewer and one other run more.

=====  =====  ====  ====  =====  =====
Runs   Pass   Data  Hang  Other  Crash
=====  =====  ====  ====  =====  =====
3,000  2,875  4     2     119    0
=====  =====  ====  ====  =====  =====

==============================================  ====  =====  ===================================================
Failure                                         Runs  Class  Example and remark
==============================================  ====  =====  ===================================================
``relock_reload_timeout_after_data``            1     data   seed 902893 (pam4_53g, short, -39 ppm, mlse): after
                                                             the forced timeout the lane relocks only after
                                                             330,599 cycles and then passes 166 bit errors in
                                                             19,456 bits with ``pcs_valid`` high
``commit_detect_dfe1_data``,                    2     data   seeds 900258 and 900977, pam4_26g: 2 and 1 bit
``detect_switch_1_dfe1``                                     errors in dfe1 after a DETECT commit, on locks at
                                                             -0.19 and +0.37 UI from the cursor
``reset_apb_before_data``                       1     data   seed 901095: one wrong bit right after a lock that
                                                             needed extra DETECT windows (``marginal-lock-bit``)
``long_bringup_lock``                           2     hang   seeds 901169 and 901736, pam4_26g at +200 and +194
                                                             ppm: the first climb times out
``relock_reload_lol_fall``                      39    other  the 0.55 UI phase step, outside the conditions,
                                                             leaves the lane locked in all 36 nrz_26g runs and
                                                             in three pam4_26g runs (seed 900079)
``relock_reload_los_targets``                   31    other  every PAM4 run with DETECT slicer that got this
                                                             far: LVL_TARGET_LIVE reads the slicer form, whose
                                                             targets do not depend on the previous symbol,
                                                             against the written targets (seed 900058)
``soak_cdr_ppm``, ``acquire_ppm_readout``       30    other  CDR_PPM up to 14.06 ppm off in soak (seed 900204)
                                                             and 9.0 ppm off at -25 ppm (seed 902979,
                                                             ``ppm-readout-low``)
``commit_inflight_switch``                      18    other  the first part's nrz_26g runs, where precoding
                                                             changes nothing (seed 900152)
``freq_step_settle``                            1     other  seed 901616, nrz_26g, a step of -17 ppm: no bit
                                                             error, but the phase stays within 0.06 UI for only
                                                             the last 8 of the 64 blocks asked for
==============================================  ====  =====  ===================================================

No run crashed, and none of the listed faults at 0 ppm or in nrz_26g
(``acquire_hang_0ppm_reduced``, ``nrz_valid_garbage_reduced``,
``los-relock-late``, ``soak-slicer-lol``) came up in these seeds.

Release range
~~~~~~~~~~~~~

The 16-symbol range from seed 9100000 ran in full on the RTL of a9548fc,
which holds the lobes in PHASE below 144 symbols, with seeds that no fix or
test had used: ``make tb-sweep BUILD_SIZE=reduced BUILD=build
SWEEP_FIRST=9100000 SWEEP_RUNS=8000 SWEEP_JOBS=4`` (34,107 s of run time),
side by side with a layout and other builds. No run crashed or hung, and
none of the 2,065 nrz_26g runs had wrong data, though 128 of them are
relock_reload runs that end at the phase step. The RTL that ships differs from
it at 16 symbols only by the tracking lead of the 26.5625 GBd modes, which
is not built below 144 symbols. The 144-symbol range has not run on the
RTL that ships, whose tracking lead changes the 26.5625 GBd modes there.

=======  =====  =====  ====  ====  ====  =====  =====
Size     Runs   Pass   Data  Hang  Late  Other  Crash
=======  =====  =====  ====  ====  ====  =====  =====
16       8,000  7,848  7     0     10    135    0
=======  =====  =====  ====  ====  ====  =====  =====

==============================================  ====  =====  ===================================================
Failure on a9548fc                              Runs  Class  Example and cause
==============================================  ====  =====  ===================================================
``relock_reload_timeout_after_data``, 16        6     data   pam4_53g, short, slicer: 2 to 5 wrong bits in
                                                             19,200 after the relock that follows the forced
                                                             timeout from the preset, seed 9100915. Seeds
                                                             9101629 and 9107299 relock late as well
                                                             (``preset-short-kicks``)
``detect_switch`` data checks, 16               1     data   seed 9103682, pam4_26g, long, -19 ppm: 1 wrong bit
                                                             in 12,032 across the switches to mlse and to dfe1
                                                             (``detect-switch-26g``)
``relock_reload_timeout_relock_bound``, 16      9     late   pam4_53g on the short channel, 811,072 to
                                                             2,199,712 UI against 462,848 UI
                                                             (``preset-short-kicks``)
``relock_reload_timeout_relock_bound``, 16      1     late   seed 9101776, pam4_26g, long, 0 ppm, mlse:
                                                             1,622,144 UI against 925,696 UI. The first climb
                                                             after the timeout rests near -0.4 UI with freq at
                                                             the offset, not traced, and no entry names it
``relock_reload_lol_fall``                      135   other  128 nrz_26g runs and 7 pam4_26g runs on the short
                                                             channel stay locked after the phase step
                                                             (``relock-reload-stimulus``), outside the
                                                             conditions
==============================================  ====  =====  ===================================================

Every failure is in relock_reload except one detect_switch run. The
pam4_53g failures are 15 of the 48 relock_reload runs on the short channel,
8 of the 12 with slicer among them, all in the climb after the forced
timeout from the preset.

Seed 9101776 repeats line for line on the sweep's binary. A run with
``VERBOSE=1``, which gives the same result, shows the climb after the
timeout in PHASE at -0.38 UI with CDR_PPM within 9 ppm of 0, and the phase
stays at -0.39 to -0.42 UI through the adaptation steps and ``DETECT``,
which fails every window until the next timeout. The climb after that locks
at 0.00 UI, so pcs_valid rises 50,692 cycles after the first timeout
against the bound of 28,928. FREQ of the first climb was not traced. The
interface specification (Operating conditions) asks for a lock on the
climb after a timeout on every reach, from the preset as from FFE_TAP.

Against the range on 7921d76, no hang appears. The soak_relock hangs in
pam4_26g on the long channel (``sweep-26g-relock-steps``) and the
flap_late_signal hangs in pam4_26g on the mid channel
(``sweep-26g-flap-false-zero``) are gone, and so are the pam4_26g late
relocks after a timeout in which freq ran to its rail, 5 of the 11 late
runs there. Seeds 9001480, 9004630, 9004300, 9004804, 9001731 and 9004461
of that range, two of those late relocks and the four hangs, pass every
check on this RTL with their sweep knobs. The lobe hold is the only RTL
change between the two, but none of the hang cases has been traced, and
with 2 such runs in 381 before, none in 381 here is weak evidence on its
own. The soak_valid and soak_eye_schedule failures (46 at 16 symbols) are
gone too, which comes from the test's placement of the bursts from the
scan's schedule, not from the RTL. The wrong data and late relocks from the
preset on the short channel, the detect_switch wrong bits in pam4_26g and
the phase step that leaves the lane locked remain. The per-run results stay
in the sweep's build folder outside the repository.

On the testbench that ships, ``detect_switch`` in pam4_26g programs the
26.5625 GBd trellis design (``detect-switch-26g``), and seed 9103682 passes
with it. A candidate mend of the preset climbs (zone classes of the slip
test, ``preset-short-kicks``) relocked 40 of the 48 pam4_53g short-channel
relock_reload runs of this range within the bound, against 33, but two
runs then never relocked, so it is not in the RTL.

The ranges before ran in full on the RTL of 7921d76, with seeds that no fix
or test had used: ``make tb-sweep BUILD_SIZE=reduced SWEEP_FIRST=9000000
SWEEP_RUNS=8000 SWEEP_JOBS=5`` (30,436 s of run time) and ``make tb-sweep
BUILD_SIZE=full BUILD=build_full TB_OPT=-O1 SWEEP_FIRST=9500000
SWEEP_RUNS=567 SWEEP_JOBS=2`` (5,100 s), side by side with a layout and
other runs. The 144-symbol range ran every test once in each of the 27
cells of mode, reach and offset. No run crashed, and none of the 2,168
nrz_26g runs at 16 symbols and 153 at 144 had wrong data.

=======  =====  =====  ====  ====  ====  =====  =====
Size     Runs   Pass   Data  Hang  Late  Other  Crash
=======  =====  =====  ====  ====  ====  =====  =====
16       8,000  7,809  7     4     11    169    0
144      567    532    1     6     0     28     0
=======  =====  =====  ====  ====  ====  =====  =====

==============================================  ====  =====  ===================================================
Failure on 7921d76                              Runs  Class  Example and cause
==============================================  ====  =====  ===================================================
``relock_reload_timeout_after_data``, 16        5     data   pam4_53g, short, slicer: 2 to 4 wrong bits after
                                                             the relock that follows the forced timeout from
                                                             the preset, seed 9000535 (``preset-short-kicks``)
``relock_reload_timeout_after_data``, 144       1     data   seed 9500104, pam4_53g, short, -200 ppm, slicer:
                                                             1 wrong bit in 172,800 (``preset-short-kicks``)
``detect_switch`` data checks, 16               2     data   seeds 9002735 and 9004163, pam4_26g, long: 1 and 2
                                                             wrong bits with the 53.125 GBd trellis taps,
                                                             outside the conditions (``detect-switch-26g``)
``relock_reload_timeout_relock_bound``, 16      11    late   6 in pam4_53g on the short channel
                                                             (``preset-short-kicks``, 811,072 to 2,662,592 UI)
                                                             and 5 in pam4_26g (seed 9000010, 2,547,904 UI
                                                             against 925,696). With the lobe hold of PHASE
                                                             below 144 symbols 9000010, 9000850 and 9000913
                                                             relock within the bound (``tb-sweep``)
``soak_relock``, 16                             2     hang   seeds 9001731 and 9004461, pam4_26g, long: no
                                                             relock within the bound after a short loss of
                                                             signal (``sweep-26g-relock-steps``). Both pass
                                                             with the lobe hold of PHASE below 144 symbols,
                                                             which pulls in what ``FREQ`` stepped on noise
``flap_late_signal``, 16                        2     hang   seeds 9004300 and 9004804, pam4_26g, mid
                                                             (``sweep-26g-flap-false-zero``). Both lock on
                                                             the clean climb with the lobe hold
``detect_switch`` watchdog, 144                 4     hang   pam4_26g with the 53.125 GBd trellis taps,
                                                             outside the conditions (``detect-switch-26g``)
``relock_reload`` watchdog and                  2     hang   seeds 9500125 (short, -200 ppm), the climbs
``relock_reload_lol_relock``, 144                            after the timeout from the tap preset
                                                             (``sweep-26g-144-preset-short``), and 9500314
                                                             (short, 0 ppm), whose climb after the loss of
                                                             lock rests near +0.29 UI into ``DETECT`` and
                                                             reaches the cursor only in its last window
                                                             (``sweep-26g-flap-false-zero``)
``relock_reload_lol_fall``                      132   other  ``relock-reload-stimulus``, outside the
                                                             conditions
``soak_valid``, ``soak_eye_schedule``           65    other  the test's placement of eye-scan bursts at one or
                                                             two codes at 16 symbols, since mended, and
                                                             every 144-symbol soak at +/-200 ppm, not traced
==============================================  ====  =====  ===================================================

The per-run results stay in the sweep's build folder outside the
repository. So 7921d76 still has wrong data and hangs inside the operating
conditions, and this is not a release tally. The RTL changed after it (the
lobe hold of PHASE below 144 symbols), so the 16-symbol range has not run
on the RTL that ships. Its four hangs pass on that RTL as the commands of
``make tb-sweep-list`` give them, and run in CI (``flap_late_26g_mid``,
``flap_late_26g_mid_slicer``, and the soak seeds up to the operation that
failed as ``los_relock_26g_long`` and ``los_relock_26g_long_dfe1``). At 144
symbols that change is off by construction, and both hangs still fail.

The ``detect_switch`` failures of this range came from a stimulus outside
the operating conditions. In pam4_26g the test programmed the partial-response
design for the channel at 53.125 GBd, which puts the lock point of the long
channel at +0.375 UI (``sweep-26g-dfe1-bit``). It now programs the model's
design for the channel at 26.5625 GBd, and ``TRELLIS_53G=1`` brings back the
old one. We ran both at 16 symbols on the RTL of a9548fc, in pam4_26g, for
seeds 9002735 and 9004163 with their sweep knobs and for 252 fresh seeds
from 9900002 in steps of 21. The fresh seeds take 28 runs in each cell of
the short, mid and long channels at -200, 0 and +200 ppm, and PRECODE, GRAY
and PRBS as ``make tb-sweep-list BUILD_SIZE=reduced SWEEP_FIRST=9900002
SWEEP_RUNS=5292`` draws them, with precoding off and Gray coding on where
the seed drew nrz_26g. A run is ``make detect_switch BUILD_SIZE=reduced
SEED=9900044 MODE=pam4_26g CHANNEL=long PPM=-200 PRECODE=1 GRAY=1 PRBS=0``,
with ``TRELLIS_53G=1`` added for the old design, and
``dv/detect_switch_26g_runs.txt`` lists every run of both.

==============  ====  ====  ====  =====================  ====================
Trellis design  Runs  Pass  Hang  Phase at lock (UI)     Wrong bits
==============  ====  ====  ====  =====================  ====================
26.5625 GBd     254   254   0     -0.026 to +0.051       0
53.125 GBd      254   253   1     +0.06 to +0.38         0
==============  ====  ====  ====  =====================  ====================

With the new design every run locked on its first climb, 21,779 cycles
after signal detect, within 0.05 UI of the model's ``phi_A``, which is
+0.001, +0.020 and +0.046 UI on the short, mid and long channels. With the
old one the long channel locked at +0.32 to +0.38 UI, 15 of its 86 runs
only after a timeout, and seed 9902438 (long, +200 ppm) hit the
testbench's watchdog.
Seeds 9002735 and 9004163 passed with either design on this RTL. The four
144-symbol hangs have not been run again.

The ranges before ran on the RTL of d661745, with seeds that no fix or test
had used: ``make tb-sweep BUILD_SIZE=reduced SWEEP_FIRST=7000000
SWEEP_RUNS=8000 SWEEP_JOBS=5`` and ``make tb-sweep BUILD_SIZE=full
BUILD=build_full TB_OPT=-O1 SWEEP_FIRST=8000000 SWEEP_RUNS=567
SWEEP_JOBS=2``, side by side with other work. The 144-symbol range ran in
full, every test once in each of the 27 cells of mode, reach and offset, in
11,228 s of run time. The 16-symbol range was stopped to free the machine
after 7,111 of its 8,000 runs (seeds 7,000,000 to 7,007,112, 47,259 s of run
time), and the runs then in flight have no result, so it falls short of the
8,000 runs a release sweep needs. No run crashed, and none of the 2,064
nrz_26g runs had wrong data.

=======  =====  =====  ====  ====  ====  =====  =====
Size     Runs   Pass   Data  Hang  Late  Other  Crash
=======  =====  =====  ====  ====  ====  =====  =====
16       7,111  6,918  14    4     9     166    0
144      567    521    0     3     1     42     0
=======  =====  =====  ====  ====  ====  =====  =====

==============================================  ====  =====  ===================================================
Failure on d661745                              Runs  Class  Example and cause
==============================================  ====  =====  ===================================================
``relock_reload_timeout_after_data``, 16        13    data   pam4_53g, short, slicer: 1 to 4 wrong bits after
                                                             the relock that follows the forced timeout from
                                                             the preset, seed 7000747 (``preset-short-kicks``)
``detect_switch_1_dfe1``, 16                    1     data   seed 7003577, pam4_26g, long: 1 wrong bit across
                                                             the epoch edge (``detect-switch-26g``)
``relock_reload_timeout_relock_bound``, 16      9     late   4 in pam4_53g on the short channel
                                                             (``preset-short-kicks``, seed 7000663) and 5 in
                                                             pam4_26g on every reach (seed 7002784, 2,547,904
                                                             UI against 925,696), where ``PHASE`` opened
                                                             inside a slip (Clock recovery, Filter stage)
``relock_reload_timeout_relock_bound``, 144     1     late   seed 8000410, pam4_26g, short, -200 ppm, not
                                                             traced
``relock_reload`` watchdog, 16                  1     hang   seed 7004800, pam4_53g, short, -165 ppm, after the
                                                             forced timeout (``preset-short-kicks``)
``flap_late_signal``, 16                        2     hang   seeds 7001362 and 7005079, pam4_26g, long, -200
                                                             ppm (``sweep-26g-flap-false-zero``)
``long_bringup_lock``, 16                       1     hang   seed 7006037, pam4_26g, +200 ppm: the first climb
                                                             misses (``sweep-long-53g-climb``)
``detect_switch`` watchdog, 144                 3     hang   pam4_26g with the 53.125 GBd trellis taps
                                                             (``detect-switch-26g``)
``relock_reload_lol_fall``                      121   other  ``relock-reload-stimulus``
``relock_reload_timeout_adapted``, 144          17    other  the test read the targets after the timeout
                                                             (mended in the test, see Relock reload test)
``relock_reload_los_adapted``, 16               1     other  seed 7006123, pam4_26g, mid, not traced
``soak_valid``, ``soak_eye_schedule``           69    other  the test's placement of eye-scan bursts on
                                                             ``pi_code``: aborted scans at one or two codes
                                                             at 16 symbols, short dwells at large offsets and
                                                             (``soak-eye-ramp``), and every 144-symbol
                                                             failure at +/-200 ppm, not traced
==============================================  ====  =====  ===================================================

The per-run results of both ranges (``results.tsv`` of the 144-symbol range
and the ``.result`` files of the 16-symbol range) stay in the sweep's build
folder outside the repository. So d661745 still has wrong data and hangs
inside the operating conditions, and this is not a release tally.

The earlier ranges follow.


The release range ran in full on the RTL of b7e9fa8. The loop filter, the
level unit, the sequencer, the TI-ADC correction, the output and the
register file have changed since, among them the fixes of the faults that
this range found, and the release range has not yet run on this RTL.

At 16 symbols ``make tb-sweep BUILD_SIZE=reduced SWEEP_FIRST=1000000
SWEEP_RUNS=8000 SWEEP_JOBS=4`` took 23,938 s of run time. At 144 symbols
``make tb-sweep BUILD_SIZE=full BUILD=build_full TB_OPT=-O1
SWEEP_FIRST=2000000 SWEEP_RUNS=567 SWEEP_JOBS=2`` ran every test once in
each of the 27 cells of mode, reach and offset, in 4,045 s. The per-run
results file of both was not kept, so the seeds below are the ones that
were written down, not every failing seed.

=======  =====  =====  ====  ====  =====  =====
Size     Runs   Pass   Data  Hang  Other  Crash
=======  =====  =====  ====  ====  =====  =====
16       8,000  7,828  18    12    142    0
144      567    483    23    14    47     0
=======  =====  =====  ====  ====  =====  =====

Fresh ranges ran on the RTL of 296c243, before the fixes of the TI-ADC
offsets, the branch rate in lock, the NRZ rise guards and the eye-scan hold
were merged. At 144 symbols ``make tb-sweep BUILD_SIZE=full BUILD=build_full
TB_OPT=-O1 SWEEP_FIRST=4000000 SWEEP_RUNS=200 SWEEP_JOBS=1`` passed 179 of
200 runs in 6,132 s of run time, with 8 of wrong data, 1 hang and 12 other
failures. The wrong data were six ``pi_wrap_ramp`` runs in the 26.5625 GBd
modes (the ramp fault that the branch rate in lock fixes), ``relock_reload``
4000015 after its forced timeout in pam4_53g on the short channel
(``preset-short-kicks``) and ``freq_step`` 4000103 (nrz_26g, mid, 7 bit
errors after a step of -22 ppm). The hang was ``detect_switch`` 4000157 in
pam4_26g (``detect-switch-26g``). The other failures were
``relock_reload_timeout_adapted`` (5), ``relock_reload_lol_fall`` (3,
``relock-reload-stimulus``), ``freq_step_settle`` (2) and
``lock_ppm_readout`` after a step (2, read before the windows that the
interface covers, which the testbench now waits for). At 16
symbols the range from 3000000 was stopped after 251 runs to free the
machine. 246 passed, 3 failed ``relock_reload_lol_fall`` and 2 were ended by
hand, so they count as not run. Neither range has yet run on this RTL.

A release has no wrong data and no hang inside the operating conditions, so
this is not a release tally. The failures of the range run on b7e9fa8, by size:

==============================================  ====  =====  ===================================================
Failure at 16 symbols                           Runs  Class  Example and cause
==============================================  ====  =====  ===================================================
``relock_reload_timeout_after_data``            6     data   pam4_53g: bit errors after the relock that follows
                                                             the forced timeout (``preset-short-kicks``)
``pi_wrap_ramp_data``,                          5     data   pam4_26g: seed 1005271 (short, -149 ppm) 614,138
``pi_wrap_ramp_before_data``                                 errors, seed 1003213 (mid, -200 ppm) 4,396
                                                             (the TI-ADC offset bias of precoded PRBS7, fixed)
``detect_switch`` data checks                   6     data   pam4_26g with the 53.125 GBd trellis taps
                                                             (``detect-switch-26g``)
``soak_all_data``                               1     data   seed 1005120, nrz_26g, mid, +154 ppm: 1,010 errors
                                                             (the NRZ lobe hold, fixed)
``relock_reload`` watchdog                      9     hang   pam4_53g on the short channel after the forced
                                                             timeout, seeds 1000144 and 1000165
                                                             (``preset-short-kicks``)
``flap_late_signal``                            1     hang   seed 1001977, pam4_26g, short, -63 ppm
                                                             (``sweep-26g-flap-false-zero``)
``long_bringup_lock``                           1     hang   seed 1000184, pam4_53g, 0 ppm
                                                             (``sweep-long-53g-climb``)
``soak_relock``                                 1     hang   seed 1001529, pam4_26g, long, -169 ppm
                                                             (``sweep-26g-relock-steps``)
``relock_reload_lol_fall``                      136   other  the phase step outside the conditions leaves the
                                                             lane locked (``relock-reload-stimulus``)
``freq_step_settle``                            5     other  the test's own settle rule
                                                             (``freq-step-settle-nrz``)
``lock_ppm_readout``                            1     other  seed 1000661 (``commit_ffe_main``, pam4_26g, short,
                                                             -183 ppm) reads 1.06 ppm off after the FFE_MAIN
                                                             commit's relock (``ppm_readout_walk_26g``)
==============================================  ====  =====  ===================================================

==============================================  ====  =====  ===================================================
Failure at 144 symbols                          Runs  Class  Example and cause
==============================================  ====  =====  ===================================================
``pi_wrap_ramp_data``                           16    data   9 in pam4_26g and 7 in nrz_26g (the branch
                                                             targets' rate in lock, fixed)
``acquire_data``                                1     data   seed 2000292, nrz_26g, mid, +200 ppm, slicer:
                                                             1,315 errors (NRZ lobe hold)
``commit_after_data``,                          2     data   seeds 2000362 and 2000301 (NRZ lobe hold)
``commit_detect_slicer_data``
``soak`` data checks                            3     data   seed 2000247 (nrz_26g, short, +200 ppm) slipped
                                                             20 symbols (``sweep-nrz-144-relock-walk``)
``relock_reload_timeout_after_data``            1     data   pam4_53g (``preset-short-kicks``)
``detect_switch`` watchdog                      6     hang   pam4_26g (``detect-switch-26g``)
``long_bringup_lock``                           6     hang   pam4_26g at +200 and -200 ppm, seed 2000288:
                                                             the first climb misses (``sweep-long-53g-climb``)
``relock_reload`` watchdog                      2     hang   after the forced timeout (``preset-short-kicks``)
``relock_reload_lol_fall``                      9     other  ``relock-reload-stimulus``
``relock_reload_timeout_adapted``               15    other  7 in pam4_53g and 8 in pam4_26g: in ``DETECT`` of
                                                             the climb that times out the live taps or targets
                                                             still equal the start values when read, not traced
                                                             (``sweep-144-rerun``)
``lock_ppm_readout``,                           13    other  seed 2000234 (``reset_lane``, nrz_26g, +200 ppm)
``acquire_ppm_readout``                                      reads -197.75, seed 2000315 (``freq_step``,
                                                             pam4_53g, a step to +163 ppm) reads -164.56
                                                             (``ppm_readout_settle_nrz``)
``freq_step_settle``                            6     other  ``freq-step-settle-nrz``
``pi_wrap_ramp_valid``,                         4     other  ``pcs_valid`` fell during the ramp or the step,
``freq_step_valid``                                          two runs each (``ramp-26g-144``)
==============================================  ====  =====  ===================================================

The release sweep's example seeds were run again alone, as the commands
that ``make tb-sweep-list`` prints for them. Every nrz_26g lock at 144
symbols and +200 ppm with the taps files written sat 0.23 to 0.46 UI early
of the cursor, which dfe1 and mlse decided without error and the slicer
did not (``doc/units/cdr.rst``, Filter stage). That
accounts for ``top_acquire`` seed 2000292, ``commit_detect`` seed 2000301
(``commit_detect_slicer_data``), ``commit_back2back`` seed 2000362
(``commit_after_data``) and the 20 slipped symbols of ``soak`` seed
2000247, and at 16 symbols for ``soak`` seed 1005120. All of them pass
their data checks once the hold ends at ``ADAPT_LVL``. Seed 2000247 still
misses the relock bound after the loss of signal at its operation 317, on
the RTL before the change as well. The pam4_26g seeds 1001977
(``sigdet_flap``) and 1001529 (``soak``) fail as before, and
``dv/known_issues.txt`` gives their causes (``sweep-26g-flap-false-zero``,
``sweep-26g-relock-steps``). The 8,000 and 567 runs have not been repeated.

At 144 symbols the 81 runs of ``top_acquire``, ``commit_back2back`` and
``commit_detect`` of the release range (seeds 2,000,000 to 2,000,566) pass
after the change, with every lock within 0.048 UI of the cursor. Of its
nine nrz_26g ``soak`` runs six pass. Seed 2000247 misses the relock bound as
before (``sweep-nrz-144-relock-walk``), seed 2000499 slips as before
(``sweep-nrz-144-soak-slips``), and seed 2000436, which passed before, now
misses the relock bound (``sweep-nrz-144-relock-steps``).

After the frequency detector's counters were widened in the 26.5625 GBd
modes, only the ``long_bringup`` seeds of the two ranges were run again.
Of the 381 at 16 symbols (seeds ``s`` with ``s mod 21 == 17`` from 1000000
to 1007999) all but 1000184 (``sweep-long-53g-climb``) lock on their first
climb. The 27 at 144 symbols from 2000000 to 2000566 all pass, among them
the six of pam4_26g at +200 and -200 ppm that missed before (the
``-O1`` build of ``tb-build BUILD_SIZE=full``).

CI runs
-------

``make test`` (``dv/run_tests.sh``) runs every unit test at both sizes and
every top-level test at its defaults, at the size that ``dv/tb/tb.mk``
gives it (``TB_TESTS_FULL`` and ``TB_TESTS_REDUCED``). A test that measures
a target runs at 144 symbols, where the targets are defined. The other tests
check control, register and data-path behaviour that is the same at any
block size, so they run at 16 symbols. There the bring-up multiplies the
sequencer timers by 9, to the same time in UI, and lowers CDR_KP and CDR_KI
by 3, to the same loop gain per update, as ``doc/interface.rst`` asks of
software in the reduced build. The parallelism is ``TEST_JOBS``,
by default the number of cores.

A run that fails is a known issue only for the checks that its entry in
``dv/known_issues.txt`` names after ``checks=``, by the name the testbench
prints after FAIL (``result`` for a log without its count line, ``exit``
for a crash that no check explains). Any other failed check of a listed run
fails CI. ``pi_wrap_full``, for example, excuses the data and valid checks
of its out-of-condition step, while its wrap, slip-to-fall and relock
checks still count.

========================  ======  =======  ========================================================
Test                      144     16       Reason
========================  ======  =======  ========================================================
``top_acquire``           yes     yes      acquisition target at 144, same climb in UI at 16
``top_sj``                yes              tracking target (0.06 UI) is defined at 144 symbols
``sj_clean_40db``, ...    yes              the tracking target across the SNR range: the clean channel at
                                           42.0 dB (``sj_clean_42db``, no noise before the quantizer),
                                           39.6 dB at +200 and -200 ppm (``sj_clean_40db_minus``) and at
                                           32.0 dB (``sj_clean_32db``), the mid channel at 25.0 dB with
                                           FFE_MAIN 193 alone at both offsets (``sj_mid_25db``,
                                           ``sj_mid_25db_minus``)
``eye_pcs``               yes     yes      PCS data under eye scans, at the size of the target and at 16
``ts_relock``             yes     yes      timestamp target at 144, exact formula at both sizes
``pi_wrap``               yes     yes      passes at 16, its known failure (``pi_wrap_full``) is at 144
``pi_wrap_ramp``          yes     yes      wrap corner case at the fastest ramp, slowest loop at 144
``detect_short``          yes              detection target, defined at 144 symbols
``single_level``                  yes      lock monitor and loop under long runs of one level
``los_relock``                    yes      reaction to loss of signal, counted in cycles
``sigdet_flap``                   yes      sequencer watchdog and debounce, counted in blocks
``reset_lane``                    yes      reset and register behaviour
``reset_apb``                     yes      reset and register behaviour, build's reset values
``commit_*``                      yes      commit, epoch and bank rules
``mode_switch``                   yes      restart and relock across a mode change
``ui_pause``                      yes      UI counter and relock over a pause of ``adc_valid``
``phase_step``                    yes      bounds after a quarter-UI phase step, counted in blocks
``relock_reload``                 yes      start values of the climbs after a fall, counted in blocks
``freq_step``                     yes      steps of +40 and -40 ppm (``freq_step_down``) within the
                                           operating conditions
``freq_step_clean_*``     yes              four steps of 40 ppm on the clean channel at 25.6 dB at
                                           the ADC, see Frequency-step test
``sj_pam4_26g``,          yes              ``top_sj`` at 26.5625 GBd held to the listed figures of
``sj_nrz_26g``                             its miss, see Tracking at 144 symbols
``reach_pam4_26g_short``          yes      ``reach`` in pam4_26g on the short reach at +200 ppm
``false_zone``                    yes      climbs from the false zone and half a UI, in each mode
                                           (``false_zone_pam4_26g``, ``false_zone_nrz_26g``)
``commit_detect_all``             yes      DETECT commits on a locked lane, in each mode
                                           (``commit_detect_all_pam4_26g``, ``_nrz_26g``)
``acquire_minus_200ppm``          yes      ``top_acquire`` and its CDR_PPM check at -200 ppm
``lock_margin_noise``             yes      the margin check against noise raised on a locked lane, in
                                           each mode (``lock_margin_noise_pam4_26g``, ``_nrz_26g``)
``lock_margin_low_snr``           yes      good locks at 25 dB at the ADC on the mid and long reaches,
                                           in each mode, see Lock-margin tests
``tiadc_trims``                   yes      offset trims with -2 LSB on every slice
                                           (``tiadc_trims_common``), +2.5 LSB on the default spread
                                           (``tiadc_trims_plus``) and a 3 LSB spread
                                           (``tiadc_trims_spread``), at 16 symbols
seed runs                         yes      the listed seeds of Faults inside the operating
                                           conditions, each its own variant
loop faults               yes              ``timeout_climb`` and ``ramp_hold`` runs and the PRBS7
                                           walk with every tap, see Loop faults at 144 symbols
``nrz_climb_*``           yes              NRZ first climb at the low-noise end of the SNR range and the
                                           climb after a forced timeout from the preset, see NRZ first
                                           climb across the SNR range
``lol_relock_nrz_long``   yes     yes      the climb after a loss of lock forced through the lock
                                           registers, nrz_26g on the long reach at +74 ppm, see
                                           Forced loss-of-lock test
``tiadc_offset``                  yes      offset trims with a common offset of -2.0 LSB, and with random
                                           slice offsets (``tiadc_offset_mismatch``)
``soak``                          yes      register and data behaviour under firmware activity
other tests                       yes      the rest of ``TB_TESTS_MLSE``, ``TB_TESTS_ADAPT``,
                                           ``TB_TESTS_MON`` and ``TB_TESTS_REVIEW``
========================  ======  =======  ========================================================

When the 16-symbol list held 53 runs, its top-level half of
``dv/run_tests.sh``, run alone two at a time with ``TEST_JOBS=2`` on the
shared machine, took 146 s of CPU time. The 14 runs added with the
false-zone, DETECT-commit and readout checks took 1.1 to 5.3 s of CPU time
each. ``acquire_hang_0ppm``, which was in the list before, runs to the
testbench's watchdog in 15.9 s. The wait for a covered CDR_PPM read adds up
to about 16,500 cycles to a run. Since then ``eye_pcs`` was added at both sizes, which took 3 s of
wall time at 16 symbols and 55 to 158 s (39 to 46 s of CPU) at 144, and
the six tracking runs at 144 symbols, which took 35 to 86 s each (20 to
28 s of CPU), all at ``-O0`` on the shared machine. Together they add about
180 s of CPU, or under two minutes on the 2 cores CI aims at. In the same
build on the RTL of 097f4df the four ``freq_step_clean`` runs took 27 to
28 s of CPU each (55 to 57 s of wall time, two at a time), and
``sj_pam4_26g`` and ``sj_nrz_26g`` 25 and 16 s, about 150 s of CPU together.

The 16-symbol list now holds 70 runs. The ten lock-margin runs at 16 symbols, run two
at a time on the shared machine, took 3.0 to 3.6 s of wall time each for
``lock_margin_noise`` and 4.8 to 10.4 s for ``lock_margin_low_snr``, 64 s of
wall time and 33 s of CPU in all.

Build and run times
~~~~~~~~~~~~~~~~~~~

We timed ``make tb-build TB_JOBS=2`` from an empty build folder at each size
before and after the tests were given a process each, and the top-level
runs of both CI lists (two at a time, seed 1). The machine was shared and
heavily loaded (a load average of about 30 on 8 cores), so the wall times
vary by a factor of two and the CPU times (user plus system, in seconds) are
the figures to compare.

=====================================  ===========  ==========  ===========  ==========
Step                                   Wall before  CPU before  Wall after   CPU after
=====================================  ===========  ==========  ===========  ==========
144 symbols, Verilation                594          288         917          144
144 symbols, C++                       1,068        430         1,313        966
16 symbols, Verilation                 537          223         283          64
16 symbols, C++                        857          309         1,252        484
``TB_TESTS_FULL``, 5 runs              1,833        275         108          40
``TB_TESTS_REDUCED``, 23 runs          1,232        211         1,042        162
``top_acquire`` at 144 symbols         137          20.2        11.7         2.8
``top_acquire`` at 16 symbols          12.2         2.0         11.5         1.6
=====================================  ===========  ==========  ===========  ==========

Verilation now takes half the CPU time at 144 symbols and under a third at
16. The C++ compile takes more, because the tests and, in the full build,
the design are now optimized, and a 144-symbol run needs about a seventh of
the CPU time it did. For the CI's top-level work alone (both builds and both
lists) the CPU total goes from 1,735 s to 1,859 s, so the split does not
shorten CI by itself. The long runs at 144 symbols gain most. Every result
line of both lists was the same before and after.
Coverage
--------

``make test COVERAGE=1`` builds every CI test with Verilator's line coverage
(``--coverage-line``, which also gives the branch points) and user coverage
(``--coverage-user``, the cover properties), in ``build/coverage``. Each run
writes its own data file to ``build/coverage/dat``, named after the test and
the size (``unit_csr_s16.dat``, ``reset_lane_reduced.dat``). The
configuration file ``dv/coverage/hrx_coverage.vlt`` turns line coverage off
in the bound checkers and the testbenches, so only the design is
instrumented and its lines are the only ones counted. Cover properties in the
checkers are kept, because ``coverage_off`` leaves user coverage alone. The
top-level testbench ends through ``_Exit``, so ``hrx_tb_exit`` writes the
data itself in a coverage build.

``make coverage`` (``dv/coverage/hrx_coverage.py``) merges the data files
with ``verilator_coverage --write`` and reports from the merged file.

* A line is covered when a coverage point whose span holds it was hit in
  any instance and any run, as ``verilator_coverage --write-info`` counts
  lines.
* A branch is a point of Verilator's branch type (the arms of an ``if`` and
  of a conditional operator), counted once per source position over every
  instance.
* Both figures are given per unit (the folder under ``rtl``) and for the
  whole RTL, with and without the exclusions, and the target applies to the
  whole RTL with them: at least 90 % of the lines and 90 % of the branches.
* Every cover point must be hit by at least one CI run. The report names the
  runs that hit each one.

The target fails when a figure is below 90 %, a cover point is missed, a
run that passed wrote no data, a design file with a process has no points,
an exclusion has no reason or names a line without points, or every line of
a file is excluded. A test that failed and wrote no data is noted and its
failure is left to ``make test``. The outputs are ``report.txt``,
``missed.txt`` (every line and branch that no run reached, outside the
exclusions), ``merged.dat`` and the lcov file ``merged.info`` in
``build/coverage``.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one design line a line, as
``file:line`` followed by the reason. An excluded line leaves the line
figure together with every branch point that starts on it. So far only the
bodies of constant functions are excluded, which Verilator instruments but
which run only at elaboration, for a localparam.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in the bound checkers,
named ``c_*``, and there are 42 of them. ``rtl/top/hrx_top_checker.sv`` is
bound to ``hrx_top`` and holds the points that need the whole lane. The
report lists the CI runs that hit each point, and the runs recorded below
are summarized after the table.

=============================  =======  =============================================================
Cover point                    Checker  Hit when
=============================  =======  =============================================================
``c_<mode>_<detector>``        top      locked data of a bank that is not in flight, with the active
                                        MODE and DETECT, for each of the 3 modes and 3 detectors
``c_pi_wrap_forward``          lf       ``pi_code`` moves forward from the top of the code to the bottom
``c_pi_wrap_backward``         lf       ``pi_code`` moves backward from the bottom to the top
``c_swap_meets_tap_commit``    adapt    ``adapt_ffe_swap`` in the load cycle of a commit that changes
                                        FFE_TAP
``c_hist_sample_meets_read``   mon      a live histogram sample loses its RAM slot to an APB read
``c_hist_sample_meets_sweep``  mon      a live histogram sample during the clear sweep
``c_pm_spread_near_bound``     mlse     the path-metric spread of an mlse block reaches three quarters
                                        of the largest branch metric
``c_eye_pi_offset_*``          mon      eye-scan burst blocks with EYE_PI_OFFSET below and above 0
``c_eye_lvl_offset_*``         mon      eye-scan burst blocks with EYE_LVL_OFFSET below and above 0
``c_los_while_locked``         seq      loss of signal in LOCKED or EYE
``c_lol``                      seq      loss of lock
``c_lol_relock``               seq      the first lock after a loss of lock
``c_watchdog_fires``           seq      the acquisition watchdog expires during a climb
``c_irq_<name>``               csr      the event of each of the 7 IRQ_STATUS bits
``c_err_misaligned``           csr      PSLVERR: ``paddr[1:0]`` not zero
``c_err_unmapped``             csr      PSLVERR: address not in the map
``c_err_read_only``            csr      PSLVERR: write to an APB-side read-only register
``c_err_reserved``             csr      PSLVERR: reserved MODE, DETECT or FFE_MAIN encoding
``c_err_lane_reset``           csr      PSLVERR: lane-side access while the lane counts as in reset
``c_err_ts_capture_reset``     csr      PSLVERR: TS_CAPTURE write during lane reset
``c_err_lane_read_only``       csr      PSLVERR: write to a lane-side read-only register
``c_err_hist_sweep``           csr      PSLVERR: HIST_DATA read during the clear sweep
``c_err_hist_wait_reset``      csr      PSLVERR: waiting HIST_DATA read as the lane reset request
                                        is seen
``c_apb_first_access``         csr      an APB access taken in the first cycle after the APB side
                                        leaves reset
``c_lane_last_error_access``   csr      a lane-side access taken in the last cycle of the lane's
                                        reset window (PSLVERR)
``c_lane_first_access``        csr      a lane-side access taken in the first cycle after it (normal)
=============================  =======  =============================================================

The mode and detector points need locked data of a bank that is not in
flight. ``commit_tables`` commits every detector in pam4_53g and nrz_26g,
so CI also runs it from pam4_26g (``commit_tables_pam4_26g``, the only run
that ``dv/run_tests.sh`` adds to the lists of ``dv/tb/tb.mk``). The path
metric counts as near its bound at three quarters of the largest branch
metric.

Results and cost
~~~~~~~~~~~~~~~~

The run below is the CI rehearsal of the RTL of f34e4e7 (``bash .ci/run`` on a
clean clone, which runs ``make test COVERAGE=1`` and then ``make coverage``),
with every unit test at both sizes and the 30 top-level runs of the CI lists
(43 passed, ``pi_wrap`` at 144 symbols failed as its known issue says, and
its data is counted). Every one of the 42 cover points was hit, and the
target passed. The README gives the totals of the later CI run on
e01c81b, whose per-unit figures are not listed here.

======  ==================  ==================  ================  ================
Unit    Lines               Lines, excl.        Branches          Branches, excl.
======  ==================  ==================  ================  ================
adapt   116/118 (98.3 %)    116/118 (98.3 %)    36/38 (94.7 %)    36/38 (94.7 %)
common  28/28 (100 %)       28/28 (100 %)       12/12 (100 %)     12/12 (100 %)
csr     333/335 (99.4 %)    333/333 (100 %)     53/54 (98.1 %)    53/54 (98.1 %)
ffe     90/100 (90.0 %)     90/90 (100 %)       34/34 (100 %)     34/34 (100 %)
lf      169/171 (98.8 %)    169/171 (98.8 %)    78/80 (97.5 %)    78/80 (97.5 %)
lvl     141/141 (100 %)     141/141 (100 %)     26/26 (100 %)     26/26 (100 %)
mlse    140/147 (95.2 %)    140/140 (100 %)     26/30 (86.7 %)    26/26 (100 %)
mon     660/710 (93.0 %)    660/698 (94.6 %)    116/120 (96.7 %)  116/120 (96.7 %)
out     147/147 (100 %)     147/147 (100 %)     46/46 (100 %)     46/46 (100 %)
pd      36/51 (70.6 %)      36/36 (100 %)       12/14 (85.7 %)    12/12 (100 %)
seq     251/252 (99.6 %)    251/251 (100 %)     55/58 (94.8 %)    55/58 (94.8 %)
tiadc   176/180 (97.8 %)    176/180 (97.8 %)    34/38 (89.5 %)    34/38 (89.5 %)
RTL     2287/2380 (96.1 %)  2287/2333 (98.0 %)  528/550 (96.0 %)  528/544 (97.1 %)
======  ==================  ==================  ================  ================

``hrx_top`` has no process of its own, so it has no row. There are 47
exclusions. What is left in ``missed.txt`` is mostly saturation: the rails
of the TI-ADC integrators, the phase step clamp of ``hrx_lf``, the
sequencer's saturating counters, the SNR register's limits and the entries
of the decibel table for SNRs outside about 6 to 37 dB. Two lines of
``sign_of`` in ``hrx_adapt`` are reported missed, although the sign-sign
branch that calls it runs in both adaptation unit tests, where the cycle
model checks its result. We have not found why. The cover points that
only unit tests hit are the APB error causes other than lane reset, the swap
that meets an FFE_TAP commit and the first lock after a loss of lock. The
only top-level loss of lock in that run was in ``pi_wrap`` at 144 symbols,
which then ended before the lane relocked. ``pi_wrap`` now waits for the
relock, and the runs that hit each point have not been listed here since.

Instrumentation costs a quarter to two fifths more CPU time in the unit
builds and in the 144-symbol testbench, and more in the 16-symbol one. We
built three units at both sizes both ways in the same period without the
compiler cache, and both testbenches both ways, and ran the CI lists with
each testbench build.

==============================  ========================  ========================
Build or run                    Plain                     Instrumented
==============================  ========================  ========================
``unit_pd`` at 16 and 144       21 s, 23 s                26 s, 29 s
``unit_lf`` at 16 and 144       22 s, 23 s                30 s, 28 s
``unit_out`` at 16 and 144      20 s, 19 s                26 s, 26 s
testbench at 16 symbols         405 s (Verilation 149 s)  725 s (Verilation 255 s)
testbench at 144 symbols        666 s (Verilation 281 s)  885 s (Verilation 351 s)
24 top-level runs at 16         234 s                     377 s
5 top-level runs at 144         257 s                     275 s
==============================  ========================  ========================

The figures are CPU seconds (user plus system). The unit runs of 1 to 4 s
differed by -20 % to +35 % between the two builds, which is within the noise
of the shared machine. The instrumented testbenches were built while the
machine carried a load of about 30 on 8 cores, and the plain ones at 4 to 7,
which inflates those pairs, and the plain runs also met a lighter load. At
144 symbols, where the design is compiled at -O0 in both builds, the runs
cost 7 % more. At 16 symbols they cost 61 % more. Those runs were made
before the top-level tests got a process each, when every generated file
over 8 MB was compiled at -O0, and with coverage four files were above that
size instead of one. Over the whole instrumented ``make
test`` the CPU time was 2,076 s for the unit builds, 327 s for the unit
runs, 1,610 s for the two testbench builds and 652 s for the top-level runs,
4,665 s in all. Its wall time (65 minutes, at that load) says nothing about
CI, and its unit builds partly hit the compiler cache of an earlier, stopped
run. ``make coverage`` itself takes about 2 s.

In CI the tests run once, instrumented (``make test COVERAGE=1`` in
``.ci/run``), and ``make coverage`` follows. ``make mutants`` then builds
each mutant's unit test instrumented as well, with the flags of the test
step, so the compiler cache in ``build/ccache`` already holds every object
that the fault leaves unchanged. The mutant runs write their coverage data
into their own folders, where nothing reads it. We ran the mutants of two
units both ways, two at a time on the shared machine. The plain builds
started from an empty cache, as they did after the instrumented test step,
and the instrumented ones after that unit's instrumented unit test.

=============================  =====================  ==========================  =====================
Mutants                        Plain (CPU s)          Instrumented (CPU s)        Verdicts
=============================  =====================  ==========================  =====================
``hrx_seq``, 14 rows           363                    160                         12 killed, M07 and
                                                                                  M10 equivalent, both
``hrx_lvl``, 10 rows           208                    112                         9 killed, M24
                                                                                  equivalent, both
``hrx_mlse``, 9 rows           384                    408                         9 killed, both
=============================  =====================  ==========================  =====================

The small units gain most. In ``hrx_mlse`` the first two mutants drop from
63 and 62 s to 15 and 16 s, but M35, M51 and M52 change enough of the
generated code to recompile most of the unit, and instrumented that costs
about half as much again (74, 51 and 50 s plain, 110, 82 and 79 s
instrumented).

Run alone, without the test step before it, ``make mutants`` starts from
an empty cache and its first mutant of each unit compiles every file.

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

These runs used the RTL of 0ed125c, except the ``top_acquire`` row of
pam4_26g on the short channel and the 16-symbol ``ts_relock`` row, which
used the later RTL of d1831f3 and 256124a (the two have the same RTL), and
the rows of ``tb-acquire-seeds`` and the 144-symbol ``ts_relock``, which
were run again on the RTL of d661745. Each run
started from power-up with ``+verilator+rand+reset+2``, the full build
compiled with ``TB_OPT=-O1`` and the reduced build as ``make tb-build``
makes it. The detection and tracking figures are in their own sections
below, and the CI lists' results are printed by every ``make test``.

=================================================================  ===============================================
Run                                                                Result
=================================================================  ===============================================
``make tb-acquire-seeds SEEDS=20 BUILD_SIZE=full`` (pam4_53g,      Lock 352,944 UI after signal detect in all 40
mid, +200 and -200 ppm, seeds 1 to 20)                             runs (target 400,000), every run passing its
                                                                   data checks (14 checks each)
``make tb-nrz-acquire BUILD_SIZE=reduced`` (nrz_26g, short and     24 of 24 lock on the first climb, each at
mid, +/-100 and +/-200 ppm, seeds 1 to 3)                          348,464 UI, against the bound of 463,152 UI
``make long_bringup BUILD_SIZE=reduced`` (long channel, the        Lock on the first climb at 348,464 UI, 7 checks
bring-up writes alone, +200 ppm, seed 1)                           pass
``make ts_relock RELOCKS=50 BUILD_SIZE=full``                      306 captures over three modes and main
                                                                   positions 4 and 9, worst arrival error
                                                                   0.00 PI steps, LATENCY_UI constant, no bit
                                                                   error in 9,332,064 bits of 38,834 valid
                                                                   blocks and no slip, 2,475 checks pass
``make ts_relock RELOCKS=50 BUILD_SIZE=reduced``                   306 captures, worst arrival error 0.00 PI
                                                                   steps, no bit error in 1,040,352 bits of
                                                                   38,954 valid blocks and no slip, 2,468
                                                                   checks pass
``make top_acquire BUILD_SIZE=reduced CHANNEL=short PPM=+/-200``   Lock at 348,464 UI, no bit error in 25,696
(pam4_53g from the start-tap preset)                               bits at either sign
``make top_acquire BUILD_SIZE=reduced MODE=pam4_26g CHANNEL=mid``  Lock at 348,464 UI, no bit error
``make top_acquire BUILD_SIZE=reduced MODE=pam4_26g`` with         Lock at 348,464 UI, data phase -0.012 UI at
``CHANNEL=short``                                                  +200 ppm and +0.014 UI at -200 ppm, no bit error
``make commit_tables BUILD_SIZE=reduced``                          43 checks pass, NRZ relock after 21,760 cycles
=================================================================  ===============================================

The long-channel bring-up over three seeds at both sizes and both signs
(``make tb-long-seeds``, the 144-symbol build with ``TB_OPT=-O1``) was run
on the RTL of d1831f3: every run locked on its first climb (352,944 UI at 144
symbols, 348,464 UI at 16) with no bit error. CI runs ``long_bringup`` at
seed 1 at both sizes.

Frequency steps and ramps
~~~~~~~~~~~~~~~~~~~~~~~~~

These runs used the RTL of ea95e2a and the testbench as ``make tb-build``
makes it (the full build at ``-O0``), seed 1, pam4_53g on the mid channel.
The bounds are those of the interface specification (Operating conditions),
in UIs. A slip is counted by the scoreboard, from the transmitted symbol
behind each output symbol, and never from the lane's flags.

======================================================  ==================================================
Run                                                     Result
======================================================  ==================================================
``make pi_wrap BUILD_SIZE=full`` (step from +100        The first slipped block is on the PCS port 77
to -100 ppm)                                            cycles after the step, and ``pcs_valid`` falls
                                                        11,952 UI later (bound 29,088). 3 symbols slip
                                                        and 3,484 of 46,080 bits are wrong in between.
                                                        The lane relocks on its first climb, 350,208 UI
                                                        after the fall (bound 479,232), and the data at
                                                        -100 ppm are then clean. Known issue
                                                        ``pi_wrap_full``.
``make pi_wrap BUILD_SIZE=reduced``                     No slip, no error, no fall of ``pcs_valid``
``make pi_wrap BUILD_SIZE=full PPM=27``                 Step of 54 ppm: no slip, no error
``make pi_wrap BUILD_SIZE=full PPM=28``                 Step of 56 ppm: no slip and no fall, but 2 bit
                                                        errors in 201,600 bits
``make pi_wrap BUILD_SIZE=full PPM=29``                 Step of 58 ppm: 772 bit errors and a fall of
                                                        ``pcs_valid`` without a slip, relock at 350,208 UI
``make pi_wrap BUILD_SIZE=full PPM=30``, ``32``,        Steps of 60, 64 and 80 ppm: 1, 1 and 2 symbols
``40``                                                  slip, ``pcs_valid`` falls 4,320, 10,800 and
                                                        15,408 UI after the first slipped block, relock
                                                        at 350,208 UI
``make pi_wrap BUILD_SIZE=reduced PPM=200``             Step of 400 ppm: no slip, no error
``make pi_wrap BUILD_SIZE=reduced PPM=400``             Step of 800 ppm: 20 symbols slip, ``pcs_valid``
                                                        falls 21,344 UI after the first slipped block
                                                        (bound 31,904). No relock at -400 ppm, which is
                                                        outside the conditions.
``make pi_wrap_ramp BUILD_SIZE=full``                   12 ppm/us: passes, 3,599,136 bits, peak
                                                        sampling-phase error 0.061 UI, 44 forward and 47
                                                        backward wraps
``make pi_wrap_ramp BUILD_SIZE=reduced``                12 ppm/us: passes, peak 0.059 UI, 136 wraps each
                                                        way
``make pi_wrap_ramp RAMP_US=8.3333``, both sizes        24 ppm/us: passes, peak 0.076 UI at 144 symbols
                                                        and 0.048 UI at 16
``make pi_wrap_ramp BUILD_SIZE=full RAMP_US=5.5556``    36 ppm/us: passes, peak 0.155 UI
``make pi_wrap_ramp BUILD_SIZE=full RAMP_US=4.1667``    48 ppm/us: one slip, 5,517 bit errors and a fall
                                                        of ``pcs_valid``
======================================================  ==================================================

So at 144 symbols the tracking loop holds a step of 54 ppm and follows a
ramp of three times the specified rate, and the ramp breaks down between
three and four times that rate. At 16 symbols the loop updates nine times
as often per UI with nearly the same gain per update, and it holds a step of
400 ppm. Every slip seen was followed by a fall of ``pcs_valid`` within the
bound. The lone slip that the interface specification warns of did not
occur, and the 56 ppm step shows that a step just past the proportional
path's reach can give a few bit errors with no fall at all.

A run of ``pi_wrap_ramp`` at 144 symbols took 46.6 s and 54.0 s of wall
time in two runs, with as much CPU time, on the ``-O0`` binary with the
CI's arguments and without coverage (``/usr/bin/time``, on the shared
machine). ``pi_wrap`` there takes 21.7 to 22.3 s now that it waits for the
relock (11.6 s before). The coverage build that ``.ci/run`` uses was not
timed.

Earlier runs
~~~~~~~~~~~~

The runs below used a tree without the Viterbi engines, the adaptation
engine and the monitor, and with the frequency detector's sized NRZ step, each from power-up with ``+verilator+rand+reset+2`` and seed 1
unless a seed is given.

=====================================================  ============================================================
Run                                                    Result
=====================================================  ============================================================
``pi_wrap_ramp``, 144 symbols, +/-100 ppm, 16.7 us     3,606,336 bits without error, no drop of ``pcs_valid``, 44
legs                                                   forward and 47 backward wraps of ``pi_code``
``pi_wrap_ramp``, 16 symbols                           Passes, 125 wraps each way
``ts_relock``, 16 symbols                              Passes, 12 captures with 0.00 PI steps worst error (it timed
                                                       out in pam4_26g while the bring-up kept the 144-symbol gains)
``top_acquire``, nrz_26g, mid and short, +/-100 and    17 of 24 lock on the first climb (352,944 UI), the other 7
+/-200 ppm, seeds 1-3                                  on the second (832,464 UI), all error-free. The 7 are short
                                                       at +200 and -200 ppm in every seed and +100 ppm in seed 2.
                                                       With the fixed NRZ step 15 of 24 locked on the first climb.
                                                       Superseded by ``make tb-nrz-acquire`` below.
``TB_TESTS_REDUCED`` without the mlse, adaptation        Pass
and monitor tests, and ``top_sj``, at 16 symbols
The tests of the table above except ``single_level``,  Pass, except ``pi_wrap`` (known issue ``pi_wrap_full``)
at 144 symbols
=====================================================  ============================================================

On the short channel the proportional path held part of a 200 ppm offset
in ``FREQ``, so a UI slipped in about 150 blocks instead of 35 and the slip
period barely changed from one UI to the next. The direction rule then
reversed on noise, the steps stayed at the smallest size and largely
cancelled, and ``freq`` reached only about 30 ppm by the end of ``FREQ``.
In ``nrz_26g`` the ``FREQ`` gear now opens the loop and the detector takes
its lobes from votes (``doc/units/cdr.rst``, Frequency detector). With that,
``make tb-nrz-acquire BUILD_SIZE=reduced`` (test ``nrz_acquire`` on the same
24 cases) locks every run on its first climb after 348,464 UI, against the
bound of 463,152 UI. The tree just before that change, with the adaptation
engine and the monitor in place, did worse than the table above in
``make top_acquire BUILD_SIZE=reduced MODE=nrz_26g`` on the 24 cases. 14 runs
locked on the first climb, 9 on a later one (811,344 to 6,828,784 UI) and
one (mid, -100 ppm, seed 3) not within the testbench's 540,000 cycles.

Tracking across the SNR range
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tracking target holds wherever the lane is meant to run, from 25 dB at
the ADC up to the quantization alone (``doc/interface.rst``, Operating
conditions). We ran ``top_sj`` in pam4_53g with 0.2 UIpp at 2 MHz on the
RTL of 296c243, seed 1, in the 144-symbol build at ``-O0`` as CI builds it,
at both ends of the range and in between. The mid channel at the low end
and at 28.9 dB has FFE_MAIN 193 at position 4 written alone, so the free
taps start from their preset. The SNR column is at the ADC with the
quantization.

=================  =========  ===========  =======  ==========  =========  ===========================
Channel            SNR        Noise (LSB)  ppm      Peak (UI)   RMS (UI)   Run
=================  =========  ===========  =======  ==========  =========  ===========================
clean              42.0 dB    0            +200     0.0761      0.0271     ``sj_clean_42db``
clean              42.0 dB    0            -200     0.0816      0.0294
clean              39.6 dB    0.25         +200     0.0805      0.0286     ``sj_clean_40db``
clean              39.6 dB    0.25         -200     0.0787      0.0281     ``sj_clean_40db_minus``
clean              35.6 dB    0.53         +200     0.0636      0.0235
clean              35.6 dB    0.53         -200     0.0670      0.0201
clean              32.0 dB    0.87         +200     0.0509      0.0185     ``sj_clean_32db``
mid, taps file     29.5 dB    0.86         +200     0.0540      0.0209     ``top_sj``
mid, 193 alone     28.9 dB    0.93         +200     0.0683      0.0291
mid, 193 alone     28.9 dB    0.93         -200     0.0622      0.0281
mid, 193 alone     25.0 dB    1.50         +200     0.0688      0.0320     ``sj_mid_25db``
mid, 193 alone     25.0 dB    1.50         -200     0.0731      0.0337     ``sj_mid_25db_minus``
=================  =========  ===========  =======  ==========  =========  ===========================

The target is missed at both ends and at 35.6 and 28.9 dB, and met only at
32.0 dB on the clean channel and at 29.5 dB on the mid channel with its taps
file. ``sj_mid_25db`` also carried 1 wrong bit in 172,800 with ``pcs_valid``
high. Each row without a run name was made with the same binary and the
knobs of its row (``SNR=200``, ``43.28``, ``36.7``, ``32.45``, ``30``,
``29.3`` and ``25.16``), and ``make tb-sj-range BUILD_SIZE=full`` runs the
named points. A run took 21 to 86 s of wall time and 18 to 28 s of CPU on
the shared machine, and the six runs of the CI list add about 135 s of CPU.

Tracking at 144 symbols
~~~~~~~~~~~~~~~~~~~~~~~

These runs used the full build with every unit in the lane and FFE
adaptation on (ADAPT_CTRL at its reset value), in pam4_53g on the mid channel
at 30 dB with 0.2 UIpp of jitter at 2 MHz and +200 ppm. The model's loop
analysis predicts 0.064 UI peak at 25 dB. The first table is the RTL of
495a06f, with the start-tap preset, and the second the RTL before the preset.
The ``pam4_26g`` and ``nrz_26g`` rows are from the RTL of 9ef6005, built
with ``TB_OPT=-O1``. Before the gap test of ``pam4_26g`` and the lobe hold
of NRZ phase acquisition, which leave ``pam4_53g`` unchanged, the same runs
gave 0.1453 UI (0.0801 UI RMS, lock on the second climb) and 0.1085 UI
(0.0479 UI RMS, first climb). With them, pam4_26g locks on the first climb
but has 1 bit error in 172,800, and nrz_26g locks only after 1,311,984 UI
(``sj-26g-climb-rules`` in ``dv/known_issues.txt``). nrz_26g then locks
9,111 cycles after signal detect, not on its first climb of 3,347 blocks,
with the data phase 0.111 UI from the cursor, where before it locked on the
first climb at 0.016 UI. The lobe hold drops the integral step while a
block pair is classed as a lobe, and under this jitter the pairs sit in a
lobe often, which is the likely cause of the late lock. Since the hold ends
at ``ADAPT_LVL``, nrz_26g locks on its first climb in 352,944 UI at 0.047 UI
from the cursor, with a peak of 0.1048 UI and 0.0487 UI RMS (seed 1 only).
``make top_sj BUILD_SIZE=full TB_OPT=-O1 SEED=2`` still gives 0.0589 UI
with these rules.

==============================================  ======  =============  ===========
Run, with the preset                            Seed    Peak error     RMS error
==============================================  ======  =============  ===========
``make tb-sj-seeds SEEDS=5 BUILD_SIZE=full``    1       0.0540 UI      0.0209 UI
``make tb-sj-seeds SEEDS=5 BUILD_SIZE=full``    2       0.0589 UI      0.0217 UI
``make tb-sj-seeds SEEDS=5 BUILD_SIZE=full``    3       0.0502 UI      0.0206 UI
``make tb-sj-seeds SEEDS=5 BUILD_SIZE=full``    4       0.0521 UI      0.0207 UI
``make tb-sj-seeds SEEDS=5 BUILD_SIZE=full``    5       0.0462 UI      0.0198 UI
``make top_sj MODE=pam4_26g BUILD_SIZE=full``   1       0.1447 UI      0.0835 UI
``make top_sj MODE=nrz_26g BUILD_SIZE=full``    1       0.1048 UI      0.0487 UI
==============================================  ======  =============  ===========

==============================================  ======  =============  ===========
Run, before the preset                          Seed    Peak error     RMS error
==============================================  ======  =============  ===========
``make tb-sj-seeds SEEDS=5``                    1       0.0561 UI      0.0203 UI
``make tb-sj-seeds SEEDS=5``                    2       0.0528 UI      0.0210 UI
``make tb-sj-seeds SEEDS=5``                    3       0.0485 UI      0.0198 UI
``make tb-sj-seeds SEEDS=5``                    4       0.0501 UI      0.0200 UI
``make tb-sj-seeds SEEDS=5``                    5       0.0486 UI      0.0196 UI
``make top_sj ADAPT_CTRL=302B``                 1       0.0478 UI      0.0197 UI
``make top_sj MODE=pam4_26g``                   1       0.1398 UI      0.0792 UI
``make top_sj MODE=nrz_26g``                    1       0.1006 UI      0.0483 UI
==============================================  ======  =============  ===========

Every pam4_53g run meets the specification's 0.06 UI. With the preset the
worst is seed 2 at 0.0589 UI, 0.001 UI inside the target, so the margin is
thin. On the RTL of d661745 the same five seeds peak at 0.0524 to 0.0551 UI
(0.0221 to 0.0241 UI RMS), with seed 2 again the worst. The RMS figures are
from the logs the target writes (``tb_full/logs/sj_<seed>.log``). The 26.5625 GBd modes miss the target and are listed (``target:tracking``).

CI holds the two 26.5625 GBd runs of the first table to the figures listed
for them before the branch targets adapted at a lower rate in lock, so that
a change cannot make them worse. ``sj_pam4_26g`` runs ``top_sj MODE=pam4_26g
SJ_BOUND=0.1447 SJ_ERRORS=1`` and ``sj_nrz_26g`` runs ``top_sj
MODE=nrz_26g SJ_BOUND=0.1048 SJ_ERRORS=0``, both on the mid channel at
30 dB, +200 ppm and seed 1. These bounds are the listed misses and not the
tracking target. Both runs still check 0.06 UI (``sj_phase_error``), and
their entries in ``dv/known_issues.txt`` excuse that check only, so
``sj_peak_bound`` and ``sj_error_bound`` decide their CI status.

===============  ==========  =========  =================================================
Run, 7530f08     Peak        RMS        Data
===============  ==========  =========  =================================================
``sj_pam4_26g``  0.1012 UI   0.0547 UI  no wrong bit in 172,800
``sj_nrz_26g``   0.0940 UI   0.0472 UI  no wrong bit in 86,400
===============  ==========  =========  =================================================

Both meet their bounds with the tracking lead of ``hrx_lf`` (Clock recovery,
Tracking lead), measured on a ``TB_OPT=-O0`` build. Without it they peak at 0.1627 and 0.1489 UI on the RTL of
0fc14ca (``sj-26g-branch-rate``).

The clean channel at 2.0 LSB of noise (25.1 dB at the ADC) with FFE_TAP[5]
at -26 and FFE_TAP[7] at -1 is a second case at 26.5625 GBd. It is not in
CI. One run is ``make top_sj BUILD_SIZE=full MODE=<mode> CHANNEL=clean
ADC_SNR=25.13 FFE_TAPS=-26,0,-1 PPM=<ppm> SEED=<seed>``, and on the RTL of
097f4df the runs at +200 and -200 ppm with seeds 1 and 2 gave the figures
below.

==========  =====================  =====================================
Mode        Peak                   Wrong bits
==========  =====================  =====================================
pam4_26g    0.1219 to 0.1264 UI    1 and 2 in 172,800 in seed 1 at -200
                                   and +200 ppm, none in seed 2
nrz_26g     0.1330 to 0.1422 UI    none
==========  =====================  =====================================

The phase check below was made on the RTL before the preset. We checked that the sampling phase does not move while the taps adapt. A
copy of ``hrx_ph_block`` that prints the mean data-relative phase of every
block was linked into the testbench for this check and not kept. For seed 1,
with FFE adaptation on and off, the block means of the 600-block window were
fitted with a constant, a slope and the 2 MHz sinusoid. The slope moves the phase by -0.0012 UI over the window
with adaptation and by +0.0008 UI without, the sinusoid's amplitude is 0.025
and 0.024 UI, and the block means wander about the fit by up to 0.016 UI (two
PI steps) in both. The peak is set where that wander meets a crest of the
jitter, at block 40 of the window with adaptation and at block 598 without,
so the 0.008 UI between the two runs is the loop's own wander and not a drift
of the lock point.
