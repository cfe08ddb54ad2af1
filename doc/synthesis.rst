Synthesis and timing
====================

We map every unit of the lane on its own to the ASAP7 RVT library at the
slow corner and time it with OpenSTA at 2,604 ps (384 MHz), before placement.
The whole lane at 144 symbols is several million cells, far more than the
build machine can map as one netlist. A unit that contains another therefore
sees it as a black box and links it through the timing model that the inner
unit's own run wrote, so the repeated modules (the FFE output slice, the
trellis step and the Viterbi engine) are mapped once.

.. code-block:: text

   make synth                                   # every unit, full size
   make synth UNIT=lvl                          # one unit
   make synth SYNTH_JOBS=1                      # one Yosys job at a time (default 2)
   make synth BUILD_SIZE=reduced BUILD=build/s16   # every unit at 16 symbols

Results go to ``$(BUILD)/synth/<unit>/`` (``stat.txt``, ``timing.txt``,
``endpoints.txt``, ``sta.log``, ``yosys.log`` and the timing model
``model.lib``) and the table of the units of the run to
``$(BUILD)/synth/summary.txt``. The full size is ``SYMBOLS = 144``,
``ADC_SLICES = 48`` and ``MLSE_BLOCK = 24``, taken from ``rtl/hrx_full.f``.
``BUILD_SIZE=reduced`` takes ``rtl/hrx_reduced.f`` instead.

Flow
----

``syn/synth.sh`` holds the table of units, each a name, the file of its top
module and any parameter it needs beyond the build's. A unit that contains
another comes after it in the table, because its timing needs the inner
unit's model. The build's parameters are passed to the units that declare
them. Yosys runs with ``TMPDIR=/tmp``, because ``abc`` hangs on a long
temporary path.

``syn/synth.tcl`` reads the sources with ``read_slang``, with every other unit
of the table marked as a black box, and runs the generic ``synth`` with Booth
multipliers and flattening. Every flop with an asynchronous reset becomes
``DFFASRHQNx1``, the only such cell in the library, and the clock-gate latch
of ``hrx_clock_gate`` becomes ``DLLx1``. Mapped as a set-reset flop, the
latch would be timed as a setup check between its set and reset pins. The
logic is mapped by ``abc`` with a delay target of one clock period against
the AO, OA, SIMPLE and INVBUF libraries. We leave out the cells that the
ASAP7 platform of OpenROAD-flow-scripts does not use (``*x1p*``, ``*xp*``,
scan and clock-gate cells).

``syn/sta.tcl`` times the netlist with an ideal clock and no wire load:

* every data input arrives at the clock edge through a ``BUFx2`` and every
  output is due at the next edge, because unit ports are registered on at
  least one side,
* the reset ports (every port named ``*rst_n``) are false paths and the
  recovery and removal checks are off, because the reset trees are built
  only at placement, so only data pins are timed,
* a net that feeds more than eight pins of contained units gets a tree of
  ``BUFx4`` with at most eight loads each, as placement would build it,
* a contained unit is linked through its ``model.lib``, so the tap fan-out
  of the FFE, for example, is timed into the 144 slice models with their pin
  capacitance and setup arcs.

Because nothing is placed, long wires and the buffering of nets inside a
unit are not modelled. Paths between units are timed only up to the register
at each end.

Checks
------

``syn/report.py`` writes one line per unit with the cells and area (both
without the instances of other units), the worst setup slack over all path
groups (the gated clock of the Viterbi engines is a group of its own), the
total negative slack and the start and end of the worst path. ``make synth``
fails when any of these holds for a unit of the run:

* Yosys or OpenSTA fails, or one of the result files is missing,
* a line of the cell table in ``stat.txt`` cannot be read, or the lines do
  not add up to the cell total,
* ``sta.txt`` has a line other than the four figures, or no constrained
  path (an infinite slack),
* ``timing.txt`` or ``endpoints.txt`` has no path,
* ``sta.log`` has any message other than the library's warning 1212 (a
  timing group on an output pin), for example a port or cell not found,
* the worst setup slack is negative.

The results of a unit are deleted before its run, so a failed run never
leaves the figures of an earlier one behind. A unit of the table whose RTL
file is missing also fails the run.

Results
-------

Each unit alone at full size, ASAP7 RVT slow corner, 2,604 ps, before
placement. Every row was measured with ``make synth UNIT=<unit>`` on its own
build folder, with the scripts as described above.

============  =======  ==========  ===========  ================================================================
Unit          Cells    Area (um2)  Worst slack  Worst path
============  =======  ==========  ===========  ================================================================
ffe_slice     9,011    1,066.9     +951 ps      tap input, product, compressor tree, ``sum_s2``
ffe           8,869    1,261.1     +339 ps      ``cfg_epoch``, tap select, buffer tree, slice tap input
tiadc         209,801  27,262.6    +451 ps      ``update_mu_s4``, gain step shift, saturating add, ``gain_res``
pd            8,986    1,076.1     +814 ps      ``cfg_epoch``, mask select, term tree, ``pd_lf_cs_s5``
lf            2,693    355.3       +587 ps      configuration copy (gear), frequency add, ``freq_s6``
seq           1,809    266.3       +1,278 ps    acquisition watchdog increment
csr           8,894    1,259.1     +1,776 ps    ``paddr``, read multiplexer, ``prdata``
out           5,562    1,069.7     +829 ps      ``ts_wrap_fwd_s1``, UI counter add, ``ts_ui_s2``
mlse_step     8,741    1,057.4     +1,041 ps    early sample, branch metric, ``bm``
mlse_engine   1,190    149.6       +958 ps      last step's path metric, ``engine_lowconf``
mlse_window   50,596   18,441.9    +2,485 ps    ``window_y``, delay line
adapt         24,589   3,357.0     +306 ps      round phase, integrator select and update, ``integrator_q``
mon           274,792  38,819.2    +314 ps      ``u_snr.symbols_q``, SNR ratio, ``u_snr.ratio_q``
============  =======  ==========  ===========  ================================================================

The FFE row excludes its 144 slices, which add 1,297,584 cells and
153,634 um2. The rows from ``mlse_step`` down were measured with the same
flow in a separate build folder. The early DFE (``mlse_dfe``), the level
unit (``lvl``) and the MLSE's own level (``mlse``, which needs the early
DFE's timing model) have no full-size figure yet. The level unit enters
``abc`` with 108,525 generic cells at full size, and ``abc`` had not
finished after 63 CPU minutes, while at 16 symbols it maps in 50 s
(19,801 cells, +1,047 ps).

Fit on the build machine
------------------------

The layout flow routes about 30,000 cells an hour on this machine, and
60,000 ASAP7 cells take 18 GB of its 24 GB. A netlist much above 60,000
cells therefore cannot be laid out here, and one near it needs the machine
to itself.

The 16-symbol top does not fit. Every unit at 16 symbols
(``make synth BUILD_SIZE=reduced``) adds up to about 944,000 cells, counting
each contained unit as often as it is instantiated. The 64 trellis steps
of the two Viterbi engines are 506,000 of them, the monitor 168,000 (its
histogram RAMs are flops here) and the 16 FFE slices 144,000. That is about
16 times the memory limit and some 30 hours of routing.

The full-width FFE fits only unit by unit. Flat it is 1,304,518 cells. The
slice (9,011 cells) has been laid out on its own (``make pnr UNIT=ffe_slice``).
The FFE's own level is 8,869 cells plus 144 slice blocks, which is small
enough, but ``syn/pnr.sh`` does not yet build the slice abstract that such a
run needs, so it has not been tried.

The full-width MLSE is 2.6 million cells flat without the early DFE, so it too
can only be laid out unit by unit. The trellis step (8,741 cells) and the
engine's own level (1,190 cells plus 48 step blocks) are small. The window
(50,596 cells) is close to the memory limit and would take about two hours,
and the MLSE's own level is 32,380 cells plus its blocks. Whether the early
DFE at 144 symbols fits is open until it has a figure.

Two units do not fit even alone at full size: the TI-ADC correction
(209,801 cells) and the monitor (274,792 cells). They would have to be split
into blocks, as the FFE is.
