#!/usr/bin/env bash
set -u
build=$1
delay=$2
shift 2
programs=("$@")
target=1.10
timeout_seconds=${DV_TEST_TIMEOUT:-600}
jobs_at_once=${DV_JOBS:-2}
log_dir="$build/accuracy"
mkdir -p "$log_dir"

# at most DV_JOBS simulations at a time, because each program runs for minutes
run_rtl() {
  local program=$1
  local command=("$build/sim_default/Vgm_ifu" --name "accuracy_$program" --elf "$build/prog/$program.elf"
    --trace "$build/trace/$program.trace" --btb 4096 --ftq 32 --ras 32 --ways 4 --seed 1
    --coverage-file "$log_dir/$program.coverage.dat")
  if [ ! -x "${command[0]}" ]; then
    echo "FAIL accuracy_$program: ${command[0]} was not built" >"$log_dir/$program.rtl.out"
    : >"$log_dir/$program.rtl.log"
    return
  fi
  timeout "$timeout_seconds" "${command[@]}" >"$log_dir/$program.rtl.out" 2>"$log_dir/$program.rtl.log"
}

run_model() {
  local program=$1
  local command=("$build/bin/gm_cbp_accuracy" --name "model_$program" --elf "$build/prog/$program.elf"
    --trace "$build/trace/$program.trace" --delay "$delay")
  if [ ! -x "${command[0]}" ]; then
    echo "FAIL model_$program: ${command[0]} was not built" >"$log_dir/$program.model.out"
    return
  fi
  "${command[@]}" >"$log_dir/$program.model.out" 2>&1
}

for program in "${programs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_at_once" ]; do wait -n; done
  run_rtl "$program" &
  run_model "$program"
done
wait

# a figure counts only from a run that passed every check
figure() {
  local verdict_file=$1
  local figure_file=$2
  grep -qE '^PASS ' "$verdict_file" || return 1
  grep -oE 'conditional MPKI [0-9.]+' "$figure_file" | tail -1 | awk '{print $3}'
}

failed=0
measured=0
rtl_sum=0
model_sum=0
printf '%-12s %10s %10s %7s\n' program "RTL MPKI" "model MPKI" ratio
for program in "${programs[@]}"; do
  rtl=$(figure "$log_dir/$program.rtl.out" "$log_dir/$program.rtl.log")
  model=$(figure "$log_dir/$program.model.out" "$log_dir/$program.model.out")
  if [ -z "$rtl" ] || [ -z "$model" ]; then
    failed=$((failed + 1))
    printf '%-12s %10s %10s %7s\n' "$program" "${rtl:-failed}" "${model:-failed}" -
    for file in "$log_dir/$program.rtl.out" "$log_dir/$program.model.out"; do
      grep -hE '^FAIL ' "$file" 2>/dev/null | sed 's/^/  /'
    done
    continue
  fi
  ratio=$(awk -v r="$rtl" -v m="$model" 'BEGIN { if (m > 0) printf "%.3f", r / m; else print "-" }')
  printf '%-12s %10.3f %10.3f %7s\n' "$program" "$rtl" "$model" "$ratio"
  rtl_sum=$(awk -v a="$rtl_sum" -v b="$rtl" 'BEGIN { printf "%.3f", a + b }')
  model_sum=$(awk -v a="$model_sum" -v b="$model" 'BEGIN { printf "%.3f", a + b }')
  measured=$((measured + 1))
done

ratio=$(awk -v r="$rtl_sum" -v m="$model_sum" 'BEGIN { if (m > 0) printf "%.3f", r / m; else print "0" }')
printf '%-12s %10.3f %10.3f %7s\n' sum "$rtl_sum" "$model_sum" "$ratio"
summary="RTL $rtl_sum MPKI against model $model_sum MPKI summed over $measured of ${#programs[@]} programs, ratio $ratio (target $target), training delay $delay blocks"
met=$(awk -v r="$rtl_sum" -v m="$model_sum" -v t="$target" 'BEGIN { print (m > 0 && r <= t * m) ? 1 : 0 }')
if [ "$failed" -ne 0 ]; then
  echo "FAIL accuracy: $failed programs gave no figure; $summary"
  exit 1
elif [ "$met" = 1 ]; then
  echo "PASS accuracy: $summary"
else
  echo "FAIL accuracy: $summary"
  exit 1
fi
