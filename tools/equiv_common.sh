# libraries, reference and job file shared by the equivalence jobs; sourced, needs GM_ROOT
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
cell_libs="asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
macros="fakeram7_256x256 fakeram7_64x256 fakeram_256x64 fakeram_256x128"
macro_libs=$(for macro in $macros; do echo "$macro.lib"; done)

# macros are compared at their pins, as black boxes of the reference
lib_args=""
for lib in $cell_libs; do
  lib_args="$lib_args --lib $lib_dir/$lib"
done
macro_lib_args=""
box_args=""
for macro in $macros; do
  macro_lib_args="$macro_lib_args --lib $lib_dir/$macro.lib"
  box_args="$box_args --blackbox $macro $GM_ROOT/rtl/macros/$macro.v"
done

# reference of TOP from the RTL into WORK/in/ref.v, extra synthesis options after the two
equiv_reference() {
  local work=$1 top=$2
  shift 2
  (cd "$work" && gatesyn ref --top "$top" $lib_args -D GM_SYNTH "$@" -o in/ref.v \
    --findings in/findings.txt -f "$GM_ROOT/rtl/gm_ifu.f" $box_args) > "$work/ref.log" 2>&1
}

# an x that the reference holds, such as a read past the end of a vector, may take any value
# in the netlist, so such findings need golden_x: dont_care
equiv_golden_x() {
  if grep -qE '^(x|undriven|full_case|parallel_case) ' "$1/in/findings.txt"; then
    echo dont_care
  else
    echo free
  fi
}

# job file WORK/job.yaml comparing in/ref.v with in/net.v: WORK TOP MODE GOLDEN_X BUDGET THREADS
# [BOXES]. MODE paired compares two netlists register by register, from the first cycle and
# without the stages; BOXES is a file of black boxes that both designs read.
# The macros' Liberty files define them for the reference, the netlist and the stages alike.
equiv_job() {
  local work=$1 top=$2 mode=$3 golden_x=$4 budget=$5 threads=$6 boxes=${7:-} lib sep=""
  {
    echo "input_paths:"
    if [ -n "$boxes" ]; then
      echo "  - ['in/ref.v', '$boxes']"
      echo "  - ['in/net.v', '$boxes']"
    else
      echo "  - 'in/ref.v'"
      echo "  - 'in/net.v'"
    fi
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo -n "liberty_files: ["
    for lib in $cell_libs $macro_libs; do
      echo -n "$sep'$lib_dir/$lib'"
      sep=", "
    done
    echo "]"
    if [ "$mode" = paired ]; then
      echo "registers: paired"
    else
      echo "mode: $mode"
      echo "reset: {rst_n: 0}"
      echo "reset_cycles: 2"
    fi
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    if [ "$mode" != paired ]; then
      echo "hints: ['in/stages']"
    fi
    echo "budget_wall_s: $budget"
    echo "threads: $threads"
    echo "report_json: report.json"
  } > "$work/job.yaml"
}
