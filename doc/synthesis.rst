Synthesis and timing
====================

We map every unit of the lane on its own to the ASAP7 RVT library at the
slow corner and time it with OpenSTA at 2,604 ps (384 MHz), before placement.
The whole lane at 144 symbols is several million cells, far more than the
build machine can map as one netlist. A unit that contains another therefore
sees it as a black box and links it through the timing model that the inner
unit's own run wrote, so the repeated modules (the FFE output slice, the
trellis step, the Viterbi engine, and the level unit's error slice and sign
tree) are mapped once. The four histogram RAMs
of the monitor (256 x 32 each) are the PDK's RAM macro, and every other array
is built from flops.

.. code-block:: text

   make synth                                   # every unit, full size
   make synth UNIT=lvl                          # one unit
   make synth UNIT="mlse_step mlse_engine"      # several units, in table order
   make synth-lane                              # the lane's figure from the results in the folder
   make synth SYNTH_JOBS=1                      # one Yosys job at a time (default 2)
   make synth BUILD_SIZE=reduced BUILD=build/s16   # every unit at 16 symbols

Results go to ``$(BUILD)/synth/<unit>/`` (``stat.txt``, ``timing.txt``,
``endpoints.txt``, ``sta.log``, ``yosys.log`` and the timing model
``model.lib``), the table of the units of the run to
``$(BUILD)/synth/summary.txt`` and the lane's figure to
``$(BUILD)/synth/lane.txt``. The full size is ``SYMBOLS = 144``,
``ADC_SLICES = 48`` and ``MLSE_BLOCK = 24``, taken from ``rtl/hrx_full.f``.
``BUILD_SIZE=reduced`` takes ``rtl/hrx_reduced.f`` instead.

Flow
----

``syn/synth.sh`` holds the table of units, each a name, the file of its top
module and any parameter it needs beyond the build's. A unit that contains
another comes after it in the table, because its timing needs the inner
unit's model. The last row, ``top``, is the top's own level (the reset
synchronizers and glue) with every unit as a black box. The build's parameters are passed to the units that declare
them. Yosys runs with ``TMPDIR=/tmp``, because ``abc`` hangs on a long
temporary path.

``syn/synth.tcl`` reads the sources with ``read_slang``, with every other unit
of the table marked as a black box, and runs the generic ``synth`` with Booth
multipliers and flattening. It defines ``HRX_RAM_MACRO``, so the RAM wrapper
``hrx_ram_sp`` instances ``fakeram7_256x32`` for each 256 x 32 RAM. The
macro's Liberty file (``lib/NLDM/fakeram7_256x32.lib`` of the ASAP7 platform)
is read as a cell library, so the macro stays a cell, its area comes from the
Liberty file and ``syn/sta.tcl`` times its pins. The layout flow uses the same
define. Every flop with an asynchronous reset becomes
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
  capacitance and setup arcs,
* a unit without a clock port (``lvl_error``, ``lvl_sign_sum``, and the early
  DFE's slicer and prefix cell, which hold no registers) is timed against a
  virtual clock of the same period, and its model keeps a combinational arc
  from every input to every output it reaches, so a path of its parent
  through several such units is timed as one path from register to
  register.

Because nothing is placed, long wires and the buffering of nets inside a
unit are not modelled. Paths between units are timed only up to the register
at each end.

Checks
------

``syn/report.py`` writes one line per unit with the standard cells, the area
(with the macros) and the macros, all without the instances of other units,
the worst setup slack over all path groups (the gated clock of the Viterbi engines is a group of its own), the
total negative slack and the start and end of the worst path. ``make synth``
fails when any of these holds for a unit of the run:

* Yosys or OpenSTA fails, or one of the result files is missing,
* a line of the cell table in ``stat.txt`` cannot be read, or the lines do
  not add up to the cell total, or a library cell or macro has no area,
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
placement, from ``make synth UNIT=<unit>`` with the scripts as described
above. The rows were measured in three build folders (the level unit's
rows, the early DFE's rows with ``mlse``, and every other unit in one run
with ``SYNTH_JOBS=2``, the ``ffe`` and ``adapt`` rows again after the
start-tap preset), which were then put together in one folder, where
``make synth UNIT="lf top"`` ran again and ``make synth-lane`` added up the
lane. The ``lf`` and ``seq`` rows were measured again, with
``make synth UNIT="lf seq"``, after their changes to frequency acquisition
at 26.5625 GBd, to sparse blocks and to the timeout, and again with
``make synth UNIT="seq lf"`` after the eye-scan gaps were made to wait for
the loop filter. After the reload after a fall was added, the ``seq``,
``lvl``, ``adapt`` and ``ffe`` rows were measured again in one build folder,
one run at a time, with ``make synth UNIT=seq``, ``make synth
UNIT="lvl_error lvl_sign_sum lvl"``, ``make synth UNIT=adapt`` and ``make
synth UNIT="ffe_slice ffe"``. The slice, error slice and sign tree rows came
out as before. The ``lf`` row was measured once more, with ``make synth
UNIT=lf``, after the lobe hold of NRZ phase acquisition and the gap test of
``pam4_26g``, and ``pd`` again beside it with the same result. The ``ffe``
row was measured once more, with ``make synth UNIT="ffe_slice ffe"``, after
its tap word moved to a select a cycle early with a copy per group of
slices, and the slice row came out as before. The ``tiadc``, ``out``,
``lf`` and ``lvl`` rows were measured again on the RTL of b9ba11b, with
``make synth UNIT="tiadc out"`` and ``make synth UNIT="lf lvl_error
lvl_sign_sum lvl"``, after the offsets were taken against the decisions,
the eye mark was carried to the output, the NRZ rise guards were added and
the branch rate in lock was lowered. The error slice and sign tree rows came
out as before. The ``tiadc`` row was measured once more, with ``make synth
UNIT=tiadc``, after the common offset was taken from the mean sample. The ``lf`` row was measured once more, with ``make synth
UNIT=lf``, after the tracking bound was added. The ``lvl_near``, ``lvl`` and
``seq`` rows were measured again after the margin check of the lock monitor
was added, with ``make synth UNIT="lvl_error lvl_sign_sum lvl_near lvl seq"``,
and the error slice and sign tree rows came out as before. The ``lf`` row
was measured again with ``make synth UNIT=lf`` after the tracking lead of
the 26.5625 GBd modes was added. The same command on the RTL just before the
lead (a9548fc) gave 3,736 cells, 494.6 um2 and +246 ps, with the worst path
from ``pd_lf_cs_s5`` to ``u_fd.fd_step_s6``, so the lead adds 368 cells and
the worst slack, still on a path into the frequency detector, falls by
152 ps. The
``seq`` row predates LOCK_CTRL.margin, and the ``csr`` row predates both
LOCK_CTRL.margin and the move of the shadow bank into ``hrx_csr_shadow``.
The lane's sum was not added up again, and its figure still holds the
earlier cell counts of these units. Cells are standard cells and exclude
the instances of other units, and the area includes the macros.

=============  =======  ======  ==========  ===========  ===================================================================================
Unit           Cells    Macros  Area (um2)  Worst slack  Worst path (start, end)
=============  =======  ======  ==========  ===========  ===================================================================================
ffe_slice      9,011    0       1,066.9     +952 ps      ``ffe_slice_tap_s1`` input, ``sum_s2``
ffe            12,921   0       2,140.3     +732 ps      ``history``, slice sample input ``ffe_slice_window_s1``
tiadc          239,139  0       30,920.8    +439 ps      ``update_mu_s4``, ``offset_res``
pd             8,986    0       1,076.1     +814 ps      ``u_cfg_copy.cfg_epoch``, ``pd_lf_cs_s5``
lvl_error      361      0       35.6        +1,863 ps    ``sym``, ``exceeds`` (target select, error, compare)
lvl_sign_sum   1,635    0       215.6       +1,175 ps    ``term``, ``sum`` (adder tree)
lvl_near       567      0       62.2        +1,876 ps    ``prev``, ``is_near`` (threshold select, distance compares)
lvl            24,220   0       3,415.9     +43 ps       configuration epoch, ``lvl_seq_near_s5`` (mode select, margin slice, tree)
lf             4,104    0       542.6       +93 ps       ``u_cfg_copy.cfg_local``, ``u_fd.fd_step_s6``
seq            3,212    0       451.2       +503 ps      ``level_sum_q``, ``watchdog_count_q`` (window rules, lock test)
csr            8,894    0       1,259.1     +1,776 ps    ``paddr`` input, ``prdata``
out            5,687    0       1,095.2     +1,118 ps    ``u_ts.ts_wrap_fwd_s1``, ``u_ts.ts_ui_s2``
mlse_step      8,741    0       1,057.4     +1,041 ps    ``sample_early`` input, ``bm``
mlse_engine    1,142    0       149.6       +958 ps      last step's ``pm_out``, ``engine_lowconf``
mlse_window    50,596   0       18,441.9    +2,485 ps    ``window_y``, delay line ``delayed``
mlse_slicer    1,004    0       108.0       +1,773 ps    ``y``, ``esign_map`` (threshold compares)
mlse_dfe_cell  32       0       4.2         +2,502 ps    ``later_map``, ``composed_map``
mlse_dfe       9,918    0       1,529.5     +304 ps      mode copy, decision of symbol 128 (form select, slicer, 7 prefix cells, resolution)
mlse           32,372   0       11,318.1    +374 ps      ``ffe_mlse_side_s3.epoch``, early DFE model (setup 2,218 ps)
adapt          25,013   0       3,462.1     +173 ps      ``phase_q``, ``integrator_q`` (integrator select and update)
mon            129,908  4       17,860.9    +404 ps      ``u_snr.symbols_q``, ``u_snr.ratio_q``
top            16       0       2.8         +264 ps      ``u_tiadc`` side output, ``u_ffe`` side input
=============  =======  ======  ==========  ===========  ===================================================================================

The FFE row excludes its 144 slices, and the engine row its 48 trellis
steps. The monitor's four macros take 1,375.9 um2 of its area. Before the
RAMs became macros the monitor was 274,792 cells and 38,819.2 um2, of which
the four arrays as flops were about 145,000 cells. The ``top`` row is the
top's own level (reset synchronizers and glue), timed with every unit linked
through its model, so its worst path runs from one unit's output register
into the next unit's input logic.

The lvl row excludes its 144 error slices, 144 margin slices and 22 sign
trees, which add 169,602 cells and 18,826 um2. Flat, the level unit entered ``abc`` with
108,525 generic cells and had not finished after 63 CPU minutes, while its
own level now maps in 44 s. The three rows of the level unit were measured
in a separate build folder, with ``lvl_error`` and ``lvl_sign_sum`` run before
``lvl``, and the ``lf`` row after the change to NRZ acquisition.

The early DFE rows (``mlse_slicer``, ``mlse_dfe_cell``, ``mlse_dfe``, and
``mlse`` with the DFE's model) were measured in a third folder. The
``mlse_dfe`` row excludes its 144 slicers and 897 prefix cells, which add
173,280 cells and 19,313 um2. Its Yosys run takes 95 s, but its timing run
took 65 minutes (about 35 minutes of CPU time on a shared machine), nearly
all of it in ``write_timing_model``, which times each of its 2,300 or so
input bits through the slicer and cell models. Flat, the early DFE had not
finished ``abc`` after more than two CPU hours.

The lane
~~~~~~~~

``syn/report.py --lane`` multiplies each unit's own cells, area and macros by
the number of its instances under ``top`` and adds them up. The instance
counts come from an elaboration of every unit of the table with the other
units as black boxes (``$(BUILD)/synth/instances/<unit>.txt``), so they are
known even for a unit without a figure. At full size the lane holds 144 FFE
slices, 6 Viterbi engines with 288 trellis steps in all, 4 RAM macros and
one of every other unit. ``make synth`` over the whole table and
``make synth-lane`` fail when a unit of the lane has no figure. The line then
gives the sum of the other units, marked partial, and names the missing
ones. A run with ``UNIT`` set prints the line without failing on it.

From the results above (``make synth-lane`` on the same folder), with 144
FFE slices, 144 level error slices, 17 sign trees, 144 DFE slicers, 897
prefix cells, 6 engines and 288 trellis steps:

=================================  ==========  ==========  ======
Lane                               Cells       Area (um2)  Macros
=================================  ==========  ==========  ======
Whole lane, 144 symbols            4,591,958   575,473.1   4
=================================  ==========  ==========  ======

The 144 FFE slices are 1,297,584 of these cells and the 288 trellis steps
2,517,408. Every unit of the Results table meets 2,604 ps before placement,
the thinnest being the level unit (+43 ps), the adaptation engine
(+173 ps), the top's own level (+264 ps) and the early DFE (+304 ps).

Fit on the build machine
------------------------

The layout flow routes about 30,000 cells an hour on this machine, and
60,000 ASAP7 cells take 18 GB of its 24 GB. A netlist much above 60,000
cells therefore cannot be laid out here, and one near it needs the machine
to itself.

The 16-symbol top does not fit. Every unit at 16 symbols
(``make synth BUILD_SIZE=reduced``) added up to about 944,000 cells, counting
each contained unit as often as it is instantiated, when the histogram RAMs
were flops. The 64 trellis steps of the two Viterbi engines are 506,000 of
them and the 16 FFE slices 144,000. The monitor was 168,000, and with the
RAMs as macros it is 23,747 cells and 4 macros (4,451.4 um2, +361 ps,
``make synth BUILD_SIZE=reduced UNIT="ffe_slice mon"``), which brings the sum
to about 800,000 cells. That is still some 13 times the memory limit and
more than 25 hours of routing.

The full-width FFE fits only unit by unit. Flat it is 1,304,518 cells. The
slice (9,011 cells) has been laid out on its own (``make pnr UNIT=ffe_slice``).
The FFE's own level is 12,921 cells plus 144 slice blocks, which is small
enough. ``syn/pnr.sh`` writes the abstract of every unit it lays out, and
the FFE takes the slice's as its macro (see Layout below).

The full-width MLSE is 2.6 million cells flat without the early DFE, so it too
can only be laid out unit by unit. The trellis step (8,741 cells) and the
engine's own level (1,142 cells plus 48 step blocks) are small. The window
(50,596 cells) is close to the memory limit and would take about two hours,
and the MLSE's own level is 32,380 cells plus its blocks. The early
DFE at 144 symbols is 183,198 cells flat, so it too would be laid out
block by block, with its own level at 9,918 cells.

Two units do not fit even alone at full size: the TI-ADC correction
(209,801 cells) and the monitor (129,908 cells and 4 RAM macros). They would
have to be split into blocks, as the FFE is.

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
``mlse_window``, ``mlse_dfe_group``, ``mlse_dfe`` at 144
symbols and ``mlse``), with the parameters of ``rtl/hrx_full.f``. Only the parameters that the unit's top
declares are passed to it.

The constraints are the 2,604 ps clock, and on every data port a maximum
delay of 20 % of the period and a minimum delay of zero. Both corners of
the platform are timed, WC (slow) and BC (fast), and the design is sized
at WC.

Port budgets
~~~~~~~~~~~~

A unit laid out alone sits in its parent, and the flops on the other side
of its ports are clocked by the parent's tree. A parent whose tree is
balanced against the unit's own insertion delay clocks those flops about
one insertion delay of the unit's tree after the unit's clock pin, and we
take that as the budget. With an ideal clock at the ports, a large unit
instead sees every port-fed flop fail hold by its own tree latency, which
buried the window's inputs under 69,819 hold buffers (see Window hold).

``constraint.sdc`` therefore times the data ports of the window, the
engine, the early DFE, the FFE and the detector's level (``HRX_PORT_BUDGET
= tree`` in ``syn/pnr/config.mk``) from the clock's arrival at one flop of
the unit, the first by name (``set_input_delay`` and ``set_output_delay``
with ``-reference_pin``). Once the tree is built, both the minimum and the
maximum delay of every input and output move by the unit's own insertion
delay at each corner, so every port keeps its minimum below its maximum
and setup across the port is not eased. Before the tree the clock is
ideal, and so are the ports. Every other unit keeps the ideal clock at its
ports, so its existing layout stands.

We first gave the ports a virtual clock with a fixed source latency of
723 ps, the earliest arrival in the window's second attempt at WC. The
tree of the next run reached the window's flops about 380 ps late at WC
and about 200 ps late at BC, so one figure for both corners left the
outputs up to 464 ps short of hold at BC (OpenSTA on that run's clock tree
database). Timed from the unit's own flop, the same database has 32.8 ps
of hold violation in all, and -9.5 ps at worst.

The boundary hold check moves to the parent through the hold arcs of the
unit's abstract.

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
first. The detector's level also takes its window and early DFE as
macros, although neither is repeated (see Detector level below). The
monitor's RAMs are the only other macros:

===============  ===================================================
Unit             Macros
===============  ===================================================
``ffe``          144 of ``ffe_slice``
``mlse_engine``  48 of ``mlse_step``
``mlse_dfe``     9 of ``mlse_dfe_group``
``mlse``         6 of ``mlse_engine``, ``mlse_window``, ``mlse_dfe``
``mon``          4 of ``fakeram7_256x32``
===============  ===================================================

The trellis steps of an engine differ only in how many survivor positions
they keep (the ``STEP`` parameter), and their ports are the same. Every step
is therefore placed as the abstract of the default step, the last written
position, which keeps all 24 positions and is the largest. A macro that
holds no macro itself (the FFE slice, the trellis step, the DFE group and
the window) routes on M2 to M5 inside a power ring, so
that the parent routes over it on M6 and M7 and connects its own grid to
the ring from M6.

The parent's sources leave out the RTL of its macros, so that each instance
binds to the Liberty cell of the abstract. Blackboxed from the RTL instead,
every instance carried the module's local parameters and genvars, which the
cell does not have, and elaboration failed. The engine sets ``STEP`` and
``MLSE_BLOCK`` on every step, so slang is told to accept parameter overrides
that the step's cell lacks (``-Wno-undefined-param-override``, in the
engine's and the early DFE's runs only). The early DFE sets ``GROUP`` and
``HYPOTHESES`` on its groups.

A parent needs more room around its macros than a unit of standard cells:

* its power ring on M5 and M6 takes 1.7 um beside the core, so the core
  margin is 2 um instead of 1 um,
* the macro placer tiles the core with macros as close as the halo lets it,
  and no rows are left within 2 um of a macro, so with the default halo of
  2 um the channels between macros hold no cells at all. The halo is 10 um,
  which leaves 16 um of rows in each channel, and the core is sized at 35 %
  to make room for it,
* the resizer buffers the long nets between macros along their route,
  partly over the macros, and a buffer over the middle of a macro is about
  30 um from the nearest row. Detailed placement may move a cell 60 um
  instead of its default 27 um.

These settings come from the engine's earlier runs. The first stopped at
the power grid, whose ring did not fit beside the core. The second, with the
2 um margin, the default halo and a core at 50 %, placed the 48 steps 4 um
apart over the whole core, the resizer added 14,109 buffers on the nets
between them, and detailed placement failed on 14 of these. Resumed from
the same placement with the longer reach, detailed placement ran for 14
minutes without finishing and was stopped.

Early DFE
~~~~~~~~~

The early DFE (``mlse_dfe``) is laid out as nine macros of
``mlse_dfe_group``, one per group of 16 symbols, beside its own cells: the
prefix across the groups (17 composition cells), the group carries, the
resolution of every symbol and the s4 registers. A group holds its 16
slicers, its form and margin registers, the table and bound select and its
local prefix of 49 cells. It is a leaf macro like the trellis step, with a
power ring, wires on M2 to M5 and the flow's port buffers. Its 1,643 ports
(the 1,120 table bits, 128 sample bits, form, margin, clock and 384 output
bits) need about 170 um of edge, and the default core at 50 % gives it
about 260 um.

``make synth UNIT="mlse_slicer mlse_dfe_cell mlse_dfe_group mlse_dfe"`` at
144 symbols gave these figures before placement. Cells and area leave out
the contained units, which are linked through their own timing models.

===================  ======  ==========  ===========  ==============================================
Unit                 Cells   Area (um2)  Worst slack  Worst path
===================  ======  ==========  ===========  ==============================================
``mlse_slicer``      1,004   108.0       +1,773 ps    ``y``, compares, ``esign_map``
``mlse_dfe_cell``    32      4.2         +2,502 ps    ``later_map``, ``composed_map``
``mlse_dfe_group``   1,506   182.7       +991 ps      form register, table select, slicer 0, four
                                                      prefix levels, ``prefix_map`` of symbol 15
``mlse_dfe``         5,343   1,110.0     +228 ps      form register of group 0, its slicer and
                                                      prefix, three levels across the groups, group
                                                      carry and resolution, decision of symbol 135
===================  ======  ==========  ===========  ==============================================

A group comes to 2,116 um2 with its slicers and cells, and the DFE to about
20,200 um2. In the worst path of ``mlse_dfe``, 1,647 ps pass inside group 0
from the clock to its last local map, 347 ps in the three levels across the
groups and 374 ps in the group carry, the resolution and the selects. Inside
the group, Yosys buffers the form register's 280 loads as a chain of seven
buffers (about 390 ps), which the flow's resizer will replace with a tree.
No layout of this structure has run to the end.

Floorplan
^^^^^^^^^

``syn/pnr/mlse_dfe_macros.tcl`` places the groups in a square grid in
symbol order, three rows of three at 144 symbols, in a serpentine so that
group 3 sits above group 2 where the first row turns. A 10 um channel runs
around every group and holds the DFE's own cells and the buffers of the
nets between the groups. Every group is fixed at an origin where its M5 pins
lie on the block's M5 tracks and its M4 pins on the M4 tracks
(``hrx_place_on_tracks`` in ``syn/pnr/macro_util.tcl``), and the script
stops if the pins of the abstract are not all at one phase of the track
pitch. Synthesis gives a group a core of about 65 um at 50 %, about 70 um
with the ring margin that the slicer's layout had. The die of 290 um square
(core 286 um) holds the grid for groups of up to 82 um, in case the flow's
own synthesis comes out larger, and the script stops with the sizes if the
grid does not fit. The die is about 4.2 times the DFE's cell area, most of
it the groups' own utilization and the margin for their size.

The DFE uses ``syn/pnr/mlse_dfe_repair.tcl`` for its repairs, which puts the
library's slew limit of 320 ps on every pin, as the FFE does for its slices.
The group's abstract carries no slew limit of its own.

Earlier layout
^^^^^^^^^^^^^^

Before the groups, every slicer and every prefix cell of a flat 144-symbol
Kogge-Stone prefix was a macro (1,041 in all), placed by the same script in
symbol tiles in a die of 636 x 454 um, ten times the cell area. The full
flow ran twice on 06ed7e5 (``make pnr UNIT=mlse_dfe``) and both attempts
failed. The first diverged in global placement with ``GPL-0305`` after the
timing-driven repair had inserted 83,968 buffers. The second stopped at the
start of global routing with ``DRT-0073``, because 223 macro pins snapped to
the site grid were off the 48 nm tracks of M4 and M5 and had no access
point.

After clock tree synthesis that second attempt had -4,099 ps of setup slack
at WC. Its worst path ran from ``ffe_mlse_side_s3[0]`` through the table
select, a net of 432 loads, slicer 0 and the prefix cells of symbols 1, 9,
25, 57 and 121 to ``mlse_pd_dec_s4[489]``. Of its 8,632 ps after the input
delay, 4,329 ps were wire into macro pins, 2,088 ps were 41 buffers and
1,632 ps the macros' own arcs. The abstracts carried no slew limit, so the
resizer left the nets between macros unbuffered (``prefix_map[154]`` had
171 fF and 2.8 ns of slew), and the longest prefix path of the tiles had
2,379 um of wire. The groups keep 15 of every 16 prefix steps inside a
macro, the table select is registered in each group, and the tracks are now
kept.

Detector level
~~~~~~~~~~~~~~

The detector's level (``mlse``) takes its six engines, its window and its
early DFE as macros (``HRX_MACROS_mlse``), beside its own 32,372 cells
(11,318 um2), which are mostly the decision delay line. It is laid out at
full width like its macros. Before this, the size rule of the configuration
matched ``mlse_*`` only, so ``mlse`` itself would have been laid out at 16
symbols around macros of 144.

The core is at 60 %. The macros come to about 2.4 mm2: six engines of about
550 um square (the engine's fixed die), the DFE of 290 um square and
the window. At 60 % the core is about 2.1 mm wide, which holds two rows of
three engines with their 10 um halos, and the DFE and the window beside
them.

The window holds no macro, so it is laid out as a block inside a power ring
with its wires on M2 to M5. Its 12,853 ports need about 1,325 um of edge at
9.7 pin positions per um, so its core is at 14 % (about 360 um square)
instead of 50 %.

None of the three macros has a routed layout yet, so ``mlse`` has not been
run, and the flow stops at once with a message naming the missing abstract.
With empty stand-in LEF files in a scratch build folder,
``make -f $FLOW_HOME/Makefile ... print-<variable>`` showed the settings
above: ``hrx_mlse`` with ``SYMBOLS`` 144, ``MLSE_BLOCK`` 24 and
``ACS_PER_STAGE`` 1, the sources without the engine, window and DFE RTL,
the LEF, WC and BC Liberty and GDS of the three abstracts, the parent's
power grid, a 2 um margin, the 10 um halo, 60 % utilization and M9 as the
top routing layer (M7 for the engine and the early DFE).

The engine and the early DFE are parents themselves. Each routes up to M7
over its own macros and has its power pins on M6, so its abstract blocks
every layer up to M7. ``mlse`` therefore routes up to M9 and crosses them on
M8 and M9, and over the window (M5 and below) it has M6 to M9. The engine and
the DFE stay at M7, because an abstract routed to M9 would leave nothing
above it for ``mlse``.

The platform's ``setRC.tcl`` gives no resistance or capacitance for M8 and
M9, and an estimate would count wire on them as ideal. The flow reads layer
RC from ``LAYER_PARASITICS_FILE`` (the platform's ``SET_RC_TCL`` is read by
no script), and for ``mlse`` that is ``syn/pnr/layer_rc.tcl``. It sources the
platform's file, which already has the V7 and V8 vias, and adds M8 and M9.
Their resistance is that of the platform's extraction rules at minimum
width, which the final timing uses and which agree with ``setRC.tcl``
within 0.2 % on M6 and M7. The tech LEF gives widths and pitches but no
thickness, so the capacitance per um is taken as M7's:

=========  ========  ============  ===============  ===============
Layer      Width     Pitch         R (kohm/um)      C (fF/um)
=========  ========  ============  ===============  ===============
M7         0.032 um  0.064 um      1.25311e-2       0.147030
M8         0.040 um  0.080 um      8.45e-3          0.147030
M9         0.040 um  0.080 um      8.89e-3          0.147030
=========  ========  ============  ===============  ===============

Note that only the estimates taken from global
routes use layer values. Before global routing the resizer takes the
platform's average wire RC (``set_wire_rc``) for every net, and a long net
over the macros is then estimated at about four times the resistance it will
have on M8.

The file was loaded in an OpenROAD session on the tech LEF, one cell library
and a one-cell netlist (``set_layer_rc`` stops without a linked design), and
``report_layer_rc`` listed the values above. ``mlse`` has not been laid out
with these settings. Whether M8 and M9 have room for the window's target bus
(7,680 bits to each of the six engines), and whether the grid of ``mlse``
can reach the power pins of its macros on M6, is not known.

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
``syn/pnr.sh`` prints that file, the router's DRC count, the fmax of the
final report, and the wall time and peak memory of the run (``time.txt``,
written by ``/usr/bin/time`` around the flow, where the peak is that of the
largest single step). It fails when:

* the flow fails, or a report (``6_hrx_summary.rpt``, ``5_route_drc.rpt``,
  ``6_finish.rpt``), ``time.txt`` or a file of the unit's abstract (the LEF
  and the WC and BC Liberty models) is missing,
* a line of the summary or of ``time.txt`` cannot be read, a corner has no
  constrained path, or the final report has no fmax,
* the router's last pass has no violation count in its log,
* any setup or hold slack at WC or BC is negative,
* a net is unrouted, or the router's DRC report or its last pass has a
  violation.

Results
~~~~~~~

ASAP7, 2,604 ps, after detailed routing with parasitics from the flow's
extraction. Cells and area are those of the routed netlist, including the
clock tree and the hold buffers. Every row was measured with
``make pnr UNIT=<unit>`` on 4 cores, one build folder per run of units,
outside the repository. The RTL column names the commit the run was made
on. The trellis step's row is its layout with the chain pins of Engine
placement below, run on 3 cores beside other layouts. Run on 06ed7e5, the
flow's synthesis step alone gave the same netlist for ``tiadc``, ``lvl``
and ``mon`` as on their older RTL, except one input bit of
``seq_lane_ctrl`` that they do not read (``cdr_freq_clear``). The ``lf``
row ran on 7f8b9ca, the loop filter that ships, on 2 cores beside other
runs. Its tracking lead is not built at 16 symbols. On aa23978, before the
lead, it routed with +59.0 and +24.3 ps at WC, +1,151.8 and +9.2 ps at BC
and 7,905 cells. On 7921d76, before the lobe hold of phase acquisition below 144
symbols, it routed with +105.8 and +30.3 ps at WC, +1,174.4 and +7.7 ps at
BC, 7,958 cells and no DRC violation in 43 min. The RTL of
``tiadc`` and ``csr`` has changed since their rows. ``tiadc`` on its RTL
failed global routing twice (see the table of unfinished layouts), and
``csr`` has not run again. The ``seq`` row ran on 9fa3401 on one core beside
other runs, and gave the same figures as on d7c684b. ``lvl`` on d7c684b routed with -1.2 ps of WC
setup slack on its near-count path (45,073 cells, fmax 383.8 MHz, no DRC
violation), so the configuration now over-repairs its setup by 30 ps. A
run with that over-repair on 9fa3401 passed global routing and was killed
by the kernel for memory at 8.8 GB halfway through the first pass of
detailed routing, beside a gate-level run, so it is not an attempt and the
row is still that of e48141b. The early DFE's group macro
(``mlse_dfe_group``, full size) routed on 9fa3401 with +158.8 and +29.1 ps
at WC, +905.0 and +7.6 ps at BC, 25,712 cells of 2,894.9 um2, no unrouted
net and no DRC violation (fmax 409.0 MHz, from the run's reports). Its
detailed route needed eight passes, from 10,999 violations to none. The
run was still writing the abstract when the session ended, so
``syn/pnr.sh`` has not passed it and it has no row below. The monitor's row includes
its four RAM macros, which are not counted among its cells.

=================  ============  ======  ==========  ========  =======  ========  =======  ===  =======  ==========  =========  ======
Unit               Size          Cells   Area (um2)  WC setup  WC hold  BC setup  BC hold  DRC  RTL      fmax (MHz)  Wall time  Memory
=================  ============  ======  ==========  ========  =======  ========  =======  ===  =======  ==========  =========  ======
``tiadc``          16 symbols    54,808  6,665.9     +527.3    +72.2    +1,421.1  +32.7    0    d70af70  481.5       116 min    14.8 GB
``lvl``            16 symbols    32,244  3,619.2     +185.9    +60.6    +1,211.2  +24.2    0    e48141b  413.6       35 min     8.6 GB
``pd``             16 symbols    1,549   170.4       +1,004.2  +17.2    +1,580.4  +2.8     0    06ed7e5  625.1       7 min      1.9 GB
``lf``             16 symbols    7,870   926.9       +80.0     +35.4    +1,167.7  +9.0     0    7f8b9ca  396.2       20 min     2.5 GB
``seq``            no parameter  7,231   804.0       +241.4    +26.4    +1,238.3  +10.8    0    9fa3401  423.3       34 min     1.9 GB
``csr``            16 symbols    14,262  1,621.2     +856.8    +74.6    +1,240.0  +25.5    0    06ed7e5  572.4       16 min     5.4 GB
``out``            16 symbols    3,650   467.8       +1,316.1  +10.6    +1,450.9  +3.3     0    f4c11cb  776.5       34 min     1.7 GB
``adapt``          16 symbols    16,087  1,840.2     +304.1    +64.4    +1,267.4  +16.1    0    06ed7e5  434.8       23 min     5.0 GB
``mon``            16 symbols    38,052  5,683.4     +248.0    +53.7    +1,284.6  +21.5    0    0ccb859  424.5       99 min     10.9 GB
``ffe_slice``      full          13,041  1,499.8     +536.2    +24.5    +1,389.0  +3.0     0    06ed7e5  483.6       12 min     4.0 GB
``mlse_step``      full          11,700  1,339.4     +427.1    +27.6    +1,339.0  +6.8     0    06ed7e5  459.4       25 min     3.8 GB
``mlse_slicer``    no parameter  1,759   175.5       +548.0    +77.8    +1,100.0  +38.0    0    06ed7e5  486.4       4 min      1.4 GB
``mlse_dfe_cell``  no parameter  32      4.4         +1,479.0  +26.2    +1,523.7  +12.6    0    06ed7e5  888.9       4 min      1.0 GB
=================  ============  ======  ==========  ========  =======  ========  =======  ===  =======  ==========  =========  ======

Slack is in ps. The FFE slice, the trellis step, the DFE slicer and the
prefix cell were laid out as blocks (M2 to M5 inside their ring), and their
abstracts are the macros of the FFE, the engine and the early DFE. The
slicer and the prefix cell have no clock, so their slack and fmax are those
of the paths from port to port against the virtual clock, with 20 % of the
period at each end. Clock tree synthesis found no clock net in them and went
on. The wall time and memory are those that ``syn/pnr.sh`` printed, where
the memory is the peak of the largest single step. ``csr``, ``pd``,
``ffe_slice``, ``mlse_slicer`` and ``mlse_dfe_cell`` gave the same figures
as their runs on the older RTL.

The prefix cell's row is its second layout, without port buffers. Its first,
with them, had 80 cells of 7.9 um2, setup slack +1,417.3 ps at WC and
+1,496.3 ps at BC, hold slack +78.8 ps and +38.6 ps, no DRC violation, an
fmax of 842.6 MHz, 5 min and 0.9 GB. The slicer and both layouts of the cell
passed the checks at the first attempt. Like the sequencer, the slicer and
the cell have no size parameter.

The hold slack of every unit rests on the buffers of the uncapped repair
above. The phase detector and the register file get a larger core
(``CORE_UTILIZATION`` 20 % and 25 %) because their ports need more pin
positions than the edge of a core at 50 % has. The first run of the phase
detector stopped at pin placement for that reason (796 ports, 780
positions). The DFE slicer (600 ports) gets 25 % and the window (12,853
ports) 14 % for the same reason. The prefix cell gets 25 % so that its core
is wider than the pitch of its M5 stripes.

The level unit routes clean at the default core of 50 %. Its first pass
of detailed routing leaves about 9,000 violations (8,848, most of them
end-of-line and spacing rules on M2 and M3, spread over the core), and
the next passes bring them to 1,248, 883, 20, 1, 1 and 0. Two earlier runs
were stopped after the first pass, which is why the unit had no routed
layout before. A run with the core at 35 % also routed clean (33,001 cells,
+161.2 ps of WC setup slack) but peaked at 9.8 GB.

The other units have no finished layout with this configuration:

=================  ==========  ==================================================
Unit               Size        State
=================  ==========  ==================================================
``tiadc``          16 symbols  two attempts on the RTL that takes its
                               offsets against the decisions, both failed
                               in global routing with congestion: 1,593
                               overflows on M2 to M7 at 50 % utilization
                               (0911789) and 197 at 40 % (17cb330, 21 min
                               of global routing, peak 1.4 GB). That is its
                               best figure
``mlse_window``    full        three attempts, all failed. The first stopped
                               in synthesis after 9 s at the flow's memory
                               check: Yosys collects the control delay line
                               (``window_ctrl``, 64 by 171 bits) into one
                               memory of 10,944 bits, over
                               ``SYNTH_MEMORY_MAX_BITS`` of 4,096, which the
                               configuration now raises for the window alone.
                               The second (RTL of 06ed7e5) failed in clock
                               tree synthesis after 47 min, peak 1.6 GB:
                               after detailed placement it had no setup
                               violation, and after hold repair detailed
                               placement could not legalize 14,587 instances
                               (see Window hold below). The third, with the
                               port budgets, passed global routing without
                               overflow (+1,096.3 ps of WC setup slack) and
                               was killed for memory at 23.8 GB at the start
                               of detailed routing. That is its best figure
``mlse_engine``    full        two attempts, both failed. The first failed
                               detailed placement with the 2 um halo. The
                               second (RTL of 06ed7e5, with the placement of
                               Engine placement below) failed in clock tree
                               synthesis after 28 min, peak 2.1 GB: setup
                               was met after detailed placement (+446.6 ps at
                               WC), and hold repair stopped at the resizer's
                               buffer limit (RSZ-0060) after 44,535 buffers
                               with -346.1 ps of hold slack left at the input
                               ports. Routing was not reached. That is its
                               best figure
``ffe``            full        no attempt ended. The run on 06ed7e5 with the
                               slice grid of FFE placement below was stopped
                               by choice after 152 min (peak 4.1 GB) in the
                               hold repair of clock tree synthesis, which had
                               stalled. That is its best figure: -1,097.5 ps
                               of WC setup slack after detailed placement
                               (was -4,555.4 ps), -307.7 ps after the clock
                               tree's setup repair, and hold at -1,104 ps
                               after 16,500 buffers
``mlse_dfe``       full        two attempts, both failed (see Early DFE):
                               global placement diverged in the first, and
                               the second stopped at the start of global
                               routing on 223 macro pins without an access
                               point, with -4,099 ps of WC setup slack after
                               clock tree synthesis. That is its best figure
``mlse``           full        set up and not run, because it needs the
                               abstracts of the engine, window and early DFE
                               and none of them has a finished layout (see
                               Detector level)
=================  ==========  ==================================================

Window hold
~~~~~~~~~~~

The window's second attempt shows a limit of the shared SDC for a large
block. Every data port has a minimum input delay of 0 ps against the ideal
clock at the port, while the window's own clock tree (11 buffers, 52,950
sinks on a core of about 360 um) reaches its flops 723 to 1,045 ps late at
WC and 497 to 786 ps late at BC. So every flop fed straight from a port
(1,419 of them, most on ``mlse_lvl_y_s4`` and ``ffe_mlse_y_s3``) failed hold
by 575 to 875 ps at WC, and 1,025 flop-to-flop paths of the shift lines
failed by up to about 250 ps from clock skew. Hold repair then put about 47
buffers in front of each port-fed flop, and 96.5 % of the 69,819 hold
buffers in the database sit on those input paths. They pile up at the
densest input pins, on the north and south edges at x = 123 to 175 um,
where the band within 2 um of the edge reaches 128 % utilization while the
core as a whole is at 19.3 %. Detailed placement reaches only 27 um, and
the rows within that reach were already 95 % full, so 14,587 cells stayed
unplaced. Rows and the power grid were ruled out, because the failures
follow the pin positions.

These figures come from reading the failed run's databases in OpenSTA with
the flow's WC and BC libraries, not from another flow run. The fix that the
analysis points to, and that has not run, is a minimum input delay of about
800 ps for the window, which stands for the parent's clock at the launching
flop. With it, 142 of the port-fed endpoints would still fail at WC, each
by less than 125 ps, and about 2,600 hold buffers would remain instead of
69,819. The boundary hold check then moves to the parent through the hold
arcs of the window's abstract. A larger reach of detailed placement would
likely legalize the piles too, but it would keep the 69,819 buffers and
add more than 1.2 ns to every data input at WC.

With the port budgets of this configuration the window ran again
(``make pnr UNIT=mlse_window``, RTL of the window unchanged since 06ed7e5).
After clock tree synthesis the tree reached its flops about 380 ps after the
port at WC and 200 ps at BC, hold repair found 2,347 endpoints with -207 ps
at worst and fixed them all with 5,015 buffers (2.5 % of the area), and
detailed placement legalized every cell. The report after the tree has no
setup violation (worst slack +1,122.2 ps at WC) and no hold violation. The
run was still in global routing when it was stopped at the end of the
session, so it is not counted as an attempt.

Two more runs on the same RTL did not end. One, with ``NUM_CORES=2``,
passed global routing and was killed by the kernel for memory in detailed
routing after 52 minutes, because a run of the engine was in detailed
routing beside it and the two needed more than the machine's 23 GB. The
engine's run had passed hold repair with the port budgets and global
routing, which is further than either of its attempts got. The other window
run was alone with ``NUM_CORES=4`` but shared the machine with seven
testbench builds. It reached global routing after 28 minutes and was
stopped by hand after 100 minutes, still in the router's pin access at
about one core. None of these counts as an attempt.

The third attempt ran on the same RTL with ``NUM_CORES=3`` on the layout
folder of a clean clone of 296c243. Global routing ended without overflow,
with a worst setup slack of +1,096.3 ps at WC, after 2 h 8 min and at
3.4 GB, of which 2 h went to the router's pin access of 88,288 instances in
50,704 groups at about 1.7 cores. Detailed routing was then resumed from that
result with ``NUM_CORES=5``. Its own pin access took another 1 h 47 min, and
at the start of its first iteration the kernel killed it for memory at
23.8 GB, beside a layout of ``tiadc`` that used about 1.3 GB. So the
window's detailed router needs more memory than the machine has at five
threads. This is the third failed attempt, so the window is listed as a
miss with its best figure (``pnr-partial``). A run resumed from the global
route with two threads, on a machine with nothing else large running, may
fit, and has not been made.

Engine placement
~~~~~~~~~~~~~~~~

The engine's 48 steps are placed by ``syn/pnr/mlse_engine_macros.tcl`` in
chain order, in seven rows of seven with every other row mirrored and
20 um channels, on a fixed die of 550 um square. The step's own pins
(``syn/pnr/mlse_step_pins.tcl``) put ``pm_in`` and ``survivor_in`` on its
left edge and ``pm_out`` and ``survivor_out`` on its right at the same
heights, so every chain wire runs straight across a channel. The engine's
clock port sits at the middle of the bottom edge, and its clock routes on M6
and M7 and is estimated with their RC (``syn/pnr/clock_rc.tcl``).

With the macro placer's order, the run on 06ed7e5 had -535.8 ps of WC
setup slack after detailed placement. The chain broke in three places (19
to 20, 31 to 32 and 43 to 44), and the clock port sat near a corner, 564 ps
of long-wire buffers before the tree's root. With the script, the second
attempt has +446.6 ps at WC after detailed placement. The flow's clock tree
command, run again on the placed database outside the flow, gives +494.7 ps
at WC and +1,320.2 ps at BC after the tree, with the clock at the steps
198 to 556 ps after the port.

Hold then fails at every input port, by up to 507 ps at WC and 366 ps at
BC, for the reason given in Window hold: each of the 8,218 input bits has a
minimum input delay of 0 ps against a clock that reaches its step late. The
resizer adds at most as many buffers as the design has instances, and that
cap stopped it at 44,535 buffers with -346.1 ps left. The window's fix
applies here too.

With the port budgets the engine passes hold repair and global routing
(+341.2 ps of WC setup slack, 13,018 cells, no overflow). Its detailed
route has never ended. The longest run resumed from that global route of
64bef71 (the engine's RTL unchanged since 06ed7e5) with ``NUM_CORES=2``
beside a seed sweep. Its first pass ended with 9,758 violations after
1 h 37 min at a peak of 18.1 GB, and it was stopped at the start of the
second pass to free the memory for the layouts of units whose RTL had
changed. So that run is not an attempt either, and the engine stays listed
with the best figure of its two attempts.

FFE placement
~~~~~~~~~~~~~

The FFE holds 144 slices. ``syn/pnr/ffe_macros.tcl`` places them in a grid
of 12 by 12 in symbol order on a die of 916 um square, with the tap logic
and the root of the reset in a wider channel through the middle, and
``syn/pnr/ffe_pins.tcl`` puts the clock, reset, side and configuration pins
at the middle of the bottom edge and the bank and tap pins at the middle of
the top. ``syn/pnr/ffe_trees.tcl`` gives every net of more than 32 loads a
balanced buffer tree of at most 8 loads per buffer before global placement
(5,795 buffers on 268 nets), so that placement is not timing driven, and
``syn/pnr/ffe_repair.tcl`` applies the library's slew limit to the slice
pins, which the abstract leaves open. With the macro placer's layout the tap
word and the reset crossed up to 1.6 and 2.2 mm of chained buffers, and the
reset's recovery slack was -1,707.4 ps. It is +958.9 ps now.

In the layout with the script the tap word was late before it left the
FFE's own logic. It was picked by comparing the block's epoch bit from
``tiadc_ffe_side_s1`` with ``cfg_epoch`` in the cycle the block arrived, and
after placement the selected word was ready at 1,091 ps (520.8 ps of input delay, 291 ps to the
compare and 279 ps through it and the select), while a slice needs it at
its pin by 1,075 ps (its setup is 1,475 ps). The broadcast to the far slice
then added 1,082 ps, and even from the tap registers the worst path failed
by 359 ps. The hold failure has the cause of Window hold, with the clock at
the slices about 1,159 ps after the port at WC.

The select is therefore made a cycle early now. The FFE takes the epoch of
the block at s0 (``top_ffe_epoch_s0``), selects the word of that block in
the cycle before it arrives and registers it in one copy per 12 slices
(``TAP_GROUP``), which are two adjacent columns of six in a block of the
grid. A copy reaches its farthest slice over about 0.3 mm instead of
0.9 mm, with a whole cycle for it, and the select reaches the 12 copies
in the cycle before. No latency is added (``doc/units/ffe.rst``, Tap
timing). A tap bit now has 12 loads, below the 33 at which
``syn/pnr/ffe_trees.tcl`` builds a tree, so the resizer buffers it, and
global placement pulls each copy among its own slices. The FFE with the
copies has not been laid out, so the figures above are those of the
earlier RTL.

Before placement (``make synth UNIT="ffe_slice ffe"``) the 12 copies are
2,592 of the unit's 3,661 flops. The worst path into a copy starts at
``csr_lane_cfg``, runs through the bank's reload test and the select, and
arrives at 1,346 ps (+1,208 ps of slack). From a copy a tap bit reaches its
slices through one buffer level at 192 ps (+798 ps). In layout the first
path also carries the 520.8 ps of input delay and the wire to the farthest
copy, which leaves about 690 ps for that wire.
