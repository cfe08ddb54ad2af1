hrx_mon: lane monitor
=====================

``hrx_mon`` watches the lane without touching it. It bins the FFE output of
the early decisions into four per-level histograms, estimates the SNR from
the errors against the adapted targets, checks a PRBS pattern on the PCS
data, counts low-confidence symbols and lock-monitor errors, and counts
symbols and threshold crossings during the sequencer's eye-scan bursts. The
register file reaches it through one request port and one status port, and
the only register with extra wait states is HIST_DATA.

Cycle ``t = 0`` below is the first cycle after the lane reset (``rst_n``) is
released. Every register of the unit is reset by ``rst_n``. The histogram
RAMs have no reset and are cleared by a sweep instead. Stage names follow the
lane, so the block at s4 is the one on ``mlse_pd_dec_s4`` and the block at
the PCS port is the one on ``pcs_*``.

Ports
-----

======================  =====  ==============================  ======================================================
Port                    Dir    Type                            Use
======================  =====  ==============================  ======================================================
``clk``                 in     logic                           lane clock
``rst_n``               in     logic                           lane reset, active low
``csr_lane_cfg``        in     ``hrx_cfg_t``                   active configuration, ``mon`` and ``lane.mode`` used
``seq_lane_ctrl``       in     ``hrx_seq_ctrl_t``              ``lock`` and ``eye_active`` used
``seq_csr_status``      in     ``hrx_seq_status_t``            ``seq_state`` and ``eye_done_event`` used
``mlse_pd_side_s4``     in     ``hrx_side_t``                  sideband of the block at s4
``mlse_pd_dec_s4``      in     ``hrx_dec_t [SYMBOLS-1:0]``     early decisions, only ``sym`` is used
``mlse_lvl_y_s4``       in     ``hrx_y_t [SYMBOLS-1:0]``       FFE output of the block at s4
``lvl_csr_tbl``         in     ``hrx_lvl_tbl_t``               live targets and thresholds of ``hrx_lvl``
``lvl_adapt_err_s5``    in     11 bits x ``SYMBOLS``           error of every symbol of the block at s5
``lvl_seq_errors_s5``   in     8 bits                          large errors of the block at s5
``lvl_seq_valid_s5``    in     logic                           the block at s5 was valid
``mlse_out_dec_s56``    in     ``hrx_dec_t [SYMBOLS-1:0]``     final decisions at s56, only ``sym`` is used
``pcs_data``            in     2 x ``SYMBOLS``                 PCS data port
``pcs_lowconf``         in     ``SYMBOLS``                     PCS low-confidence flags
``pcs_valid``           in     logic                           PCS valid
``out_csr_epoch``       in     logic                           epoch of the block at the PCS port
``csr_mon_req``         in     ``hrx_mon_req_t``               commands from the register file
``mon_csr_rsp``         out    ``hrx_mon_rsp_t``               histogram read answer
``mon_csr_status``      out    ``hrx_mon_status_t``            register values and the eye-done event, registered
======================  =====  ==============================  ======================================================

The three structs are declared in ``rtl/mon/hrx_mon_pkg.sv``. The module has
one parameter, ``SYMBOLS`` (default 144).

Register-file port
~~~~~~~~~~~~~~~~~~

``csr_mon_req`` carries single-cycle commands. The write commands are high in
the cycle in which the APB write completes (``pready`` high), so their effect
is on the edge that completes the transfer, as for every other register.

====================  ======  ===============================================================
Field                 Width   Meaning
====================  ======  ===============================================================
``cnt_snapshot``      1       CNT_CTRL write with bit 0 set
``cnt_clear``         1       CNT_CTRL write with bit 1 set
``hist_clear``        1       HIST_CTRL write with bit 0 set
``hist_addr_write``   1       HIST_ADDR write
``hist_addr``         10      HIST_ADDR after the byte strobes
``hist_read``         1       HIST_DATA read request, high in the cycle after the APB accept
====================  ======  ===============================================================

``mon_csr_rsp`` has ``hist_valid`` and the 32-bit ``hist_data``.
``hist_valid`` is high for one cycle with the count, as described under
Histogram reads. ``mon_csr_status`` holds every register value and comes
from flops.

====================  ======  ===============================================================
Field                 Width   Register
====================  ======  ===============================================================
``prbs_err``          64      PRBS_ERR_LO/HI
``prbs_bits``         64      PRBS_BITS_LO/HI
``lowconf``           32      LOWCONF_COUNT
``symerr``            32      SYMERR_COUNT
``prbs_lock``         1       PRBS_STATUS bit 0
``snr``               16      SNR, signed 8.8
``eye_err``           32      EYE_ERR
``eye_count``         32      EYE_COUNT
``hist_clearing``     1       HIST_CTRL bit 0
``hist_addr``         10      HIST_ADDR
``eye_done_event``    1       one-cycle event for IRQ_STATUS.eye_done
====================  ======  ===============================================================

Configuration
-------------

The monitor keeps two copies of ``hrx_cfg_mon_t`` and ``lane.mode`` in
``hrx_cfg_copy`` instances, both starting at ``HRX_CFG_DEFAULT``.

* The s4 copy is keyed by ``mlse_pd_side_s4.epoch``. The configuration of
  the block at s4 is ``csr_lane_cfg`` of the same cycle when the block's
  epoch differs from the copy's, and the copy otherwise. The configuration of
  the block at s5 is always the copy.
* The port copy is keyed by ``out_csr_epoch`` and gives the configuration of
  the block at the PCS port in the same way.

==========================  =======  ==============================================
Field                       Copy     Use
==========================  =======  ==============================================
``mon.lvl_offset``          s4       eye-scan threshold offset
``mon.pi_offset``           s4       length of the hold after a burst
``mon.snr_window``          s4       SNR window (``W``, log2 blocks)
``lane.mode``               s4       SNR signal scale
``mon.prbs``                port     PRBS polynomial or off
``mon.prbs_raw``            port     PRBS on raw symbols
``lane.mode``               port     bits per block of the PRBS checker
==========================  =======  ==============================================

``hrx_lf`` applies ``mon.pi_offset`` to the PI code, and ``hrx_seq`` uses
``mon.eye_en``, ``mon.burst`` and ``mon.dwell``.

Qualified blocks and the eye flag
---------------------------------

The PI offset of an eye-scan burst reaches the samples seven cycles after
``eye_active`` rises (one cycle to ``pi_code``, two through the ADC and four
to s4), so we delay the sequencer's view by the same seven cycles. Three
seven-stage shift registers, reset to 0, give for the block at s4 in cycle
``t``:

* ``eye_flag = seq_lane_ctrl.eye_active`` of cycle ``t - 7``,
* ``eye_scan = (seq_csr_status.seq_state == HRX_SEQ_EYE)`` of cycle ``t - 7``,
* ``eye_done = seq_csr_status.eye_done_event`` of cycle ``t - 7``.

All three are 0 for ``t < 7``.

When a burst ends, the PI code does not jump back. It slews back at up to
``cdr.slew`` codes per cycle, so the blocks that reach s4 just after
``eye_flag`` falls were still sampled off the lock point. We therefore hold
the histograms and the SNR off for a while after every burst. The hold
counter ``h`` (7 bits, reset 0) is updated at the end of every cycle ``t``:

* if ``eye_flag`` is 1, ``h`` becomes ``|v| + 8``, where ``v`` is
  ``mon.pi_offset`` of the configuration of the block at s4 in cycle ``t``,
* otherwise, if ``h`` is not 0, it decreases by 1.

A block at s4 in cycle ``t`` is *qualified* when its ``valid`` is set,
``seq_lane_ctrl.lock`` is high in cycle ``t``, ``eye_flag`` is 0 and ``h`` is
0. Only qualified blocks go into the histograms and the SNR, so neither sees
acquisition, the offset phase of a burst or the slew back from it.

The hold allows one cycle per code of offset, not ``|v| / slew``, because
``hrx_lf`` serves tracking first and gives the offset only what is left of
the slew (``doc/units/cdr.rst``, Code generator). The offset still moves back
by at least one code per cycle, so ``|v|`` cycles cover the return at any
frequency offset, while ``|v| / slew`` can fall short by half at 200 ppm.
The 8 extra cycles cover the FFE span into the neighbouring blocks with room
to spare.

For example, with ``pi_offset = 40``, slew 8 and ``freq`` at 0, let
``eye_active`` fall in cycle ``F``. The code steps back 8 codes a cycle, and
the blocks at s4 in ``F + 7`` to ``F + 10`` were sampled 32, 24, 16 and 8
codes off. ``eye_flag`` is last set in ``F + 6``, so ``h`` is 48 in ``F + 7``
and the first block that can be qualified is the one in ``F + 55``. The hold
runs after the last burst of a scan too. A settle gap lasts ``mon.burst``
blocks, or longer while ``hrx_lf`` still holds the loop
(``doc/units/seq.rst``, Eye scan). A gap no longer than the hold gives no
qualified blocks until the scan ends. With the reset burst of 16 blocks that
is the case for every ``|pi_offset|`` of 8 or more.

Histograms
----------

There is one 256 x 32 single-port RAM (``hrx_ram_sp``) per level. Bin ``b``
of level ``a`` counts sampled symbols decided at level ``a``
(``mlse_pd_dec_s4[k].sym``) whose FFE output ``mlse_lvl_y_s4[k]`` is
``b - 128``. Counts saturate at 2^32 - 1.

A single-port RAM can do one read-modify-write every two cycles, so we take
one symbol every second cycle and let the four RAMs share that slot. The
phase of cycle ``t`` is ``t mod 2``. Even cycles are read slots and odd cycles
are write slots.

1. Sampling. At the end of every odd cycle ``t`` the sample register takes
   symbol ``k`` of the block at s4, where ``k`` is a pointer that resets to
   0 and steps to ``(k + 1) mod SYMBOLS`` at the end of every odd cycle. The
   sample is live when the block is qualified. So the ``j``-th odd cycle
   (``t = 2j + 1``) samples symbol ``j mod SYMBOLS``.
2. Read slot ``t + 1``. If the sweep runs in this cycle, nothing happens. If
   a histogram read is pending, the APB read takes the RAM and the sample is
   dropped. Otherwise a live sample reads bin ``y + 128`` of its level's RAM.
3. Write slot ``t + 2``. If the sweep runs in this cycle, nothing happens.
   Otherwise, if the sample was read in ``t + 1``, the bin is written with
   ``min(count + 1, 2^32 - 1)``.

The next read of any bin comes after this write, so a bin hit by two samples
in a row is counted twice and needs no forwarding. At most one RAM is read or
written in any cycle, and never both in one cycle.

The RAM's read data is valid only in the cycle after a read, as the PDK's
one-port macro gives it. The write slot uses the count read in the slot just
before it, and a HIST_DATA answer is taken in the cycle after its read, so
nothing relies on the output holding its value. To keep it that way, the
wrapper's behavioural array drives unknown read data after a write or an idle
cycle, which Verilator's ``--x-assign unique`` turns into a random value.
With ``HRX_RAM_MACRO`` defined, as synthesis and layout do, the wrapper
instances the ASAP7 macro ``fakeram7_256x32`` for each of the four RAMs.

Clear sweep
~~~~~~~~~~~

The sweep writes zero into bin ``n`` of all four RAMs in its ``n``-th cycle,
``n = 0 .. 255``, and takes 256 cycles. It runs in cycles 0 to 255 after the
lane reset, and it starts again from bin 0 in the cycle after the edge on
which a HIST_CTRL write with bit 0 set completes, also when a sweep is already
running. ``hist_clearing`` is high in exactly the sweep cycles (it resets to
1), and HIST_CTRL reads it as bit 0. Samples whose read or write slot falls in
a sweep cycle are lost, so the first sample that counts after a sweep is read
in the first even cycle after it.

Histogram reads
~~~~~~~~~~~~~~~

HIST_ADDR holds ``[7:0]`` the bin and ``[9:8]`` the level. It resets to 0 and
takes ``hist_addr`` on the edge where ``hist_addr_write`` is high.

A ``hist_read`` pulse makes a read pending. The pending read takes the first
read slot at or after the pulse, in which it reads the bin that HIST_ADDR
names, and ``hist_valid`` is high in the next cycle with ``hist_data`` equal
to the RAM value. The register file turns that into ``pready`` one cycle
later. The accept is the first cycle of the access phase and the request
leaves in the second, so the RAM is read in the second or third cycle and
``pready`` comes in the fourth or fifth. A histogram read therefore has three
or four wait states in all, two or three more than other registers, and
never more than four extra. The value is the count as
it stands in the read slot, which includes every sample written before it.

The register file answers a HIST_DATA read that it accepts while
``hist_clearing`` is high at once with PSLVERR and zero data and sends no
request. If the lane reset request is seen while a read waits, the register
file completes it in the next cycle with PSLVERR and zero data.

SNR estimate
------------

The estimate compares the mean squared error of the qualified symbols with
the square of half the level spacing. For the block at s5 in cycle ``t``,
with ``e_k`` the signed value of ``lvl_adapt_err_s5[k]`` (quarter LSBs),
the block's energy is ``S = sum of e_k * e_k`` over all ``SYMBOLS``
symbols. The block counts when it was qualified at s4 in cycle ``t - 1`` and
``lvl_seq_valid_s5`` is high.

Window
~~~~~~

A block counter ``n`` and an energy accumulator ``E`` (48 bits) start at 0.
They are updated at the end of cycle ``t + 3`` for the block at s5 in cycle
``t``, with ``W`` the window of that block's configuration:

* if ``seq_lane_ctrl.lock`` was low in cycle ``t - 1``, ``E`` and ``n``
  return to 0 and no window closes,
* otherwise, for a counting block with ``n + 1 >= 2^W``, the window closes
  with ``E_win = E + S`` and ``n_win = n + 1``, and ``E`` and ``n`` return to
  0,
* otherwise, for a counting block, ``E`` becomes ``E + S`` and ``n`` becomes
  ``n + 1``.

A block that counts was qualified, so lock was high for it, and the first
rule never meets a counting block. A restart, a loss of signal and a loss of
lock all take the sequencer out of its locked states, so a window never holds
blocks from both sides of one. After a MODE commit from ``pam4_53g`` to
``nrz_26g``, for example, the first NRZ window starts empty instead of
carrying PAM4 error energy.

A window of ``2^W`` blocks at 144 symbols holds 36,864 symbols at the reset
value ``W = 8``. ``E`` cannot overflow, because ``2^15 * 144 * 1023^2`` is
below 2^48.

Estimate
~~~~~~~~

For a window that closes in cycle ``c`` (the ``t + 3`` above), with the
table ``lvl_csr_tbl`` of cycle ``c`` and the mode of the closing block:

* ``D = sum over p of (target[12 + p] - target[p])``, which is 12 level
  spacings in PAM4 and 4 outer spacings in NRZ,
* ``K = 576`` in the PAM4 modes and ``K = 64`` in ``nrz_26g``, so that
  ``D^2 / K`` is the square of half the spacing between adjacent decision
  levels (``(D / 24)^2`` and ``(D / 8)^2``),
* ``num = D * D * SYMBOLS * n_win`` and ``den = K * E_win``,
* ``SNR = clamp(L(num) - L(den))`` to -32768 .. 32767, where ``L`` is the
  table logarithm below, except that ``SNR = -32768`` when ``D <= 0`` and
  ``SNR = 32767`` when ``D > 0`` and ``E_win = 0``.

The SNR register takes this value at the end of cycle ``c + 5`` and holds it
until the next window. It reads 0 until the first window after lane reset.
The field is signed 8.8 dB, so 0x1A80 is 26.5 dB.

Table logarithm
~~~~~~~~~~~~~~~

For an integer ``x >= 1``, let ``p`` be the position of its leading one
(``2^p <= x < 2^(p + 1)``) and ``f`` the eight bits that follow it, zero
filled when ``p < 8`` (``f = floor(x * 2^(8 - p)) mod 256``). Then
``L(x) = P[p] + M[f]`` with

* ``P[p] = floor(p * 2560 * log10(2) + 0.5)`` for ``p = 0 .. 63``,
* ``M[f] = floor(2560 * log10(1 + f / 256) + 0.5)`` for ``f = 0 .. 255``.

``L(x)`` is ``10 log10(x)`` in 1/256 dB, truncated to the eight mantissa
bits, so it is never more than 0.017 dB plus rounding above or below the
exact value. The SNR register is therefore within 0.05 dB
(13 LSBs) of ``10 log10(num / den)``. The two tables are generated into
``rtl/mon/hrx_mon_log_table.sv`` by ``rtl/mon/gen_hrx_mon_log_table.py``.

PRBS checker
------------

The checker runs on the block at the PCS port. Its bit stream per block is,
with ``M`` bits in time order ``x_0 .. x_{M-1}``:

=====================  =================  =======================================================
Mode and setting       ``M``              Bits
=====================  =================  =======================================================
PAM4, raw clear        ``2 * SYMBOLS``    ``x_n = pcs_data[n]``, Gray and precoding already undone
PAM4, raw set          ``2 * SYMBOLS``    ``x_{2n} = s_n[1]``, ``x_{2n+1} = s_n[0]``
``nrz_26g``            ``SYMBOLS``        ``x_n = pcs_data[n]``, raw has no effect
=====================  =================  =======================================================

``s_n`` is the raw level index of symbol ``n``, that is
``mlse_out_dec_s56[n].sym`` of the same block four cycles earlier. With raw
clear the checker sees the data as the transmitter encoded it before Gray
mapping and precoding, following LANE_CTRL. With raw set it sees the level
indices in binary, for a transmitter that sends the PRBS straight onto the
levels.

The polynomials and their recurrences are:

=======  =============  =================================================
PRBS     Polynomial     Recurrence
=======  =============  =================================================
PRBS7    x^7 + x^6 + 1  ``b_n = b_{n-6} ^ b_{n-7} ^ inv``
PRBS15   x^15+x^14+1    ``b_n = b_{n-14} ^ b_{n-15} ^ inv``
PRBS31   x^31+x^28+1    ``b_n = b_{n-28} ^ b_{n-31} ^ inv``
=======  =============  =================================================

``inv`` is 1 for an inverted pattern, which is how ITU-T O.150 sends PRBS15
and PRBS31. The checker finds the polarity by itself.

State
~~~~~

The state is ``locked``, ``inv``, a 5-bit count ``known`` of received bits
in the history (all reset to 0) and a 31-bit history ``h`` with ``h_j`` the
bit ``j + 1`` places before the block (``x_{-1-j} = h_j``). ``L`` is the
length of the polynomial (7, 15 or 31), which is also ``B`` in the
recurrence. For the block at the PCS port in cycle ``t``, in this order of
priority:

1. If ``pcs_valid`` is low, ``mon.prbs`` is off, or the block is the first
   of an epoch whose ``prbs``, ``prbs_raw`` or ``mode`` differ from the
   copy's, then ``locked`` and ``known`` become 0. Nothing is counted.
2. Else, if the block of cycle ``t - 2`` was checked while locked and had
   ``8 * errors > M``, the checker loses lock: ``locked`` becomes 0,
   ``known`` becomes ``min(M, 31)`` and ``h`` takes the received bits
   (``h_j = x_{M-1-j}``). If this block was checked while locked (case 4 in
   its own right), its errors and bits still count.
3. Else, if ``locked`` is 0, we form ``m_n = x_n ^ x_{n-A} ^ x_{n-B}`` for
   every ``n`` of the block, with the history for negative indices. If
   ``known >= L`` and all ``m_n`` are equal, ``locked`` becomes 1 and
   ``inv`` becomes ``m_0``. In any case ``h`` takes the received bits and
   ``known`` becomes ``min(known + M, 31)``. Nothing is counted.
4. Else (locked), the expected bits are ``e_{-1-j} = h_j`` and
   ``e_n = e_{n-A} ^ e_{n-B} ^ inv``. The block has
   ``errors = sum of (x_n ^ e_n)`` and ``M`` bits, and ``h`` takes the
   expected bits (``h_j = e_{M-1-j}``). ``known`` keeps its value.

The errors of a block count whenever it was checked while locked, also in a
cycle where case 2 drops the lock. Because the expected bits run free once
locked, a single wrong bit is counted once. In the history updates,
``x_{M-1-j}`` and ``e_{M-1-j}`` with a negative index are old history bits,
which matters only when a block is shorter than 31 bits (PRBS31 in
``nrz_26g`` at 16 symbols).

The test of case 3 uses only ``h_0`` to ``h_{L-1}``, and ``known >= L``
makes sure that all of them were received since the last reset, case 1 or
lost lock. Without it, a
16-bit block would be tested against 15 bits left over from before a
``pcs_valid`` gap, and a lock on those bits would count about half of all bits
as errors until case 2 dropped it. The checker locks on the first block
that passes the test with ``known >= L``. Every block holds ``M >= L`` bits
except for PRBS31 in ``nrz_26g`` at 16 symbols, so a clean pattern locks on
its second valid block after a reset, a gap or a lost lock. In that one case
``known`` goes 0, 16, 31 and the lock comes on the third. The first block
that is counted is the one after the lock.

PRBS_STATUS bit 0 is ``locked``.

Counters
--------

Each counter has a live value and a snapshot register. Both saturate at all
ones and never wrap.

================  ======  =======================================================  ====================
Counter           Width   Adds, per block                                          Block at cycle ``t``
================  ======  =======================================================  ====================
PRBS_ERR          64      ``errors`` of a block checked while locked               PCS port, ``t + 2``
PRBS_BITS         64      ``M`` of a block checked while locked                    PCS port, ``t + 2``
LOWCONF_COUNT     32      number of ``pcs_lowconf`` bits set                       PCS port, ``t + 2``
SYMERR_COUNT      32      ``lvl_seq_errors_s5`` when ``lvl_seq_valid_s5`` is high  s5, ``t``
================  ======  =======================================================  ====================

The last column gives the edge (end of that cycle) on which the block's
amount is added to the live value. On the edge that ends cycle ``s`` with
``cnt_snapshot`` high, every snapshot register takes the live value of cycle
``s``, which excludes the amounts added on that edge. With ``cnt_clear``
high, the live value becomes the amount added on that edge instead of its sum
with the old value. A snapshot and a clear in one write therefore split the
stream without losing or repeating a block. The registers read only the
snapshots. A clear does not change them.

Mapped as one 64-bit add with its saturation, the PRBS counters missed the
clock by 222 ps at the slow corner. ``hrx_mon_counter`` therefore adds the
block's amount to the low bits only, as many as the amount has, and steps
each byte above them by one at most. Every byte has a registered flag that
says it is all ones, and the carry into a byte is the low carry and the flags
of all bytes below it. The carry out of the top byte is the saturation. The
flags load every cycle from the value the count will hold, not only when the
count changes, so after one cycle they agree with the count from any state
and the k-induction of ``dv/formal/mon_counters.sby`` still holds.

Eye scan
--------

``mon.lvl_offset`` (``v``, signed FFE output LSBs) moves the thresholds of
a second slicer that runs beside the early decisions. For symbol ``k`` of the
block at s4 in cycle ``t``:

* ``q_k`` is the previous early decision, ``d_{k-1}`` for ``k > 0`` and,
  for ``k = 0``, the last decision of the block at s4 in cycle ``t - 1``
  (0 at ``t = 0``),
* ``d'_k`` is the number of ``j = 0, 1, 2`` with
  ``4 * y_k >= thr[3 q_k + j] + 4 * v``, using ``lvl_csr_tbl`` of cycle ``t``,
* the symbol is an eye error when ``d'_k != d_k``.

So an error is a symbol whose sample lies between a threshold and the same
threshold moved by ``v``. With ``v = 0`` and the eye open the count is zero
apart from the one-cycle age of the table, so horizontal scans need a
non-zero level offset. In ``nrz_26g`` the three thresholds are equal and the
second slicer gives 0 or 3 only.

A block at s4 is counted when its ``valid`` and ``eye_flag`` are set. It adds
its eye errors to the error accumulator and ``SYMBOLS`` to the symbol
accumulator on the edge at the end of cycle ``t + 3``. On that edge, with the
``eye_scan`` and ``eye_done`` that travel with the block:

* with ``eye_done`` high, EYE_ERR and EYE_COUNT take the accumulators and
  ``eye_done_event`` is high in cycle ``t + 3`` (so IRQ_STATUS.eye_done sets
  on the same edge),
* with ``eye_scan`` low, both accumulators return to 0, otherwise they add
  the block's amounts. Both saturate at 2^32 - 1.

The sequencer raises its own ``eye_done_event`` in the first cycle ``E`` of
``LOCKED`` after a completed scan. The registers and the interrupt follow on
the edge at the end of cycle ``E + 10``. Every counted block of the scan is in
them, because the last burst ends at least one gap cycle before ``E``. A
scan that ends early (loss of signal, restart, or ``eye_en`` committed to 0)
leaves EYE_ERR and EYE_COUNT unchanged and raises no event.

The first blocks of a burst are sampled while the PI code is still moving,
at ``slew`` codes per cycle. Firmware should make the burst several times
``|pi_offset| / slew`` long.

Pipeline
--------

Every per-block sum goes through the same registered tree: popcounts or sums
of groups of 16 symbols in the first stage, and the sum of the groups in the
second. The depth does not depend on ``SYMBOLS``.

============  =======================================================================
Stage         Work
============  =======================================================================
s4            second slicer compare (registered eye-error bits), sample register
s5            squares of the errors (registered)
tree 1, 2     group sums, block sum
accumulate    counters, windows and eye accumulators
SNR 1 to 5    window result, products, leading-one and mantissa, tables, difference
============  =======================================================================

The PRBS checker computes each expected bit straight from the history as a
parity of history bits, with masks worked out at elaboration, so no chain of
XORs runs through the block.

Mapped on its own at full size with ``make synth UNIT=mon`` (ASAP7 RVT, slow
corner, 2,604 ps, before placement), the unit has 129,908 standard cells
and the four histogram RAMs as ``fakeram7_256x32`` macros, 17,861 um2 in
all. It meets setup with +404 ps. With the RAMs as flops it had 274,792
cells. The worst path is the product of the SNR's second stage, from
``symbols_q`` to ``ratio_q``.

Reset
-----

At reset every counter, snapshot, accumulator and EYE register is 0,
SNR is 0, the checker is unlocked with ``known`` 0, the hold counter ``h`` is
0, HIST_ADDR is 0, and the sweep starts in cycle 0.

Checks
------

``hrx_mon_checker`` is bound into every ``hrx_mon`` in simulation. It
asserts:

* every live counter takes exactly the saturating sum of its value and the
  block's amount (a clear keeps that edge's amount), a snapshot takes the
  live value of its request cycle, the eye accumulators restart, add and
  hold as their tags from the sequencer say, and every histogram write
  outside the sweep stores the bin's count plus one, saturating at
  2^32 - 1, so nothing wraps,
* the snapshot registers change only on a snapshot request,
* a block at s4 is taken exactly when it is valid, lock is high, the eye flag
  is 0 and at least ``|v| + 9`` cycles have passed since the eye flag was
  last set, with ``v`` of that cycle,
* the PRBS checker locks only with ``known >= L``, and a block that is not
  checked (case 1) leaves it unlocked with ``known`` 0,
* the SNR window is empty after an update whose block was not under lock,
* no cycle has one RAM read while another is written, at most one RAM is
  enabled outside the sweep, and the sweep writes all four and nothing else,
* a histogram read is answered at most two cycles after its request, only
  for a read that took the RAM, never right after a sweep cycle, and
  ``hist_data`` is zero without ``hist_valid``.

``hrx_csr_checker`` adds that a HIST_DATA read has at most four extra wait
states and that one accepted during the sweep completes with the usual one
wait state, PSLVERR and zero data.
