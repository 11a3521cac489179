#!/bin/bash
# equivalence of a unit's routed netlist with its RTL
# usage: pnr_equiv.sh UNIT_DIR TOP [-GNAME=VALUE ..]
set -u
unit_dir=$(realpath "$1")
top=$2
shift 2
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
cell_libs="asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
macros="fakeram7_256x256 fakeram7_64x256 fakeram_256x64 fakeram_256x128"
macro_libs=$(for macro in $macros; do echo "$macro.lib"; done)
routed=$unit_dir/flow/results/asap7/$top/base/6_final.v

# eqcheck refuses inputs in its working folder, so they lie one folder below
work=$unit_dir/eq
rm -rf "$work"
mkdir -p "$work/in"
if [ ! -s "$routed" ]; then
  echo "FAIL equivalence $top: no routed netlist $routed"
  echo 5 > "$work/exit"
  exit 1
fi
cp "$routed" "$work/in/net.v"
cp -r "$unit_dir/synth/stages" "$work/in/stages"

# macros are compared at their pins, as black boxes of the reference
lib_args=""
for lib in $cell_libs; do
  lib_args="$lib_args --lib $lib_dir/$lib"
done
box_args=""
for macro in $macros; do
  box_args="$box_args --blackbox $macro $GM_ROOT/rtl/macros/$macro.v"
done
(cd "$work" && gatesyn ref --top "$top" $lib_args -D GM_SYNTH "$@" -o in/ref.v \
  --findings in/findings.txt -f "$GM_ROOT/rtl/gm_ifu.f" $box_args) > "$work/ref.log" 2>&1 || {
  echo "FAIL equivalence $top: reference not written (see $work/ref.log)"
  echo 5 > "$work/exit"
  exit 1
}

# an x that the reference holds, such as a read past the end of a vector, may take any value
# in the netlist, so such findings need golden_x: dont_care
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
  golden_x=dont_care
  echo "equivalence $top: golden_x dont_care for these findings:"
  grep -E '^(x|undriven|full_case|parallel_case|warning) ' "$work/in/findings.txt"
fi

# the macros' Liberty files define them for the reference, the netlist and the stages alike
{
  echo "input_paths:"
  echo "  - 'in/ref.v'"
  echo "  - 'in/net.v'"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo -n "liberty_files: ["
  sep=""
  for lib in $cell_libs $macro_libs; do
    echo -n "$sep'$lib_dir/$lib'"
    sep=", "
  done
  echo "]"
  echo "mode: replace"
  echo "reset: {rst_n: 0}"
  echo "reset_cycles: 2"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${EQUIV_BUDGET_S:-1800}"
  echo "threads: ${EQUIV_THREADS:-3}"
  echo "report_json: report.json"
} > "$work/job.yaml"

(cd "$work" && nice -n 5 eqcheck --config job.yaml) > "$work/eq.log" 2>&1
status=$?
echo $status > "$work/exit"
tail -5 "$work/eq.log"
if [ $status -ne 0 ]; then
  echo "FAIL equivalence $top: exit $status (see $work/eq.log)"
  exit 1
fi
echo "PASS equivalence $top"
