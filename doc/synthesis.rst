Synthesis and timing
====================

``make synth`` maps every unit of the full build (``SYMBOLS = 144``,
``ADC_SLICES = 48``, ``MLSE_BLOCK = 24``) to the ASAP7 RVT library at the slow
corner and times it with OpenSTA at 2,604 ps (384 MHz). The whole lane does
not fit the build machine as one netlist, since the FFE alone is well over a
million cells, so we synthesize each unit on its own and let a unit that
contains another see it as a black box. The repeated modules (the FFE output
slice, and the Viterbi trellis step and engine) are therefore mapped once.

.. code-block:: text

   make synth BUILD=build/synth              # every unit
   make synth BUILD=build/synth UNIT=mlse_dfe

Results go to ``$(BUILD)/synth/<unit>/`` and the table of all units to
``$(BUILD)/synth/summary.txt``. The target fails when a unit does not
synthesize or time, or when any figure of the summary cannot be read.

Flow
----

``syn/synth.sh`` holds the table of units, each a name, the file of its top
module and any parameter it needs beyond the build's. A unit whose file does
not exist yet is skipped, so units appear in the run as their RTL lands.
The parameters ``SYMBOLS``, ``ADC_SLICES``, ``MLSE_BLOCK`` and
``ACS_PER_STAGE`` are taken from ``rtl/hrx_full.f`` and passed to the units
that declare them. Two Yosys jobs run at a time, with ``TMPDIR=/tmp``.

``syn/synth.tcl`` reads the sources with ``read_slang``, with every other unit
of the table marked as a black box. It runs the generic ``synth`` with Booth
multipliers and flattening, maps the flops to the library (every flop with
an asynchronous reset becomes ``DFFASRHQNx1``, the only such cell) and maps
the logic with ``abc`` against the AO, OA, SIMPLE and INVBUF libraries with a
delay target of one clock period. The cells that the ASAP7 platform of
OpenROAD-flow-scripts does not use (``*x1p*``, ``*xp*``, scan and clock-gate
cells) are left out.

``syn/sta.tcl`` times the netlist before placement, with an ideal clock and
no wire load:

* every data input arrives at the clock edge through a ``BUFx2`` and every
  output is due at the next edge, because unit ports are registered on at
  least one side,
* the resets are false paths, because their buffer trees are built only at
  placement,
* a unit contained in this one is linked through the timing model that the
  contained unit's own run wrote (``write_timing_model``), so the tap fan-out
  of the FFE, for example, is timed into the 144 slice models with their pin
  capacitance and setup arcs. The contained unit must therefore have run
  first, which the order of the table ensures.

``syn/report.py`` gathers, per unit, the cell count and area (both without
the instances of other units), the worst setup slack and the start and end
of the worst path.

Because no wire or placement is modelled, high-fan-out nets are timed with
their pin loads only and without the buffer trees that placement adds. A
net such as the FFE tap bus shows up slower than it will be after buffering.
Paths between units are not timed, apart from the register at each end.

Results
-------

The table below is ``summary.txt`` of ``make synth BUILD=build/synth``.

=========  ======  ==========  ===========  =============================================================
Unit       Cells   Area (um2)  Worst slack  Worst path
=========  ======  ==========  ===========  =============================================================
ffe_slice  9,011   1,066.9     +951 ps      tap input, product, compressor tree, ``sum_s2``
ffe        7,516   1,114.1     +401 ps      ``cfg_epoch``, tap select, buffer tree, slice tap input
lf         2,457   323.5       +451 ps      configuration copy (gear shift), frequency add, ``freq_s6``
=========  ======  ==========  ===========  =============================================================

The FFE row excludes its 144 slices, which add 144 times the slice row
(about 1.30 million cells and 153,600 um2). Only these units had finished
when the table was taken. The early DFE and ``hrx_lvl`` spend most of their
time in ``abc`` (the early DFE is about 400,000 generic gates before mapping),
and on a loaded machine their runs took longer than an hour.
