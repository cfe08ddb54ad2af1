#!/usr/bin/env bash
# Verilog models of the ASAP7 cells from Liberty, checked against the platform's
# Usage: dv/gate/cells.sh <out-dir> <liberty> ...   (writes <out-dir>/cells.v)
set -euo pipefail

out=${1:?output directory}
shift
stdcell=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$out"

fail() {
  echo "cells: $*" >&2
  exit 1
}

# Library
# Combinational cells get one expression per output. Only the ICG cells have
# no Liberty function, and Yosys leaves them out, so a netlist that uses one
# fails to build rather than running with a dead clock.
comb_libs=()
seq_libs=""
for lib in "$@"; do
  [[ -s $lib ]] || fail "no Liberty file $lib"
  case $lib in
    *_SEQ_*) seq_libs+="read_liberty -ignore_miss_func $lib; " ;;
    *) comb_libs+=("$lib") ;;
  esac
done
[[ -n $seq_libs && ${#comb_libs[@]} -gt 0 ]] || fail "no sequential or no combinational Liberty file"
awk -f dv/gate/liberty_comb.awk "${comb_libs[@]}" > "$out/comb_cells.v" ||
  fail "could not read the combinational Liberty functions"
yosys -q -l "$out/cells.log" -p "$seq_libs write_verilog -noattr $out/seq_cells.v" > /dev/null ||
  fail "Yosys could not read the sequential Liberty file, see $out/cells.log"
cat "$out/comb_cells.v" "$out/seq_cells.v" > "$out/cells.v"
grep -o '^module [A-Za-z0-9_]*' "$out/cells.v" | sed 's/^module //' | sort > "$out/cells.txt"
[[ -z $(uniq -d "$out/cells.txt") ]] || fail "a cell is defined twice in $out/cells.v"

# Combinational cells against the platform's models, one SAT proof each
gold=$out/gold_comb.v
sed -e '/^primitive/,/^endprimitive/d' -e '/^\s*specify/,/^\s*endspecify/d' \
  -e 's/^module \([A-Za-z0-9_]*\)/module gold_\1/' \
  "$stdcell"/asap7sc7p5t_{AO,OA,SIMPLE,INVBUF}_RVT_*.v > "$gold"
grep -o '^module gold_[A-Za-z0-9_]*' "$gold" | sed 's/^module gold_//' | sort > "$out/comb.txt"
missing=$(comm -23 "$out/comb.txt" "$out/cells.txt" | xargs)
[[ -z $missing ]] || fail "cells missing from the library: $missing"
{
  echo "read_verilog $gold; read_verilog $out/cells.v; design -save cells"
  while read -r cell; do
    echo "design -load cells"
    echo "miter -equiv -flatten -make_assert gold_$cell $cell miter_$cell"
    echo "hierarchy -top miter_$cell; sat -verify -prove-asserts miter_$cell"
  done < "$out/comb.txt"
} > "$out/comb_equiv.ys"
yosys -q -l "$out/comb_equiv.log" "$out/comb_equiv.ys" > /dev/null ||
  fail "a combinational cell differs from the platform's model, see $out/comb_equiv.log"
comb_cells=$(wc -l < "$out/comb.txt")
proofs=$(grep -c 'SAT proof finished - no model found: SUCCESS' "$out/comb_equiv.log" || true)
[[ $proofs = "$comb_cells" ]] || fail "$proofs proofs for $comb_cells combinational cells"

# Flops and latches against the platform's models, on one random walk
iverilog -g2012 -o "$out/seq_ref" -s hrx_gate_cells_tb dv/gate/hrx_gate_cells_tb.sv \
  "$stdcell"/asap7sc7p5t_SEQ_RVT_*.v > "$out/seq_ref_build.log" 2>&1 ||
  fail "Icarus build of the cell walk failed, see $out/seq_ref_build.log"
vvp -n "$out/seq_ref" > "$out/seq_ref.log" 2>&1 || fail "Icarus cell walk failed"
verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  --top-module hrx_gate_cells_tb --Mdir "$out/seq_obj" -o Vcells \
  dv/gate/hrx_gate_cells_tb.sv "$out/cells.v" > "$out/seq_build.log" 2>&1 ||
  fail "Verilator build of the cell walk failed, see $out/seq_build.log"
"$out/seq_obj/Vcells" +verilator+rand+reset+2 > "$out/seq_lib.log" 2>&1 ||
  fail "Verilator cell walk failed"
grep '^CELLS' "$out/seq_ref.log" > "$out/seq_ref.trace" || true
grep '^CELLS' "$out/seq_lib.log" > "$out/seq_lib.trace" || true
steps=$(sed -n 's/^RESULT cells steps=\([0-9]*\) .*/\1/p' "$out/seq_ref.log")
[[ -n $steps && $(wc -l < "$out/seq_ref.trace") = "$steps" ]] || fail "no full cell walk in $out/seq_ref.log"
! grep -q '[xz]' "$out/seq_ref.trace" || fail "the platform's models left an unknown value in the walk"
differ=$(diff "$out/seq_ref.trace" "$out/seq_lib.trace" | grep -c '^<' || true)
[[ $differ = 0 ]] || fail "$differ of $steps walk steps differ, see $out/seq_ref.trace and $out/seq_lib.trace"
both_low=$(sed -n 's/^RESULT cells .*both_low=\([0-9]*\).*/\1/p' "$out/seq_ref.log")
echo "cells: $(wc -l < "$out/cells.txt") cells, $proofs combinational cells proven," \
  "flops and latches match on $steps steps ($both_low with both resets low)"
