hrx_ffe: feed-forward equalizer
===============================

``hrx_ffe`` is a 24-tap FFE that produces ``SYMBOLS`` outputs per clock.
Every output symbol has its own slice (``hrx_ffe_slice``) that forms 24
products of a 7-bit sample and a 9-bit tap and reduces them in one
carry-save tree that ends in the s2 registers. Stage s3 adds the pair, and
rounds and saturates the sum to 8 bits. The main tap and the first precursor
come from the configuration, and the other taps come from a coefficient
bank.

Cycle ``t = 0`` is the first cycle after ``rst_n`` is released. Every
register, the data registers included, is reset asynchronously by ``rst_n``.

=============  =======  ==========================================================
Parameter      Default  Use
=============  =======  ==========================================================
``SYMBOLS``    144      symbols per block (16 in the reduced build)
``TAP_GROUP``  12       slices per copy of the tap word (see Tap timing)
=============  =======  ==========================================================

Ports
-----

=======================  =====  ==================================  ===================================================
Port                     Dir    Type                                Use
=======================  =====  ==================================  ===================================================
``clk``                  in     logic                               lane clock
``rst_n``                in     logic                               lane reset, active low
``tiadc_ffe_sample_s1``  in     ``hrx_sample_t [SYMBOLS-1:0]``      block at s1, element 0 earliest
``tiadc_ffe_side_s1``    in     ``hrx_side_t``                      sideband of the block at s1
``top_ffe_epoch_s0``     in     logic                               epoch of the block at s0, at s1 in the next cycle
``csr_lane_cfg``         in     ``hrx_cfg_t``                       active configuration, ``ffe``, ``lane.mode`` and ``adapt.ffe_en`` used
``adapt_ffe_bank``       in     ``hrx_tap_t [HRX_FFE_TAPS-1:0]``    new free taps, valid with ``adapt_ffe_swap``
``adapt_ffe_swap``       in     logic                               load ``adapt_ffe_bank`` and swap it in
``seq_lane_reload``      in     logic                               reload the bank with the start taps (``hrx_seq``)
``ffe_mlse_y_s3``        out    ``hrx_y_t [SYMBOLS-1:0]``           equalized block, registered
``ffe_mlse_side_s2``     out    ``hrx_side_t``                      sideband of the block at s2, registered
``ffe_mlse_side_s3``     out    ``hrx_side_t``                      sideband of the output block, registered
``ffe_csr_taps``         out    ``hrx_tap_t [HRX_FFE_TAPS-1:0]``    taps as applied, for FFE_TAP_LIVE, registered
=======================  =====  ==================================  ===================================================

Arithmetic
----------

Let ``x[k]`` be the stream of s1 samples, with ``k = 0 .. SYMBOLS-1`` the
samples of the block now at s1 and negative ``k`` the samples of earlier
blocks (``x[-1]`` is the last sample of the previous block). Output symbol
``n`` of the block is::

    s[n] = c[0] * x[n] + c[1] * x[n-1] + ... + c[23] * x[n-23] + 32
    y[n] = clip(s[n] >> 6, -128, 127)          # >> is arithmetic (floor)

Tap ``j`` multiplies the sample ``j`` UIs older than the newest sample of the
window, and ``c[j] / 128`` is the coefficient. The sum is exact: a product
fits 16 bits signed and the sum of 24 of them plus the rounding constant fits
the 21 bits of ``HRX_FFE_SUM_W``. ``y`` is therefore the sum divided by 64,
rounded half up and saturated. With a single main tap of 128 the output is
twice the input sample.

The 23 samples before the current block are kept in a history register that
is updated every cycle, whatever ``valid`` says, and is 0 after reset. In
the reduced build (16 symbols) the window reaches two blocks back.

With main position ``m``, the tap at ``j = m`` is the main cursor, so output
symbol ``n`` is the equalized value of sample ``n - m``. The first ``m``
output symbols belong to the last ``m`` samples of the previous block, and
no extra cycle is spent because that block is already in the history.

Taps
----

The taps applied to a block are::

    c[m]     = ffe.main_tap
    c[m - 1] = ffe.pre1_tap            # only when m > 0
    c[j]     = active bank entry j     # every other j

``m``, ``main_tap`` and ``pre1_tap`` are the block's configuration (see
Configuration). The bank entries at ``m`` and ``m - 1`` are ignored.

The bank has an active and a staged copy of 24 taps. The adaptation engine
writes the staged copy, and the registers overwrite both only on a reload,
so adapted taps survive ordinary commits. A reload loads the start taps of
the incoming configuration, and both copies reset to the start taps of
``HRX_CFG_DEFAULT``.

The start taps are normally ``ffe.tap`` (FFE_TAP) as programmed. When FFE
adaptation is on (``adapt.ffe_en``), every free entry of ``ffe.tap`` is zero
(the entries at ``m`` and ``m - 1`` do not count) and ``m`` is at most 22,
they are a preset instead, zero except for the first post-cursor taps. With
``v = main_tap``::

    c[m + 1] = -floor(v / 2)       # pam4_53g
    c[m + 2] =  floor(v / 8)       # pam4_53g, when m + 2 <= 23
    c[m + 3] = -floor(v / 8)       # pam4_53g, when m + 3 <= 23
    c[m + 1] = -floor(v / 8)       # pam4_26g and nrz_26g

On a long reach the first post-cursor after a bare main tap is about half the
cursor at 53.125 GBd, which closes the early DFE's eye before the targets
carry it, and decision-directed LMS then hardly moves. The preset is the
start of the zero-forcing series of such a response, ``1 - D/2 + D^2/8 -
D^3/8``, so a lane brought up with only FFE_MAIN programmed starts adapting
from an open eye. For example, with the reset value of FFE_MAIN (128 at
position 4) the start taps are -64, 16 and -16 at taps 5, 6 and 7 and zero
elsewhere, and after FFE_MAIN is written with 199 they are -99, 24 and -24.

The preset also sets how well the clock recovery acquires. In the ``FREQ``
gear of ``pam4_53g`` the loop filter kicks the phase a quarter UI later
after 64 blocks without a lobe, in lock too, and its frequency detector
reads the lobes of the detector S-curve (``doc/units/cdr.rst``). With a
bare main tap the kick
leaves the lock basin of the S-curve on every reach of the model, and on
the long reach the S-curve also has stable false zeros near half a UI,
where the lane sits until the climb times out. A first post-cursor tap of
about half the main tap keeps the kick inside the basin on all three
reaches, which a smaller fraction such as 3/8 does not on the long one.
That tap alone leaves the long reach acquiring 200 ppm poorly at 144
symbols, and the two further taps of the series are there to avoid it
(``long_bringup`` in ``doc/verification.rst``). On the short reach the preset over-equalizes and
the loop settles early of the cursor, so firmware for short reaches should
program FFE_TAP. The 26.5625 GBd channels have a much smaller first
post-cursor, hence the smaller preset there.

``hrx_pkg::hrx_ffe_start_taps`` computes the start taps, and ``hrx_adapt``
uses the same function.

A cycle in which the block at s1 starts a new epoch is a reload cycle when
the commit restarts the lane (``hrx_cfg_restarts`` of the previous epoch's
and the incoming configuration), when the incoming ``adapt.ffe_en`` is 0, or
when the start taps of the incoming configuration differ in any entry from
those of the previous epoch. A new main tap value therefore reloads the
preset while the preset is in use, and a change from the preset to
programmed taps (or back) reloads too. We keep ``lane.mode``,
``ffe.main_pos`` and the start taps of the previous epoch in a second
``hrx_cfg_copy`` for this test.

* In a reload cycle the block uses the incoming start taps as its bank. At
  the end of that cycle the active and the staged copies load them, and a
  swap that is pending or requested in that cycle is dropped, so the
  registers win over the engine.
* Otherwise, in a cycle with ``seq_lane_reload`` high, the block at s1 still
  uses the active copy, and at the end of the cycle both copies load the
  start taps of that block's configuration (the incoming ones when it opens
  an epoch, else those of the previous epoch's copy). A swap that is pending
  or requested in that cycle is dropped. The sequencer raises the reload in
  ``FREQ`` after a fall, so the next block runs on the start taps, as after a
  MODE commit.
* Otherwise, ``adapt_ffe_swap`` high in cycle ``t`` loads ``adapt_ffe_bank``
  into the staged copy at the end of cycle ``t``. The active copy takes the
  staged copy at the end of cycle ``t + 1``, so the block at s1 in cycle
  ``t + 2`` is the first to use it. A second swap in cycle ``t + 1`` is
  staged as usual and lands one cycle later. A new epoch without a reload
  changes nothing here.

``ffe_csr_taps`` in cycle ``t + 1`` holds the 24 taps ``c[j]`` that were
applied to the block at s1 in cycle ``t``, that is the block now at s2. After
reset it holds the taps of ``HRX_CFG_DEFAULT`` with its start taps (128 at
position 4, -64, 16 and -16 at positions 5, 6 and 7, zero elsewhere).

Timing and sideband
-------------------

The block at s1 in cycle ``t`` gives its output on ``ffe_mlse_y_s3`` in cycle
``t + 2``. The sideband goes with it, so ``ffe_mlse_side_s3`` in cycle
``t + 2`` is ``tiadc_ffe_side_s1`` of cycle ``t`` with one change: for
``m > 0`` the marker is the one of the block at s1 in cycle ``t - 1``,
because the marked sample (sample ``SYMBOLS - m`` of that block) becomes
symbol 0 of the next output block. For ``m = 0`` the marker stays with its
block. The previous marker is 0 in cycle 0. Valid, epoch and detect are
those of the block at s1 in cycle ``t``.

``ffe_mlse_side_s2`` is the register that feeds ``ffe_mlse_side_s3``, so in
cycle ``t + 1`` it holds the sideband that ``ffe_mlse_side_s3`` gives in
cycle ``t + 2``. The early DFE uses it to select its own per-block words a
cycle ahead.

Configuration
-------------

We keep a copy of ``main_pos``, ``main_tap`` and ``pre1_tap`` in an
``hrx_cfg_copy`` keyed by ``tiadc_ffe_side_s1.epoch``. The copy starts at
``HRX_CFG_DEFAULT.ffe`` with epoch 0. In a cycle in which the block at s1
carries an epoch different from the copy's, that block's configuration is
``csr_lane_cfg.ffe`` of that same cycle, and the copy loads it at the end of
the cycle. Otherwise the block's configuration is the copy. A block and its
taps therefore always belong to one epoch.

The unit relies on two properties of its inputs. The first is that
``top_ffe_epoch_s0`` in cycle ``t`` equals ``tiadc_ffe_side_s1.epoch`` in
cycle ``t + 1``. In the lane both come from the same s0 sideband, one of them
through the TI-ADC's s1 register. The second is that ``csr_lane_cfg`` does not
change on the edge at the start of a cycle in which the block at s1 opens an
epoch. The register file guarantees the second, because a commit loads the active
bank together with the new epoch at s0, one cycle before that block reaches
s1, and no further commit loads while one is in flight (``HRX_LANE_LAT``
cycles). A testbench that drives the unit alone must keep it too, and the
block at s1 in cycle 0 must not open an epoch. The reason is timing: the taps
of such a block are formed from ``csr_lane_cfg`` a cycle early (see Tap
timing).

========================  ======================================================
Field                     Use
========================  ======================================================
``ffe.main_pos``          main position ``m``, 0 to 23
``ffe.main_tap``          tap value at ``m``
``ffe.pre1_tap``          tap value at ``m - 1``, unused for ``m = 0``
``ffe.tap``               start taps, loaded into the bank on a reload
========================  ======================================================

The register file refuses a ``main_pos`` above 23. Should one arrive anyway,
the rules above still hold as written, so no tap takes ``main_tap`` and only
``m = 24`` puts ``pre1_tap`` at tap 23.

Tap timing
----------

The placed taps of a block fan out to ``24 * SYMBOLS`` multipliers, 3,456 in
the full build, over a grid of slices about 0.9 mm wide in layout, so they
must come straight from registers near the slices. We therefore select the
tap word of a block while it is at s0 and register it at the edge that
brings the block to s1. The register is replicated, one copy for every
``TAP_GROUP`` slices (slice ``n`` reads copy ``n / TAP_GROUP``), so each copy
drives only its own group and the broadcast to the slices has a whole
cycle. The default of 12 is two adjacent columns of six slices in the
layout's grid (see FFE placement in ``doc/synthesis.rst``), which gives 12
copies at full size and 2 at 16 symbols. The copies carry the ``keep``
attribute, because synthesis would otherwise merge identical registers.

In every cycle we form two candidate tap sets for the block at s0. One
assumes that the block continues the epoch (the configuration copy and the
bank as it will be after this edge). The other assumes that it opens an
epoch (``csr_lane_cfg.ffe`` and, if the reload test passes against the
configuration copies as they will be, the start taps of ``csr_lane_cfg`` as the bank). The
block opens an epoch exactly when ``top_ffe_epoch_s0`` differs from
``tiadc_ffe_side_s1.epoch``, because after every edge the configuration copy
holds the epoch of the block that was at s1. That compare selects the
candidate, and every copy registers the result. The two properties in
Configuration make the result the same as forming the taps at s1 from the
rules in Taps and Configuration. A swap that lands on the next block, the
sequencer's reload and a commit that reloads the bank are already in the
candidates, because they use the bank as it will be after the edge. No
stage of latency is added, and ``ffe_csr_taps`` registers copy 0.

Timed with ``make synth UNIT="ffe_slice ffe"`` before placement
(``doc/synthesis.rst``), the select leaves +1,208 ps into the copies and a
copy +798 ps into its slices, and a slice on its own leaves +952 ps from its
tap inputs to the s2 registers.

Slice structure
---------------

``hrx_ffe_slice`` computes one output symbol and contains both register
stages, so one slice can be synthesized and laid out alone. Stage s2 forms
the 24 products and reduces them, with the rounding constant, to a
carry-save pair of ``HRX_FFE_SUM_W`` bits in a tree of 3:2 compressors.
Stage s3 adds the pair, takes bits 20 to 6 and saturates. The sum is kept
modulo ``2**21``, which is exact because the true sum fits.

Unit test vectors
-----------------

Row ``t`` of a vector file holds the inputs during cycle ``t`` and the
outputs seen in that cycle, with row 0 the first cycle after reset release.
Every output is registered, so row 0 holds the reset values. The
``top_ffe_epoch_s0`` of row ``t`` is the epoch of the block in row ``t + 1``,
as the lane gives it.
