#!/bin/bash
# equivalence of a routed netlist, the block or one unit, with its RTL
# usage: pnr_equiv.sh RUN_DIR TOP [-GNAME=VALUE ..]
# With EQUIV_PARTS naming the units that synthesis kept as modules, the check runs in parts:
# the routed netlist against the synthesized one register by register, each kept unit of the
# synthesized netlist against its RTL, and the synthesized top, with the units as boxes,
# against the RTL top with the same boxes. Every part has to pass.
set -u
unit_dir=$(realpath "$1")
top=$2
shift 2
. "$(dirname "$0")/equiv_common.sh"
routed=$unit_dir/flow/results/asap7/$top/base/6_final.v
synthesized=$unit_dir/synth/netlist.v
parts=${EQUIV_PARTS:-}
budget=${EQUIV_BUDGET_S:-1800}
threads=${EQUIV_THREADS:-3}

# eqcheck refuses inputs in its working folder, so they lie one folder below
new_work() {
  rm -rf "$1"
  mkdir -p "$1/in"
}

# one job: WORK NAME; the verdict goes to WORK/exit and a line to the summary
run_job() {
  local work=$1 name=$2 status
  if [ -n "${EQUIV_RSS_GB:-}" ]; then
    echo "budget_rss_gb: $EQUIV_RSS_GB" >> "$work/job.yaml"
  fi
  (cd "$work" && nice -n 5 eqcheck --config job.yaml) > "$work/eq.log" 2>&1
  status=$?
  echo $status > "$work/exit"
  echo "$name exit $status: $(grep -o 'Verdict: .*' "$work/eq.log" | tail -1)" >> "$summary"
  tail -3 "$work/eq.log"
  return $status
}

# golden_x of the reference in WORK for NAME, with the findings that call for dont_care
reference_golden_x() {
  local golden_x
  golden_x=$(equiv_golden_x "$1")
  if [ "$golden_x" = dont_care ]; then
    echo "equivalence $2: golden_x dont_care for these findings:" >&2
    grep -E '^(x|undriven|full_case|parallel_case|warning) ' "$1/in/findings.txt" >&2
  fi
  echo "$golden_x"
}

# the module NAME of a netlist, alone
module_of() {
  awk -v name="$2" '$1 == "module" && $2 ~ ("^" name "([(]|$)") { on = 1 }
    on { print }
    on && $1 == "endmodule" { exit }' "$1"
}

# the block's parameters that unit SOURCE declares; FTQ_IDX_W follows FTQ_ENTRIES as in the top
unit_params() {
  local source=$1 param name value width
  shift
  for param in "$@"; do
    name=${param#-G}
    name=${name%%=*}
    value=${param#*=}
    if grep -qE "parameter +(integer +)?$name\b" "$source"; then
      echo "$param"
    fi
    if [ "$name" = FTQ_ENTRIES ] && grep -qE "parameter +(integer +)?FTQ_IDX_W\b" "$source"; then
      width=0
      while [ $((1 << width)) -lt "$value" ]; do
        width=$((width + 1))
      done
      echo "-GFTQ_IDX_W=$width"
    fi
  done
}

new_work "$unit_dir/eq"
summary=$unit_dir/eq/summary.txt
: > "$summary"
if [ ! -s "$routed" ]; then
  echo "FAIL equivalence $top: no routed netlist $routed"
  echo 5 > "$unit_dir/eq/exit"
  exit 1
fi

# whole netlist against the RTL
if [ -z "$parts" ]; then
  work=$unit_dir/eq
  cp "$routed" "$work/in/net.v"
  cp -r "$unit_dir/synth/stages" "$work/in/stages"
  equiv_reference "$work" "$top" "$@" || {
    echo "FAIL equivalence $top: reference not written (see $work/ref.log)"
    echo 5 > "$work/exit"
    exit 1
  }
  equiv_job "$work" "$top" replace "$(reference_golden_x "$work" "$top")" "$budget" "$threads"
  if run_job "$work" "$top"; then
    echo "PASS equivalence $top"
    exit 0
  fi
  echo "FAIL equivalence $top: exit $(cat "$work/exit") (see $work/eq.log)"
  exit 1
fi

failed=""
echo netlist $parts $top | tr ' ' '\n' > "$unit_dir/eq/parts.txt"

# routed against synthesized, register by register; both are netlists, so no x to let off
work=$unit_dir/eq/netlist
new_work "$work"
cp "$synthesized" "$work/in/ref.v"
cp "$routed" "$work/in/net.v"
equiv_job "$work" "$top" paired free "$budget" "$threads"
run_job "$work" netlist || failed="$failed netlist"

# each kept unit of the synthesized netlist against its RTL at the block's parameters
for part in $parts; do
  work=$unit_dir/eq/$part
  new_work "$work"
  source=$(grep -lE "^module $part\b" "$GM_ROOT"/rtl/*/*.v | head -1)
  module_of "$synthesized" "$part" > "$work/in/net.v"
  cp -r "$unit_dir/synth/stages" "$work/in/stages"
  mapfile -t params < <(unit_params "$source" "$@")
  if [ ! -s "$work/in/net.v" ] || ! equiv_reference "$work" "$part" "${params[@]}"; then
    echo "$part exit 5: no module in the netlist or no reference" >> "$summary"
    failed="$failed $part"
    continue
  fi
  equiv_job "$work" "$part" replace "$(reference_golden_x "$work" "$part")" "$budget" "$threads"
  run_job "$work" "$part" || failed="$failed $part"
done

# the synthesized top with the units as boxes against the RTL top with the same boxes
work=$unit_dir/eq/$top
new_work "$work"
module_of "$synthesized" "$top" > "$work/in/net.v"
cp -r "$unit_dir/synth/stages" "$work/in/stages"
unit_boxes=""
for part in $parts; do
  unit_boxes="$unit_boxes --blackbox $part"
done
if equiv_reference "$work" "$top" "$@" $unit_boxes; then
  equiv_job "$work" "$top" replace "$(reference_golden_x "$work" "$top")" "$budget" "$threads" in/ref.v.boxes
  run_job "$work" "$top" || failed="$failed $top"
else
  echo "$top exit 5: no reference" >> "$summary"
  failed="$failed $top"
fi

cat "$summary"
if [ -n "$failed" ]; then
  echo 1 > "$unit_dir/eq/exit"
  echo "FAIL equivalence $top:$failed (see $unit_dir/eq/*/eq.log)"
  exit 1
fi
echo 0 > "$unit_dir/eq/exit"
echo "PASS equivalence $top in $(wc -l < "$summary") parts"
