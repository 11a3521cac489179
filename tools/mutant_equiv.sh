#!/bin/bash
# equivalence from reset of one mutant table row with the design, on the unit that holds its line
# usage: mutant_equiv.sh ID
set -u
ident=$1
root=${GM_ROOT:?}
row=$(awk -F'\t' -v id="$ident" '$1 == id' "$root/dv/mutants.tsv")
if [ -z "$row" ]; then
  echo "FAIL $ident-equiv no such row in dv/mutants.tsv"
  exit 1
fi
path=$(echo "$row" | cut -f3)
top=$(basename "$path" .v)
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
cell_libs="asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
macros="fakeram7_256x256 fakeram7_64x256 fakeram_256x64 fakeram_256x128"
lib_args=""
for lib in $cell_libs; do
  lib_args="$lib_args --lib $lib_dir/$lib"
done
macro_lib_args=""
box_args=""
for macro in $macros; do
  macro_lib_args="$macro_lib_args --lib $lib_dir/$macro.lib"
  box_args="$box_args --blackbox $macro $root/rtl/macros/$macro.v"
done

# eqcheck refuses inputs in its working folder, so they lie one folder below
work=${MUTANT_EQUIV_DIR:-$root/build/mutant_equiv}/$ident
rm -rf "$work"
mkdir -p "$work/in" "$work/copy"
fail() {
  echo "FAIL $ident-equiv $1"
  exit 1
}
python3 "$root/scripts/mutants.py" copy "$ident" "$work/copy" > "$work/apply.log" 2>&1 \
  || fail "row not applied (see $work/apply.log)"

# golden: the design as written; candidate: the mutated copy, synthesized with its stages kept
(cd "$work" && gatesyn ref --top "$top" $lib_args -D GM_SYNTH -o in/ref.v \
  --findings in/findings.txt -f "$root/rtl/gm_ifu.f" $box_args) > "$work/ref.log" 2>&1 \
  || fail "reference not written (see $work/ref.log)"
(cd "$work/in" && GM_ROOT="$work/copy" TMPDIR=/tmp nice -n 5 gatesyn --top "$top" $lib_args $macro_lib_args \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$root/syn/gm_ifu.sdc" --same-polarity --threads 2 -D GM_SYNTH \
  --stages stages -o net.v -f "$work/copy/rtl/gm_ifu.f") > "$work/synth.log" 2>&1 \
  || fail "mutated copy not synthesized (see $work/synth.log)"

golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
  golden_x=dont_care
fi

# both designs leave the same reset, and registers are not paired, so a changed reset value
# passes only where no output ever shows it
{
  echo "input_paths:"
  echo "  - 'in/ref.v'"
  echo "  - 'in/net.v'"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo -n "liberty_files: ["
  sep=""
  for lib in $cell_libs $(for macro in $macros; do echo "$macro.lib"; done); do
    echo -n "$sep'$lib_dir/$lib'"
    sep=", "
  done
  echo "]"
  echo "mode: reset"
  echo "reset: {rst_n: 0}"
  echo "reset_cycles: 2"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${EQUIV_BUDGET_S:-900}"
  echo "threads: ${EQUIV_THREADS:-2}"
  echo "report_json: report.json"
} > "$work/job.yaml"

start=$(date +%s)
(cd "$work" && nice -n 5 eqcheck --config job.yaml) > "$work/eq.log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
case $status in
  0) echo "PASS $ident-equiv $top equal to the design from reset, golden_x $golden_x ($seconds s)" ;;
  1) fail "$top differs from the design (see $work/eq.log, $seconds s)" ;;
  *) fail "$top no verdict, exit $status (see $work/eq.log, $seconds s)" ;;
esac
