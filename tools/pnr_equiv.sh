#!/bin/bash
# equivalence of a routed netlist, the block or one unit, with its RTL
# usage: pnr_equiv.sh RUN_DIR TOP [-GNAME=VALUE ..]
set -u
unit_dir=$(realpath "$1")
top=$2
shift 2
. "$(dirname "$0")/equiv_common.sh"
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

equiv_reference "$work" "$top" "$@" || {
  echo "FAIL equivalence $top: reference not written (see $work/ref.log)"
  echo 5 > "$work/exit"
  exit 1
}

golden_x=$(equiv_golden_x "$work")
if [ "$golden_x" = dont_care ]; then
  echo "equivalence $top: golden_x dont_care for these findings:"
  grep -E '^(x|undriven|full_case|parallel_case|warning) ' "$work/in/findings.txt"
fi
equiv_job "$work" "$top" replace "$golden_x" "${EQUIV_BUDGET_S:-1800}" "${EQUIV_THREADS:-3}"
if [ -n "${EQUIV_RSS_GB:-}" ]; then
  echo "budget_rss_gb: $EQUIV_RSS_GB" >> "$work/job.yaml"
fi

(cd "$work" && nice -n 5 eqcheck --config job.yaml) > "$work/eq.log" 2>&1
status=$?
echo $status > "$work/exit"
tail -5 "$work/eq.log"
if [ $status -ne 0 ]; then
  echo "FAIL equivalence $top: exit $status (see $work/eq.log)"
  exit 1
fi
echo "PASS equivalence $top"
