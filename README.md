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
  readout averaged over a window of locked blocks, and a PI code generator
  with slew limit, wrap and an eye-scan offset that retraces its own path.
  In nrz_26g frequency acquisition runs with the loop open and sizes its
  steps from the slip period.
- Start-up sequencer with debounced signal detect, gear-shifted acquisition,
  adaptation order (levels, FFE taps, targets), a lock monitor that judges
  the errors, the margin of the early decisions (LOCK_CTRL.margin) and the
  spacing and use of the levels, loss-of-signal and
  loss-of-lock recovery, one acquisition watchdog and an eye-scan schedule
  of bursts.
- Monitor with per-level histograms in single-port RAMs (the PDK's
  256 x 32 macro in synthesis and layout), an SNR estimate in
  dB, a PRBS7/15/31 checker aware of Gray coding and precoding, saturating
  error and low-confidence counters, and eye-scan counts.
- Gray decode, 1/(1+D) mod 4 precode inversion, NRZ packing and a fixed
  latency of 60 cycles in every mode and detect setting. Blocks decided near
  an eye-scan PI offset reach the PCS with `pcs_valid` low.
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
| `make test` | every unit test at 144 and 16 symbols and the CI's top-level runs of `dv/run_tests.sh`, failing on any failed check that `dv/known_issues.txt` does not excuse |
| `make test COVERAGE=1` then `make coverage` | the same runs instrumented, then line and branch coverage against 90 % and every cover point hit |
| `make elab` | Yosys reads each build and finds no latch, loop, undriven or multiply driven net |
| `make test TEST=unit_ffe` | one unit test |
| `make test TEST=top_acquire MODE=pam4_53g PPM=200 SEED=3` | one top-level test at the full build (`BUILD_SIZE=reduced` for 16 symbols) |
| `make top_sj MODE=nrz_26g BUILD_SIZE=full` | the same by the test's name (`make tb-tests` lists the names, `make tb-build` builds the testbench alone) |
| `make formal PROP=pi_slew` | one SymbiYosys proof (`pi_slew`, `one_bank`, `out_path`, `seq_bound`, `pm_modulo`, `saturation`, `mon_counters`), or all without PROP |
| `make mutants` | the 55 one-line faults of `dv/mutants/table.tsv`, each on a copy of the RTL against its unit test, with the equivalence proofs of the three survivors listed in `dv/mutants/equivalent.txt` |
| `make model CH=long SNR=21` | the reference model writes the channels, the ADC vectors, every unit's vectors at both sizes and the model report |
| `make vectors` | each unit's vectors written again by the model into the build folder and compared with the committed ones, which must match byte for byte |
| `make model-acquire` | acquisition in the loop model at 144 and 16 symbols |
| `make model-track` | the tracking peak of the loop model across the SNR range at both sizes, with the plain and the bounded error of the tracking gear |
| `make model-step` | frequency steps in the tracking gear of the loop model, with the step assists tried for them |
| `make model-readout` | the CDR_PPM readout error in the loop model, as window means and single blocks, at both sizes |
| `make tb-acquire-seeds SEEDS=20` | the acquisition target over 20 seeds at +/-200 ppm |
| `make tb-sj-seeds SEEDS=5` | the tracking target over 5 seeds |
| `make tb-sj-range BUILD_SIZE=full SEEDS=3` | the tracking target at +/-200 ppm at the points of `SJ_POINTS` across the SNR range |
| `make tb-detect-ber SEED=1` | the detection measurement: dfe1 and mlse BER against SNR on the long channel |
| `make tb-nrz-acquire BUILD_SIZE=reduced` | NRZ acquisition in 24 runs against its bound |
| `make tb-nrz-filed BUILD_SIZE=full` | the filed NRZ case on the short channel with every tap written, 16 runs that must lock on the first climb |
| `make tb-long-seeds` | long-channel bring-up over 3 seeds |
| `make tb-freq-step BUILD_SIZE=reduced` | frequency steps of 20 to 200 ppm on a locked lane, against the operating conditions and the bounds for a slipping lane |
| `make tb-ppm-sweep BUILD_SIZE=reduced` | CDR_PPM against its accuracy in every mode at nine offsets from -200 to +200 ppm and with jitter at three, over seeds (`PPM_SEEDS`, `PPM_SEED`) |
| `make tb-reach-matrix BUILD_SIZE=reduced` | every mode on the short, mid and long channels at +/-200 ppm from the bring-up writes alone, against the lock point (`make reach MODE=... CHANNEL=... PPM=...` for one case) |
| `make tb-sweep BUILD_SIZE=reduced SWEEP_FIRST=1000000 SWEEP_RUNS=3000 SWEEP_JOBS=3` | the seed sweep: 21 top-level tests over consecutive seeds with knobs drawn inside the operating conditions, a line per failing run with its command and a tally by test and class (`doc/verification.rst`, Seed sweep), and `make tb-sweep-list` prints the commands alone |
| `make synth` | each unit synthesized alone at full size for ASAP7 and timed at 2,604 ps (`UNIT=<name>` for one), and the lane's sum (`make synth-lane`) |
| `make pnr UNIT=seq` | one unit through the OpenROAD flow, with the routing and timing checks at both corners |
| `make gate` | synthesizes the small build, takes its netlist out of reset from X in Icarus and runs `top_acquire` on it (`GATE_TESTS` for other runs, `GATE_SIZE=reduced` for the reduced build) |

`BUILD_SIZE=reduced` builds the 16-symbol testbench, and `TB_OPT=-O1` a
144-symbol one that runs several times faster than the CI's `-O0` build.
CI runs `.ci/run`, which installs NumPy, SciPy, ccache and GNU time and runs
lint, elab, vectors, the tests once instrumented, coverage, formal and mutants, and
prints the time of each step (`build/ci_times.txt`). `make synth`,
`make pnr`, `make gate`, `make model` and the long measurements are not
part of CI. The EDA tools (Verilator 5.052, slang, Yosys with read_slang,
SymbiYosys, Verible, for the gate-level check Icarus Verilog, and for
synthesis and layout OpenSTA and the OpenROAD flow scripts in `$FLOW_HOME`)
must be on the path.

## Status

This is not release 1.0. Faults inside the operating conditions are still
open, the detection and tracking targets are missed, and the detector's
window, engine and early DFE, the FFE and the detector's level have no routed
layout. Every feature above is in the RTL. Its last changes lift the loop
filter's tracking bound on a long one-signed run of the detector, so that a
40 ppm step holds lock, time the NRZ slip period between entries into one
lobe, so that the NRZ first climb also locks with ideal ADC slices and no
noise, and take the common TI-ADC offset from the mean sample. In the
26.5625 GBd modes the tracking gear gives its proportional path a limited
lead, which makes up for the lead that the branch targets lost when they
slowed in lock (`doc/units/cdr.rst`, Tracking lead).

`dv/known_issues.txt` excuses named checks of six CI runs: `pi_wrap_full`,
a frequency step outside the operating conditions, `sj_mid_25db_full` and
`sj_mid_25db_minus_full`, the tracking target at 25 dB, and `sj_pam4_26g_full`
and `sj_nrz_26g_full`, which hold the 26.5625 GBd jitter runs to the figures
listed before the branch rate in lock and meet them but miss 0.06 UI
(`sj-26g-branch-rate`). At 25 dB
`sj_mid_25db_minus_full` also passes 2 wrong bits. Measured results gives the step times and
totals of the last CI run recorded whole, on e01c81b.

Each figure of Measured results names the RTL it was measured on. The
acquisition and timestamp targets were met on 6d6636a. Detection is missed
(`target:detection`, `detect_ber`), and so is tracking in pam4_53g at the
bottom of the SNR range and in some seeds at its top, and in the
26.5625 GBd modes (`target:tracking`, `sj-26g-branch-rate`,
`sj-26g-climb-rules`, `track-lead-clean`). In the synthesis figures every unit meets 2,604 ps
before placement, the thinnest being the level unit at +43 ps. Some rows,
among them `seq` and `csr`, predate the last changes of their RTL
(Synthesis and timing, Results).

The 16-symbol release range ran in full on the 16-symbol RTL that ships
(8,000 runs from seed 9100000, 7 with wrong data, no hang, 10 late relocks,
no crash), so the sweep still finds faults inside the operating conditions
(`tb-sweep`, Top-level verification, Release range). The 144-symbol range
ran on 7921d76 (567 runs, 1 with wrong data, 6 hangs), before the tracking
lead of the 26.5625 GBd modes, so it has not run on the RTL that ships.
The `detect_switch` failures in
pam4_26g came from trellis taps designed for 53.125 GBd, outside the
conditions, and the test now programs the 26.5625 GBd design there
(`detect-switch-26g`). The faults
fixed before it are listed, each with the CI run that checks it, in Top-level
verification (Faults inside the operating conditions). These are still open
inside the conditions:

* Climbs after a timeout from the tap preset on the short channel, which
  relock late at 16 symbols and pass bit errors after the relock at 144
  (`preset-short-kicks`, `preset-short-53g-bits`).
* pam4_26g climbs and relocks that rest on a false zero or step on noise
  (`sweep-26g-flap-false-zero`, `sweep-26g-relock-steps`).
* nrz_26g relocks and slips at 144 symbols (`sweep-nrz-144-relock-walk`,
  `sweep-nrz-144-relock-steps`, `sweep-nrz-144-soak-slips`).
* The pattern bias and the common drift of the TI-ADC gain trims
  (`tiadc-gain-skew-pattern`, `tiadc-common-drift`), the walk of the NRZ
  lock point under adaptation seen on older RTL (`nrz-adapt-phase-walk`)
  and the weakness of the dead-zone kick rule (`sweep-long-53g-climb`).
* A lock whose decisions are wrong only now and then can pass the lock
  monitor (`wrong-data-lock-check`).
* A 40 ppm step on the mid channel at 25.0 dB with FFE_MAIN 193 alone still
  passes wrong bits (`freq-step-mid-25db`).
* The climb after a forced loss of lock in pam4_53g on the long channel with
  FFE_MAIN 139 alone times out (`lol-relock-pam4-long-139`), and the 144-symbol
  relock_reload hangs in pam4_26g on the short channel are not traced
  (`tb-sweep`).

Outside the conditions, a frequency step of 56 ppm or more at 144 symbols,
a phase step that the loop does not pull in and a lone slip reach the PCS
as wrong data with `pcs_valid` high (`pi_wrap_full`, `tx-phase-step`,
`freq-step-unflagged-slip`), and after a large phase step the relock can
take many climbs (`relock-late-phase-step`). The interface specification
bounds a lane that keeps slipping (Operating conditions), but not a lone
slip. The remaining entries of `dv/known_issues.txt` describe
limits of the tests, models and tools, the lock point of the 26.5625 GBd
modes with the bring-up writes alone (`reach`), and runs not yet made or
examined.

The reduced netlist of d661745 (720,414 cells) leaves reset from X with
every control output known over 400 edges, and `top_acquire` on it gives
the RTL's result lines, lock at 348,464 UI with no bit error (`make gate
GATE_SIZE=reduced GATE_TESTS=top_acquire`, 1 h 41 min beside a seed sweep,
peak 12.2 GB). The other runs on that netlist are listed in
`dv/gate/README.md` (`gate-tests`). The 144-symbol build has no netlist
(`gate-full`).

`make pnr UNIT=<unit>` lays out the units of the 16-symbol lane alone, and
the FFE and the detector at full width unit by unit with repeated
sub-units as macros, all from `syn/pnr/config.mk` and one SDC (Synthesis
and timing, Layout). The table gives ASAP7 at 2,604 ps, with slack in ps
after detailed routing at the slow (WC) and fast (BC) corners. Every routed
unit has no DRC violation and no unrouted net. The RTL column names the
commit each run was made on. The `tiadc`, `lvl` and
`lf` rows predate their RTL, and `tiadc` failed global routing on the RTL
before its common offset in both attempts (`pnr-partial`).

| Unit | Size | Cells | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | RTL | Command |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tiadc` | 16 symbols | 54,808 | 6,665.9 | +527.3 | +72.2 | +1,421.1 | +32.7 | 0 | d70af70, before the offsets were taken against the decisions. On that RTL global routing failed in 2 of 2 attempts, with 1,593 overflows at 50 % utilization (0911789) and 197 at 40 % (17cb330, the best figure) | `make pnr UNIT=tiadc` |
| `lvl` | 16 symbols | 32,244 | 3,619.2 | +185.9 | +60.6 | +1,211.2 | +24.2 | 0 | e48141b. On d7c684b it routed with 45,073 cells and -1.2 ps of WC setup (+88.5 hold, BC +1,110.1 / +35.1, no DRC), and a second run with setup over-repair has no result (`pnr-partial`) | `make pnr UNIT=lvl` |
| `pd` | 16 symbols | 1,549 | 170.4 | +1,004.2 | +17.2 | +1,580.4 | +2.8 | 0 | 06ed7e5 | `make pnr UNIT=pd` |
| `lf` | 16 symbols | 7,870 | 926.9 | +80.0 | +35.4 | +1,167.7 | +9.0 | 0 | 7f8b9ca, the loop filter that ships (its tracking lead is not built at 16 symbols) | `make pnr UNIT=lf` |
| `seq` | no parameter | 7,231 | 804.0 | +241.4 | +26.4 | +1,238.3 | +10.8 | 0 | 9fa3401, the same figures as on d7c684b | `make pnr UNIT=seq` |
| `csr` | 16 symbols | 14,851 | 1,644.3 | +583.0 | +80.5 | +1,356.4 | +23.8 | 0 | 097f4df | `make pnr UNIT=csr` |
| `out` | 16 symbols | 3,650 | 467.8 | +1,316.1 | +10.6 | +1,450.9 | +3.3 | 0 | f4c11cb | `make pnr UNIT=out` |
| `adapt` | 16 symbols | 16,087 | 1,840.2 | +304.1 | +64.4 | +1,267.4 | +16.1 | 0 | 06ed7e5 | `make pnr UNIT=adapt` |
| `mon` (4 RAM macros) | 16 symbols | 38,052 | 5,683.4 | +248.0 | +53.7 | +1,284.6 | +21.5 | 0 | 0ccb859 | `make pnr UNIT=mon` |
| `ffe_slice` | full | 13,041 | 1,499.8 | +536.2 | +24.5 | +1,389.0 | +3.0 | 0 | 06ed7e5 | `make pnr UNIT=ffe_slice` |
| `mlse_step` | full | 11,700 | 1,339.4 | +427.1 | +27.6 | +1,339.0 | +6.8 | 0 | 06ed7e5 | `make pnr UNIT=mlse_step` |
| `mlse_slicer` | no parameter | 1,759 | 175.5 | +548.0 | +77.8 | +1,100.0 | +38.0 | 0 | 06ed7e5 | `make pnr UNIT=mlse_slicer` |
| `mlse_dfe_cell` | no parameter | 32 | 4.4 | +1,479.0 | +26.2 | +1,523.7 | +12.6 | 0 | 06ed7e5 | `make pnr UNIT=mlse_dfe_cell` |
| `mlse_dfe_group` | full | 25,712 | 2,894.9 | +158.8 | +29.1 | +905.0 | +7.6 | 0 | 9fa3401. Routed with no unrouted net and no DRC violation (fmax 409.0 MHz); the run was still writing its abstract at the end of the session, so `syn/pnr.sh` has not passed it | `make pnr UNIT=mlse_dfe_group` |
| `mlse_window` | full | failed in 3 of 3 attempts: twice in clock tree synthesis (hold repair left 14,587 cells unplaced), then with the port budgets killed for memory (23.8 GB) at the start of detailed routing | | +1,096.3 after global routing, no overflow | | | | | 296c243, window RTL unchanged since 06ed7e5 | `make pnr UNIT=mlse_window` |
| `mlse_engine` | full | failed in clock tree synthesis, 2 of 2 attempts on 06ed7e5. On 097f4df with the port budgets it passed hold repair and global routing with no overflow (13,018 cells), and a detailed route resumed from that global route ended its first pass with 9,758 violations (1 h 37 min, 18.1 GB) and was stopped in its second, so it is not an attempt (`pnr-macro-flow`) | | +446.6 after placement on 06ed7e5, +341.2 after global routing on 097f4df | -346.1 at the resizer's buffer limit on 06ed7e5 | | | | 06ed7e5, 097f4df | `make pnr UNIT=mlse_engine` |
| `ffe` | full | no attempt ended, stopped in clock tree synthesis | | -1,097.5 after placement, -307.7 after the tree | -1,104 when stopped | | | | 06ed7e5 | `make pnr UNIT=ffe` |
| `mlse_dfe` | full | failed at global routing (pin access), 2 of 2 attempts | | -4,099 after clock tree synthesis | -1,319 | -2,832 | -1,008 | | 06ed7e5 | `make pnr UNIT=mlse_dfe` |
| `mlse` | full | not run, no abstract of its engine, window or early DFE | | | | | | | | `make pnr UNIT=mlse` |

Synthesis and timing gives the causes of the failed attempts (Window hold,
Engine placement, FFE placement, Early DFE), and `pnr-partial` and
`pnr-macro-flow` what is left.

## Measured results

Each figure names the command that measured it. A figure marked
"(RTL of <commit>)" was measured on the RTL of that commit, and every other
figure without a mark was measured on the RTL of 06ed7e5 or f1c7fa7. The
target measurements (acquisition over 20 seeds, tracking over 5 seeds, the
reach matrix at both sizes, `ts_relock RELOCKS=50` and detection at both
sizes) ran again on the RTL of 7921d76, with the 144-symbol
testbench built at `TB_OPT=-O1`, which simulates the same RTL faster than
CI's `-O0` build. The RTL that ships adds after it the lobe hold of phase
acquisition below 144 symbols (`doc/units/cdr.rst`, Filter stage), which
leaves the 144-symbol figures unchanged by construction, and the tracking
lead of the 26.5625 GBd modes at 144 symbols, which leaves the pam4_53g
figures unchanged. The 16-symbol reach matrix ran again on the RTL that
ships, and the other 16-symbol figures and `ts_relock` in the 26.5625 GBd
modes were not measured again. Where the last
column gives a target, it is the specification's. Its other entries are
limits of the interface specification or of a unit document, or a test's
tolerance, and each names its source.

| Measurement | Command | Result | Target or limit |
| --- | --- | --- | --- |
| Signal detect to lock, pam4_53g, mid channel, +/-200 ppm, seeds 1 to 20, 144 symbols | `make tb-acquire-seeds SEEDS=20 BUILD_SIZE=full TB_OPT=-O1` | 352,944 UI in all 40 runs, each passing its 14 checks with no bit error (RTL of 7921d76) | 400,000 UI |
| Lock on the long channel from the bring-up writes alone, +/-200 ppm, seeds 1 to 3 | `make tb-long-seeds` at both sizes, and with `PPM=-200` | first climb in all 12 runs, 352,944 UI at 144 symbols and 348,464 UI at 16, no bit error (RTL of d1831f3) | first climb (`long_bringup`, `doc/verification.rst`) |
| Reach matrix: pam4_53g, pam4_26g and nrz_26g on the short, mid and long channels, +/-200 ppm, bring-up writes alone (FFE_TAP too on the short channel), seed 1, 144 symbols | `make tb-reach-matrix BUILD_SIZE=full TB_OPT=-O1` | 18 of 18 lock on the first climb in 352,944 UI with no bit error and settle within 0.042 UI of the lock point (RTL of 7921d76). This is worse than the 0.036 UI of d661745 and the 0.014 UI of 6d6636a. pam4_53g settles 0.042 and 0.026 UI early of `phi_A` on the mid channel at +200 and -200 ppm and 0.013 UI late on the short channel at -200 ppm. The RTL that ships differs at 144 symbols only by the tracking lead of the 26.5625 GBd modes, and their 12 cells again with it lock on the first climb in 352,944 UI with no bit error and settle within 0.0026 UI of `phi_A` (`REACH_MODES="pam4_26g nrz_26g"`, RTL of 7530f08, `-O0` build) | first climb within the mode's bound, mean phase within 0.05 UI of the lock point `phi_A` (`doc/units/cdr.rst`, Lock point) |
| Same, 16 symbols | `make tb-reach-matrix BUILD_SIZE=reduced` | 18 of 18 lock on the first climb in 348,464 UI with no bit error and settle within 0.0353 UI of `phi_A` (the RTL of a9548fc, which is the 16-symbol RTL that ships), against 0.036 UI on 7921d76, 0.034 UI on d661745 and 0.018 UI on 6d6636a, with pam4_53g 0.0353 and 0.0328 UI early on the mid channel | same |
| Settled phase against the cursor in the 26.5625 GBd modes | same | +0.10 UI on the short, +0.28 UI on the mid and +0.38 UI on the long channel with the bring-up writes alone, where `phi_A` lies with FFE_PRE1 at 0 (`reach`, RTL of d661745 at both sizes); pam4_26g within 0.019 UI on every channel at 144 symbols with the taps files written (`make top_acquire BUILD_SIZE=full TB_OPT=-O1 MODE=pam4_26g CHANNEL=<channel>`) | reported |
| Frequency steps of 20 to 200 ppm on a locked lane, pam4_53g, mid channel, seed 1, 144 symbols | `make tb-freq-step BUILD_SIZE=full TB_OPT=-O1` | every step up to 60 ppm clean (largest phase error 0.076 UI at 40 ppm). 100 and 200 ppm slip 2 and 3 symbols, 121 and 88 valid blocks carry slipped data before `pcs_valid` falls, and the lane relocks in 350,208 UI with no bit error after | no symbol lost or repeated for steps of at most 40 ppm, the bounds for a slipping lane beyond (`doc/interface.rst`, Operating conditions) |
| Same, 16 symbols | `make tb-freq-step BUILD_SIZE=reduced` | every step clean, largest phase error 0.068 UI at 200 ppm (RTL of 74f9851) | same |
| NRZ acquisition, short and mid channel, +/-100 and +/-200 ppm, seeds 1 to 3, 16 symbols | `make tb-nrz-acquire BUILD_SIZE=reduced` | 24 of 24 on the first climb, each at 348,464 UI (RTL of d028d4a) | first climb, within 463,152 UI (`doc/units/cdr.rst`, NRZ acquisition bound) |
| Frequency step from +100 to -100 ppm while locked, outside the operating conditions, 144 symbols | `make pi_wrap BUILD_SIZE=full` | 3 symbols slip and 3,484 of 46,080 bits are wrong until `pcs_valid` falls, 11,952 UI after the first slipped block reaches the port, and the lane relocks on its first climb 350,208 UI later (`pi_wrap_full`). The same step at 16 symbols (`BUILD_SIZE=reduced`) causes no slip (RTL of 1e56709) | at most 29,088 UI of slipped data and 479,232 UI to relock (`doc/interface.rst`, Operating conditions) |
| Wrap of the PI code through 127 to 0 and back under a ramp of 12 ppm/us between +100 and -100 ppm | `make pi_wrap_ramp BUILD_SIZE=full` and `BUILD_SIZE=reduced` | both ways at both sizes (44 forward and 47 back at 144 symbols, 138 each at 16), no slip, no bit error, `pcs_valid` high throughout, peak phase error 0.061 UI at 144 and 0.059 UI at 16 (RTL of 1e56709) | no symbol lost or repeated, `pcs_valid` high (`doc/interface.rst`, Operating conditions) |
| Switch from pam4_53g to nrz_26g under traffic, 16 symbols | `make test TEST=mode_switch FROM=pam4_53g TO=nrz_26g BUILD_SIZE=reduced` | relock after 21,760 cycles, 20 checks pass | |
| Peak sampling-phase error, 0.2 UIpp at 2 MHz plus 200 ppm, pam4_53g, mid channel, seeds 1 to 5, 144 symbols | `make tb-sj-seeds SEEDS=5 BUILD_SIZE=full TB_OPT=-O1` | 0.0502 to 0.0562 UI, worst 0.0562 UI in seed 5 (RTL of 7921d76), which is worse than the 0.0524 to 0.0551 UI of d661745 | 0.06 UI |
| Same across the SNR range at the ADC, +200 and -200 ppm, seeds 1 to 3, 144 symbols: clean channel at 42.0 dB (no noise), 39.6 dB (0.25 LSB), 35.6 dB and 32.0 dB, mid channel at 29.5 dB with its taps file, and at 28.9 and 25.0 dB (1.50 LSB) with FFE_MAIN 193 at position 4 alone | `make tb-sj-range BUILD_SIZE=full TB_OPT=-O1 SEEDS=3 SJ_POINTS="clean:200:- clean:43.28:- clean:36.7:- clean:32.45:- mid:30:- mid:29.3:193 mid:25.16:193"`, one run with `make top_sj BUILD_SIZE=full TB_OPT=-O1 CHANNEL=<channel> SNR=<snr> PPM=<ppm> SEED=<seed>` (and `MAIN_TAP=193`) | 0.0476 to 0.0672 UI at 42.0 dB (seed 1 misses with 0.0621 and 0.0672 UI, and over seeds 1 to 10 with `SEEDS=10` 3 of 20 runs miss), 0.0481 to 0.0595 UI at 39.6 dB (2 of 20 miss over seeds 1 to 10, 0.0612 UI at worst), 0.0455 to 0.0563 UI at 35.6 dB, 0.0469 to 0.0545 UI at 32.0 dB, 0.0532 to 0.0555 UI at 29.5 dB, 0.0598 to 0.0678 UI at 28.9 dB (5 of 6 miss) and 0.0672 to 0.0738 UI at 25.0 dB (every run misses, two with 1 wrong bit) (RTL of c53b4f4, `TB_OPT=-O1`). On 296c243 seed 1 gave 0.0761 and 0.0816 UI at 42.0 dB and 0.0688 and 0.0731 UI at 25.0 dB (`doc/verification.rst`, Tracking across the SNR range) | 0.06 UI, missed at both ends |
| Same, 16 symbols, seed 1: clean channel at 42.0 and 39.6 dB at +200 and -200 ppm, mid channel at 29.5 dB with its taps file at +200 ppm | `make top_sj BUILD_SIZE=reduced CHANNEL=<channel> SNR=<snr> PPM=<ppm>` (`SNR=200`, `43.28` and `30`) | 0.0388 to 0.0409 UI at 42.0 dB, 0.0361 and 0.0388 UI at 39.6 dB, 0.0341 UI at 29.5 dB (RTL of c53b4f4) | 0.06 UI |
| Frequency step of 40 ppm in lock, pam4_53g, seed 1, 144 symbols: clean channel with FFE_TAP[5..7] -26, 5, -1 at 25.6 dB at the ADC from +26, +22, -20 and +23 ppm, and at 32.0, 39.6 and 42.0 dB; mid channel at 29.5 dB with its taps file from +/-160 ppm | `make freq_step BUILD_SIZE=full TB_OPT=-O1 CHANNEL=clean ADC_SNR=25.6 FFE_TAPS=-26,5,-1 PPM=<from> STEP_PPM=<step>` (`SNR=<snr>` for the other points, `CHANNEL=mid SNR=30`) | no slip, no bit error and pcs_valid high in all 10 runs, peak 0.083 to 0.133 UI (RTL of 875b1d6), against 0.165 to 0.208 UI, wrong bits and a loss of lock in every run with the bound alone. The mid channel at 25.0 dB with FFE_MAIN 193 alone still passes 2 and 10 wrong bits (`freq-step-mid-25db`) | no slip, no error, pcs_valid high (`doc/interface.rst`, Operating conditions), met on the clean channel, missed on the mid channel at 25.0 dB |
| Same, pam4_26g and nrz_26g, seed 1, in UI of the mode | `make top_sj MODE=<mode> BUILD_SIZE=full TB_OPT=-O0` | 0.1012 UI in pam4_26g and 0.0940 UI in nrz_26g, both locking on the first climb in 352,944 UI with no bit error (RTL of 7530f08, `TB_OPT=-O0`) | 0.06 UI, missed. NRZ lock within 481,968 UI at 144 symbols (`doc/units/cdr.rst`, NRZ acquisition bound), met |
| Timestamp error over 50 relocks in each mode, main positions 4 and 9, 144 symbols | `make ts_relock RELOCKS=50 BUILD_SIZE=full TB_OPT=-O1` | 306 captures, worst 0.00 PI steps, LATENCY_UI constant, no bit error in 9,332,064 bits, 2,475 checks passed (RTL of 7921d76) | 2 PI steps |
| SNR at BER 1e-4, long channel, closed loop, 2,000,000 symbols per point, 144 symbols, seeds 1 to 3 | `make tb-detect-ber BUILD_SIZE=full TB_OPT=-O1 SEED=<n>` | gain of mlse over dfe1 0.92, 0.75 and 0.87 dB (seed 1 mlse 18.93 dB and dfe1 19.84 dB, RTL of 7921d76), each worse than the 0.93, 0.77 and 0.88 dB of d661745 | at least 1.0 dB, missed |
| Same, 16 symbols | `make tb-detect-ber BUILD_SIZE=reduced SEED=<n>` | 0.91, 0.78 and 0.95 dB (RTL of 7921d76), against 1.01, 0.86 and 0.93 dB on d661745, so seeds 1 and 2 are worse and seed 3 better | at least 1.0 dB, missed |
| CDR_PPM against the transmitter's offset, every mode at -200, -100, -20, -5, 0, +5, +20, +100 and +200 ppm and with 0.2 UIpp at 2 MHz at -200, 0 and +200 ppm, 8 seeds each, 16 symbols | `make tb-ppm-sweep BUILD_SIZE=reduced PPM_SEEDS=8 PPM_SEED=200300` | 288 runs, worst error 0.375 ppm static and 0.4375 ppm with the jitter (RTL of 28c9105) | 1 ppm static, 3 ppm with the jitter (`doc/interface.rst`, CDR_PPM) |
| Windowed fixed-point MLSE against a full-length float Viterbi, long channel, 18.81 dB | `make model` | 3 of 1,000,080 symbols differ | at most 1e-5 |
| FFE against its float twin on the same taps | `make model` | within 0.500 LSB | 1 LSB |
| Tracking error predicted by the loop model, pam4_53g, mid channel | `make model` | 0.064 UI at 25 dB, 0.084 UI at 21 dB, 0.057 UI at 30 dB | 0.06 UI |
| Same across the SNR range, clean, short, mid and long channels, worst of seeds 3 to 5 at +/-200 ppm, 144 symbols | `make model-track` | with the tracking bound and its lift 0.079 and 0.074 UI on the clean channel at 42.0 and 39.6 dB (0.109 and 0.110 UI without the bound), 0.060 UI on the mid channel at 30 dB, 0.064 to 0.072 UI at 25 dB on the mid, long and short channels. At 16 symbols 0.041 to 0.047 UI | 0.06 UI |
| Monitor SNR against the model's SNR over the sampled phases, mid channel, 16 symbols | `make mon_hist_snr BUILD_SIZE=reduced SEED=<n>` | 19.62 dB against 19.67 dB at 30 dB and 16.43 dB against 16.43 dB at 25 dB in seed 1, and within 0.23 dB over seeds 1 to 7 (RTL of 296c243) | 0.5 dB, the test's tolerance (`doc/verification.rst`) |
| Eye scan at PI offset 0, level offsets 0, 8, 20, 26, 30 LSB, 16 symbols | `make test TEST=mon_bringup BUILD_SIZE=reduced` | error fractions 0, 0, 0.00128, 0.0767, 0.297 (model 0, 0, 0.00185, 0.0774, 0.307), no symbol lost or gained (RTL of b194f8c) | |
| Eye scan at level offset 24 LSB, PI offsets -20, 0, +20 codes | same | error fractions 0.313, 0.023, 0.209 (model 0.310, 0.027, 0.218, RTL of b194f8c) | every block decided near a non-zero applied PI offset reaches the PCS with `pcs_valid` low, and every other locked block with `pcs_valid` high and no bit error (`doc/interface.rst`, Register map, Lane side) |
| Line and branch coverage of the RTL over the CI tests, with the 47 exclusions of `dv/coverage/exclusions.txt` | `make test COVERAGE=1` then `make coverage`, in the CI run below | lines 98.8 % (2,468 of 2,498), branches 97.5 % (593 of 608), and 97.0 % and 96.6 % without exclusions (RTL of 6d6636a) | 90 % |
| Cover points of the test plan hit by CI tests | same | all 46 points hit (RTL of 6d6636a: each mode with each detect setting, PI wrap both ways, swap meeting an FFE_TAP commit, histogram sample meeting a read and the sweep, path-metric spread near its bound, eye bursts at both signs, loss of signal while locked, loss of lock and relock, watchdog, every interrupt, every APB error, first access after each reset, a level unused and the level spacing failing in a window) | every point |
| Monitor counters, snapshots, eye accumulators and one histogram bin saturate and never wrap, SYMBOLS 4 | `make formal PROP=mon_counters`, in the CI run below | proved by k-induction of depth 14 | |
| Each unit alone at full size, ASAP7 RVT slow corner, before placement | `make synth` | every unit meets the period, the thinnest being the FFE adaptation at +173 ps. The top's own level (+264 ps) is from the RTL of 19f313b. Every unit's figure is in `doc/synthesis.rst` | 2,604 ps |
| Whole lane, each unit once per instance | `make synth-lane` | 4,591,958 cells and 4 RAM macros, 575,473.1 um2 (RTL of ba041ba) | reported |
| CI on this 8-core machine, clean clone, empty HOME and the system's PATH | `bash .ci/run` | on a clone of e01c81b beside a layout run: lint 65 s and elab 94 s passed, and the test step with coverage took 1,146 s wall and 5,305 s of CPU. 83 of 95 runs passed and 12 failed, 8 of them on the checks their entries name. The other four (`ramp_hold_pam4_26g_full`, `timeout_climb_preset_minus_reduced`, `timeout_relock_short_reduced`, `nrz_relock_lobe_hold_reduced`) are listed since with the checks they failed. `make coverage` then gave lines 98.9 % and branches 97.6 % with every cover point hit, `make mutants` killed 55 of 55 (M24's equivalence proof passes with the miter change made after it), and every proof but `seq_bound`, which was stopped unfinished on the loaded machine, passed. The full run of this commit is CI's own | about 30 minutes (`ci-time`) |
