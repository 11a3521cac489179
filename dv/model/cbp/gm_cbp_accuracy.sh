#!/usr/bin/env bash
set -u
build=$1
delay=$2
shift 2
programs=("$@")
target=1.10
timeout_seconds=${DV_TEST_TIMEOUT:-600}
jobs_at_once=${DV_JOBS:-2}
read -r -a model_options <<<"${ACCURACY_MODEL_OPTIONS:-}"
read -r -a rtl_options <<<"${ACCURACY_RTL_OPTIONS:-}"
log_dir="$build/accuracy"
mkdir -p "$log_dir"

# at most DV_JOBS simulations at a time, because each program runs for minutes. The loop
# predictor's gain in the design comes from two more runs that both write CTRL at the start and
# restart, one with LP_EN set and one with it cleared, because the restart alone moves every later
# prediction of a program by a few cycles against the run without it.
run_rtl() {
  local program=$1
  local kind=${2:-rtl}
  local extra=()
  [ "$kind" = rtl_on ] && extra=(--ctrl-rewrite)
  [ "$kind" = rtl_off ] && extra=(--lp-off)
  local command=("$build/sim_default/Vgm_ifu" --name "accuracy_$program" --elf "$build/prog/$program.elf"
    --trace "$build/trace/$program.trace" --btb 4096 --ftq 32 --ras 32 --ways 4 --seed 1
    --coverage-file "$log_dir/$program.$kind.coverage.dat" "${rtl_options[@]}" "${extra[@]}")
  if [ ! -x "${command[0]}" ]; then
    echo "FAIL accuracy_$program: ${command[0]} was not built" >"$log_dir/$program.$kind.out"
    : >"$log_dir/$program.$kind.log"
    return
  fi
  timeout "$timeout_seconds" "${command[@]}" >"$log_dir/$program.$kind.out" 2>"$log_dir/$program.$kind.log"
}

# the design with LP_EN cleared is run unless the options already clear it
rtl_off_run=1
for option in "${rtl_options[@]}"; do [ "$option" = --lp-off ] && rtl_off_run=0; done

# the reference lookup, and the model's own ahead lookup
run_model() {
  local program=$1
  local mode=$2
  local command=("$build/bin/gm_cbp_accuracy" --name "model_$program" --elf "$build/prog/$program.elf"
    --trace "$build/trace/$program.trace" --delay "$delay" "${model_options[@]}")
  [ "$mode" = ahead ] && command+=(--ahead)
  if [ ! -x "${command[0]}" ]; then
    echo "FAIL model_$program: ${command[0]} was not built" >"$log_dir/$program.$mode.out"
    return
  fi
  "${command[@]}" >"$log_dir/$program.$mode.out" 2>&1
}

# a figure counts only from a run that passed every check
figure() {
  local verdict_file=$1
  local figure_file=$2
  grep -qE '^PASS ' "$verdict_file" || return 1
  grep -oE 'conditional MPKI [0-9.]+' "$figure_file" | tail -1 | awk '{print $3}'
}

# the same run's conditional predictor alone, with the loop predictor's overrides
loop_figure() {
  grep -oE 'MPKI [0-9.]+ without the loop predictor' "$1" | tail -1 | awk '{print $2}'
}

loop_counts() {
  grep -oE '[0-9]+ overrides \([0-9]+ wrong\)' "$1" | tail -1 | tr -d '()' | awk '{print $1 "/" $3}'
}

# per program, MPKI with and without the loop predictor in both models, and the overrides (wrong) of each
loop_table() {
  local ahead_on=0 ahead_off=0 model_on=0 model_off=0
  echo "loop predictor in the models, MPKI with and without it, and overrides/wrong:"
  printf '  %-13s %9s %9s %9s %9s %13s %13s\n' program "ahd LP" "ahd noLP" "ref LP" "ref noLP" "ahd ovr" "ref ovr"
  for program in "${programs[@]}"; do
    local ahead model ahead_alone model_alone
    ahead=$(figure "$log_dir/$program.ahead.out" "$log_dir/$program.ahead.out")
    model=$(figure "$log_dir/$program.model.out" "$log_dir/$program.model.out")
    ahead_alone=$(loop_figure "$log_dir/$program.ahead.out")
    model_alone=$(loop_figure "$log_dir/$program.model.out")
    if [ -z "$ahead" ] || [ -z "$model" ] || [ -z "$ahead_alone" ] || [ -z "$model_alone" ]; then
      printf '  %-13s no figure\n' "$program"
      continue
    fi
    printf '  %-13s %9.3f %9.3f %9.3f %9.3f %13s %13s\n' "$program" "$ahead" "$ahead_alone" "$model" "$model_alone" \
      "$(loop_counts "$log_dir/$program.ahead.out")" "$(loop_counts "$log_dir/$program.model.out")"
    ahead_on=$(awk -v a="$ahead_on" -v b="$ahead" 'BEGIN { printf "%.3f", a + b }')
    ahead_off=$(awk -v a="$ahead_off" -v b="$ahead_alone" 'BEGIN { printf "%.3f", a + b }')
    model_on=$(awk -v a="$model_on" -v b="$model" 'BEGIN { printf "%.3f", a + b }')
    model_off=$(awk -v a="$model_off" -v b="$model_alone" 'BEGIN { printf "%.3f", a + b }')
  done
  printf '  %-13s %9.3f %9.3f %9.3f %9.3f\n' sum "$ahead_on" "$ahead_off" "$model_on" "$model_off"
}

# the model alone compares its ahead lookup with the reference, for a design study; with
# ACCURACY_TABLE_ONLY=1 the figures of the last run are printed again and nothing is run
model_only=${ACCURACY_MODEL_ONLY:-0}
table_only=${ACCURACY_TABLE_ONLY:-0}
for program in "${programs[@]}"; do
  [ "$table_only" = 1 ] && break
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_at_once" ]; do wait -n; done
  if [ "$model_only" = 1 ]; then
    run_model "$program" model &
    run_model "$program" ahead &
  else
    run_rtl "$program" &
    if [ "$rtl_off_run" = 1 ]; then
      while [ "$(jobs -rp | wc -l)" -ge "$jobs_at_once" ]; do wait -n; done
      run_rtl "$program" rtl_on &
      while [ "$(jobs -rp | wc -l)" -ge "$jobs_at_once" ]; do wait -n; done
      run_rtl "$program" rtl_off &
    fi
    run_model "$program" model
    run_model "$program" ahead
  fi
done
wait

if [ "$model_only" = 1 ]; then
  ahead_sum=0
  model_sum=0
  for program in "${programs[@]}"; do
    model=$(figure "$log_dir/$program.model.out" "$log_dir/$program.model.out")
    ahead=$(figure "$log_dir/$program.ahead.out" "$log_dir/$program.ahead.out")
    if [ -z "$model" ] || [ -z "$ahead" ]; then
      echo "FAIL accuracy-model: $program gave no figure"
      exit 1
    fi
    printf '%-13s %9.3f %9.3f\n' "$program" "$ahead" "$model"
    ahead_sum=$(awk -v a="$ahead_sum" -v b="$ahead" 'BEGIN { printf "%.3f", a + b }')
    model_sum=$(awk -v a="$model_sum" -v b="$model" 'BEGIN { printf "%.3f", a + b }')
  done
  ratio=$(awk -v r="$ahead_sum" -v m="$model_sum" 'BEGIN { printf "%.3f", r / m }')
  loop_table
  echo "accuracy-model: ahead lookup $ahead_sum MPKI against reference $model_sum MPKI, ratio $ratio${ACCURACY_MODEL_OPTIONS:+, options $ACCURACY_MODEL_OPTIONS}"
  exit 0
fi

drops() {
  grep -oE '[0-9]+ training records dropped' "$1" | tail -1 | awk '{print $1}'
}

# the predictor's own wrong directions in the records it trained on, whatever the front end followed
own_figure() {
  grep -oE 'its own MPKI [0-9.]+' "$1" | tail -1 | awk '{print $4}'
}

failed=0
measured=0
rtl_off_sum=0
rtl_on_sum=0
rtl_off_count=0
rtl_sum=0
model_sum=0
ahead_sum=0
own_sum=0
printf '%-13s %9s %9s %9s %9s %9s %9s %7s %7s %6s\n' program "RTL" "RTL LP" "RTL noLP" "RTL own" "ahead" \
  "reference" "RTL/ref" "ahd/ref" drops
for program in "${programs[@]}"; do
  rtl=$(figure "$log_dir/$program.rtl.out" "$log_dir/$program.rtl.log")
  model=$(figure "$log_dir/$program.model.out" "$log_dir/$program.model.out")
  ahead=$(figure "$log_dir/$program.ahead.out" "$log_dir/$program.ahead.out")
  if [ -z "$rtl" ] || [ -z "$model" ] || [ -z "$ahead" ]; then
    failed=$((failed + 1))
    printf '%-13s %9s %9s %9s\n' "$program" "${rtl:-failed}" "${ahead:-failed}" "${model:-failed}"
    for file in "$log_dir/$program.rtl.out" "$log_dir/$program.model.out" "$log_dir/$program.ahead.out"; do
      grep -hE '^FAIL ' "$file" 2>/dev/null | sed 's/^/  /'
    done
    continue
  fi
  ratio=$(awk -v r="$rtl" -v m="$model" 'BEGIN { if (m > 0) printf "%.3f", r / m; else print "-" }')
  ahead_ratio=$(awk -v r="$ahead" -v m="$model" 'BEGIN { if (m > 0) printf "%.3f", r / m; else print "-" }')
  own=$(own_figure "$log_dir/$program.rtl.log")
  rtl_on=""
  rtl_off=""
  if [ "$rtl_off_run" = 1 ]; then
    rtl_on=$(figure "$log_dir/$program.rtl_on.out" "$log_dir/$program.rtl_on.log")
    rtl_off=$(figure "$log_dir/$program.rtl_off.out" "$log_dir/$program.rtl_off.log")
    if [ -n "$rtl_on" ] && [ -n "$rtl_off" ]; then
      rtl_on_sum=$(awk -v a="$rtl_on_sum" -v b="$rtl_on" 'BEGIN { printf "%.3f", a + b }')
      rtl_off_sum=$(awk -v a="$rtl_off_sum" -v b="$rtl_off" 'BEGIN { printf "%.3f", a + b }')
      rtl_off_count=$((rtl_off_count + 1))
    fi
  fi
  printf '%-13s %9.3f %9s %9s %9s %9.3f %9.3f %7s %7s %6s\n' "$program" "$rtl" "${rtl_on:--}" "${rtl_off:--}" \
    "${own:--}" "$ahead" "$model" "$ratio" "$ahead_ratio" "$(drops "$log_dir/$program.rtl.log")"
  own_sum=$(awk -v a="$own_sum" -v b="${own:-0}" 'BEGIN { printf "%.3f", a + b }')
  rtl_sum=$(awk -v a="$rtl_sum" -v b="$rtl" 'BEGIN { printf "%.3f", a + b }')
  model_sum=$(awk -v a="$model_sum" -v b="$model" 'BEGIN { printf "%.3f", a + b }')
  ahead_sum=$(awk -v a="$ahead_sum" -v b="$ahead" 'BEGIN { printf "%.3f", a + b }')
  measured=$((measured + 1))
done

ratio=$(awk -v r="$rtl_sum" -v m="$model_sum" 'BEGIN { if (m > 0) printf "%.3f", r / m; else print "0" }')
ahead_ratio=$(awk -v r="$ahead_sum" -v m="$model_sum" 'BEGIN { if (m > 0) printf "%.3f", r / m; else print "0" }')
both_measured=0
[ "$rtl_off_run" = 1 ] && [ "$rtl_off_count" = "$measured" ] && [ "$measured" -gt 0 ] && both_measured=1
printf '%-13s %9.3f %9s %9s %9.3f %9.3f %9.3f %7s %7s\n' sum "$rtl_sum" \
  "$([ "$both_measured" = 1 ] && echo "$rtl_on_sum" || echo -)" \
  "$([ "$both_measured" = 1 ] && echo "$rtl_off_sum" || echo -)" "$own_sum" "$ahead_sum" "$model_sum" "$ratio" \
  "$ahead_ratio"
echo "RTL own: trained slots whose direction from the conditional predictor was wrong, per thousand instructions"
echo "RTL LP, RTL noLP: runs that write CTRL and restart at the start, with LP_EN set and cleared"

loop_table

# the gain of the loop predictor, in the design and in both models, over the same programs
if [ "$both_measured" = 1 ]; then
  ahead_off=0
  model_off=0
  for program in "${programs[@]}"; do
    a=$(loop_figure "$log_dir/$program.ahead.out")
    m=$(loop_figure "$log_dir/$program.model.out")
    ahead_off=$(awk -v x="$ahead_off" -v y="${a:-0}" 'BEGIN { printf "%.3f", x + y }')
    model_off=$(awk -v x="$model_off" -v y="${m:-0}" 'BEGIN { printf "%.3f", x + y }')
  done
  awk -v r="$rtl_on_sum" -v ro="$rtl_off_sum" -v a="$ahead_sum" -v ao="$ahead_off" -v m="$model_sum" -v mo="$model_off" \
    'BEGIN { printf "loop predictor gain in MPKI: RTL %.3f with LP_EN set against %.3f cleared (gain %.3f), " \
      "ahead model %.3f against %.3f (gain %.3f), reference %.3f against %.3f (gain %.3f)\n", \
      r, ro, ro - r, a, ao, ao - a, m, mo, mo - m }'
else
  echo "loop predictor gain in MPKI: the design was not run with LP_EN cleared for every program"
fi

# training records refused by the full queue, charged to the consumer that held the oldest record
echo "training drops by program, consumer and conditional table:"
for program in "${programs[@]}"; do
  line=$(grep -hE 'training drops by consumer' "$log_dir/$program.rtl.log" 2>/dev/null | sed 's/^[^:]*: //')
  printf '  %-13s %s\n' "$program" "${line:-no figure}"
  if [ -n "$line" ] && ! grep -q 'loop' <<<"$line"; then
    printf '  %-13s the simulator names no loop predictor consumer, so its drops are not known\n' ""
  fi
done

summary="RTL $rtl_sum MPKI against reference model $model_sum MPKI summed over $measured of ${#programs[@]} programs, ratio $ratio (target $target), model ahead lookup $ahead_sum MPKI ratio $ahead_ratio, training delay $delay blocks${ACCURACY_MODEL_OPTIONS:+, model options $ACCURACY_MODEL_OPTIONS}${ACCURACY_RTL_OPTIONS:+, simulator options $ACCURACY_RTL_OPTIONS}"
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
