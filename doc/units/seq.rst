Start-up sequencer (hrx_seq)
============================

``hrx_seq`` brings the lane from signal detect to lock and keeps watch
afterwards. It debounces signal detect, walks the clock recovery and the
adaptation through a fixed climb (frequency acquisition, phase acquisition,
levels, FFE taps, targets, detector), declares lock when the lock monitor sees
enough clean windows, and falls back on loss of signal, loss of lock, a
timeout or a restarting commit. A climb after a loss of lock, a loss of
signal or a timeout has the adaptation units reload their state from the
registers before it leaves ``FREQ``. Once locked it also runs the eye scan. It is pure control. Every cycle is one block, so all times below are in blocks and
in clock cycles alike.

Every output comes straight from a flop. An input seen in cycle ``c`` acts on
the registers at the end of cycle ``c``, so its effect shows on the outputs in
cycle ``c + 1``. Cycle 0 is the first cycle after ``rst_n`` is released.

Ports
-----

=======================  ===  ====================  ==========================================================
Port                     Dir  Type                  Use
=======================  ===  ====================  ==========================================================
``clk``                  in   logic                 lane clock
``rst_n``                in   logic                 lane reset, active low, asynchronous assertion
``sigdet_async``         in   logic                 analog signal detect, through ``hrx_sync``
``adc_valid``            in   logic                 the ADC delivers the block now on ``adc_sample``
``csr_lane_cfg``         in   ``hrx_cfg_t``         active configuration bank
``tiadc_seq_side_s1``    in   ``hrx_side_t``        sideband of the block at s1, only its epoch is used
``lvl_seq_errors_s5``    in   8 bits                large-error count of the block at s5
``lvl_seq_valid_s5``     in   logic                 the block at s5 was valid
``lvl_seq_levels_s5``    in   4 x 8 bits            early decisions at each level in the block at s5
``lvl_seq_spacing_ok``   in   logic                 the level means of ``hrx_lvl``'s table pass the spacing rules
``lvl_seq_near_s5``      in   8 bits                early decisions near a threshold in the block at s5
``lf_seq_eye_hold_s7``   in   logic                 ``hrx_lf`` still has an eye-scan offset applied or holds the loop after one
``seq_lane_ctrl``        out  ``hrx_seq_ctrl_t``    gears, holds, adaptation enables, lock, eye scan
``seq_lane_reload``      out  logic                 reload of the adapted state, to ``hrx_ffe``, ``hrx_adapt`` and ``hrx_lvl``
``seq_csr_status``       out  ``hrx_seq_status_t``  status and one-cycle events for the register file
=======================  ===  ====================  ==========================================================

Configuration
-------------

The sequencer keeps its own copy of the fields below in an ``hrx_cfg_copy``
keyed by ``tiadc_seq_side_s1.epoch``. The copy resets to ``HRX_CFG_DEFAULT``
with epoch 0. In a cycle where the epoch of the block at s1 differs from the
copy's epoch (a load cycle), the copy takes ``csr_lane_cfg`` at the end of the
cycle. Everything in a cycle is decided with the copy as it stands in that
cycle, written ``cfg`` below. The only things that look at the incoming bank
are the restart and the eye-scan request, both described later, and they act
at the end of the load cycle.

===========================  ============================================================
Field                        Use
===========================  ============================================================
``lane.mode``                kept only to detect a restarting commit
``ffe.main_pos``             kept only to detect a restarting commit
``seq.sd_debounce``          blocks signal detect must stay present (``SD``)
``seq.t_freq``               blocks of frequency acquisition (``TF``)
``seq.t_phase``              blocks of phase acquisition (``TP``)
``seq.t_adapt``              blocks of each of the three adaptation steps (``TA``)
``seq.watchdog``             acquisition watchdog, blocks (``W``)
``seq.lock_window``          lock-monitor window of ``2^lock_window`` blocks (``LW``)
``seq.lock_good``            consecutive good windows to lock (``LG``)
``seq.lock_fail``            consecutive bad windows for loss of lock (``LF``)
``seq.lock_limit``           errors a window may hold and still be good
``seq.lock_margin``          log2 of the decisions per near decision allowed (``K``)
``mon.eye_en``               eye-scan request
``mon.burst``                blocks per eye-scan burst and shortest settle gap (``B``)
``mon.dwell``                total burst blocks of one scan (``D``)
===========================  ============================================================

A timer value of 0 behaves as 1 throughout, because every comparison below is
of the form "count + 1 >= value". ``seq.lock_err_mag`` belongs to ``hrx_lvl``.

States and controls
-------------------

The state register resets to ``RESET`` and always moves to ``WAIT_SD`` at the
end of cycle 0. The climb is ``FREQ``, ``PHASE``, ``ADAPT_LVL``, ``ADAPT_FFE``,
``ADAPT_TGT``, ``DETECT`` and ``LOCKED``. ``EYE`` is entered only from
``LOCKED``. ``TIMEOUT`` lasts exactly one cycle and is followed by
``WAIT_SD``. We call ``FREQ`` to ``DETECT`` the climbing states and ``LOCKED``
and ``EYE`` the locked states.

``seq_lane_ctrl`` is a registered decode of the next state, so in every cycle
it matches the state register of that cycle as in this table (a dash is 0).

===========  =====  ====  =========  ==========  =====  ===  ===  ===  ======  ====  ===  ======
State        gear   hold  freq_hold  freq_clear  tiadc  lvl  ffe  tgt  detect  lock  eye  coarse
===========  =====  ====  =========  ==========  =====  ===  ===  ===  ======  ====  ===  ======
RESET        FREQ   1     1          \-          \-     \-   \-   \-   \-      \-    \-   \-
WAIT_SD      FREQ   1     1          \-          \-     \-   \-   \-   \-      \-    \-   \-
FREQ         FREQ   \-    \-         \-          \-     \-   \-   \-   \-      \-    \-   \-
PHASE        PHASE  \-    \-         \-          1      \-   \-   \-   \-      \-    \-   \-
ADAPT_LVL    PHASE  \-    \-         \-          1      1    \-   \-   \-      \-    \-   \-
ADAPT_FFE    PHASE  \-    \-         \-          1      1    1    \-   \-      \-    \-   1
ADAPT_TGT    PHASE  \-    \-         \-          1      1    1    1    \-      \-    \-   1
DETECT       TRACK  \-    \-         \-          1      1    1    1    1       \-    \-   \-
LOCKED       TRACK  \-    \-         \-          1      1    1    1    1       1     \-   \-
EYE burst    TRACK  1     \-         \-          \-     \-   \-   \-   1       1     1    \-
EYE settle   TRACK  \-    \-         \-          \-     \-   \-   \-   1       1     \-   \-
TIMEOUT      FREQ   1     1          1           \-     \-   \-   \-   \-      \-    \-   \-
===========  =====  ====  =========  ==========  =====  ===  ===  ===  ======  ====  ===  ======

The columns are ``cdr_gear``, ``cdr_hold``, ``cdr_freq_hold``,
``cdr_freq_clear``, ``tiadc_adapt``, ``lvl_adapt``, ``ffe_adapt``,
``tgt_adapt``, ``detect_en``, ``lock``, ``eye_active`` and ``ffe_coarse``.
In ``EYE`` the holds and ``eye_active`` follow the burst flag described
under Eye scan.

``TIMEOUT`` holds the loop like the waiting states and is the only state
that raises ``cdr_freq_clear``. ``hrx_lf`` clears ``freq`` to 0 on that bit
alone, ahead of the holds, and turns the phase by half a UI (see
``doc/units/cdr.rst``, filter stage). Every
climb after a timeout therefore starts with ``freq`` at 0. A climb that
timed out may have left the integrator at a rail or at a value with no
meaning, and with ``freq`` at its rail the phase slips a UI faster than the
frequency detector can measure, so the next climb would fail the same way. A climb after loss of
signal, loss of lock or a restart keeps ``freq``, because the value was
acquired in lock or in the present climb and is the best start.

Reload after a fall
-------------------

A climb that follows a loss of lock, a loss of signal or a timeout starts
from the registers, because the targets and taps adapted before the fall
may have been adapted on wrong decisions. A one-bit register
``fall_reload_q`` is set at the end of every cycle that declares loss of
lock, loss of signal or a timeout, and cleared at the end of the cycle that
moves from ``FREQ`` to ``PHASE``.
``seq_lane_reload`` is registered like the controls and is high in exactly
the ``FREQ`` cycles in which ``fall_reload_q`` is set. In each of them
``hrx_ffe`` and ``hrx_adapt`` load the start taps of the block at s1 and
``hrx_lvl`` loads LVL_TARGET of the block at s5, on the edge that ends the
cycle (see their documents). The last of these edges ends the last ``FREQ``
cycle, so the climb leaves ``FREQ`` with the state of the registers as they
stood then, and no adaptation runs in ``FREQ``.

For example, a loss of lock declared in cycle ``c`` gives ``FREQ`` and
``lol_event`` in cycle ``c + 1``, and ``seq_lane_reload`` is high in cycles
``c + 1`` to ``c + TF``. After a loss of signal or a timeout
``fall_reload_q`` waits through ``WAIT_SD``, and the reload runs in the
``FREQ`` cycles after signal detect is present. A restart inside such a
``FREQ`` keeps ``fall_reload_q``, so the restarted ``FREQ`` reloads as well.
The first climb after reset, a climb started by a restarting commit from any
other state and a climb that has passed ``FREQ`` do not reload. The
restarting commit reloads by its own rule.

A climb that times out has often rested on a false zero of the clock
recovery, where the decisions are wrong (``doc/units/cdr.rst``, Lock point),
and the levels, taps and targets it adapted there are then wrong too. In
``top_acquire`` seed 53149 (``pam4_53g``, mid channel, 0 ppm) the climb sat
at -0.34 UI and its level step shrank the cursor target from 128 to 85 LSB
while the target step gave the post-cursor 8 LSB. Kept, those targets
raised the share of blocks that the frequency detector classes as lobes in
the next ``FREQ`` from about one in ten to about one in five. The climb after a timeout therefore reloads, and
``hrx_lf`` turns the phase by half a UI in the ``TIMEOUT`` cycle, so the
climb does not repeat from the registers the start that has just failed.

The reload leaves the TI-ADC trims alone, and ``freq`` follows the rule
above, kept after loss of lock and loss of signal and cleared after a
timeout.

The climb adapts the levels first, then the FFE taps, then the branch
targets, each step adding to the ones before. The FFE taps adapt in the
coarse gear (``ffe_coarse``) during their own step and the target step, and
in the fine gear from ``DETECT`` on, as ``doc/units/adapt.rst`` describes.
The order relies on an open early-DFE eye when the FFE step begins, because
the taps adapt on the early decisions. When firmware programs no free FFE
tap, the taps start from the first post-cursor preset of
``doc/units/ffe.rst``, which gives that eye on every channel of the model,
the long one included.

Signal detect
-------------

``sigdet_async`` passes a two-flop ``hrx_sync`` that resets to 0, so the
synchronized level in cycle ``c`` is ``sigdet_async`` of cycle ``c - 2`` (and
0 in cycles 0 and 1). A block counts as having signal when the synchronized
level and ``adc_valid`` are both high in its cycle (``raw``). A 16-bit
register ``sd_run`` holds the number of consecutive earlier cycles with
``raw`` high, saturating at 65535. It resets to 0, becomes ``sd_run + 1`` at
the end of a cycle with ``raw`` high and 0 at the end of any other cycle.

Signal detect is present in cycle ``c`` when ``raw`` is high and
``sd_run + 1 >= SD``, that is when ``raw`` has been high for ``SD`` cycles in a
row including this one. It is absent as soon as ``raw`` is low, with no
debounce on the way down. ``STATUS.sigdet`` in cycle ``c + 1`` is the present
flag of cycle ``c``. The debounce runs in every state.

For example, with ``SD = 16`` and ``sigdet_async`` and ``adc_valid`` high from
cycle 0, ``raw`` is high from cycle 2, signal detect is present from cycle 17
and ``STATUS.sigdet`` rises in cycle 18.

Transitions
-----------

In each cycle the first rule that applies decides the next state. A rule that
names a target also counts as a transition when the target is the current
state (a restart in ``FREQ``).

1. ``RESET`` and ``TIMEOUT`` go to ``WAIT_SD``.
2. Timeout: the watchdog expires, or ``DETECT`` runs out of windows. Go to
   ``TIMEOUT``.
3. Loss of signal: in a climbing or locked state, signal detect is absent. Go
   to ``WAIT_SD``.
4. Restart: in a climbing or locked state, the cycle is a load cycle and the
   incoming bank differs from the copy in ``lane.mode`` or ``ffe.main_pos``
   (``hrx_cfg_restarts`` applied to those two fields). Go to ``FREQ``.
5. The state's own rule:

   * ``WAIT_SD``: signal detect present, go to ``FREQ``.
   * ``FREQ``, ``PHASE``, ``ADAPT_LVL``, ``ADAPT_FFE``, ``ADAPT_TGT``: when
     ``state_count + 1 >= TF`` (``TP``, ``TA``, ``TA``, ``TA``), go to the next
     state of the climb. ``state_count`` is a 20-bit count of the cycles spent
     in the state before this one, cleared by every transition and saturating.
     Each of these states therefore lasts exactly its timer.
   * ``DETECT``: at the end of a good window that brings the good run to
     ``LG``, go to ``LOCKED``, provided the settle time after a bad window
     has passed (see Lock monitor).
   * ``LOCKED``: at the end of a bad window that brings the bad run to ``LF``,
     go to ``FREQ`` (loss of lock). Otherwise, with an eye-scan request
     pending and not cleared in this cycle, go to ``EYE``.
   * ``EYE``: a load cycle whose incoming ``mon.eye_en`` is 0 ends the scan,
     go to ``LOCKED``. Otherwise at the end of the last settle gap, go to
     ``LOCKED``.

``WAIT_SD`` and ``LOCKED`` are the only states without a bound of their own.
After reset, after a timeout and after a loss of signal from the locked
states, ``WAIT_SD`` waits for signal detect as long as it takes, because
there is nothing to acquire yet. During a climb the watchdog bounds it.

Loss of signal holds the loops (``cdr_hold`` and ``cdr_freq_hold`` high and
``cdr_freq_clear`` low in ``WAIT_SD``, so ``freq`` keeps its value) and
freezes all adaptation, and lock falls in the next cycle. A timeout in the
same cycle wins over loss of signal, and loss of signal wins over a
restart. A restarting commit in ``WAIT_SD``, ``RESET`` or ``TIMEOUT``
changes nothing, because the climb starts from ``FREQ`` anyway.

Acquisition watchdog
--------------------

The watchdog is a run flag and a 24-bit count, both reset to 0. It starts on
every transition into ``FREQ`` taken while it is not running: the count
becomes 0 and the flag 1. That is the first present signal detect after
reset, after a timeout or after leaving the locked states, and also a loss of
lock or a restart from the locked states. A transition into ``FREQ`` while it
runs (a restart during the climb, or signal back after a drop) leaves it
running. A transition into ``LOCKED`` from ``DETECT`` or into ``TIMEOUT``
stops it and clears the count. Otherwise a running count adds 1 per cycle,
saturating at ``2^24 - 1``. It keeps running through ``WAIT_SD`` however often
signal detect drops.

The watchdog expires in a cycle where it runs and ``count + 1 >= W``.

The bound follows. If the watchdog starts at the end of cycle ``c0`` (the
first cycle of ``FREQ`` is ``c0 + 1``, with count 0), the sequencer is in
``LOCKED`` or ``TIMEOUT`` by cycle ``c0 + 1 + max(W, 1)`` at the latest,
whatever signal detect, ``adc_valid`` and the error counts do, as long as no
commit changes ``W`` meanwhile. Measured from the cycle in which signal detect
is first present, the bound is ``max(W, 1) + 1`` blocks.

While signal detect stays present, a climb ends earlier. A clean climb takes
exactly ``TF + TP + 3 TA + LG * 2^LW`` blocks from the first ``FREQ`` cycle to
the first ``LOCKED`` cycle, and ``DETECT`` gives up after ``16 * 2^LW``. ``W``
must be larger than the clean climb with room for retries, or the lane can
never lock. With the reset values a clean climb is ``1024 + 512 + 768 + 128 =
2432`` blocks against ``W = 16384``.

In ``nrz_26g`` on the short and mid channels at up to 200 ppm the lane must
lock on its first climb, as ``doc/units/cdr.rst`` states under NRZ
acquisition bound, so signal detect to lock is at most
``SD + 3 + TF + TP + 3 TA + 16 * 2^LW`` blocks there.

Lock monitor
------------

The monitor runs in ``DETECT`` and ``LOCKED``. It counts blocks in a window
(``win_count``, 16 bits), sums the error counts of the valid blocks of the
window (``err_sum``, 17 bits), sums the decisions of each level over the
valid blocks (``level_sum``, four of 24 bits), sums the near decisions of
the valid blocks (``near_sum``, 24 bits), remembers whether the
spacing flag was low in the window (``spacing_bad``) and keeps a good run,
a bad run and a count of finished windows in ``DETECT`` (4 bits each,
saturating at 15). All of these are cleared by every transition and stay at
0 outside the two states.

In a cycle of ``DETECT`` or ``LOCKED`` without a transition:

* ``e = lvl_seq_errors_s5`` if ``lvl_seq_valid_s5`` is high, else 0.
* ``sum = min(err_sum + e, 2^17 - 1)``.
* ``n_a = level_sum[a] + lvl_seq_levels_s5[a]`` if ``lvl_seq_valid_s5`` is
  high, else ``level_sum[a]``, and ``N = n_0 + n_1 + n_2 + n_3``. A window
  of at most ``2^15`` blocks of at most 255 symbols never overflows them.
* The use rule fails when ``16 n_a < N`` for any level in the PAM4 modes,
  or when ``8 n_0 < N`` or ``8 n_3 < N`` in nrz_26g, with the mode of our
  copy.
* ``c = near_sum + lvl_seq_near_s5`` if ``lvl_seq_valid_s5`` is high, else
  ``near_sum``. The margin rule fails when ``2^K c > N``, in every mode, and
  never when ``K`` is 0, because ``c <= N``. ``K`` is 4 bits, so ``2^K c``
  needs 39 bits.
* The window ends when ``win_count >= 2^LW - 1``. It is bad when
  ``sum > lock_limit``, when the use rule or the margin rule fails, or when
  ``lvl_seq_spacing_ok`` is low in this cycle or ``spacing_bad`` is set,
  and good otherwise.
* At a window end, ``win_count``, ``err_sum``, ``level_sum``, ``near_sum``
  and ``spacing_bad`` return to 0. A good window adds 1 to the good run and
  clears the bad run, a bad window adds 1 to the bad run and clears the
  good run, and the finished-window count adds 1.
* Otherwise ``win_count`` adds 1, ``err_sum`` takes ``sum``, ``level_sum``
  takes the ``n_a``, ``near_sum`` takes ``c`` and ``spacing_bad`` is set if
  ``lvl_seq_spacing_ok`` is low.

The error test sees wrong decisions only when they land far from the
adapted targets, and targets adapted on wrong decisions move with them. The
level test is there for that case. The margin test catches a lock whose
decisions are wrong only now and then, which passes both of the others.
The interface specification (Lock criteria) gives the reasons and
thresholds of both tests, and the lvl document (Level check, Margin check)
the counts and the flag.

The lock test in ``DETECT`` is a good window with ``good_run + 1 >= LG``
(before the update) that is also settled. A window is settled when no window
of this ``DETECT`` has been bad, or when ``state_count + 1 >= TA``. In
``DETECT`` the end of a bad window clears ``state_count`` as a transition
does, so a lock after a bad window comes at least ``TA`` cycles after the
last bad window ended. No window has been bad exactly while the good run
equals the finished-window count.

We added the settle time because a bad window in ``DETECT`` usually means
the loop sat at a wrong phase while the levels, taps and targets adapted. When
the loop then moves to the right phase, the error count of the next windows
drops at once, but the taps and targets take a while to follow, and we give
them one adaptation step. Locks that came two windows after such a move passed rare wrong
decisions to the PCS within the first 500 blocks (``make top_acquire
BUILD_SIZE=reduced SEED=516 CHANNEL=mid PPM=0``). The loss-of-lock test in ``LOCKED`` is a bad window with
``bad_run + 1 >= LF``. ``DETECT`` runs out of windows at a window end that
does not lock while the finished-window count is already 15, which is the end
of its 16th window. Because every transition clears the monitor, the first
window after entering ``DETECT``, after ``EYE`` or after a restart starts
with the first cycle of the new state. The monitor is masked in ``EYE``.

The errors and decision counts arrive at s5, five cycles after their block
was on ``adc_sample``, and the spacing flag a cycle after the table it
judges. We take them as they come and do not try to line them up with
state changes.

Eye scan
--------

A commit that loads ``mon.eye_en`` = 1 over a copy that holds 0 sets an
eye-scan request at the end of the load cycle. A load with ``mon.eye_en`` = 0
clears the request. The request is also cleared when the scan starts. From
``LOCKED``, a pending request that is not being cleared in the same cycle
starts the scan (rule 5). After a scan the sequencer stays in ``LOCKED``
until ``mon.eye_en`` is committed to 0 and then to 1 again. A request made
during the climb waits for lock.

The scan alternates settle gaps and bursts, starting and ending with a gap.
During a burst ``eye_active`` and ``cdr_hold`` are high, so ``hrx_lf``
applies ``mon.pi_offset`` and holds its P and I updates. During a gap both
are low, so the loop pulls the phase back before the next burst. Adaptation
stays frozen and ``lock`` stays high through the whole scan.

A gap ends only when ``hrx_lf`` is ready for what follows it, in two ways.

* ``hrx_lf`` takes ``mon.pi_offset`` from its own configuration copy, which
  loads when the block reaches s5, four cycles after ours at s1. The first
  burst of a scan therefore waits until four cycles after the last load
  cycle. When the offsets go in with ``mon.eye_en``, ``EYE`` starts one
  cycle after our copy takes them, so the leading gap is always at least
  three cycles long. That keeps a one-commit scan from running its first
  burst blocks at the previous offset.
* After every burst ``hrx_lf`` ramps the offset back in ``R`` cycles and
  then holds the loop for 9 more (``doc/units/cdr.rst``, Code generator). It
  keeps ``lf_seq_eye_hold_s7`` high for all of that, and we end no gap in a
  cycle where it is high. The last cycle of every gap thus runs the loop
  closed at zero offset, even when the hold is longer than ``B``.

Four registers run the scan: the burst flag, an 8-bit block count of the
current burst or gap, a 16-bit count of burst blocks done (``dwell``,
saturating) and a 2-bit count of cycles since the last load (``copy_age``).
Every transition clears the first three, so the flag is 0 outside ``EYE``
and a scan begins in a gap. ``copy_age`` runs in every state. It resets to
3, returns to 0 at the end of every load cycle and otherwise adds 1 up to 3.
In an ``EYE`` cycle without another transition:

* A gap is long enough when ``count + 1 >= B``, and the leading gap (``dwell``
  still 0) also needs ``count >= 2``. The count adds 1 until the gap is long
  enough and then stays.
* A gap ends when it is long enough, ``lf_seq_eye_hold_s7`` is low and, for
  the leading gap only, the cycle is not a load cycle and ``copy_age`` is 3.
  If ``dwell >= max(D, 1)`` the scan is complete, so ``eye_done_event``
  follows and the state returns to ``LOCKED``. Otherwise the flag sets and
  the count returns to 0.
* In a burst, ``dwell`` adds 1. The burst ends when ``count + 1 >= B`` or the
  new ``dwell >= D``. Then the flag clears and the count returns to 0,
  otherwise the count adds 1.

With ``D`` and ``B`` fixed and no load during the scan, a scan has
``n = ceil(max(D, 1) / max(B, 1))`` bursts and takes

``max(D, 1) + max(B, 3) + G_1 + ... + G_n`` cycles,

where ``G_k = max(B, H_k + 1)`` and ``H_k`` is the number of cycles after
burst ``k`` in which ``lf_seq_eye_hold_s7`` is high. ``H_k`` is ``R + 9``
after a burst that moved the offset and 0 after one that did not. When
``B >= 3`` and ``B > R + 9`` every gap is exactly ``B`` and the scan takes
``max(D, 1) + (n + 1) * B``. For example ``D = 3``, ``B = 2`` and
``mon.pi_offset`` 0 give gap, gap, gap, burst, burst, gap, gap, burst, gap,
gap and then ``LOCKED``, ten cycles.

``R`` is ``ceil(|pi_offset| / slew)`` with ``freq`` at 0 and grows while
tracking takes its share of the slew. With the reset burst of 16, an offset
of -64 at slew 8 and ``freq`` at 0, ``R`` is 8 and ``hrx_lf`` holds for 17
cycles after each burst, so each later gap lasts 18 cycles and the loop
updates in the last one. At 200 ppm and 144 symbols ``R`` is 15 and the gaps
last 25 cycles. An offset of 8 gives ``R = 1`` and gaps of exactly 16.
Tracking never takes more than ``slew - 1`` codes while an offset is
pending, so for any non-zero slew ``R`` is at most 64 and the hold ends
within 73 cycles of the last burst cycle. A commit of slew 0 while an offset
is applied freezes the offset, and the scan then waits in its gap until a
later commit gives a non-zero slew or clears ``mon.eye_en``.

A load during the leading gap restarts its wait for the copy. For example,
with ``B = 2``, a scan started by a load in cycle 20 enters ``EYE`` in cycle
22, and a second load in cycle 23 keeps the first burst until cycle 28.

Loss of signal and restart end a scan as they end ``LOCKED``. A load that
clears ``mon.eye_en`` ends it in the load cycle without ``eye_done_event``.

Status and events
-----------------

``seq_csr_status`` is registered. ``lock`` and ``eye_active`` equal the same
bits of ``seq_lane_ctrl``, ``seq_state`` is the state register and
``sigdet`` is the present flag of the previous cycle. Each event is high for
the single cycle in which the new state is first shown.

====================  ========================================================
Bit                   High in the first cycle of
====================  ========================================================
``lock_event``        ``LOCKED`` entered from ``DETECT``
``lol_event``         ``FREQ`` entered by loss of lock
``los_event``         ``WAIT_SD`` entered by loss of signal from any climbing
                      or locked state
``timeout_event``     ``TIMEOUT``
``eye_done_event``    ``LOCKED`` entered from a completed scan
====================  ========================================================

A restart raises no event, and leaving ``EYE`` early raises none either. The
sticky ``timeout`` flag is set in the first cycle of ``TIMEOUT``, together
with ``timeout_event``, and clears in the first cycle of ``LOCKED`` entered
from ``DETECT``, together with ``lock_event``.

Reset
-----

All state is control state and is reset: the state register to ``RESET``,
the controls to the ``RESET`` row of the table, the status to 0 (state
``RESET`` encodes as 0), the synchronizer, debounce, timers, monitor, eye
registers, the request, ``fall_reload_q`` and ``seq_lane_reload`` to 0, ``copy_age`` to 3 and the configuration copy
to ``HRX_CFG_DEFAULT``.

Timing example
--------------

Take ``SD = 2``, ``TF = TP = 2``, ``TA = 1``, ``LW = 1``, ``LG = 2``, a first
load in cycle 0 that brings these values, and ``sigdet_async`` and
``adc_valid`` high from cycle 0 with no errors. Signal detect is present in
cycle 3, so ``FREQ`` runs in cycles 4 and 5, ``PHASE`` in 6 and 7, the three
adaptation states in 8, 9 and 10, and ``DETECT`` in 11 to 14 (two windows of
two blocks). ``LOCKED`` and ``lock_event`` appear in cycle 15, which is
``TF + TP + 3 TA + LG * 2^LW = 11`` cycles after the first ``FREQ`` cycle.

Verification
------------

The bound checker ``hrx_seq_checker`` asserts in simulation that lock is
high only in the locked states, ``eye_active`` only in ``EYE`` bursts and
always with ``cdr_hold``, each state is left within its bound (the timers
above, ``16 * 2^LW`` for ``DETECT``, the scan length above for ``EYE``,
``W`` for ``WAIT_SD`` while the watchdog runs, one cycle for ``RESET`` and
``TIMEOUT``), every climbing state runs under the watchdog, the watchdog
bound above holds, and the events and the sticky timeout flag follow the
table. It keeps its own level sums and spacing flag per window and asserts
that a window end which breaks a level rule is bad (``a_level_rule_bad``).
It also keeps its own sum of near decisions and asserts that a window end
which breaks the margin rule is bad (``a_margin_rule_bad``), and that one
which breaks neither a level rule nor the margin rule is bad exactly when
its large errors are (``a_level_rule_kept``). It covers windows made bad by
the level test alone and by the margin test alone, in ``LOCKED`` and in
``DETECT``, and a good locked window that the margin rule with ``K = 5``
would have failed (``c_margin_lowered_kept``). ``TIMEOUT`` must hold the loop in
``FREQ`` with ``cdr_freq_clear``
high, and no other state may raise that bit (``a_timeout_clears``,
``a_clear_only_timeout``). It also asserts that ``seq_lane_reload`` is high exactly in the
``FREQ`` cycles after a ``lol_event``, ``los_event`` or ``timeout_event`` up
to the next ``PHASE`` (``a_reload_after_fall``), never with an adaptation
enable or lock (``a_reload_frozen``), and in the last ``FREQ`` cycle of every
such climb (``a_reload_before_phase``). A bound restarts at a load cycle,
because a commit may change the timers. The scan's bound adds every gap cycle that waited on
``lf_seq_eye_hold_s7`` or, in the leading gap, on a recent load. For the
scan it also asserts the following.

* The first ``EYE`` cycle is a gap.
* Every burst and the end of a completed scan follow at least
  ``max(B, 1)`` gap cycles, and the first burst at least 3.
* The first burst of a scan comes at least five cycles after the last load,
  when ``hrx_lf`` uses the bank of that load (``a_eye_first_burst_copied``).
* No burst starts and no scan ends right after a cycle with
  ``lf_seq_eye_hold_s7`` high, so every gap ends with at least one cycle of
  closed loop (``a_eye_burst_released``, ``a_eye_done_released``).
* A completed scan held at least ``max(D, 1)`` burst cycles, exactly that
  many when no load came during it.

The unit test replays the reference model's vectors and then runs directed
sequences whose expected states, controls and events are worked out from this
document. The vectors include scans that run the sequencer model together
with the ``hrx_lf`` model, so that ``lf_seq_eye_hold_s7`` is the one the loop
filter would give: one-commit scans with bursts of 1 and 2 blocks
(``eye_short``) and bursts of 16 at offsets of -64, 56, 8 and 63
(``eye_long_return``). The same runs give the ``hrx_lf`` vectors of those
names. The case ``level_check`` runs the level test with no large
errors: a lone drop of the spacing flag that costs one window, a longer
one that loses the lock, a missing level that keeps ``DETECT`` from locking
until it runs out of windows, and the use rule at its bound and one decision
over it, in PAM4 and in NRZ, with lopsided invalid blocks that do not count.
The other cases see balanced counts and the spacing flag high. The case
``fall_reload`` has a loss of lock with a restart inside
its ``FREQ``, a loss of signal from ``LOCKED``, a restart from ``LOCKED``
and a restart during ``WAIT_SD``, and the cases with timeouts reload after
them. The directed sequences check
``seq_lane_reload`` in every cycle they check against the rule under Reload
after a fall. They are the timing example extended by an eye
scan, a scan with a second load in its leading gap and a hold after its
first burst (the cycles of the example under Eye scan), a scan requested
during the climb, which starts at lock long after its load and still opens
with three gap cycles, the same scan with a load in the last cycle of that
gap, which holds the first burst until five cycles after it, a loss of lock, a
``DETECT`` timeout, a loss of signal, restarts in the climb and in
``LOCKED`` and a scan ended by a commit, then an ``adc_valid`` drop every 12
cycles (timeouts exactly ``W + 1`` cycles after signal detect), restarting
commits every 8 cycles (the same timeout), the reset debounce with a pin
drop, one-block windows at and just over ``lock_limit``, a window whose sum
only the saturation keeps over the limit, and 40,000 cycles of random inputs
and commits under the checker, which must reach more than 10 reload cycles.
The random run drops the spacing flag on one cycle in 300 and gives each
level 3 to 5 decisions a block, or none in one block in 50. In the random run ``lf_seq_eye_hold_s7`` is
high in every burst and for up to 30 cycles after it, and on 1 % of the
other cycles.

The SymbiYosys proof ``seq_bound`` runs on ``hrx_seq`` with
``sigdet_async``, ``adc_valid``, the error count and its valid, the level
counts, the spacing flag, the near count, the epoch,
``mon.eye_en``, ``lane.mode``, ``ffe.main_pos`` and ``lf_seq_eye_hold_s7``
free in every cycle. The hold is assumed to stay high for at most 73
cycles in a row outside ``cdr_hold``, the bound given under Eye scan. The
other fields are constants (``SD = 2``, ``TF = TP = 2``, ``TA = 1``,
``W = 24``, ``LW = 1``, ``LG = LF = 2``, ``lock_limit`` 3, ``D = 3``,
``B = 2``), and the first cycle after reset carries a new epoch so that the
copy holds them from cycle 1. An observer built from the outputs starts at
each ``FREQ`` cycle that is not inside a watched climb. The proof shows that
the state is ``LOCKED`` or ``TIMEOUT`` no later than ``W`` cycles after that
start, that no climbing state is seen outside a watched climb, that lock is
high exactly in the locked states and that ``eye_active`` comes only with
``EYE`` and ``cdr_hold``. It shows that ``seq_lane_reload`` is high exactly
in the ``FREQ`` cycles from a ``lol_event``, ``los_event`` or
``timeout_event`` to the next
``PHASE``, and never with an adaptation enable or lock. For the scan it shows that no burst starts and no
scan ends after a gap cycle with ``lf_seq_eye_hold_s7`` high, and that the
first burst comes at least five cycles after the last load. It also shows
that a gap which has run three cycles ends in its first cycle with
``lf_seq_eye_hold_s7`` low and no load in that cycle or the three before
it, and that a gap after a burst ends in its ``B``-th cycle or the first
one after it with ``lf_seq_eye_hold_s7`` low, whatever the loads. The first
burst follows at least three gap cycles, however old the last load. No
burst runs longer than ``B`` cycles and a scan holds at most ``D`` burst
cycles. These hold whatever the hold input does. With the
assumed hold they bound the scan: every gap ends within 77 cycles of its
start or of the last load, and there are at most ``D`` bursts, so ``EYE``
lasts at most ``(D + 1) * 77 + D = 311`` cycles from its entry or from the
last load. A direct proof of a whole-scan bound was still open after 47
minutes of ``abc pdr``, so the proof checks these steps instead. The engine
is ``abc pdr``, so the proof is unbounded.

The proof runs with ``make formal PROP=seq_bound`` and the unit test with
``make test TEST=unit_seq``.
