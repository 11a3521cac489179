#!/usr/bin/env bash
# lint, elaboration, tests and mutants; one line per check and a closing count
set -u
cd "$(dirname "$0")/.."
mkdir -p build/ci
passed=0
failed=0
known=0

# a failing check named in dv/known_failures.txt is a known issue and does not fail the run
is_known() {
  grep -qx "$1" dv/known_failures.txt 2>/dev/null
}

check() {
  local name=$1
  shift
  if "$@" >"build/ci/$name.log" 2>&1; then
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

# results files hold one line per case: PASS name, FAIL name or KNOWN name
tally() {
  local file=$1
  if [ ! -s "$file" ]; then
    echo "FAIL $(basename "$file") (no results)"
    failed=$((failed + 1))
    return
  fi
  while read -r verdict name rest; do
    case "$verdict" in
      PASS) passed=$((passed + 1)) ;;
      KNOWN) known=$((known + 1)); echo "KNOWN $name $rest" ;;
      FAIL)
        if is_known "$name"; then
          known=$((known + 1))
          echo "KNOWN $name $rest"
        else
          failed=$((failed + 1))
          echo "FAIL $name $rest"
        fi
        ;;
      *) failed=$((failed + 1)); echo "FAIL unparsed result line in $file: $verdict $name" ;;
    esac
  done <"$file"
}

for build in default min max; do
  check "lint-verilator-$build" make "lint-verilator-$build"
  check "lint-slang-$build" make "lint-slang-$build"
  check "elab-$build" make "elab-$build"
done

for unit in $(make -s list-unit-tests); do
  check "$unit" make "$unit"
done

rm -f build/results/top.txt
make test-top >build/ci/test-top.log 2>&1
tally build/results/top.txt

rm -f build/results/mutants.txt
make mutants >build/ci/mutants.log 2>&1
tally build/results/mutants.txt

echo "known issues: $known (doc/known_issues.rst)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
