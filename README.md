# Hamina-RX

Hamina-RX is the receive DSP of one 106.25 Gb/s PAM4 lane of an eight-lane
800G retimer. Every clock it takes 144 samples of a 7-bit time-interleaved ADC
and, 60 clocks later, hands the PCS 144 decided symbols, with the sampling
clock recovered from the data. It is written in SystemVerilog for ASAP7 at
384 MHz.

```
            +--------+   +-------+   +------------------+   +-------+
adc_sample->| tiadc  |-->|  ffe  |-->| mlse: early DFE  |-->|  out  |--> pcs_data, pcs_lowconf,
  (144x7)   | s1     |   | s2-s3 |   | s4, delay to s56 |   | s60   |    pcs_marker, pcs_valid
            +--------+   +-------+   +------------------+   +-------+
               |  trims              |        |     ^        UI counter, timestamps
               v                     v        v     |
     trim_offset/gain/skew         +----+   +-----+ | targets
                                   | pd |   | lvl |-+
                                   | s5 |   | s5  |---> errors --> seq (lock monitor)
                                   +----+   +-----+
                                     |
                                   +----+
     pi_code <---------------------| lf | s6 filter, s7 PI code (9-cycle loop)
                                   +----+
     APB4 <--> csr (shadow and active banks, commit, irq)      seq: start-up and supervision
```

## Features

- Modes pam4_53g, pam4_26g and nrz_26g, 144 symbols per clock (16 in the
  reduced build), one block per clock with no stalls.
- Per-slice TI-ADC offset and gain correction with trims for offset, gain
  and skew driven by slow saturating integrators.
- 24-tap FFE with a programmable main position, 7x9 products into one
  carry-save sum, rounded and saturated to 8 bits, and a coefficient bank
  that swaps only between blocks.
- FFE adaptation of the 22 free taps by LMS or sign-sign LMS, time
  multiplexed over decimated symbols, with step gears, leakage, saturating
  integrators and freeze. The main tap and first precursor stay with the
  configuration, so the clock recovery alone owns the sampling phase. While
  no free tap is programmed the free taps start from a post-cursor preset
  that follows FFE_MAIN, so the long channel locks from the bring-up writes
  alone.
- Loop-unrolled 1-tap DFE with a slicer mode at the same latency, 16
  adapted branch targets with level nonlinearity, and every block sliced
  with the table form of its own configuration.
- 4-state MLSE: per block, SYMBOLS / MLSE_BLOCK sliding-block Viterbi
  engines (six of 24 symbols in the full build, two of 8 in the reduced one) with
  12 warm-up and 12 look-ahead symbols, register-exchange survivors, 11-bit
  modulo path metrics, windows kept inside one configuration epoch, a
  low-confidence flag per symbol, and a clock gate that runs the engines only
  while mlse blocks are in flight.
- Baud-rate Mueller-Muller clock recovery with transition-pattern masking,
  a 9-cycle loop, PI filter with a saturating frequency integrator, ppm
  readout, and a PI code generator with slew limit, wrap and an eye-scan
  offset that retraces its own path. In nrz_26g frequency acquisition runs
  with the loop open and sizes its steps from the slip period.
- Start-up sequencer with debounced signal detect, gear-shifted acquisition,
  adaptation order (levels, FFE taps, targets), lock monitor, loss-of-signal
  and loss-of-lock recovery, one acquisition watchdog and an eye-scan
  schedule of bursts.
- Monitor with per-level histograms in single-port RAMs (the PDK's
  256 x 32 macro in synthesis and layout), an SNR estimate in
  dB, a PRBS7/15/31 checker aware of Gray coding and precoding, saturating
  error and low-confidence counters, and eye-scan counts.
- Gray decode, 1/(1+D) mod 4 precode inversion, NRZ packing and a fixed
  latency of 60 cycles in every mode and detect setting.
- A 64-bit UI counter with timestamp capture at 1/128 UI.
- APB4 register file with shadow registers committed on a block boundary,
  held commits, and one level interrupt.

The ports, registers and timing contract are in `doc/interface.rst`, the
design in `doc/design.rst`, the units in `doc/units/`, the reference model
in `doc/model.rst`, the testbench in `doc/verification.rst`, and the design
review in `doc/design_review.rst`. The software register header is
`sw/hrx_regs.h`.

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds and the small gate-level build, and the register header |
| `make test` | every unit test at 144 and 16 symbols, and beside them the CI's top-level runs, each at the size `dv/tb/tb.mk` gives it |
| `make test COVERAGE=1` then `make coverage` | the same runs instrumented, then line, branch and cover-point coverage against 90 % |
| `make elab` | Yosys reads each build and finds no latch, loop, undriven or multiply driven net |
| `make test TEST=unit_ffe` | one unit test |
| `make test TEST=top_acquire MODE=pam4_53g PPM=200 SEED=3` | one top-level test at the full build (`BUILD_SIZE=reduced` for 16 symbols) |
| `make formal PROP=pi_slew` | one SymbiYosys proof (`pi_slew`, `one_bank`, `out_path`, `seq_bound`, `pm_modulo`, `saturation`, `mon_counters`), or all without PROP |
| `make mutants` | the 50 one-line faults of `dv/mutants/table.tsv`, each on a copy of the RTL |
| `make model CH=long SNR=21` | the reference model writes the channel, ADC vectors and expected outputs |
| `make tb-acquire-seeds SEEDS=20` | the acquisition target over 20 seeds at +/-200 ppm |
| `make tb-sj-seeds SEEDS=5` | the tracking target over 5 seeds |
| `make tb-detect-ber SEED=1` | the detection measurement: dfe1 and mlse BER against SNR on the long channel |
| `make tb-nrz-acquire BUILD_SIZE=reduced` | NRZ acquisition in 24 runs against its bound |
| `make tb-long-seeds` | long-channel bring-up over 3 seeds |
| `make tb-freq-step BUILD_SIZE=reduced` | frequency steps of 20 to 200 ppm on a locked lane, against the operating conditions and the bounds for a slipping lane |
| `make tb-reach-matrix BUILD_SIZE=reduced` | every mode on the short, mid and long channels at +/-200 ppm from the bring-up writes alone, against the lock point (`make reach MODE=... CHANNEL=... PPM=...` for one case) |
| `make synth` | each unit synthesized alone at full size for ASAP7 and timed at 2,604 ps (`UNIT=<name>` for one), and the lane's sum (`make synth-lane`) |
| `make pnr UNIT=seq` | one unit through the OpenROAD flow, with the routing and timing checks at both corners |
| `make gate` | the small build's netlist from X in Icarus, and one closed-loop test on it (`GATE_SIZE=reduced` for the reduced build) |

For the long measurements at 144 symbols, `TB_OPT=-O1` builds a testbench
that runs several times faster than the CI's `-O0` build, and the figures
below at 144 symbols were measured with it.

CI runs `.ci/run`, which installs NumPy, SciPy, ccache and GNU time and runs
lint, elab, the tests once instrumented (`make test COVERAGE=1`), coverage,
formal and mutants. It prints the wall and CPU seconds of each step at the
end (`build/ci_times.txt`), and `make test` and `make mutants` print the
same for every build, run and mutant (`build/logs/times.txt`). Every
Verilator build goes through ccache, with the cache in `build/ccache`, so
the Verilator runtime is compiled once and a mutant recompiles only the
files its fault changes. `make synth`, `make pnr`, `make gate`,
`make model` and the long measurements are not part of CI. The EDA tools
(Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Verible, and for
synthesis and layout OpenSTA and the OpenROAD flow scripts in `$FLOW_HOME`)
must be on the path.

The full build has `SYMBOLS = 144`, `ADC_SLICES = 48` and `MLSE_BLOCK = 24`
(`rtl/hrx_full.f`). The reduced build has 16, 16 and 8 (`rtl/hrx_reduced.f`),
and the small build of the gate-level check 16, 1 and 16
(`rtl/hrx_small.f`). `make synth` synthesizes the full build unit by unit.
`make pnr` takes one unit at a time from one configuration
(`syn/pnr/config.mk`) and one SDC: the units of the lane at 16 symbols, and
the FFE and the detector at full width unit by unit, with repeated
sub-units as macros (`doc/synthesis.rst`).

## Status

This is not yet release 1.0. Every feature of the first release is in the
RTL, and every unit meets 2,604 ps at full size before placement. The
16-symbol reduced build's netlist leaves reset from X with every control
output known and passes six closed-loop tests, on the RTL before the reload
after a fall and the first-climb rules of the loop filter (`gate-tests` in
`dv/known_issues.txt`).

The release waits on four things:

* The layouts. `make pnr` has not yet laid out every unit with the current
  flow (`pnr-partial`).
* The gate-level check on the RTL that ships.
* The jitter runs of the 26.5625 GBd modes at 144 symbols, which the
  first-climb rules of the loop filter made worse (`sj-26g-climb-rules`).
* A decision on the two cases outside the operating conditions of
  `doc/interface.rst`, which reach the PCS as wrong data with `pcs_valid`
  high. The conditions allow a frequency step of up to 40 ppm. A step of
  60 ppm or more slips the lane at 144 symbols until the lock monitor drops
  it, within the bound that the interface gives (`pi_wrap_full`). The loop
  delay of the specification's 10-cycle loop alone lets such a step move
  the phase by a quarter UI, so no loop filter can pass it cleanly (`make
  model-step`). A step of the transmitter's phase by 0.35 UI late or 0.25 UI
  early is not pulled in and gives the same kind of error up to the fall.
  The climb after the fall now starts from the registers and relocks
  cleanly in the runs of `make phase_step` (`tx-phase-step`).

The first-climb rules of the loop filter lock every mode and reach on the
first climb from the bring-up writes at both sizes (`make tb-reach-matrix`),
but in the jitter runs nrz_26g locks later than before and pam4_26g has one
bit error.

The known issues also list the missed targets with their best figures
(detection, and tracking in the 26.5625 GBd modes), the thin tracking
margin in pam4_53g, the loop model's misses in pam4_26g at 21 dB
(`pam4-26g-144`) and in NRZ at 144 symbols (`nrz-144-model`), and the climb
after a timeout, which keeps the state that the timed-out climb adapted
(`relock-timeout`).

## Measured results

Each figure names the command that measured it, on the RTL of this
revision unless a row says otherwise. Rows without an eye scan may come from
the RTL before the eye scan's leading settle gap and its gaps that wait for
the loop filter. Both act only inside `EYE`, so a run without a scan is the
same cycle for cycle (the CI runs of `top_acquire` and `pi_wrap` print the
same results before and after). Where the last column gives a target, it is the specification's. Its
other entries are limits of the interface specification or of a unit
document, or a test's tolerance, and each names its source.
`dv/known_issues.txt` lists every open item.

| Measurement | Command | Result | Target or limit |
| --- | --- | --- | --- |
| Signal detect to lock, pam4_53g, mid channel, +/-200 ppm, 20 seeds, 144 symbols | `make tb-acquire-seeds SEEDS=20 BUILD_SIZE=full` | 352,944 UI in all 40 runs, every run passing its data checks | 400,000 UI |
| Lock on the long channel from the bring-up writes alone, +/-200 ppm, seeds 1 to 3 | `make tb-long-seeds` at both sizes, and with `PPM=-200` | first climb in all 12 runs, 352,944 UI at 144 symbols and 348,464 UI at 16, no bit error | first climb (`long_bringup`, `doc/verification.rst`) |
| Reach matrix: pam4_53g, pam4_26g and nrz_26g on the short, mid and long channels, +/-200 ppm, bring-up writes alone (FFE_TAP too on the short channel), seed 1, 16 symbols | `make tb-reach-matrix BUILD_SIZE=reduced` | 18 of 18 lock on the first climb in 348,464 UI with no bit error and settle within 0.016 UI of the lock point | first climb within the mode's bound, mean phase within 0.05 UI of the lock point `phi_A` (`doc/units/cdr.rst`, Lock point) |
| Same, 144 symbols | `make tb-reach-matrix BUILD_SIZE=full TB_OPT=-O1` | 18 of 18 lock on the first climb in 352,944 UI with no bit error and settle within 0.014 UI of the lock point (pam4_53g mid the furthest) | first climb within the mode's bound, mean phase within 0.05 UI of `phi_A` |
| Settled phase against the cursor in the 26.5625 GBd modes, bring-up writes alone | same | +0.10 UI on the short, +0.28 UI on the mid and +0.38 UI on the long channel, where `phi_A` lies with FFE_PRE1 at 0 (`reach`); with the taps files written, within 0.04 UI (`make top_acquire BUILD_SIZE=reduced MODE=pam4_26g CHANNEL=<channel>`) | reported |
| Frequency steps of 20 to 200 ppm on a locked lane, pam4_53g, mid channel, seed 1 | `make tb-freq-step BUILD_SIZE=full TB_OPT=-O1` and `BUILD_SIZE=reduced` | at 144 symbols every step up to 60 ppm clean (largest phase error 0.076 UI at 40 ppm), 100 and 200 ppm slip 2 and 3 symbols, `pcs_valid` falls within the bound (121 and 88 valid blocks of slipped data) and the lane relocks in 350,208 UI with no bit error after; at 16 symbols every step clean | no symbol lost or repeated for steps of at most 40 ppm, the bounds for a slipping lane beyond (`doc/interface.rst`, Operating conditions) |
| NRZ acquisition, short and mid channel, +/-100 and +/-200 ppm, seeds 1 to 3, 16 symbols | `make tb-nrz-acquire BUILD_SIZE=reduced` | 24 of 24 on the first climb, each at 348,464 UI | first climb, within 463,152 UI (the bound of `doc/units/cdr.rst`) |
| Frequency step from +100 to -100 ppm while locked, outside the operating conditions, 144 symbols | `make pi_wrap BUILD_SIZE=full` | the lane slips 3 symbols and `pcs_valid` falls 11,952 UI after the first slipped block reaches the port, then the lane relocks on its first climb 350,208 UI later (`pi_wrap_full`); at 16 symbols (`BUILD_SIZE=reduced`) the same step causes no slip | at most 29,088 UI of slipped data and 479,232 UI to relock (`doc/interface.rst`, Operating conditions) |
| Wrap of the PI code through 127 to 0 and back under a ramp of 12 ppm/us between +100 and -100 ppm | `make pi_wrap_ramp BUILD_SIZE=full` and `BUILD_SIZE=reduced` | both ways at both sizes (44 forward and 47 back at 144 symbols, 138 each at 16), no slip, no bit error, `pcs_valid` high throughout, peak phase error 0.061 UI at 144 and 0.059 UI at 16 | no symbol lost or repeated, `pcs_valid` high (`doc/interface.rst`, Operating conditions) |
| Switch from pam4_53g to nrz_26g under traffic, 16 symbols | `make test TEST=mode_switch FROM=pam4_53g TO=nrz_26g BUILD_SIZE=reduced` | relock after 21,760 cycles, 14 checks pass | |
| Peak sampling-phase error, 0.2 UIpp at 2 MHz plus 200 ppm, pam4_53g, mid channel, seeds 1 to 5, 144 symbols | `make tb-sj-seeds SEEDS=5 BUILD_SIZE=full` | 0.0462 to 0.0589 UI, worst 0.0589 UI (seed 2) | 0.06 UI |
| Same, pam4_26g and nrz_26g, seed 1, in UI of the mode | `make top_sj MODE=... BUILD_SIZE=full TB_OPT=-O1` | 0.1447 UI in both; pam4_26g locks on the first climb with 1 bit error in 172,800, nrz_26g after 1,311,984 UI, later than before the first-climb rules of `hrx_lf`, which gave 0.1453 and 0.1085 UI with no bit error (`sj-26g-climb-rules`, `target:tracking`) | 0.06 UI, missed |
| Timestamp error over 50 relocks in each mode, main positions 4 and 9, 144 symbols, on the RTL before the pam4_26g gap test and the NRZ lobe hold | `make ts_relock RELOCKS=50 BUILD_SIZE=full` | 306 captures, worst 0.00 PI steps, LATENCY_UI constant | 2 PI steps |
| SNR at BER 1e-4, long channel, closed loop, 2,000,000 symbols per point, 144 symbols, seeds 1 to 3 | `make tb-detect-ber BUILD_SIZE=full SEED=<n>` | gain of mlse over dfe1 1.01, 0.80 and 0.84 dB (seed 1: mlse 18.89 dB, dfe1 19.90 dB) | at least 1.0 dB, missed |
| Same, 16 symbols | `make tb-detect-ber BUILD_SIZE=reduced SEED=<n>` | 1.02, 0.86 and 0.90 dB | |
| Windowed fixed-point MLSE against a full-length float Viterbi, long channel, 18.81 dB | `make model` | 3 of 1,000,080 symbols differ | at most 1e-5 |
| FFE against its float twin on the same taps | `make model` | within 0.500 LSB | 1 LSB |
| Tracking error predicted by the loop model, pam4_53g, mid channel | `make model` | 0.064 UI at 25 dB, 0.082 UI at 21 dB | 0.06 UI |
| Monitor SNR against the model's SNR, mid channel, 16 symbols | `make test TEST=mon_hist_snr BUILD_SIZE=reduced` | 19.46 dB against 19.92 dB at 30 dB, 16.33 dB against 16.42 dB at 25 dB | 0.5 dB, the test's tolerance (`doc/verification.rst`) |
| Eye scan at PI offset 0, level offsets 0, 8, 20, 26, 30 LSB, 16 symbols | `make test TEST=mon_bringup BUILD_SIZE=reduced` | error fractions 0, 0, 0.00128, 0.0767, 0.297 (model 0, 0, 0.00185, 0.0774, 0.307), no symbol lost or gained | |
| Eye scan at level offset 24 LSB, PI offsets -20, 0, +20 codes | same | error fractions 0.313, 0.023, 0.209 (model 0.310, 0.027, 0.218) | |
| Line and branch coverage of the RTL over the CI tests, with the 47 exclusions of `dv/coverage/exclusions.txt` | `make test COVERAGE=1` then `make coverage`, in the CI run below | lines 98.1 % (2,315 of 2,361), branches 97.2 % (546 of 562); 96.1 % and 96.1 % without exclusions | 90 % |
| Cover points of the test plan hit by CI tests | same | all 42 points hit (each mode with each detect setting, PI wrap both ways, swap meeting an FFE_TAP commit, histogram sample meeting a read and the sweep, path-metric spread near its bound, eye bursts at both signs, loss of signal while locked, loss of lock and relock, watchdog, every interrupt, every APB error, first access after each reset) | every point |
| Monitor counters, snapshots, eye accumulators and one histogram bin saturate and never wrap, SYMBOLS 4 | `make formal PROP=mon_counters` | proved by k-induction of depth 14 | |
| CI on this 8-core machine, clean clone, empty HOME | `bash .ci/run` | exit 0 in 1,954 s (33 min) and 8,415 s of CPU: lint 86, elab 138, test with coverage 1,243, coverage 3, formal 208, mutants 267 s wall, with 144-symbol builds and runs beside it; 50 of 50 mutants killed or proved equivalent, 54 test runs of which 53 passed and 1 failed as listed (`pi_wrap_full`) | about 30 minutes |

The reach matrix (`make tb-reach-matrix BUILD_SIZE=reduced`, 16 symbols,
seed 1, bring-up writes alone) in full. Phases are the mean sampling phase
from lock against the cursor and the lock point `phi_A`, in UI of the mode,
positive late. The clean first climb is 348,464 UI.

| Mode | Channel | ppm | Lock (UI) | Climbs | Mean phase | `phi_A` |
| --- | --- | --- | --- | --- | --- | --- |
| pam4_53g | short | +200 / -200 | 348,464 | 1 | +0.026 / +0.026 | +0.030 |
| pam4_53g | mid | +200 / -200 | 348,464 | 1 | +0.076 / +0.075 | +0.091 |
| pam4_53g | long | +200 / -200 | 348,464 | 1 | -0.009 / -0.015 | -0.009 |
| pam4_26g | short | +200 / -200 | 348,464 | 1 | +0.104 / +0.104 | +0.104 |
| pam4_26g | mid | +200 / -200 | 348,464 | 1 | +0.283 / +0.283 | +0.283 |
| pam4_26g | long | +200 / -200 | 348,464 | 1 | +0.383 / +0.384 | +0.385 |
| nrz_26g | short | +200 / -200 | 348,464 | 1 | +0.104 / +0.104 | +0.104 |
| nrz_26g | mid | +200 / -200 | 348,464 | 1 | +0.283 / +0.283 | +0.283 |
| nrz_26g | long | +200 / -200 | 348,464 | 1 | +0.384 / +0.384 | +0.384 |

Synthesis, each unit alone at full size, ASAP7 RVT slow corner, OpenSTA at
2,604 ps before placement (`make synth UNIT=<unit>`, see
`doc/synthesis.rst`). Cells are standard cells without the instances of
other units. The critical path of every unit is in `doc/synthesis.rst`.

| Unit | Instances in the lane | Cells | Area (um2) | Worst setup slack |
| --- | --- | --- | --- | --- |
| FFE output slice | 144 | 9,011 | 1,066.9 | +952 ps |
| FFE without its slices | 1 | 8,438 | 1,221.3 | +434 ps |
| TI-ADC correction and calibration | 1 | 209,801 | 27,262.6 | +451 ps |
| Phase detector | 1 | 8,986 | 1,076.1 | +814 ps |
| Level error slice | 144 | 361 | 35.6 | +1,863 ps |
| Level sign tree | 17 | 1,635 | 215.6 | +1,175 ps |
| Level unit without its slices and trees | 1 | 22,985 | 3,239.4 | +211 ps |
| Loop filter | 1 | 2,826 | 366.7 | +484 ps |
| Sequencer | 1 | 1,828 | 267.8 | +1,244 ps |
| Register file | 1 | 8,894 | 1,259.1 | +1,776 ps |
| Output path and timestamps | 1 | 5,562 | 1,069.7 | +829 ps |
| Early DFE slicer | 144 | 1,004 | 108.0 | +1,773 ps |
| Early DFE prefix cell | 897 | 32 | 4.2 | +2,502 ps |
| Early DFE without slicers and cells (the whole s3 to s4 stage timed through them) | 1 | 9,918 | 1,529.5 | +304 ps |
| Trellis step | 288 | 8,741 | 1,057.4 | +1,041 ps |
| Viterbi engine without its steps | 6 | 1,142 | 149.6 | +958 ps |
| Detector window | 1 | 50,596 | 18,441.9 | +2,485 ps |
| Detector without engines, window and early DFE | 1 | 32,372 | 11,318.1 | +374 ps |
| FFE adaptation | 1 | 25,013 | 3,462.1 | +173 ps |
| Monitor, with 4 RAM macros | 1 | 129,908 | 17,860.9 | +404 ps |
| Top's own level | 1 | 16 | 2.8 | +264 ps |
| Whole lane, each unit once per instance (`make synth-lane`, added up before the last `lf` and `seq` changes and the reload after a fall) | | 4,591,958 and 4 macros | 575,473.1 | |

Layout, ASAP7, 2,604 ps, after detailed routing, slack in ps at the slow
(WC) and fast (BC) corners (`make pnr UNIT=<unit>`, see
`doc/synthesis.rst`). Each unit is routed with no DRC violation and no
unrouted net.

| Unit | Size | Cells | Area (um2) | WC setup | WC hold | BC setup | BC hold |
| --- | --- | --- | --- | --- | --- | --- | --- |
| Sequencer (before the eye-scan gap wait and the reload after a fall) | no size parameter | 3,882 | 434.5 | +1,119.3 | +19.5 | +1,648.2 | +3.6 |
| Loop filter (before the eye-scan gap wait and the lobe hold of NRZ phase acquisition) | 16 symbols | 5,231 | 607.0 | +415.3 | +20.5 | +1,331.2 | +2.5 |
| Register file | 16 symbols | 14,262 | 1,621.2 | +856.8 | +74.6 | +1,240.0 | +25.5 |
| TI-ADC correction and calibration | 16 symbols | 54,808 | 6,665.9 | +527.3 | +72.2 | +1,421.1 | +32.7 |
| FFE adaptation (before the reload after a fall) | 16 symbols | 16,134 | 1,854.8 | +369.2 | +66.7 | +1,303.3 | +21.1 |
| Phase detector | 16 symbols | 1,549 | 170.4 | +1,004.2 | +17.2 | +1,580.4 | +2.8 |
| Output path | 16 symbols | 3,406 | 430.9 | +1,144.0 | +11.6 | +1,376.2 | +6.3 |
| Monitor, with its 4 RAM macros | 16 symbols | 38,052 | 5,683.4 | +248.0 | +53.7 | +1,284.6 | +21.5 |
| FFE output slice, as a block inside its power ring | full | 13,041 | 1,499.8 | +536.2 | +24.5 | +1,389.0 | +3.0 |
| Trellis step, as a block inside its power ring | full | 11,901 | 1,352.1 | +420.4 | +38.0 | +1,319.7 | +8.4 |
| Early DFE slicer, as a block inside its power ring | full | 1,759 | 175.5 | +548.0 | +77.8 | +1,100.0 | +38.0 |
| Early DFE prefix cell, as a block without port buffers | full | 32 | 4.4 | +1,479.0 | +26.2 | +1,523.7 | +12.6 |

The FFE slice, the trellis step and the early DFE's slicer and prefix cell
are laid out as blocks (wires on M2 to M5 under a power ring), so that the
FFE, the Viterbi engine and the early DFE take their abstracts as macros.
The slicer and the prefix cell have no clock and are timed against a
virtual clock. The TI-ADC correction (54,808 cells) took 1 h 56 min and
14.8 GB, near the machine's limit.

These units have no layout yet (`pnr-partial`). The window, the early DFE
and the FFE's own level have not been run to the end. The level unit has had two attempts,
listed with its best figure: the first pass of detailed routing left 8,703
violations with the core at 50 % and 9,207 at 35 %, and each run was
stopped after it. At global routing the second had +178.1 ps of WC setup
slack with estimated wires. The
engine with its 48 step macros has had two attempts: the first failed
detailed placement with a 2 um macro halo, and the second, with a 10 um halo
and a 35 % core, was placed and in clock tree synthesis when the machine
was shut down. The detector's own level needs the abstracts of the engine,
the window and the early DFE, and routes over them on M8 and M9. The
sequencer's and the loop filter's rows are from the RTL before the eye-scan
gaps were made to wait for the loop filter. The 16-symbol top (about
944,000 cells) does not fit the build machine.

`make gate` synthesizes the whole top for ASAP7, runs the reset check from
X in Icarus with the platform's cell models and the project's own model of
the RAM macro, and then builds the closed-loop testbench in Verilator on the
netlist as written, with cell models built from Liberty and proved equal to
the platform's (`dv/gate/README.md`). On the 16-symbol reduced build, the
size the specification asks for, the netlist of the RTL with the eye-scan
gaps that wait for `hrx_lf` (707,836 cells) leaves reset from X with no
unknown control output over 400 edges, and passes `top_acquire` (lock at
348,464 UI with no bit error), `eye_lock_mask`, `hist_after_reset`,
`eye_long_dwell`, `soak` and `phase_step` (`make gate GATE_SIZE=reduced
GATE_TESTS="top_acquire eye_lock_mask hist_after_reset eye_long_dwell soak
phase_step"`, 2 h 55 min of wall time, the first 50 minutes with the machine
to itself and the rest beside other builds and a layout). The PASS, FAIL
and RESULT lines of every log are equal line for line to the RTL's of the
same revision. The reload after a fall
(`hrx_seq`, `hrx_lvl`, `hrx_adapt`, `hrx_ffe` and the top's wiring) and the
first-climb rules of `hrx_lf` came after this netlist and have not been
through `make gate` (`gate-tests`). An earlier reduced netlist, of the RTL
before the leading settle gap, passed 44 more runs of 28 tests with logs
equal to the RTL's, except `nrz_acquire`, whose climb count the netlist
build leaves out (`gate-nrz`). The small build (16 symbols, one ADC slice,
`MLSE_BLOCK = 16`) passes both checks on that earlier RTL too.

| Step | Small build (earlier RTL) | Reduced build |
| --- | --- | --- |
| Netlist | 526,719 cells | 707,836 cells, 41,525 flops, 1 latch, 4 RAM macros, 92,010.1 um2 |
| Synthesis (Yosys) | 927 s, 5.4 GB | 2,097 s, 7.0 GB |
| Reset check from X, 400 edges (Icarus) | pass, no unknown control output; 6.3 GB to compile | pass, no unknown control output; 8.4 GB and 222 s to compile, 348 s to run |
| Closed-loop build (Verilator, then C++) | 524 s at 9.0 GB, then 465 s | 1,054 s at 12.0 GB, then 1,654 s, beside a layout |
| `top_acquire` on the netlist, seed 1 | lock at 348,464 UI, no bit error, 12 passed, 0 failed | lock at 348,464 UI, no bit error, 13 passed, 0 failed, 164 s |
| `eye_lock_mask`, `hist_after_reset`, `eye_long_dwell` on the netlist | not run | 61, 35 and 13 passed, 0 failed |
| `soak` (120 operations) and `phase_step` (0.25 UI) on the netlist | not run | 131 and 9 passed, 0 failed; `soak` took 1,304 s |
