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
timeout_seconds=${DV_TEST_TIMEOUT:-1200}
# rows run side by side, each on one core; a file named by DV_TEST_JOBS_FILE can raise the count
# while the run goes on, when other runs leave their cores to it
jobs=${DV_TEST_JOBS:-$(($(nproc) > 1 ? $(nproc) / 2 : 1))}
job_limit() {
  local limit
  limit=$(cat "${DV_TEST_JOBS_FILE:-/dev/null}" 2>/dev/null)
  case "$limit" in
    '' | *[!0-9]* | 0) echo "$jobs" ;;
    *) echo "$limit" ;;
  esac
}
mkdir -p "$build/log"

declare -A config_args=(
  [default]="--btb 4096 --ftq 32 --ras 32 --ways 4"
  [small]="--btb 1024 --ftq 8 --ras 8 --ways 2"
  [large]="--btb 8192 --ftq 64 --ras 64 --ways 8"
)

# one row: its verdict line goes to LOG.verdict
run_row() {
  local name=$1 config=$2 program=$3 args=$4
  local elf="$build/prog/$program.elf"
  local trace="$build/trace/$program.trace"
  local log="$build/log/$name.log"
  local command
  if [ "$config" = "model" ]; then
    command=("$build/bin/gm_refmodel" --name "$name" --elf "$elf" --trace "$trace" $args)
  else
    command=("$build/sim_$config/Vgm_ifu" --name "$name" --elf "$elf" --trace "$trace" ${config_args[$config]} $args
      --coverage-file "$build/log/$name.coverage.dat")
  fi
  if [ ! -x "${command[0]}" ]; then
    echo "FAIL $name: ${command[0]} was not built" >"$log.verdict"
    return
  fi
  timeout "$timeout_seconds" "${command[@]}" >"$log.out" 2>"$log"
  local status=$?
  local line
  line=$(grep -E '^(PASS|FAIL) ' "$log.out" | tail -1)
  if [ -z "$line" ]; then
    line="FAIL $name: exit status $status without a verdict (see $log)"
  elif [ $status -ne 0 ] && [ "${line%% *}" = PASS ]; then
    line="FAIL $name: exit status $status"
  fi
  echo "$line" >"$log.verdict"
}

names=()
running=0
while read -r name config program args; do
  case "$name" in ''|'#'*) continue ;; esac
  [ "$config" != "model" ] && [ "$model_only" = 1 ] && continue
  names+=("$name")
  rm -f "$build/log/$name.log.verdict"
  run_row "$name" "$config" "$program" "$args" &
  running=$((running + 1))
  while [ "$running" -ge "$(job_limit)" ]; do
    wait -n
    running=$((running - 1))
  done
done <"$list"
wait

# verdicts in list order
passed=0
failed=0
for name in "${names[@]}"; do
  line=$(cat "$build/log/$name.log.verdict" 2>/dev/null)
  [ -n "$line" ] || line="FAIL $name: no verdict was written"
  echo "$line"
  if [ -n "$results" ]; then
    verdict=${line%% *}
    rest=${line#* }
    echo "$verdict ${rest/: / }" >>"$results"
  fi
  case "$line" in
    PASS*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
