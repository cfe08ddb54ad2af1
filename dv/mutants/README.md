# Mutants

`table.tsv` lists one-line faults in the unit RTL, and `hrx_mutants.py run` applies each one to a copy of `rtl/` under the build folder and runs the unit test named in its row. `make mutants` builds those tests instrumented, as `make test COVERAGE=1` builds the unit tests, so after the test step most of their objects come from the compiler cache.

The first 30 rows were drawn across the units of the main path. Rows M33 to
M46 were drawn later, by the same script with `--files`, from the new RTL
only: the Viterbi engine files and `hrx_mlse.sv` (six rows), `hrx_adapt.sv`
(four) and the hand-written monitor files (four). Rows M47 to M50 come from
the level unit's error slice and sign tree (`--count 4 --seed 47`), and rows
M51 and M52 from the early DFE's prefix network and composition cell
(`--count 2 --seed 47`).

```
python3 dv/mutants/hrx_mutants.py draw --count 6 --seed 11 --files <files>
```

## Equivalent survivors

Three survivors are proved equivalent to the original RTL, so no test can kill them: M07 (the EYE to LOCKED exit on a cleared eye_en without a state change), M10 (the loss-of-signal exit to WAIT_SD without a state change) and M24 (`lvl_update_s6` reset to one). Each proof in `equiv/` is a miter of the original module and the mutant, driven by the same free inputs from a reset in the first cycle, with `rst_n` free after it. It asserts that every output is equal in every cycle, together with the internal state that k-induction needs (the registers the mutation cannot touch, and where the two copies may differ, why that difference is never read). `equiv/run_equiv.py` applies the row of `table.tsv` to a copy of the file under the build folder, renames the module to `<module>_mutant` and runs the `.sby` file of that mutant. M24 is proved at SYMBOLS = 16, and the mutated reset value does not depend on SYMBOLS. Run it from the repository root:

```
python3 dv/mutants/equiv/run_equiv.py --build build            # M07, M10 and M24
python3 dv/mutants/equiv/run_equiv.py M24 --build build/mine
```

It prints one verdict per mutant and `N passed, M failed`, and exits non-zero unless every proof passes. The work directories are `<build>/equiv/<id>/`. M07 and M10 take a few seconds with yices. M24 takes about a minute with bitwuzla (yices had not finished its induction step after ten minutes).
