hrx_tiadc: TI-ADC correction
============================

``hrx_tiadc`` takes the block on ``adc_sample`` straight from the port,
corrects every sample for the offset and gain of its slice and registers the
result at s1. Beside the data path we gather per-slice statistics over
windows of blocks and run three slow integrators per slice (offset, gain and
skew). Gain and skew come from the s1 samples. The offset of each slice
against the others comes from the errors of the early decisions against
their targets, which ``hrx_lvl`` hands back four cycles later, so the data
pattern cannot bias it. The offset common to all slices comes from the mean
of all s1 samples, because the branch targets absorb a common shift of the
decisions and would leave it out of the errors. The integer part
of each integrator drives the slice's analog trim, and what the trim cannot
carry is applied digitally by the correction.

Cycle ``t = 0`` is the first cycle after ``rst_n`` is released. Every
register, the data registers included, is reset asynchronously by ``rst_n``.

Ports
-----

=======================  ===  ======================================  =========================================================
Port                     Dir  Type                                    Use
=======================  ===  ======================================  =========================================================
``clk``                  in   logic                                   lane clock
``rst_n``                in   logic                                   lane reset, active low
``adc_sample``           in   ``hrx_sample_t [SYMBOLS-1:0]``          block at s0, element 0 earliest
``top_tiadc_side_s0``    in   ``hrx_side_t``                          sideband of the block at s0
``csr_lane_cfg``         in   ``hrx_cfg_t``                           active configuration, ``adapt`` and ``ffe.main_pos`` used
``seq_lane_ctrl``        in   ``hrx_seq_ctrl_t``                      only ``tiadc_adapt`` is used
``lvl_tiadc_err_s5``     in   ``logic [SYMBOLS-1:0][HRX_ERR_W-1:0]``  error ``e_k`` of every symbol of the block at s5
``tiadc_ffe_sample_s1``  out  ``hrx_sample_t [SYMBOLS-1:0]``          corrected block, registered
``tiadc_ffe_side_s1``    out  ``hrx_side_t``                          sideband, registered
``trim_offset``          out  ``hrx_trim_code_t [ADC_SLICES-1:0]``    analog offset trims, registered
``trim_gain``            out  ``hrx_trim_code_t [ADC_SLICES-1:0]``    analog gain trims, registered
``trim_skew``            out  ``hrx_trim_code_t [ADC_SLICES-1:0]``    analog skew trims, registered
``tiadc_csr_trim``       out  ``hrx_trim_t [ADC_SLICES-1:0]``         the same trims for TRIM_LIVE
=======================  ===  ======================================  =========================================================

``SYMBOLS`` must be a multiple of ``ADC_SLICES``. Sample ``i`` of a block
belongs to slice ``s = i mod ADC_SLICES``, and each slice has
``N = SYMBOLS / ADC_SLICES`` samples per block (3 in the full build, 1 in the
reduced one).

Analog trims
------------

The trims act on the ADC as follows, and the testbench's ADC model applies
exactly this.

===============  ===========================================================
Output           Effect of code ``k`` on its slice
===============  ===========================================================
``trim_offset``  ``k/4`` ADC LSB is subtracted from the slice's samples
``trim_gain``    the slice's samples are scaled by ``1 - k/256``
``trim_skew``    the slice's sampling instant moves earlier by ``k/1024`` UI
===============  ===========================================================

The gain is applied before the offset. A trim registered in cycle ``c``
governs the samples delivered from cycle ``c + D`` on, as for ``pi_code``.
Codes are 6-bit two's complement, so each trim spans -32 to +31 steps.

Integrators
-----------

Each slice ``s`` has three integrators ``O[s]``, ``G[s]`` and ``K[s]``, all in
the same format. An integrator is 19 bits signed with 12 fraction bits, and
its value ``I / 4096`` counts trim steps (quarter LSB for offset, 1/256 for
gain and 1/1024 UI for skew). It spans -64.0 to +63.99976 steps and
saturates at ``-2**18`` and ``2**18 - 1``. It never wraps. All integrators
reset to 0.

The trim is the integer part of the integrator, clipped to the code range::

    trim = clip(I >> 12, -32, 31)          # >> is arithmetic (floor)

The digital residual is what the trim leaves over, in sixteenths of a step::

    res = (I - trim * 4096) >> 8           # floor, range -512 .. 527

While the integrator stays inside the trim range the residual is its
fraction (0 to 15). Note that a fraction alone moves a 7-bit sample by less
than half an LSB, so it never changes the rounded output. The digital path
matters once the integrator runs past the analog range. An offset integrator
at +40.0 steps, for example, drives ``trim_offset = 31`` and leaves
``res = 144`` (nine steps, 2.25 LSB), which the correction subtracts.

The trim outputs, ``tiadc_csr_trim`` and the residuals used by the correction
are registered and always equal the functions above of the current
integrators. They change on the same edge as the integrators.

Correction (s0 to s1)
---------------------

For sample ``x`` of slice ``s`` (7-bit signed), with ``rg = res(G[s])`` and
``ro = res(O[s])`` current in that cycle::

    acc = x * 4096 - x * rg - ro * 64 + 2048
    y   = clip(acc >> 12, -64, 63)

``acc`` is exact (it fits 21 bits signed), and ``>>`` is the arithmetic
shift, so ``y`` is the corrected value rounded half up and saturated. The
gain residual scales by ``1 - rg/4096`` and the offset residual subtracts
``ro/64`` LSB, which matches the trim contract one step at a time. The block
on ``adc_sample`` in cycle ``t`` is on ``tiadc_ffe_sample_s1`` in cycle
``t + 1``.

The s1 sideband is ``top_tiadc_side_s0`` of the previous cycle, unchanged.
The sideband and the samples are registered every cycle, whatever ``valid``
says, and read 0 in cycle 0.

Statistics
----------

The gain and skew statistics are taken on the corrected samples ``y`` at s1.
For a block at s1 and each slice ``s``, over the ``N`` samples ``i`` of that
slice:

============  ==============================================================
Sum           Definition
============  ==============================================================
``m[s]``      sum of ``abs(y[i])``
``c[s]``      sum of ``y[i-1] * y[i]``
``y``         sum of all ``SYMBOLS`` samples of the block, every slice
============  ==============================================================

For ``i = 0`` the neighbour ``y[-1]`` is sample ``SYMBOLS - 1`` of the block
that was at s1 in the previous cycle (whatever its ``valid``), and 0 in
cycle 0. ``c[s]`` is therefore the correlation between slice ``s - 1`` and
slice ``s`` (slice ``ADC_SLICES - 1`` and slice 0 for ``s = 0``).

The offset statistic is taken on the errors of the same block. The block
that is at s1 in cycle ``t`` is at s5 in cycle ``t + 4``, and
``lvl_tiadc_err_s5[k]`` then holds its error ``e_k``, the signed 11-bit
error of early decision ``k`` against its branch target in quarter LSBs of
the FFE output (hrx_lvl: levels and branch targets, Errors at s5). Output
symbol ``k`` of the FFE is the equalized value of sample ``k - m``, where
``m`` is ``ffe.main_pos``, so we charge ``e_k`` to the slice of that sample,
``(k - m) mod ADC_SLICES``. With ``m`` from the block's configuration at s1
(see Configuration), the block sum of slice ``s`` is::

    b[s] = sum of e[((s + m) mod ADC_SLICES) + r * ADC_SLICES]   for r = 0 .. N-1

``e`` is taken as it stands in cycle ``t + 4``, whatever it holds.

A window is 16 blocks that are valid at s1. Blocks with ``valid`` low are
skipped, neither summed nor counted, and their errors are skipped with them.
The window sums are ``M[s]``, ``C[s]``, ``Y`` and ``E[s]`` (the sum of
``b[s]``), all over the same 16 blocks. The window counter and the sums restart at 0
after every window and after reset.

Updates
-------

When a window closes, the errors are::

    eo[s] = E[s] * 2**9 + floor((Y * 2**8 - (E[0] + ... + E[ADC_SLICES-1]) * 2**5) * R / 2**12)
    eg[s] = ADC_SLICES * M[s] - (M[0] + ... + M[ADC_SLICES-1])
    ek[s] = C[(s + 1) mod ADC_SLICES] - C[s]

with ``R = round(2**16 / ADC_SLICES)``, which is 4096 at 16 slices and 1365
at 48. The second term of ``eo`` is the same for every slice. It takes out
the mean of the slices' error terms and puts in the mean sample, both in
sixteenths of an integrator step before the step-size shift. At 48 slices
``R`` is 0.02 % short of ``2**16 / 48``, so that part of the common error
stays in the trims, which is negligible.

A positive ``eo`` means the slice reads high. A positive ``eg`` means its
magnitude is above the average of all slices. A positive ``ek`` means the
slice correlates better with its later neighbour than with its earlier one,
so it samples late. In each case the integrator goes up, and the trim then
subtracts, scales down or samples earlier. ``eg`` and ``ek`` sum to zero
over the slices, so the common gain and the common phase are left to the
FFE and the clock recovery.

The increments, with ``mu = ADAPT_MU.mu_tiadc`` and ``mus = ADAPT_MU.mu_skew``
and ``L = ceil(log2(ADC_SLICES))`` (6 in the full build, 4 in the reduced
one), are::

    dO[s] = floor(eo[s] * 2**(-4 - mu))
    dG[s] = floor(eg[s] * 2**(12 - 2 - L - mu))
    dK[s] = floor(ek[s] * 2**(12 - 8 - mus))

computed exactly (a left shift when the exponent is positive, an arithmetic
right shift otherwise). Each integrator then takes
``clip(I + dI, -2**18, 2**18 - 1)``. Because the sums grow with the window,
the gain per sample is the same in both builds, and the full build converges
in a third of the blocks. A slice offset of 1 LSB moves the FFE output by
``2 * F`` LSB, where ``F`` is the FFE gain seen by that offset (1 for a bare
main tap of 128), so ``e`` moves by ``8 * F`` quarter LSBs. The error term is therefore
scaled by 2**5 and the sample term by 2**8, which gives the differential
offsets (for a bare main tap) and the common offset the same gain per
sample, that of a sample mean. At the default ``mu_tiadc`` of 10 an offset
therefore decays by ``1/e`` in ``4096 / N`` windows, which is 65,536 blocks
at 16 symbols and 21,845 at 144.

Why the offset error is unbiased
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A sample mean per slice is biased by any pattern whose symbols are not
balanced within each slice. Precoded PRBS7 with Gray coding, for example,
has an even period of 254 symbols, so each slice sees symbols of one
parity only, and with levels at -3, -1, 1 and 3 the level means of the two
parities are about +0.23 and -0.24. With decisions, the data only chooses
which branch each symbol falls on. Once the targets fit, every branch's error has
zero mean, so ``E[s]`` is zero whatever the mix of branches in the slice,
and only the slice's own offset is left in it. What the targets do not
model, the residual ISI beyond the first post-cursor, can still carry a
small part of the pattern, and the FFE adaptation drives that towards zero.

The FFE mixes slices, because an offset ``o`` on slice ``s'`` reaches output
``k`` through tap ``j`` whenever ``(k - j) mod ADC_SLICES = s'``. Charged as
above, a pattern ``o[s']`` of offsets is seen by the integrators through a
circular convolution whose response at the ``n``-th slice frequency is::

    F(n) = sum over j of (c[j] / 128) * exp(-2i * pi * n * (j - m) / ADC_SLICES)

The loop converges for every pattern of slice offsets as long as the real
part of ``F(n)`` stays positive at every ``n``, which holds wherever the
main tap dominates the equalizer. The table gives the smallest real part over all
``n`` and the largest phase of ``F`` for the model's taps of each reach, over
every main position, at 16 and at 48 slices alike. The smallest real part
falls at ``n = 0``, the DC gain of the FFE. Note that the integrators only
see ``F(n)`` at ``n`` other than 0, because the common pattern is taken from
the samples (below) with a gain of exactly 1, so the table is a lower bound.

=============================  ===============  =============
Taps                           Smallest Re F    Largest phase
=============================  ===============  =============
short, 53.125 GBd              0.76             14 degrees
mid, 53.125 GBd                0.72             25 degrees
long, 53.125 GBd               0.70             29 degrees
short, 26.5625 GBd             0.79             6 degrees
mid, 26.5625 GBd               0.79             14 degrees
long, 26.5625 GBd              0.73             24 degrees
pam4_53g preset, FFE_MAIN 128  0.50             27 degrees
=============================  ===============  =============

The common offset of all slices cannot be taken from the errors, because
the branch targets absorb a common shift of the FFE output and step far
faster than the trims. We subtract the mean error over the slices and take
the common part from the mean sample ``Y`` instead, which the targets
cannot touch. ``Y`` is zero for data that is balanced over the block, so
each slice's trim cancels that slice's own offset, common part included,
and the targets then settle on the true levels. The pattern can only bias
``Y`` through its mean over all slices. For precoded, Gray-coded PRBS7
that mean is -0.008 on the same scale, against +0.23 and -0.24 for the
two parities, so a sample-mean loop per slice would see 30
times the bias.

Before the targets fit, in PHASE, any mismatch between the reset targets
and the real levels still lets the pattern into ``E[s]``. That bias lasts
only until ADAPT_LVL has brought the targets in, and the same loop then
removes it.

The gain and skew errors still come from the s1 statistics and are not
decision directed. For precoded, Gray-coded PRBS7 the mean magnitude
differs between the parities by about 0.8 % and the neighbour correlation
by about 0.7 % of the mean square level, so those estimates carry a small
part of the pattern.

An integrator is frozen (its increment is forced to 0) unless its enable is
set: ``tiadc_offset_en`` for ``O``, ``tiadc_gain_en`` for ``G`` and
``tiadc_skew_en`` for ``K``, each together with
``seq_lane_ctrl.tiadc_adapt``. Windows run on while frozen. Commits never
reload the integrators, only ``rst_n`` clears them.

Timing of an update
~~~~~~~~~~~~~~~~~~~

Let the last block of a window be at s1 in cycle ``t``. The enables and the
step sizes are those of that cycle: ``seq_lane_ctrl.tiadc_adapt`` as seen in
cycle ``t``, and ``mu_tiadc``, ``mu_skew`` and the three enable bits from the
configuration of that block (see below). The errors of that block arrive in
cycle ``t + 4``. The integrators, trims and residuals of all three kinds
take their new values at the edge that ends cycle ``t + 7``. They are seen
on the outputs in cycle ``t + 8``, and the block on ``adc_sample`` in cycle
``t + 8`` is the first corrected with the new residuals. Windows are at
least 16 cycles apart, so updates never overlap.

Inside, the statistics run in two pipelines beside the data path. The s1
one forms block sums (s2), window sums (s3) and the gain and skew errors
(s4), which then wait for the offset. The error one follows the same blocks
four cycles later with block sums at s6, window sums at s7 and the offset
errors at s8, and the integrators update from s8. The error total over the
slices is summed per block at s6 and windowed at s7, and the common term
is formed from it and ``Y`` in the cycle before s8. Only the correction
itself sits between the port and s1.

=============  ===========  ==========================================
Cycle          Stage        Offset path of the last block of a window
=============  ===========  ==========================================
``t``          s1           block at s1, enables and step sizes taken
``t + 4``      s5           errors on ``lvl_tiadc_err_s5``, ``b[s]``
``t + 5``      s6           ``b[s]`` registered
``t + 6``      s7           ``E[s]`` registered
``t + 7``      s8           ``eo[s]`` registered, integrators load
``t + 8``                   new trims and residuals on the outputs
=============  ===========  ==========================================

Configuration
-------------

We keep a copy of the fields we use in an ``hrx_cfg_copy`` keyed by
``tiadc_ffe_side_s1.epoch``. The copy starts at ``HRX_CFG_DEFAULT`` with epoch
0. In a cycle in which the block at s1 carries an epoch different from the
copy's, that block's configuration is ``csr_lane_cfg`` of that same cycle,
and the copy loads it at the end of the cycle. Otherwise the block's
configuration is the copy.

================================  ==============================================
Field                             Use
================================  ==============================================
``adapt.tiadc_offset_en``         enables the offset integrators
``adapt.tiadc_gain_en``           enables the gain integrators
``adapt.tiadc_skew_en``           enables the skew integrators
``adapt.mu_tiadc``                step-size shift of offset and gain
``adapt.mu_skew``                 step-size shift of skew
``ffe.main_pos``                  slice of each error (see Statistics)
================================  ==============================================

Unit test vectors
-----------------

Row ``t`` of a vector file holds the inputs during cycle ``t`` and the
outputs seen in that cycle, with row 0 the first cycle after reset release.
Every output is registered, so row 0 holds the reset values and row ``t``
reflects the inputs of rows ``0`` to ``t - 1``.
