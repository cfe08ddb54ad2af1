# Gate-level checks

We check the synthesized top in two simulators. `syn/gate.sh <build-dir>`
(`make gate`) synthesizes `hrx_top` with the unit recipe `syn/synth.tcl`,
with no black box, and then runs both checks on the netlist. It exits
non-zero when a check fails or cannot run, so a missing netlist, tool or
result line is a failure.

`GATE_SIZE` picks the parameters from `rtl/hrx_<size>.f`:

| `GATE_SIZE` | `SYMBOLS` | `ADC_SLICES` | `MLSE_BLOCK` | Trellis steps |
| --- | --- | --- | --- | --- |
| `small` (default) | 16 | 1 | 16 | 1 engine of 40 |
| `reduced` | 16 | 16 | 8 | 2 engines of 32 |

`small` is the smallest set the RTL takes. `SYMBOLS` must be a multiple of
the adaptation's lane spacing (8) and at least the Viterbi warm-up and
look-ahead (12 each), because the window takes them from the blocks on either
side, and the testbench needs it to divide 144. That leaves 16. `MLSE_BLOCK`
16 gives one engine, and one ADC slice is the smallest correction. The set
passes Verilator's lint and slang and runs `top_acquire` in RTL
(`make top_acquire BUILD_SIZE=small`). Results go to `$(BUILD)/gate/<size>/`.

## Reset from unknown values

`hrx_gate_xcheck_tb.sv` runs the netlist in Icarus with the ASAP7 cell
models (`*RVT*.v` and `empty.v` of the platform's `verilog/stdcell`). No flop
or latch has an initial value, and the script fails if the netlist sets one.
Both reset pins are held low for 6 cycles with the clock running and every
input known, then released together. The lane gets PAM4-like blocks from an
LFSR with `adc_valid` and `sigdet_async` high, and the APB side makes a few
transfers (ID, STATUS, IRQ_ENABLE, IRQ_SET, PI_CODE, an unmapped address,
HIST_DATA during the clear sweep, COMMIT) with their `pslverr` checked.

From the first rising edge after the release to edge 400, at every falling
edge, these outputs must be 0 or 1 in every bit:

| Output | Bits |
| --- | --- |
| `pi_code` | 7 |
| `adc_rate` | 1 |
| `trim_offset`, `trim_gain`, `trim_skew` | 96 each |
| `pcs_valid`, `pcs_marker` | 1 each |
| `irq`, `pready`, `pslverr` | 1 each |

While `pcs_valid` is low, `pcs_data` and `pcs_lowconf` must also be zero.
We start checking on edge 1 rather than on edge 3, where the lane leaves
reset, because with both pins low every flop with a reset was cleared
asynchronously. The run ends with a `RESULT xcheck` line and `PASS xcheck`
or `FAIL xcheck`.

## Closed-loop test

The testbench `dv/tb/hrx_tb.sv` reaches the lane through its ports only, so
it runs on the netlist unchanged. `hrx_top_gate.sv` takes the RTL top's name
and parameters and instantiates the netlist, renamed `hrx_top_netlist`.
Yosys reads the Liberty cells with `read_liberty -ignore_miss_func`,
flattens them into the netlist and writes plain expressions, which Verilator
builds as `tb.mk` does. The bound checkers are left out, because the
modules they bind to are gone. The test is `top_acquire` at seed 1 unless
`GATE_TEST` names another, and it passes on `N passed, 0 failed` with exit
code 0.

## Mapping

The recipe defines `HRX_RAM_MACRO`, so each of the four histogram RAMs is
an instance of the ASAP7 macro `fakeram7_256x32`, read as a Liberty cell.
The platform gives the macro only as a black box, so both simulators take our
own model `fakeram7_256x32.v`. Like the macro it does one read or write per
cycle with no write mask, and read data is valid only in the cycle after a
read. The model drives unknown read data after a write or an idle cycle, so
a netlist that relies on the output holding sees unknown values. The
recipe keeps the ICG cells out, so the latch of `hrx_clock_gate` is mapped
to `DLLx1` and its gating to ordinary cells.

With `GATE_MAPPING=generic` the netlist stops at Yosys's own gates
(`synth -flatten -booth -noabc`, no Liberty), Icarus uses Yosys's
`simcells.v`, and Verilator builds the expression form written in the same
run. `GATE_NETLIST=<file>` checks a netlist made elsewhere, for example a
routed one.

## Size and resources

The 16-symbol top is about 1,170,000 generic cells before abc, with about
74,400 flops and one latch, and the histogram RAMs alone are 32,768 flops. Yosys
needs about 5.5 GB and 24 minutes for the generic netlist, and Icarus needed
more than 9 GB to compile it with `simcells.v`. Run `make gate` on an
otherwise idle machine.

Neither check has run to the end yet. On a shared machine the ASAP7
synthesis was stopped by the out-of-memory killer as abc started, and
Icarus needed more memory than was free to compile the generic netlist.
The pieces were run on small designs only: the recipe's mapping, the ASAP7
cell models in Icarus from unknown values, the Liberty flattening in
Verilator, a lint of the testbench on the netlist wrapper, and the reset
check against a stub top with and without a flop left unreset.
