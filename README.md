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
  carry-save sum, rounded and saturated to 8 bits.
- Loop-unrolled 1-tap DFE with a slicer mode at the same latency, 16
  adapted branch targets with level nonlinearity.
- Baud-rate Mueller-Muller clock recovery with transition-pattern masking,
  a 9-cycle loop, PI filter with a saturating frequency integrator, ppm
  readout, and a PI code generator with slew limit and wrap.
- Start-up sequencer with debounced signal detect, gear-shifted acquisition,
  adaptation order, lock monitor, loss-of-signal and loss-of-lock recovery,
  one acquisition watchdog and an eye-scan schedule of bursts.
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
| `make formal PROP=pi_slew` | one SymbiYosys proof (`pi_slew`, `one_bank`, `out_path`, `seq_bound`), or all without PROP |
| `make mutants` | the 30 one-line faults of `dv/mutants/table.tsv`, each on a copy of the RTL |
| `make model CH=long SNR=21` | the reference model writes the channel, ADC vectors and expected outputs |

CI runs `.ci/run`, which installs NumPy and SciPy and runs lint, elab,
test, formal and mutants. The EDA tools (Verilator 5.052, slang, Yosys with read_slang,
SymbiYosys, Verible) must be on the path.

The full build has `SYMBOLS = 144`, `ADC_SLICES = 48` and `MLSE_BLOCK = 24`
(`rtl/hrx_full.f`). The reduced build has 16, 16 and 8 (`rtl/hrx_reduced.f`).

## Measured results

Figures from the full build (144 symbols), each with the command that
measured it. The targets are those of the customer's requirements.

| Measurement | Command | Result | Target |
| --- | --- | --- | --- |
| Signal detect to lock, pam4_53g, mid channel, +/-200 ppm, 20 seeds | `make tb-acquire-seeds SEEDS=20` | 352,944 UI in all 40 runs, no bit error after lock | 400,000 UI |
| Lock and data, pam4_53g, +200 ppm, seed 3 | `make test TEST=top_acquire MODE=pam4_53g PPM=200 SEED=3` | lock at 352,944 UI, 0 errors in 231,264 bits | |
| Peak sampling-phase error, 0.2 UIpp at 2 MHz plus 200 ppm, pam4_53g | `make test TEST=top_sj MODE=pam4_53g SJ_UIPP=0.2 SJ_MHZ=2` | 0.0502 UI (rms 0.0201) | 0.06 UI |
| Same, pam4_26g (reported only) | `make test TEST=top_sj MODE=pam4_26g SJ_UIPP=0.2 SJ_MHZ=2` | 0.1386 UI | not built for 0.06 UI |
| Same, nrz_26g (reported only) | `make test TEST=top_sj MODE=nrz_26g SJ_UIPP=0.2 SJ_MHZ=2` | 0.0905 UI | not built for 0.06 UI |
| Timestamp error over 50 relocks in each mode, main positions 4 and 9 | `make test TEST=ts_relock RELOCKS=50` | 306 captures, worst error 0.00 PI steps, LATENCY_UI constant per mode and position | 2 PI steps |
| PAM4-to-NRZ switch under traffic | `make test TEST=mode_switch FROM=pam4_53g TO=nrz_26g` | relock, data error-free | |
| FFE against its float twin on the same taps | `make model` | within 0.500 LSB | 1 LSB |
| Tracking error predicted by the loop model, pam4_53g, mid channel | `make model` | 0.064 UI at 25 dB, 0.082 UI at 21 dB | 0.06 UI |

Lock time is set by the sequencer's default timers (frequency, phase and
three adaptation steps), not by the loop. The loop model's prediction is
more pessimistic than the closed-loop runs at the testbench's default
30 dB SNR. The detection target, the histograms and eye scan, and timing
and layout are not measured yet, because the Viterbi engines, the monitor
and the synthesis flow are not built. `dv/known_issues.txt` lists these
and every other open item.
