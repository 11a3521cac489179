#!/usr/bin/env bash
set -u
model_only=0
if [ "${1:-}" = "--model-only" ]; then
  model_only=1
  shift
fi
build=$1
list=$2
results=${3:-}
if [ -n "$results" ]; then
  mkdir -p "$(dirname "$results")"
  : >"$results"
fi
timeout_seconds=${DV_TEST_TIMEOUT:-600}
mkdir -p "$build/log"
passed=0
failed=0

declare -A config_args=(
  [default]="--btb 4096 --ftq 32 --ras 32 --ways 4"
  [small]="--btb 1024 --ftq 8 --ras 8 --ways 2"
  [large]="--btb 8192 --ftq 64 --ras 64 --ways 8"
)

record() {
  local line=$1
  echo "$line"
  if [ -n "$results" ]; then
    local verdict=${line%% *}
    local rest=${line#* }
    echo "$verdict ${rest/: / }" >>"$results"
  fi
  case "$line" in
    PASS*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
}

while read -r name config program args; do
  case "$name" in ''|'#'*) continue ;; esac
  elf="$build/prog/$program.elf"
  trace="$build/trace/$program.trace"
  log="$build/log/$name.log"
  if [ "$config" = "model" ]; then
    command=("$build/bin/gm_refmodel" --name "$name" --elf "$elf" --trace "$trace" $args)
  else
    [ "$model_only" = 1 ] && continue
    command=("$build/sim_$config/Vgm_ifu" --name "$name" --elf "$elf" --trace "$trace" ${config_args[$config]} $args
      --coverage-file "$build/log/$name.coverage.dat")
  fi
  if [ ! -x "${command[0]}" ]; then
    record "FAIL $name: ${command[0]} was not built"
    continue
  fi
  timeout "$timeout_seconds" "${command[@]}" >"$log.out" 2>"$log"
  status=$?
  line=$(grep -E '^(PASS|FAIL) ' "$log.out" | tail -1)
  if [ -z "$line" ]; then
    line="FAIL $name: exit status $status without a verdict (see $log)"
  elif [ $status -ne 0 ] && [ "${line%% *}" = PASS ]; then
    line="FAIL $name: exit status $status"
  fi
  record "$line"
done <"$list"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
