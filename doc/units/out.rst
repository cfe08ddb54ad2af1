hrx_out: output path and timestamps
===================================

``hrx_out`` has two independent halves. The output path takes the final
decisions from ``hrx_mlse`` at s56, undoes the precoding, maps symbols to bits
and hands the block to the PCS at s60, four cycles later and in every mode and
detect setting. Beside it an eye mark follows every block from s0, and a
block decided near an eye-scan offset leaves with ``pcs_valid`` low. The
timestamp half sits at the ADC port (s0). It runs the 64-bit UI counter,
marks the block that a TS_CAPTURE selects and records when its marked symbol
was sampled.

Cycle ``t = 0`` below is the first cycle after the lane reset (``rst_n``) is
released. All registers are reset asynchronously by ``rst_n`` unless the text
says otherwise.

Ports
-----

=========================  =====  ============================  ============================================
Port                       Dir    Type                          Use
=========================  =====  ============================  ============================================
``clk``                    in     logic                         lane clock
``rst_n``                  in     logic                         lane reset, active low
``adc_valid``              in     logic                         the block on ``adc_sample`` is valid
``csr_out_ts_arm``         in     logic                         one-cycle TS_CAPTURE pulse
``csr_lane_epoch``         in     logic                         epoch of the block at s0 (not used inside)
``csr_lane_cfg``           in     ``hrx_cfg_t``                 active configuration
``pi_code``                in     ``hrx_pi_t``                  phase-interpolator code on the top port
``lf_out_eye_offset_s7``   in     logic                         ``pi_code`` carries an eye-scan offset
``seq_lane_ctrl``          in     ``hrx_seq_ctrl_t``            only ``lock`` is used
``mlse_out_side_s56``      in     ``hrx_side_t``                sideband of the block at s56
``mlse_out_dec_s56``       in     ``hrx_dec_t [SYMBOLS-1:0]``   final decisions at s56
``out_tiadc_marker_s0``    out    logic                         marker of the block at s0, combinational
``adc_rate``               out    logic                         symbol-rate select, registered
``pcs_data``               out    ``[2*SYMBOLS-1:0]``           decoded bits, registered
``pcs_lowconf``            out    ``[SYMBOLS-1:0]``             low-confidence flags, registered
``pcs_marker``             out    logic                         marked block, registered
``pcs_valid``              out    logic                         locked data, registered
``out_csr_epoch``          out    logic                         epoch of the block at s60, registered
``out_csr_ts``             out    ``hrx_ts_status_t``           timestamp report, registered
=========================  =====  ============================  ============================================

Output path
-----------

A block that is at s56 in cycle ``t`` is on the ``pcs_*`` ports in cycle
``t + 4``. The stages are:

=====  ===============================================================
Stage  Work
=====  ===============================================================
s57    input register for symbols, flags and sideband, configuration copy
s58    precode inversion, Gray decode and NRZ packing
s59    delay register, valid cleared for a block with the eye mark
s60    gating with valid and lock, ``pcs_*`` and ``out_csr_epoch``
=====  ===============================================================

Configuration
~~~~~~~~~~~~~

We keep our own copy of ``csr_lane_cfg.lane`` in an ``hrx_cfg_copy`` keyed by
``mlse_out_side_s56.epoch``. The copy starts at ``HRX_CFG_DEFAULT.lane`` with
epoch 0. In a cycle where the epoch of the block at s56 differs from the
copy's epoch, that block is decoded with ``csr_lane_cfg.lane`` of the same
cycle, and the copy takes this value and epoch at the clock edge. Otherwise the
block is decoded with the copy. Only ``mode``, ``precode`` and ``gray`` are
used. ``detect`` and ``lowconf_margin`` have no effect here, because
``hrx_mlse`` already delivers every detect setting at s56.

Symbol decode
~~~~~~~~~~~~~

Let ``p[n]`` be ``mlse_out_dec_s56[n].sym`` of the block (``n = 0`` is the
earliest symbol) and ``q`` the precode history of the block, defined below.
The previous symbol of symbol ``n`` is ``p[n-1]`` for ``n > 0`` and ``q`` for
``n = 0``.

In the PAM4 modes (``mode`` other than ``HRX_MODE_NRZ_26G``) each symbol gives
two bits:

* With ``precode`` set, ``g[n] = (p[n] + previous) mod 4``. With it clear,
  ``g[n] = p[n]``. The previous symbol is always the received (raw) symbol,
  never a decoded one.
* With ``gray`` set, the MSB is ``g[n][1]`` and the LSB is
  ``g[n][1] ^ g[n][0]``, so levels 0, 1, 2 and 3 give 00, 01, 11 and 10.
  With it clear the MSB and LSB are ``g[n][1]`` and ``g[n][0]``.
* The MSB goes to ``pcs_data[2n]`` and the LSB to ``pcs_data[2n+1]``.

In ``HRX_MODE_NRZ_26G`` the bit of symbol ``n`` is ``p[n][1]`` and goes to
``pcs_data[n]``, so level 3 gives 1 and level 0 gives 0. ``pcs_data`` bits
``SYMBOLS`` and up are zero. ``precode`` and ``gray`` are ignored in NRZ.

The low-confidence flag of symbol ``n`` is ``mlse_out_dec_s56[n].lowconf``,
and ``esign`` is not used.

Precode history
~~~~~~~~~~~~~~~

The history ``q`` is a 2-bit register that carries the last raw symbol
across the block edge. For the block at s56 in cycle ``t``:

* ``q = p[SYMBOLS-1]`` of the block that was at s56 in cycle ``t - 1`` if
  that block had ``valid`` set, whatever its mode or precode setting,
* ``q = 0`` if that block had ``valid`` clear, and
* ``q = 0`` for ``t = 0``, which is the reset value.

So after a gap in the data the first symbol is decoded as if the symbol before
it had been level 0. For example with precoding on, a valid block ending in
raw symbol 3 followed by a block starting with raw symbols 2, 1 decodes to
``g = 1, 3``.

Eye mark
~~~~~~~~

``lf_out_eye_offset_s7`` is high in a cycle whose ``pi_code`` carries a
non-zero applied eye-scan offset, and that code governs the block at s0 two
cycles later. A block's decisions also depend on its neighbours. The
detector's look-ahead reads the next block, and the FFE history and the
detector's warm-up reach ``T = ceil((HRX_MLSE_WARMUP + HRX_FFE_TAPS - 1) /
SYMBOLS)`` blocks back, which is 1 at 144 symbols and 3 at 16 symbols. We
therefore mark a block when the flag was high in any of the ``T + 2`` cycles
before it reached s0.

A ``T + 2``-bit register keeps the flag of the last ``T + 2`` cycles (reset
0). The mark of the block at s0 in cycle ``t`` is the OR of the flag in
cycles ``t - T - 2`` to ``t - 1``, which covers the codes of blocks
``t - T`` to ``t + 1``. The mark then moves one stage per cycle beside the
block, through a delay line of 58 registers up to s58 (all reset to 0). A
marked block enters s59 with its valid cleared. The precode history and ``out_csr_epoch`` still see the block as
it was, so the block after a marked run decodes with the right history.

For example, at 16 symbols (``T = 3``) a flag that is high in cycles 100 to
119 alone marks the blocks at s0 in cycles 101 to 124, and these leave the
port with ``pcs_valid`` low in cycles 161 to 184.

PCS port
~~~~~~~~

For the block at s56 in cycle ``t``, the outputs in cycle ``t + 4`` are:

* ``pcs_valid = mlse_out_side_s56.valid`` (cycle ``t``) AND NOT the block's
  eye mark AND ``seq_lane_ctrl.lock`` in cycle ``t + 3``. The mark is the OR
  of ``lf_out_eye_offset_s7`` in cycles ``t - T - 58`` to ``t - 57``. The
  lock is sampled on the edge that loads the port register, so a loss of lock
  or signal clears ``pcs_valid`` on the next block.
* ``pcs_data`` and ``pcs_lowconf`` are the decoded bits and flags when
  ``pcs_valid`` is high and zero otherwise.
* ``pcs_marker = mlse_out_side_s56.marker`` when ``pcs_valid`` is high, zero
  otherwise.
* ``out_csr_epoch = mlse_out_side_s56.epoch``, valid or not.

In cycles 0 to 3 every ``pcs_*`` output and ``out_csr_epoch`` are zero.

Symbol and flag registers in s57 to s59 have no reset. Nothing reads them
unqualified, because s60 gates them with the sideband valid, which is reset.
All sideband registers, the eye mark registers, the precode history and every
s60 register are reset to zero.

Timestamps
----------

Symbol rate
~~~~~~~~~~~

``adc_rate`` is 0 in cycle 0 and in cycle ``t + 1`` it is 1 exactly when
``csr_lane_cfg.lane.mode`` in cycle ``t`` is not ``HRX_MODE_PAM4_53G``. Like
``pi_code`` it governs the blocks on ``adc_sample`` ``D`` cycles later.

Values in effect
~~~~~~~~~~~~~~~~

We keep the last seven values of ``pi_code`` and ``adc_rate`` in delay lines
that reset to zero. Write ``P(u)`` and ``R(u)`` for ``pi_code`` and
``adc_rate`` in cycle ``u``, both taken as 0 for ``u < 0``. For the block at s0
in cycle ``t``, with ``D_t = csr_lane_cfg.ts.ts_pi_delay`` in that cycle
(0 to 7):

* the code in effect is ``c_t = P(t - D_t)``,
* the rate factor is ``k_t = 1 + R(t - D_t)``, so 1 at 53.125 GBd and 2 at
  26.5625 GBd.

With ``D_t = 0`` the code in effect is ``pi_code`` of the same cycle.

UI counter
~~~~~~~~~~

The counter ``U_t`` is the count, in 53.125 GBd UIs, of the block at s0 in
cycle ``t``. It runs in every cycle, whether ``adc_valid`` is high or not.

* Wrap: ``w_0 = 0``. For ``t > 0`` let ``d = (c_t - c_(t-1)) mod 128``. Then
  ``w_t = +1`` if ``d < 64`` and ``c_t < c_(t-1)`` (a forward wrap such as
  120 to 3), ``w_t = -1`` if ``d >= 64`` and ``c_t > c_(t-1)`` (a backward
  wrap such as 3 to 120), and ``w_t = 0`` otherwise.
* Count: ``U_0 = 0`` and ``U_t = U_(t-1) + k_(t-1) * SYMBOLS + k_t * w_t``
  modulo 2^64.

A block spans ``k * SYMBOLS`` UIs at its own rate, and a wrap is counted in
the UI of the block whose code wrapped. Sample ``i`` of the block at s0 in
cycle ``t`` is therefore sampled at ``U_t + k_t * (i + c_t / 128)`` UIs after
the reference, with ``c_0`` as the starting phase. The step is always one of
``SYMBOLS`` or ``2 * SYMBOLS`` plus one of -2, -1, 0, +1 or +2, so the counter
never goes back.

Capture
~~~~~~~

An armed flag starts at 0 after reset. The marker of the block at s0 is
combinational, ``out_tiadc_marker_s0 = armed AND adc_valid``. On each edge
the flag becomes ``csr_out_ts_arm OR (armed AND NOT adc_valid)``. An arm
therefore marks the first valid block from the next cycle on, a second arm
before that block simply keeps the flag set, and an arm in the same cycle as
a marker arms a second capture.

When the block at s0 in cycle ``t_B`` is marked, let ``m`` be
``csr_lane_cfg.ffe.main_pos`` and ``k = k_(t_B)`` in that cycle, and
``pos = SYMBOLS - m`` for ``m > 0`` and ``pos = 0`` for ``m = 0``. In cycle
``t_B + 3`` ``out_csr_ts`` shows:

================  ==============================================================
Field             Value
================  ==============================================================
``done_event``    1 in cycle ``t_B + 3`` only
``valid``         1
``ui_count``      ``U_(t_B) + k * pos`` modulo 2^64
``pi_phase``      ``c_(t_B)``
``latency_ui``    ``k * (HRX_LANE_LAT * SYMBOLS + m)``
================  ==============================================================

The values hold until the next capture. A capture already in flight when an
arm arrives still completes and updates the values, and an arm in the same
cycle as a marker starts a second capture, so both marked blocks reach the
PCS. The report stands only for the latest arm, though. ``valid`` and
``done_event`` as seen at the port are the registered flags above gated by
``NOT pending``, where ``pending`` is high while the armed flag is set or a
marked block is on its way to its report (cycles ``t_B + 1`` and
``t_B + 2``, the marker cycle ``t_B`` itself being covered by the armed
flag).
The registered ``valid`` clears on the edge after a ``csr_out_ts_arm``
pulse, but a completing capture wins over an arm in the same cycle. All
fields reset to zero.

As an example at ``SYMBOLS = 144`` in pam4_53g with ``m = 4`` and
``D = 2``, if block ``B`` has ``U = 14400`` and ``pi_code`` was 90 two cycles
earlier, the report is ``ui_count = 14540``, ``pi_phase = 90`` and
``latency_ui = 8644``. The marked symbol is symbol 0 of output block
``B + 1``, which is on the PCS port with ``pcs_marker`` in cycle
``t_B + 61``.

Verification
------------

The bound checker ``hrx_out_checker`` asserts in simulation that the sideband
and every symbol reach s60 exactly four cycles after s56, decoded as above and
in their own positions, that ``pcs_valid`` is low exactly for the blocks the eye
mark covers among the valid locked ones, that nothing but zeros leaves while ``pcs_valid`` is
low, that a marker comes only with ``adc_valid`` and completes its capture
three cycles later, that the port shows a report only when it is the latest, that ``adc_rate`` follows the mode, and that the counter
only takes the steps listed above.

The formal proof ``out_path`` (``make formal PROP=out_path``) runs on
``hrx_out`` at ``SYMBOLS = 16`` with every input free and a reset in the first
cycle. A harness beside the unit computes the decode, the UI counter and the
capture from the rules on this page, with the eye mark taken from its own
history of ``lf_out_eye_offset_s7``, and the proof shows by k-induction of
depth 8 that ``pcs_*``, ``out_csr_epoch``, ``adc_rate``, the marker and
``out_csr_ts`` always equal the harness values. This covers the two
properties asked of the output path: no symbol is lost or duplicated, and the
latency is four cycles in every mode and detect setting.

The unit test replays the reference model's vectors (``dv/tests/cases/out``)
at ``SYMBOLS = 144`` and 16 and compares every output bit in every cycle.
