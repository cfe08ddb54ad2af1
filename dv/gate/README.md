# Gate-level checks

We check the synthesized top in two simulators. `syn/gate.sh <build-dir>`
(`make gate`) synthesizes `hrx_top` with the unit recipe `syn/synth.tcl`,
with no black box, and then runs both checks on the netlist. It exits
non-zero when a check fails, cannot run or is left out, so a missing
netlist, tool or result line is a failure.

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

`GATE_NETLIST=<file>` checks a netlist made elsewhere, for example a routed
one, and `GATE_STEPS=top` runs the closed-loop tests alone, on a netlist whose
reset check has already run. The script still exits non-zero then, because
the reset check did not run in it.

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

The testbench `dv/tb/hrx_tb.sv` runs on the netlist in Verilator.
`hrx_top_gate.sv` takes the RTL top's name and parameters and instantiates
the netlist, renamed `hrx_top_netlist`. The test is `top_acquire` (pam4_53g
on the mid channel, seed 1) unless `GATE_TESTS` lists others. The bound
checkers are left out, because the modules they bind to are gone.

`GATE_TESTS` takes one word per run. A word is a test name of `dv/tb/tb.mk`,
optionally followed by knobs joined with `+`, which go to the binary as
plusargs. For example

```
make gate GATE_SIZE=reduced GATE_STEPS=top \
  GATE_TESTS="reset_lane top_acquire+SEED=2 top_acquire+MODE=nrz_26g+PPM=-200"
```

runs three tests one after the other, on the netlist and binary of an earlier
`make gate` in the same `BUILD`, which are not made again while no source is
newer. `SEED`
also seeds Verilator, as `make top_acquire SEED=<n>` does, and otherwise the
seed is 1. Each run writes its log to `tb_asap7/<word>.log`, with `+` and `=`
turned into `_` and the name in lower case, and passes on `N passed, 0 failed`
with exit code 0. The script runs every word and fails if any run fails, so
a test with a known failure on a netlist (`nrz_acquire`, below) fails it too.
`GATE_TEST`, the older one-name form, is read when `GATE_TESTS` is not set.

The build defines `HRX_GATE`, which leaves out the two places where the
testbench reads signals inside the RTL, the climb count of `nrz_acquire` and
the applied eye-scan offset of `eye_pcs`. Their checks then fail on a
netlist, which for `eye_pcs` are the `_bursts`, `_offset_rule` and `_valid`
checks of every scan. Run by hand on the small netlist's binary
(`+TEST=nrz_acquire +MODE=nrz_26g`), the test locks and ends with 4 passed
and 1 failed, the climb count.

The netlist goes to Verilator as synthesis wrote it, one instance per cell,
after two rewrites that change no connection:

1. Yosys reads it with the cells as black boxes, makes every net and
   instance name private except the ports (`rename -hide`) and writes it
   again, so the names are short (`_123_`). The small netlist goes from
   622 MB to 66 MB.
2. `split_cells.awk` spreads the instances of each cell over numbered copies
   of its model, at most 256 per copy. Verilator 5.052 walks the list of all
   instances of a module for every instance when it decides what to inline.
   With the 97,183 XNOR2 cells of the small netlist in one module, that step
   had run for over half an hour when we stopped it.

Verilator then inlines every cell, so the C++ holds one flat module, and
compiles it at `-O0` with two jobs. The DFG pass is turned off
(`-fno-dfg`). We have not measured a build with it on.

## Cell models

`cells.sh` builds the cell models from the same Liberty files as the
synthesis, into the build folder, and checks them against the platform's
own models (the ones Icarus uses) before any netlist is compiled.

| Cells | Model | Check |
| --- | --- | --- |
| 169 combinational | one `assign` per output from the Liberty function (`liberty_comb.awk`) | a Yosys SAT proof per cell that the model equals the platform's |
| 23 flops and latches | Yosys `read_liberty -ignore_miss_func` and `write_verilog` | `hrx_gate_cells_tb.sv` in both simulators, traces equal line by line |
| 10 ICG | none, because Liberty gives no function | a netlist that uses one fails to build |

The sequential check drives every flop and latch from one LFSR. Each of its
20,000 steps changes one pin (clock, data, `RESETN`, `SETN`, scan enable or
scan input), so no two edges race, and prints every output. It runs in
Icarus with the platform's models and in Verilator with ours, and the two
traces must match with no unknown value in the platform's. In 5,227 steps
both `SETN` and `RESETN` of `DFFASRHQNx1` are low. The flop then holds `QN`
low, as its Liberty says (`clear_preset_var1 : L`), and it follows whichever
pin is released last. Swapping the set and reset priority in our model makes
8,693 steps differ, and a wrong expression in one combinational model fails
its proof.

The models were first tried on the sequencer's own netlist
(`make synth UNIT=seq`, 1,809 cells with 318 set/reset flops). A testbench
made for that run drove it for 40,000 cycles with random inputs, resets and
two configurations, in Icarus with the platform's models and in Verilator with
ours, short names and copies, and the outputs matched in every cycle. That
testbench is not kept.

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
run.

## Results

### The reduced netlist of d661745

The newest netlist is that of the reduced build (16 symbols) from the RTL
of d661745, with the margin check of the lock monitor, the tracking bound
and the detector rules of this release. It was made and checked with
`make gate GATE_SIZE=reduced GATE_TESTS=top_acquire` beside a seed sweep of
seven testbench runs at a time, so the wall times are only a guide (1 h
41 min in all, peak 12.2 GB).

| Step | Result |
| --- | --- |
| Netlist | 720,414 cells (42,435 flops, 1 latch), 93,842.3 um2 |
| Icarus compile (`iverilog`) | 188 s, 8.6 GB |
| Icarus run, 400 cycles (`vvp`) | 407 s, 3.6 GB |
| Short names (Yosys) | 229 s, 9.6 GB |
| Verilator | 1,178 s, 12.2 GB |
| C++ build (`make -j 2`) | 1,123 s, 1.5 GB |
| `top_acquire` | 13 passed, 0 failed, lock at 348,464 UI, 0 errors in 25,568 bits, 123 s |

The reset check passes (`RESULT xcheck cycles=400 checked_from=1
checked=400 x_samples=0 first_x=-1 data_faults=0 apb_errors=0`). The 14
PASS and RESULT lines of `top_acquire` and its count line are equal to
those of `make top_acquire BUILD_SIZE=reduced` on the RTL binary of the
same commit.

Three tests of the checks added since then ran on the same netlist binary
with `dv/gate/compare.sh` (seed 1, one run at a time beside the sweep), and
the same plusargs ran on the RTL binary of `make tb-build
BUILD_SIZE=reduced` of d661745. Each log is equal to the RTL's in its PASS,
FAIL and RESULT lines.

| Test on the netlist | Result | Run time |
| --- | --- | --- |
| `wrong_lock` (pam4_53g) | 17 passed, 0 failed | 877 s |
| `lock_margin_noise` (pam4_53g) | 19 passed, 0 failed | 1,141 s |
| `eye_pcs` | 40 passed, 0 failed | 946 s |

The `eye_pcs` run found the eye-scan offset in `pi_code`, as the test did
then. The rest of the CI list has not run on this netlist.

### The reduced netlist of 06ed7e5

This netlist is that of the reduced build (16 symbols) from the RTL of
06ed7e5. It was made and checked with
`make gate GATE_SIZE=reduced GATE_TESTS=top_acquire` alone on the build
machine (8 cores, 24 GB), in 54 minutes of wall time.

| Step | Result |
| --- | --- |
| Netlist | 709,229 cells (41,532 flops, 1 latch, 4 RAM macros), 92,124.1 um2 |
| Yosys mapping | 1,339 s, 6.9 GB |
| Icarus compile (`iverilog`) | 101 s, 8.4 GB |
| Icarus run, 400 cycles (`vvp`) | 257 s, 3.6 GB |
| Short names (Yosys) | 145 s, 9.5 GB |
| Verilator | 775 s, 12.0 GB |
| C++ build (`make -j 2`) | 579 s, 1.3 GB |
| `top_acquire` | 13 passed, 0 failed, lock at 348,464 UI, 0 errors in 25,696 bits, 17 s |

The reset check passes (`RESULT xcheck cycles=400 checked_from=1
checked=400 x_samples=0 first_x=-1 data_faults=0 apb_errors=0`), so every
control output is known from the first checked edge. The PASS, FAIL and
RESULT lines of `top_acquire` on the netlist are equal line for line to
those of `make top_acquire BUILD_SIZE=reduced SEED=1` on the RTL of the same
commit.

Seven more tests then ran on the same netlist binary, each with the
arguments that `syn/gate.sh` gives it (seed 1), and on the RTL binary of
`make tb-build BUILD_SIZE=reduced` of the same commit. Every log is equal to
the RTL's in its PASS, FAIL and RESULT lines. `make gate GATE_SIZE=reduced
GATE_TESTS="top_acquire eye_lock_mask hist_after_reset eye_long_dwell
phase_step relock_reload freq_step soak"` runs them all.

| Test on the netlist | Result | Run time |
| --- | --- | --- |
| `eye_lock_mask` | 61 passed, 0 failed | 61 s |
| `hist_after_reset` | 35 passed, 0 failed | 64 s |
| `eye_long_dwell` | 13 passed, 0 failed | 29 s |
| `phase_step` (0.25 UI) | 9 passed, 0 failed | 20 s |
| `relock_reload` (loss of lock, loss of signal and a timeout) | 42 passed, 0 failed | 79 s |
| `freq_step` (40 ppm) | 12 passed, 0 failed | 17 s |
| `soak` (120 operations) | 131 passed, 0 failed | 271 s |

The rest of the 16-symbol CI list, with the three variants that
`dv/run_tests.sh` adds, then ran the same way with `dv/gate/compare.sh`,
which starts each test on both binaries with the arguments of
`syn/gate.sh` and compares the PASS, FAIL and RESULT lines. All 26 runs
pass on the netlist with lines equal to the RTL's (`bash dv/gate/compare.sh
<netlist Vhrx_tb> <RTL Vhrx_tb> <out> <word>...`, two runs at a time beside
two layouts, so the times are only a guide). So every test of the 16-symbol
CI list has now passed on the shipping netlist. The two listed seed runs
of `top_acquire` that CI added afterwards have not run on it. The 144-symbol runs of the
list (`top_sj`, `detect_short` and the 144-symbol variants) have no netlist
to run on (`gate-full`).

| Test on the netlist | Result | Run time |
| --- | --- | --- |
| `ts_relock` | 122 passed, 0 failed | 227 s |
| `adapt_converge` | 6 passed, 0 failed | 214 s |
| `pi_wrap_ramp` | 9 passed, 0 failed | 114 s |
| `mon_bringup` | 40 passed, 0 failed | 91 s |
| `mlse_fullscale` | 9 passed, 0 failed | 254 s |
| `commit_tables` | 56 passed, 0 failed | 212 s |
| `mon_hist_snr` | 27 passed, 0 failed | 78 s |
| `sigdet_flap` | 11 passed, 0 failed | 81 s |
| `los_relock` | 14 passed, 0 failed | 58 s |
| `mon_prbs_los` | 17 passed, 0 failed | 36 s |
| `commit_tables` (MODE=pam4_26g) | 56 passed, 0 failed | 160 s |
| `ui_pause` | 19 passed, 0 failed | 29 s |
| `commit_ffe_main` | 19 passed, 0 failed | 31 s |
| `commit_inflight` | 9 passed, 0 failed | 18 s |
| `mode_switch` | 20 passed, 0 failed | 31 s |
| `pi_wrap` | 12 passed, 0 failed | 19 s |
| `detect_switch` | 13 passed, 0 failed | 27 s |
| `commit_detect` | 10 passed, 0 failed | 19 s |
| `single_level` | 68 passed, 0 failed | 20 s |
| `commit_back2back` | 11 passed, 0 failed | 20 s |
| `reset_apb` | 17 passed, 0 failed | 21 s |
| `commit_precode` | 14 passed, 0 failed | 18 s |
| `reset_lane` | 25 passed, 0 failed | 37 s |
| `long_bringup` | 8 passed, 0 failed | 21 s |
| `reach` (MODE=pam4_26g, CHANNEL=short, PPM=200) | 17 passed, 0 failed | 33 s |
| `freq_step` (STEP_PPM=-40) | 12 passed, 0 failed | 23 s |

### Earlier netlists

The netlists below were synthesized from the RTL before this release's
acquisition changes, and measured on the shared build machine
(8 cores, 24 GB) with `/usr/bin/time` around each tool, while other builds
and a layout run were going. The first four rows come
from `make gate GATE_SIZE=<size>` run up to the reset check, and the others
from `make gate GATE_SIZE=<size> GATE_STEPS=top GATE_NETLIST=<that netlist>`,
whose own peak is Verilator's.

| Step | `small` | `reduced` |
| --- | --- | --- |
| Netlist | 527,407 cells (35,506 flops, 1 latch, 4 RAM macros), 70,156 um2 | 708,624 cells (41,522 flops, 1 latch, 4 RAM macros), 92,045 um2 |
| Yosys mapping | 927 s, 5.4 GB | 1,281 s, 7.0 GB |
| Icarus compile (`iverilog`) | 85 s, 6.3 GB | 104 s, 8.4 GB |
| Icarus run, 400 cycles (`vvp`) | 191 s, 2.6 GB | 248 s, 3.6 GB |
| Short names (Yosys) | 101 s, 7.0 GB | 161 s, 9.5 GB |
| Verilator | 595 s, 9.0 GB | 771 s, 12.0 GB |
| C++ build (`make -j 2`) | 465 s, 0.8 GB | 684 s, 0.8 GB |
| `top_acquire` run | 33 s, 55 MB | 52 s, 68 MB |

The reset check passes at both sizes: 400 edges checked, no unknown bit on a
control output, no PCS data with `pcs_valid` low and no APB error
(`RESULT xcheck cycles=400 checked_from=1 checked=400 x_samples=0`).

`top_acquire` passes on the small netlist with 12 checks passed and none
failed. The lane locks 348,464 UI after signal detect and the data check
finds 0 errors in 25,696 bits. It passes on the reduced netlist too, with
the same counts. At each size every result line is the same as in RTL
(`make top_acquire BUILD_SIZE=small` and `BUILD_SIZE=reduced`, which differ
from each other in the FFE taps and the PPM readout). That is what we expect
from a netlist that matches the RTL cycle for cycle, because the stimulus
depends only on the seed.

On this release's RTL as it stood before the eye scan's leading settle gap,
the small build's netlist (526,719 cells) passes both checks again: the reset
check in `make gate`, and `top_acquire` with `GATE_STEPS=top`, lock at
348,464 UI with no bit error and 12 passed, 0 failed. The reduced build's
netlist was made from the same RTL, as the next section says.

Two earlier builds of the small netlist passed the same test. With the cell
models as Yosys writes them, one assignment per gate, Verilator peaked at
13.2 GB. With the names as synthesized as well, it peaked at 15.7 GB, of
which 5.7 GB was reading the netlist. The reduced netlist with those cell
models was stopped at 15.8 GB and still growing, when the shared machine
had 2.8 GB left.

### More tests on the earlier reduced netlist

The reduced build's netlist of that RTL has 708,226 cells. It passes
both checks of `make gate GATE_SIZE=reduced`. The reset check finds no
unknown bit in its 400 edges, and `top_acquire` passes its 12 checks with a
log equal line for line to the RTL's. We then ran 44 more runs of 28 tests
on its binary, with
`make gate GATE_SIZE=reduced GATE_STEPS=top GATE_TESTS="<words>"` in six
batches, at most two runs at a time while other jobs loaded the machine, so
the wall times are only a guide. Each log was compared with the log of the
same plusargs on the RTL binary of `make tb-build BUILD_SIZE=reduced`.

| Test | Knobs | Result | Wall time | Log as in RTL |
| --- | --- | --- | --- | --- |
| `top_acquire` | `SEED=2` | 12 passed, 0 failed | 53 s | yes |
| `top_acquire` | `MODE=pam4_26g` | 12 passed, 0 failed | 60 s | yes |
| `top_acquire` | `SEED=3` | 12 passed, 0 failed | 59 s | yes |
| `top_acquire` | `MODE=nrz_26g` | 12 passed, 0 failed | 41 s | yes |
| `top_acquire` | `MODE=pam4_26g CHANNEL=short PPM=-200 SEED=2` | 12 passed, 0 failed | 57 s | yes |
| `top_acquire` | `CHANNEL=short PPM=-200 SEED=3` | 12 passed, 0 failed | 39 s | yes |
| `top_acquire` | `DETECT=mlse CHANNEL=long` | 12 passed, 0 failed | 154 s | yes |
| `top_acquire` | `PRECODE=1 MODE=pam4_26g` | 12 passed, 0 failed | 57 s | yes |
| `top_acquire` | `CHANNEL=long PPM=-200 MODE=nrz_26g` | 12 passed, 0 failed | 14 s | yes |
| `top_sj` | defaults | 4 passed, 0 failed | 61 s | yes |
| `pi_wrap` | defaults | 10 passed, 0 failed | 80 s | yes |
| `pi_wrap_ramp` | defaults | 8 passed, 0 failed | 342 s | yes |
| `single_level` | defaults | 59 passed, 0 failed | 64 s | yes |
| `los_relock` | defaults | 11 passed, 0 failed | 179 s | yes |
| `los_relock` | `MODE=nrz_26g` | 11 passed, 0 failed | 54 s | yes |
| `sigdet_flap` | defaults | 9 passed, 0 failed | 220 s | yes |
| `sigdet_flap` | `SEED=2` | 9 passed, 0 failed | 62 s | yes |
| `reset_lane` | defaults | 23 passed, 0 failed | 39 s | yes |
| `reset_lane` | `MODE=pam4_26g` | 23 passed, 0 failed | 54 s | yes |
| `reset_apb` | defaults | 16 passed, 0 failed | 47 s | yes |
| `reset_apb` | `MODE=nrz_26g` | 16 passed, 0 failed | 13 s | yes |
| `commit_back2back` | defaults | 9 passed, 0 failed | 56 s | yes |
| `commit_inflight` | defaults | 7 passed, 0 failed | 98 s | yes |
| `commit_detect` | defaults | 7 passed, 0 failed | 69 s | yes |
| `commit_precode` | defaults | 11 passed, 0 failed | 40 s | yes |
| `commit_ffe_main` | defaults | 14 passed, 0 failed | 118 s | yes |
| `mode_switch` | defaults | 14 passed, 0 failed | 93 s | yes |
| `mode_switch` | `FROM=nrz_26g TO=pam4_53g` | 14 passed, 0 failed | 75 s | yes |
| `ts_relock` | defaults | 108 passed, 0 failed | 577 s | yes |
| `ts_relock` | `SEED=2` | 108 passed, 0 failed | 186 s | yes |
| `ui_pause` | defaults | 18 passed, 0 failed | 123 s | yes |
| `detect_short` | defaults | 12 passed, 0 failed | 192 s | yes |
| `mlse_fullscale` | defaults | 7 passed, 0 failed | 373 s | yes |
| `detect_switch` | defaults | 12 passed, 0 failed | 71 s | yes |
| `adapt_converge` | defaults | 5 passed, 0 failed | 472 s | yes |
| `commit_tables` | defaults | 43 passed, 0 failed | 367 s | yes |
| `commit_tables` | `MODE=pam4_26g` | 43 passed, 0 failed | 132 s | yes |
| `mon_prbs_los` | defaults | 15 passed, 0 failed | 142 s | yes |
| `mon_hist_snr` | defaults | 25 passed, 0 failed | 233 s | yes |
| `mon_bringup` | defaults | 38 passed, 0 failed | 175 s | yes |
| `long_bringup` | defaults | 7 passed, 0 failed | 38 s | yes |
| `nrz_acquire` | `MODE=nrz_26g` | 4 passed, 1 failed | 53 s | no |
| `reach` | `MODE=pam4_53g CHANNEL=mid PPM=200` | 15 passed, 0 failed | 21 s | yes |
| `reach` | `MODE=pam4_26g CHANNEL=short PPM=200` | 15 passed, 0 failed | 18 s | yes |

Every log is the same as the RTL's except that of `nrz_acquire`, where the
netlist build leaves out the climb count. Its `RESULT` line then gives
`climbs=0` and `nrz_acquire_first_climb` fails, while the lock (348,464 UI)
and the other checks match. The stimulus depends on the seed and on the
lane's own outputs, because `pi_code` closes the loop through the ADC model.
A netlist that went wrong in some cycle would therefore most likely show it
in a lock time, a phase, a register value or a data check of the log. An
equal log is still not a comparison of the outputs cycle by cycle.

These runs cover every test and variant of the 16-symbol CI list as it
stood then, with `detect_short` and `top_sj` from the 144-symbol list.
`eye_lock_mask`, `hist_after_reset`, `eye_long_dwell` and `phase_step` were
added to the list later and have not run on a netlist. The netlist was synthesized before
the eye scan's leading settle gap, which changed `hrx_seq` only. The long runs of
`dv/tb/tb.mk` (`detect_ber` and the seed and reach matrices) have not run on
a netlist.
