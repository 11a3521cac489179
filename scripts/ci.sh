#!/usr/bin/env bash
# lint, elaboration, tests, proofs and mutants, run side by side; one line per check and a closing count
set -u
cd "$(dirname "$0")/.."
mkdir -p build/ci build/results
rm -f build/ci/*.status build/ci/times.txt build/ci/coverage.jobs build/ci/test-top.jobs build/ci/mutants-top.log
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

# a failing check named in dv/known_failures.txt, or a waived mutant, is a known issue and does
# not fail the run
is_known() {
  grep -qx "$1" dv/known_failures.txt 2>/dev/null || grep -q "^$1	waived	" dv/mutants_survivors.txt 2>/dev/null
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
  elif is_known "$name"; then
    echo "KNOWN $name (build/ci/$name.log)"
    known=$((known + 1))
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

# the simulator models, programs and traces of the top-level tests, built once for every run
# that uses them; then the top-level tests, their coverage run and the accuracy set side by side
lane_top() {
  start dv-build make -k -j "$(share 3)" DV_JOBS=2 dv-model dv-traces dv-sim
  wait $!
  echo "$(share 2)" >build/ci/test-top.jobs
  start test-top env DV_TEST_JOBS_FILE="$PWD/build/ci/test-top.jobs" make test-top DV_TEST_JOBS="$(share 2)"
  start accuracy make accuracy DV_JOBS="$(share 2)"
  await coverage-build
  echo "$(share 3)" >build/ci/coverage.jobs
  start coverage env DV_TEST_JOBS_FILE="$PWD/build/ci/coverage.jobs" make coverage DV_TEST_JOBS="$(share 3)"
  # the top-level rows and the coverage rows share the cores that the accuracy set leaves when
  # it finishes, and whichever of the two ends first hands its cores to the other; the top-level
  # mutants take the cores of the top-level rows back while they run
  local free top_done
  while [ ! -f build/ci/coverage.status ] || [ ! -f build/ci/test-top.status ]; do
    free=0
    [ -f build/ci/accuracy.status ] && free=2
    top_done=no
    if [ -f build/ci/test-top.status ] &&
      { [ ! -f build/ci/mutants-top.log ] || [ -f build/ci/mutants-top.status ]; }; then
      top_done=yes
    fi
    if [ "$top_done" = yes ]; then
      echo "$(share $((3 + 2 + free)))" >build/ci/coverage.jobs
    elif [ -f build/ci/coverage.status ]; then
      echo "$(share $((2 + 3 + free)))" >build/ci/test-top.jobs
    else
      echo "$(share $((3 + free / 2)))" >build/ci/coverage.jobs
      echo "$(share $((2 + free / 2)))" >build/ci/test-top.jobs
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
for build in $builds; do
  verdict "lint-verilator-$build"
  verdict "lint-slang-$build"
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
