#!/usr/bin/env bash
# lint, elaboration, tests and mutants; one line per check and a closing count
set -u
cd "$(dirname "$0")/.."
mkdir -p build/ci build/results
passed=0
failed=0
known=0
last_ok=0

# a failing check named in dv/known_failures.txt is a known issue and does not fail the run
is_known() {
  grep -qx "$1" dv/known_failures.txt 2>/dev/null || grep -q "^$1	" dv/mutants_waived.txt 2>/dev/null
}

check() {
  local name=$1
  shift
  last_ok=0
  if "$@" >"build/ci/$name.log" 2>&1; then
    echo "PASS $name"
    passed=$((passed + 1))
    last_ok=1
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
        if is_known "$name"; then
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

for build in default min max; do
  check "lint-verilator-$build" make "lint-verilator-$build"
  check "lint-slang-$build" make "lint-slang-$build"
  check "elab-$build" make "elab-$build"
done

# the mutants of a unit run once its own tests pass
mutant_tests=""
for target in $(make -s list-unit-tests); do
  check "$target" make "$target"
  if [ "$last_ok" -eq 1 ]; then
    mutant_tests="$mutant_tests $target"
  fi
done

check smoke make smoke

rm -f build/results/top.txt
make test-top >build/ci/test-top.log 2>&1
tally build/results/top.txt
if [ -s build/results/top.txt ] && ! grep -q '^FAIL' build/results/top.txt; then
  mutant_tests="$mutant_tests test-top"
fi

check coverage make coverage

rm -f build/results/formal.txt
make formal >build/ci/formal.log 2>&1
tally build/results/formal.txt
# the proofs of the waived mutants run beside the accuracy set
rm -f build/results/mutants_equiv.txt
make mutants-equiv >build/ci/mutants-equiv.log 2>&1 &
equiv_pid=$!
check accuracy make accuracy
wait "$equiv_pid"
tally build/results/mutants_equiv.txt

rm -f build/results/mutants.txt
make mutants MUTANT_TESTS="$mutant_tests" >build/ci/mutants.log 2>&1
grep '^SKIP' build/ci/mutants.log
tally build/results/mutants.txt allow-empty

echo "known issues: $known (doc/known_issues.rst)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
