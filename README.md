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
  configuration, so the clock recovery alone owns the sampling phase.
- Loop-unrolled 1-tap DFE with a slicer mode at the same latency, 16
  adapted branch targets with level nonlinearity, and every block sliced
  with the table form of its own configuration.
- 4-state MLSE: per block, SYMBOLS / 24 sliding-block Viterbi engines with
  12 warm-up and 12 look-ahead symbols, register-exchange survivors, 11-bit
  modulo path metrics, windows kept inside one configuration epoch, a
  low-confidence flag per symbol, and a clock gate that runs the engines only
  while mlse blocks are in flight.
- Baud-rate Mueller-Muller clock recovery with transition-pattern masking,
  a 9-cycle loop, PI filter with a saturating frequency integrator, ppm
  readout, and a PI code generator with slew limit, wrap and an eye-scan
  offset that retraces its own path.
- Start-up sequencer with debounced signal detect, gear-shifted acquisition,
  adaptation order (levels, FFE taps, targets), lock monitor, loss-of-signal
  and loss-of-lock recovery, one acquisition watchdog and an eye-scan
  schedule of bursts.
- Monitor with per-level histograms in single-port RAMs, an SNR estimate in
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
| `make lint` | Verilator `-Wall` and slang on both builds, and the register header |
| `make test` | every unit test at 144 and 16 symbols, then the short top-level runs |
| `make elab` | Yosys reads each build and finds no latch, loop, undriven or multiply driven net |
| `make test TEST=unit_ffe` | one unit test |
| `make test TEST=top_acquire MODE=pam4_53g PPM=200 SEED=3` | one top-level test at the full build (`BUILD_SIZE=reduced` for 16 symbols) |
| `make formal PROP=pi_slew` | one SymbiYosys proof (`pi_slew`, `one_bank`, `out_path`, `seq_bound`, `pm_modulo`, `saturation`, `mon_counters`), or all without PROP |
| `make mutants` | the 44 one-line faults of `dv/mutants/table.tsv`, each on a copy of the RTL |
| `make model CH=long SNR=21` | the reference model writes the channel, ADC vectors and expected outputs |
| `make tb-detect-ber` | the detection measurement: dfe1 and mlse BER against SNR on the long channel |
| `make tb-acquire-seeds SEEDS=20` | the acquisition target over 20 seeds at +/-200 ppm |
| `make synth` | each unit synthesized alone at full size for ASAP7 and timed at 2,604 ps (`UNIT=<name>` for one) |
| `make pnr UNIT=ffe_slice` | one unit through the OpenROAD flow, with the routing and timing checks |
| `make gate` | the 16-symbol top's netlist: reset from X in Icarus and one closed-loop test |

CI runs `.ci/run`, which installs NumPy, SciPy, ccache and GNU time and runs
lint, elab, test, formal and mutants. It prints the wall and CPU seconds of
each step at the end (`build/ci_times.txt`), and `make test` and
`make mutants` print the same for every build, run and mutant
(`build/logs/times.txt`). Every Verilator build goes through ccache, with the
cache in `build/ccache`, so the Verilator runtime is compiled once and a
mutant recompiles only the files its fault changes. `make synth`,
`make pnr`, `make gate`, `make model` and the long measurements are not part
of CI. The EDA tools (Verilator 5.052, slang, Yosys with read_slang,
SymbiYosys, Verible) must be on the path.

The full build has `SYMBOLS = 144`, `ADC_SLICES = 48` and `MLSE_BLOCK = 24`
(`rtl/hrx_full.f`). The reduced build has 16, 16 and 8 (`rtl/hrx_reduced.f`).
`make synth` synthesizes the full build unit by unit. `make pnr` takes one
unit at a time from one configuration (`syn/pnr/config.mk`) and one SDC: the
top at 16 symbols (`UNIT=top`) and every other unit at full size.

## Measured results

Each figure names the command that measured it. The targets are those of the
customer's requirements. Figures from before the adaptation engine and the
Viterbi engines were added are marked as such, and `dv/known_issues.txt`
lists every open item.

| Measurement | Command | Result | Target |
| --- | --- | --- | --- |
| Signal detect to lock, pam4_53g, mid channel, +/-200 ppm, 20 seeds, 144 symbols, adaptation on | `make tb-acquire-seeds SEEDS=20` | 352,944 UI in all 40 runs, every run passing its data checks | 400,000 UI |
| Lock and data, pam4_53g, mid channel, +200 ppm, seed 1, 144 symbols, adaptation on | `make test TEST=top_acquire` | lock at 352,944 UI, 0 errors in 231,264 bits | 400,000 UI |
| Lock, pam4_53g, long channel, 16 symbols, adaptation on | `make test TEST=top_acquire BUILD_SIZE=reduced CHANNEL=long` | 348,464 UI, no bit error | |
| Peak sampling-phase error, 0.2 UIpp at 2 MHz plus 200 ppm, pam4_53g, 144 symbols | `make test TEST=top_sj MODE=pam4_53g SJ_UIPP=0.2 SJ_MHZ=2` | 0.0561 UI (rms 0.0203) with adaptation on, 0.0502 UI before it | 0.06 UI |
| Same, pam4_26g and nrz_26g (reported only) | `make test TEST=top_sj MODE=... SJ_UIPP=0.2 SJ_MHZ=2` | 0.1386 UI and 0.0905 UI, before adaptation | not built for 0.06 UI |
| Timestamp error over 50 relocks in each mode, main positions 4 and 9 | `make test TEST=ts_relock RELOCKS=50` | 306 captures, worst 0.00 PI steps, LATENCY_UI constant | 2 PI steps |
| SNR at BER 1e-4, long channel, closed loop, 16 symbols, 2,000,000 symbols per point | `make tb-detect-ber BUILD_SIZE=reduced` | mlse 18.91 dB, dfe1 19.87 dB, gain 0.96 dB (0.84 to 0.99 dB over seeds 1 to 3) | gain of at least 1.0 dB, missed |
| Same in the reference model | `make model` | mlse 18.81 dB, dfe1 19.75 dB, gain 0.95 dB | |
| Windowed fixed-point MLSE against a full-length float Viterbi, long channel, 18.81 dB | `make model` | 3 of 1,000,080 symbols differ | at most 1e-5 |
| Bit errors at 19 dB on the long channel, 200,448 bits each, 144 symbols | `make test TEST=detect_short` | dfe1 107, mlse 16 | |
| Same at 16 symbols, 200,000 bits each | `make test TEST=detect_short BUILD_SIZE=reduced` | dfe1 80, mlse 17 | |
| FFE taps adapted from zero on the long channel, 16 symbols | `make test TEST=adapt_converge BUILD_SIZE=reduced` | error power 0.59 and 0.52 LSB^2 above the LMS solution (seeds 1, 2), phase walk -0.0027 and -0.0033 UI | stated in `doc/verification.rst` |
| Monitor SNR against the model's SNR, mid channel, 16 symbols | `make test TEST=mon_hist_snr BUILD_SIZE=reduced` | 19.48 dB against 19.93 dB with the channel at 30 dB, 16.37 dB against 16.55 dB at 25 dB | 0.5 dB, stated in `doc/verification.rst` |
| Eye scan at PI offset 0, level offsets 0, 8, 20, 26, 30 LSB, 16 symbols | `make test TEST=mon_bringup BUILD_SIZE=reduced` | error fractions 0, 0, 0.00098, 0.070, 0.307 (model 0, 0, 0.00136, 0.074, 0.313), no symbol lost or gained | |
| Eye scan at level offset 24 LSB, PI offsets -20, 0, +20 codes | same | error fractions 0.304, 0.023, 0.218 | |
| FFE against its float twin on the same taps | `make model` | within 0.500 LSB | 1 LSB |
| Tracking error predicted by the loop model, pam4_53g, mid channel | `make model` | 0.064 UI at 25 dB, 0.082 UI at 21 dB | 0.06 UI |
| Monitor counters, snapshots, eye accumulators and one histogram bin saturate and never wrap, SYMBOLS 4 | `make formal PROP=mon_counters` | proved by k-induction of depth 14 in about 40 s on one core | |

Synthesis, each unit alone at full size, ASAP7 RVT slow corner, OpenSTA at
2,604 ps before placement (`make synth`, see `doc/synthesis.rst`):

| Unit | Cells | Area (um2) | Worst setup slack |
| --- | --- | --- | --- |
| FFE output slice (144 per FFE) | 9,011 | 1,066.9 | +951 ps |
| FFE without its slices | 6,934 | 1,069.2 | +348 ps |
| TI-ADC correction and calibration | 209,801 | 27,262.6 | +451 ps |
| Phase detector | 8,986 | 1,076.1 | +814 ps |
| Loop filter | 2,693 | 355.3 | +587 ps |
| Sequencer | 1,809 | 266.3 | +1,278 ps |
| Register file | 8,894 | 1,259.1 | +1,776 ps |
| Output path and timestamps | 5,562 | 1,069.7 | +829 ps |
| Trellis step (288 per detector) | 8,741 | 1,057.4 | +1,041 ps |
| Viterbi engine without its steps (6 per detector) | 1,190 | 149.6 | +958 ps |
| Detector window | 50,596 | 18,441.9 | +2,485 ps |
| Detector without engines, window and early DFE | 32,372 | 11,318.1 | +788 ps, without the early DFE's timing model |
| FFE adaptation | 23,186 | 3,230.3 | +308 ps |
| Monitor | 274,792 | 38,819.2 | +314 ps |

The early DFE and the level unit have no full-size figure: Yosys's abc had
not mapped either after more than an hour of CPU time. Mapped as two
separate tops, the DFE's 144 slicers deliver their maps 983 ps after the
clock and its prefix and selects take 1,091 ps, which puts the stage about
0.5 ns inside the clock, but the stage as a whole is not timed. At 16 symbols
the level unit maps at +1,047 ps. At 16 symbols every unit adds up to about
944,000 cells (`make synth BUILD_SIZE=reduced`), too many to lay out on the
build machine, and at full size the TI-ADC and monitor units are too large
to lay out even alone (`doc/synthesis.rst`).

The FFE output slice routes on its own with no DRC violation, +533 ps of
setup slack at the slow corner and +15.6 ps of hold slack at the fast corner
(`make pnr UNIT=ffe_slice`). The trellis step routes the same way with
+441 ps of setup slack and +8.1 ps of hold slack, fmax 462 MHz
(`make pnr UNIT=mlse_step`). No other unit has been laid out.

`make gate` synthesizes the 16-symbol top and runs a reset check from X in
Icarus and one closed-loop test on the netlist. It has not completed on the
build machine: the top is about 1,170,000 generic cells, the ASAP7 mapping
was stopped by the out-of-memory killer, and Icarus needed more than 9 GB to
compile the generic netlist.
