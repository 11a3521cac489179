#!/usr/bin/env bash
# lint, elaboration, tests, proofs and mutants, run side by side; one line per check and a closing count
set -u
cd "$(dirname "$0")/.."
mkdir -p build/ci build/results
rm -f build/ci/*.status build/ci/*.log build/ci/times.txt build/ci/coverage.jobs build/ci/test-top.jobs
rm -f build/results/top.txt build/results/formal.txt build/results/mutants_equiv.txt build/results/mutants*.txt
passed=0
failed=0
known=0

# shares of the machine for runs that overlap, in eighths of its cores
cores=$(nproc)
share() {
  local n=$((cores * $1 / 8))
  echo $((n > 0 ? n : 1))
}

# a job runs in the background with its own log; its exit status lands in build/ci/NAME.status
start() {
  local name=$1
  shift
  (
    begin=$(date +%s)
    "$@" >"build/ci/$name.log" 2>&1
    status=$?
    echo "$name $(($(date +%s) - begin))" >>build/ci/times.txt
    echo "$status" >"build/ci/$name.status"
  ) &
}

# waits for a job of another lane
await() {
  while [ ! -f "build/ci/$1.status" ]; do
    sleep 2
  done
}

succeeded() {
  [ "$(cat "build/ci/$1.status" 2>/dev/null)" = 0 ]
}

# a failing case named in dv/known_failures.txt, or a waived mutant, is a known issue and does
# not fail the run; whole checks are never looked up there
is_known() {
  grep -Fqx "$1" dv/known_failures.txt 2>/dev/null || grep -q "^$1	waived	" dv/mutants_survivors.txt 2>/dev/null
}

# every name in dv/known_failures.txt must be a top-level row or a proof
known_names() {
  local name unit
  while read -r name; do
    [ -n "$name" ] || continue
    unit=${name%%.*}
    if awk -v name="$name" '$1 == name { found = 1 } END { exit !found }' dv/tests/cases/top_tests.list; then
      continue
    fi
    if [ "$unit" != "$name" ] && awk -v unit="$unit" -v property="${name#*.}" \
      '$1 == unit && ($2 == property || "a_" $2 "_sva" == property) { found = 1 } END { exit !found }' \
      dv/formal/checks.txt; then
      continue
    fi
    echo "FAIL known failure $name in dv/known_failures.txt names no top-level row or proof"
    failed=$((failed + 1))
  done <dv/known_failures.txt
}

# a surviving mutant passes when its proof of equality with the design passed in this run
proved_equal() {
  grep -Eq "^$1	(equivalence|miter)	" dv/mutants_survivors.txt 2>/dev/null &&
    grep -Eq "^PASS $1-(equiv|miter) " build/results/mutants_equiv.txt 2>/dev/null
}

verdict() {
  local name=$1
  if succeeded "$name"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name (build/ci/$name.log)"
    failed=$((failed + 1))
  fi
}

# results files hold one line per case: PASS name or FAIL name, with a reason after it
tally() {
  local file=$1
  local allow_empty=${2:-no}
  if [ ! -f "$file" ] || { [ ! -s "$file" ] && [ "$allow_empty" = no ]; }; then
    echo "FAIL $(basename "$file" .txt) (no results written)"
    failed=$((failed + 1))
    return
  fi
  while read -r verdict name rest; do
    [ -n "$verdict" ] || continue
    # a closing count line repeats what the case lines already said
    case "$verdict $name $rest" in
      *": "[0-9]*" passed, "[0-9]*" failed"*) continue ;;
    esac
    case "$verdict" in
      PASS) passed=$((passed + 1)) ;;
      FAIL)
        if [ "${rest%% *}" = survived ] && proved_equal "$name"; then
          passed=$((passed + 1))
          echo "PASS $name $rest, and is proved equal to the design (make mutants-equiv)"
        elif is_known "$name"; then
          known=$((known + 1))
          echo "KNOWN $name $rest"
        else
          failed=$((failed + 1))
          echo "FAIL $name $rest"
        fi
        ;;
      *)
        failed=$((failed + 1))
        echo "FAIL unparsed line in $file: $verdict $name $rest"
        ;;
    esac
  done <"$file"
}

builds="default min max"
units=$(make -s list-unit-tests)

# lint and elaboration, one check after another
lane_static() {
  for build in $builds; do
    start "lint-verilator-$build" make "lint-verilator-$build"
    wait $!
    start "lint-slang-$build" make "lint-slang-$build"
    wait $!
    start "lint-checkers-$build" make "lint-checkers-$build"
    wait $!
    start "elab-$build" make "elab-$build"
    wait $!
  done
}

# unit benches two at a time, then the mutants of the units whose own tests pass
lane_units() {
  local target running=0
  for target in $units; do
    start "$target" make "$target"
    running=$((running + 1))
    if [ "$running" -ge 2 ]; then
      wait -n
      running=$((running - 1))
    fi
  done
  wait
  local mutant_tests=""
  for target in $units; do
    succeeded "$target" && mutant_tests="$mutant_tests $target"
  done
  await smoke
  succeeded smoke && mutant_tests="$mutant_tests smoke"
  start mutants env MUTANT_JOBS="$(share 2)" python3 scripts/mutants.py run \
    --results build/results/mutants_units.txt $mutant_tests
  wait $!
  # rows that the top-level tests kill run once those tests pass
  await test-top
  if [ -s build/results/top.txt ] && ! grep -q '^FAIL' build/results/top.txt &&
    awk -F'\t' 'NR > 2 && $8 == "test-top"' dv/mutants.tsv | grep -q .; then
    start mutants-top env MUTANT_JOBS="$(share 2)" python3 scripts/mutants.py run \
      --results build/results/mutants_top.txt test-top
    wait $!
  fi
}

# the top-level rows that ran longest in the last full run, longest first; they start first, so
# that no long row is left running alone at the end
long_rows="lp_apb_changes_small lp_apb_changes span_sweep lp_replace_owner_change_no_reads
  lp_replace_owner_change lp_replace_owner_change_small lp_apb_changes_large lp_exit_in_flight_small
  lp_exit_in_flight_large lp_gain_loop_programs lp_no_bypass_straddle_small lp_counted_multi_on_small
  finding_both_btb_ways_small lp_counted_multi_on_large lp_exit_in_flight lp_no_bypass_straddle
  restart_fault1_misfetch_dense_7103 restart_fault1_misfetch_dense finding_misfetch_then_older
  lp_counted_multi_on"

# the top-level list with those rows first and every other row after them in list order; the
# list itself is used if the copy does not hold the same number of rows
order_top_rows() {
  local list=dv/tests/cases/top_tests.list
  local ordered=build/ci/top_tests.list
  echo $long_rows | tr ' ' '\n' | awk 'NR == FNR { rank[$1] = NR; count = NR; next }
    /^[[:space:]]*(#|$)/ { next }
    ($1 in rank) && !(rank[$1] in early) { early[rank[$1]] = $0; next }
    { late[++rest] = $0 }
    END {
      for (i = 1; i <= count; i++) if (i in early) print early[i]
      for (i = 1; i <= rest; i++) print late[i]
    }' - "$list" >"$ordered"
  if [ "$(wc -l <"$ordered")" -eq "$(grep -cvE '^[[:space:]]*(#|$)' "$list")" ]; then
    echo "$ordered"
  else
    echo "$list"
  fi
}

# cores, in eighths of the machine, that a running job of another lane takes
declare -A lane_share=([dv-build]=3 [coverage-build]=2 [formal]=2 [mutants-equiv]=2 [mutants]=2
  [mutants-top]=2 [accuracy]=3 [smoke]=1)
for target in $units; do
  lane_share[$target]=1
done
for build in $builds; do
  lane_share[lint-verilator-$build]=1
  lane_share[lint-slang-$build]=1
  lane_share[lint-checkers-$build]=1
  lane_share[elab-$build]=1
done

running() {
  [ -f "build/ci/$1.log" ] && [ ! -f "build/ci/$1.status" ]
}

# the eighths taken by the running jobs of the other lanes
busy() {
  local name used=0
  for name in "${!lane_share[@]}"; do
    running "$name" && used=$((used + lane_share[$name]))
  done
  echo "$used"
}

# the simulator models, programs and traces of the top-level tests, built once for every run
# that uses them; then the top-level rows (the recipe of make test-top, with the long rows
# first), their coverage run and the accuracy set side by side
lane_top() {
  start dv-build make -k -j "$(share 3)" DV_JOBS=2 dv-model dv-traces dv-sim
  wait $!
  local rows
  rows=$(order_top_rows)
  echo "$(share 2)" >build/ci/test-top.jobs
  start test-top env DV_TEST_JOBS_FILE="$PWD/build/ci/test-top.jobs" DV_TEST_JOBS="$(share 2)" \
    bash dv/tb/run_top.sh build/dv "$rows" build/results/top.txt
  start accuracy make accuracy DV_JOBS="$(share 3)"
  echo "$(share 3)" >build/ci/coverage.jobs
  await coverage-build
  start coverage env DV_TEST_JOBS_FILE="$PWD/build/ci/coverage.jobs" make coverage DV_TEST_JOBS="$(share 3)"
  # the top-level rows take every core that the other lanes leave, and the coverage rows keep
  # three eighths; once the top-level rows and their mutants are done, the coverage rows take
  # what is left
  local free
  while [ ! -f build/ci/coverage.status ] || [ ! -f build/ci/test-top.status ]; do
    if [ ! -f build/ci/test-top.status ] || running mutants-top; then
      free=$((8 - $(busy)))
      running coverage && free=$((free - 3))
      echo "$(share $((free > 2 ? free : 2)))" >build/ci/test-top.jobs
    else
      free=$((8 - $(busy)))
      echo "$(share $((free > 3 ? free : 3)))" >build/ci/coverage.jobs
    fi
    sleep 5
  done
  wait
}

# the coverage models with the open-source simulator, built beside the others
lane_coverage_build() {
  start coverage-build make coverage-sim
  wait $!
}

# the proofs of the waived mutants run beside the formal checks
lane_formal() {
  start formal make formal FORMAL_JOBS="$(share 2)"
  start mutants-equiv make mutants-equiv
  wait
}

lane_static &
lane_units &
lane_top &
lane_coverage_build &
lane_formal &
start smoke make smoke
wait

# verdicts in a fixed order
known_names
for build in $builds; do
  verdict "lint-verilator-$build"
  verdict "lint-slang-$build"
  verdict "lint-checkers-$build"
  verdict "elab-$build"
done
for target in $units; do
  verdict "$target"
done
verdict smoke
tally build/results/top.txt
verdict coverage
tally build/results/formal.txt
verdict accuracy
tally build/results/mutants_equiv.txt

# rows whose tests did not pass are skipped, and a skip line names each
cat build/results/mutants_units.txt build/results/mutants_top.txt >build/results/mutants.txt 2>/dev/null
grep '^SKIP' build/ci/mutants.log | while read -r skip ident rest; do
  grep -q "^[A-Z]* $ident " build/results/mutants_top.txt 2>/dev/null || echo "$skip $ident $rest"
done
[ -f build/results/mutants_units.txt ] || rm -f build/results/mutants.txt
tally build/results/mutants.txt allow-empty
waivers=$(awk -F'\t' '$2 == "waived"' dv/mutants_survivors.txt | wc -l)
if [ "$waivers" -gt 2 ]; then
  echo "FAIL mutant waivers: $waivers rows of dv/mutants_survivors.txt are waived, at most two may be"
  failed=$((failed + 1))
fi

echo "times in seconds: $(sort -k2 -n -r build/ci/times.txt | tr '\n' ' ')"
echo "known issues: $known (doc/known_issues.rst)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
