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
ffe           6,934    1,069.2     +348 ps      ``cfg_epoch``, tap select, buffer tree, slice tap input
tiadc         209,801  27,262.6    +451 ps      ``update_mu_s4``, gain step shift, saturating add, ``gain_res``
pd            8,986    1,076.1     +814 ps      ``cfg_epoch``, mask select, term tree, ``pd_lf_cs_s5``
lf            2,693    355.3       +587 ps      configuration copy (gear), frequency add, ``freq_s6``
seq           1,809    266.3       +1,278 ps    acquisition watchdog increment
csr           8,894    1,259.1     +1,776 ps    ``paddr``, read multiplexer, ``prdata``
out           5,562    1,069.7     +829 ps      ``ts_wrap_fwd_s1``, UI counter add, ``ts_ui_s2``
mlse_step     8,741    1,057.4     +1,041 ps    early sample, branch metric, ``bm``
mlse_engine   1,190    149.6       +958 ps      last step's path metric, ``engine_lowconf``
mlse_window   50,596   18,441.9    +2,485 ps    ``window_y``, delay line
adapt         23,186   3,230.3     +308 ps      configuration copy, integrator update, ``integrator_q``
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
The FFE's own level is 6,934 cells plus 144 slice blocks, which is small
enough. ``syn/pnr.sh`` writes the abstract of every unit it lays out, and
the FFE takes the slice's as its macro (see Layout below).

The full-width MLSE is 2.6 million cells flat without the early DFE, so it too
can only be laid out unit by unit. The trellis step (8,741 cells) and the
engine's own level (1,190 cells plus 48 step blocks) are small. The window
(50,596 cells) is close to the memory limit and would take about two hours,
and the MLSE's own level is 32,380 cells plus its blocks. Whether the early
DFE at 144 symbols fits is open until it has a figure.

Two units do not fit even alone at full size: the TI-ADC correction
(209,801 cells) and the monitor (274,792 cells). They would have to be split
into blocks, as the FFE is.

Layout
------

``make pnr UNIT=<unit> BUILD=<dir>`` takes one unit through the stock
OpenROAD flow (``$FLOW_HOME``) into ``<dir>/pnr/<unit>``, and
``syn/pnr.sh`` then checks the reports. Every unit uses the same
configuration (``syn/pnr/config.mk``) and constraints
(``syn/pnr/constraint.sdc``), and the flow runs on ``NUM_CORES`` cores
(4 unless set).

.. code-block:: text

   make pnr UNIT=seq BUILD=../layout
   make pnr UNIT=ffe BUILD=../layout       # after ffe_slice in the same folder
   NUM_CORES=8 make pnr UNIT=csr BUILD=../layout

The units of the lane (``tiadc``, ``lvl``, ``pd``, ``lf``, ``seq``, ``csr``,
``out``, ``adapt`` and ``mon``) are laid out at 16 symbols, with the
parameters of ``rtl/hrx_reduced.f`` (``SYMBOLS = 16``, ``ADC_SLICES = 16``,
``MLSE_BLOCK = 8``). The FFE and the detector are laid out at full width
unit by unit (``ffe_slice``, ``ffe``, ``mlse_step``, ``mlse_engine``,
``mlse_window``, ``mlse_dfe`` at 144 symbols and ``mlse``), with the
parameters of ``rtl/hrx_full.f``. Only the parameters that the unit's top
declares are passed to it.

The constraints are the 2,604 ps clock, and on every data port a maximum
delay of 20 % of the period and a minimum delay of zero. Both corners of
the platform are timed, WC (slow) and BC (fast), and the design is sized
at WC.

Macros
~~~~~~

The histogram RAMs of the monitor are the platform's one-port macro
``fakeram7_256x32``. The configuration defines ``HRX_RAM_MACRO``, which
makes ``hrx_ram_sp`` instance the macro in place of its array, and lists
the macro's LEF and Liberty. The macro has a Liberty view at one corner
only, which is read at both. It has no GDS, so ``GDS_ALLOW_EMPTY`` lets
the final GDS keep it as an empty cell.

A unit that contains a repeated sub-unit takes that sub-unit as a macro:
the abstract (LEF and a Liberty model per corner) that the flow's
``generate_abstract`` writes from the sub-unit's own routed layout.
``syn/pnr.sh`` writes the abstract of every unit it lays out, and the parent
reads it from the same build folder, so the sub-unit must be laid out
first. The monitor's RAMs are the only other macros:

===============  ==========================
Unit             Macros
===============  ==========================
``ffe``          144 of ``ffe_slice``
``mlse_engine``  48 of ``mlse_step``
``mon``          4 of ``fakeram7_256x32``
===============  ==========================

The trellis steps of an engine differ only in how many survivor positions
they keep (the ``STEP`` parameter), and their ports are the same. Every step
is therefore placed as the abstract of the default step, the last written
position, which keeps all 24 positions and is the largest. A sub-unit
routes on M2 to M5 inside a power ring, so that the parent routes over it
on M6 and M7 and connects its own grid to the ring from M6.

The detector's own level (``mlse``) would take the engines, the window and
the early DFE as macros in the same way. None of the three has a routed
layout yet, so the flow stops at once with a message naming the missing
abstract.

Hold repair
~~~~~~~~~~~

Every input port of a unit drives a flop through at most a little logic,
and its minimum delay is zero. Once the clock tree is built, each such flop
sees about one tree latency of hold violation, up to about 80 ps. The
resizer stops by default when its new buffers reach 20 % of the cells,
which the configuration copies alone exceed. With that cap, the
sequencer's run stopped in clock tree synthesis after 654 buffers with
-29 ps of hold slack left, and without it 885 buffers fixed its 378 flops.
``syn/pnr/repair.tcl`` therefore runs the flow's timing repair with no cap,
after clock tree synthesis and after global routing. The constraint itself
is unchanged.

Checks
~~~~~~

After the final report, ``syn/pnr/summary.tcl`` writes
``6_hrx_summary.rpt``: the worst setup and hold slack at each corner, the
cell count and area (without taps, fillers and decaps, with macros counted
as cells) and the number of signal nets with two or more pins and no wire.
``syn/pnr.sh`` prints that file, the router's DRC count and the fmax of the
final report, and fails when:

* the flow fails, or a report (``6_hrx_summary.rpt``, ``5_route_drc.rpt``,
  ``6_finish.rpt``) is missing,
* a line of the summary cannot be read, a corner has no constrained path,
  or the final report has no fmax,
* the router's last pass has no violation count in its log,
* any setup or hold slack at WC or BC is negative,
* a net is unrouted, or the router's DRC report or its last pass has a
  violation.

Results
~~~~~~~

ASAP7, 2,604 ps, after detailed routing with parasitics from the flow's
extraction. Cells and area are those of the routed netlist, including the
clock tree and the hold buffers. Every row was measured with
``make pnr UNIT=<unit>`` with one build folder outside the repository,
on 4 cores, one unit at a time, while other builds shared the machine.

.. layout-table

========  ============  =====  ==========  ========  =======  ========  =======  ======  ===  =====================
Unit      Size          Cells  Area (um2)  WC setup  WC hold  BC setup  BC hold  Routed  DRC  Command
========  ============  =====  ==========  ========  =======  ========  =======  ======  ===  =====================
``seq``   no parameter  3,903  432.3       +910.3    +29.2    +1,555.3  +5.9     yes     0    ``make pnr UNIT=seq``
``lf``    16 symbols    4,933  582.4       +393.8    +21.2    +1,332.9  +3.9     yes     0    ``make pnr UNIT=lf``
``pd``    16 symbols    1,549  170.4       +1,004.2  +17.2    +1,580.4  +2.8     yes     0    ``make pnr UNIT=pd``
``out``   16 symbols    3,406  430.9       +1,144.0  +11.6    +1,376.2  +6.3     yes     0    ``make pnr UNIT=out``
========  ============  =====  ==========  ========  =======  ========  =======  ======  ===  =====================

The sequencer has no size parameter, so it is the same at every build size.
The hold slack of every unit rests on the buffers of the uncapped repair
above. The phase detector and the register file get a larger core
(``CORE_UTILIZATION`` 20 % and 25 %) because their ports need more pin
positions than the edge of a core at 50 % has. The first run of the phase
detector stopped at pin placement for that reason (796 ports, 780
positions).

The other units have not been laid out with this configuration. Their
settings are in place but have not been exercised by a run:

===============  ==========  ==================================================
Unit             Size        State
===============  ==========  ==================================================
``csr``          16 symbols  running at the time of writing
``adapt``        16 symbols  not run, the build machine's time ran out
``lvl``          16 symbols  not run, the build machine's time ran out
``mon``          16 symbols  not run, the build machine's time ran out
``tiadc``        16 symbols  not run, the build machine's time ran out
``ffe_slice``    full        laid out before with all layers and no ring
                             (+533 ps setup at WC, +15.6 ps hold at BC),
                             not yet as a block
``mlse_step``    full        laid out before with all layers and no ring
                             (+441 ps setup, +8.1 ps hold), not yet as a
                             block
``ffe``          full        needs the abstract of ``ffe_slice``
``mlse_engine``  full        needs the abstract of ``mlse_step``
``mlse_window``  full        not run, 50,596 cells, about two hours of
                             routing at the machine's usual rate
``mlse_dfe``     144         not run, the build machine's time ran out
``mlse``         full        needs the abstracts of the engine, window and
                             early DFE
===============  ==========  ==================================================

The level unit and the early DFE have been restructured since, and neither
change is in the RTL that this configuration reads yet.
