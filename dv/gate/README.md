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
| `trim_offset`, `trim_gain`, `trim_skew` | 6 per ADC slice each |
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

Measured with `make gate` (`GATE_SIZE=small`) on the shared build machine,
with `/usr/bin/time` around each tool:

| Step | Figure |
| --- | --- |
| Netlist | 526,003 cells (35,499 flops, 1 latch, 4 RAM macros), 69,996 um2 |
| Yosys mapping | 3,802 s, 5.2 GB peak |
| Icarus compile (`iverilog`) | 140 s, 6.3 GB peak |
| Icarus run, 400 cycles (`vvp`) | 224 s, 2.6 GB peak |

The reset check passes at this size: 400 edges checked, no unknown bit on a
control output, no PCS data with `pcs_valid` low and no APB error
(`RESULT xcheck cycles=400 checked_from=1 checked=400 x_samples=0`).

The closed-loop test on the netlist has not run. The Liberty flattening
wrote a 1.95 GB expression netlist (Yosys, 8.7 GB peak), because every
flattened cell keeps its long hierarchical names, and Verilator had reached
11.2 GB after 90 s of reading it, still growing, when we stopped it to keep
the shared machine's layout run alive. Shorter net and cell names before
the flattening, or a cell library built from Liberty instead of a flat
netlist, are the next steps to try, on an otherwise idle machine.

The 16-symbol reduced build does not fit on this machine while it is shared.
Its generic netlist is about 1,170,000 cells with 74,400 flops, and with the
RAMs as macros about 41,600 flops remain. From the Icarus compile of unit
netlists (13.6 kB per ASAP7 cell, and 6.3 GB for the 526,003 cells above) its
ASAP7 netlist of about 800,000 cells needs some 11 GB to compile, and the
mapping was stopped by the out-of-memory killer at 5.4 GB when the RAMs were
still flops.

