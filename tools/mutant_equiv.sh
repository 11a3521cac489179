#!/bin/bash
# equivalence from reset of one mutant table row with the design, on the unit that holds its line
# usage: mutant_equiv.sh ID
set -u
ident=$1
root=${GM_ROOT:?}
row=$(awk -F'\t' -v id="$ident" '$1 == id' "$root/dv/mutants.tsv")
if [ -z "$row" ]; then
  echo "FAIL $ident-equiv no such row in dv/mutants.tsv"
  exit 1
fi
path=$(echo "$row" | cut -f3)
top=$(basename "$path" .v)
. "$(dirname "$0")/equiv_common.sh"

# eqcheck refuses inputs in its working folder, so they lie one folder below
work=${MUTANT_EQUIV_DIR:-$root/build/mutant_equiv}/$ident
rm -rf "$work"
mkdir -p "$work/in" "$work/copy"
fail() {
  echo "FAIL $ident-equiv $1"
  exit 1
}
python3 "$root/scripts/mutants.py" copy "$ident" "$work/copy" > "$work/apply.log" 2>&1 \
  || fail "row not applied (see $work/apply.log)"

# golden: the design as written; candidate: the mutated copy, synthesized with its stages kept
equiv_reference "$work" "$top" || fail "reference not written (see $work/ref.log)"
(cd "$work/in" && GM_ROOT="$work/copy" TMPDIR=/tmp nice -n 5 gatesyn --top "$top" $lib_args $macro_lib_args \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$root/syn/gm_ifu.sdc" --same-polarity --threads 2 -D GM_SYNTH \
  --stages stages -o net.v -f "$work/copy/rtl/gm_ifu.f") > "$work/synth.log" 2>&1 \
  || fail "mutated copy not synthesized (see $work/synth.log)"

golden_x=$(equiv_golden_x "$work")

# both designs leave the same reset, and registers are not paired, so a changed reset value
# passes only where no output ever shows it
equiv_job "$work" "$top" reset "$golden_x" "${EQUIV_BUDGET_S:-900}" "${EQUIV_THREADS:-2}"

start=$(date +%s)
(cd "$work" && nice -n 5 eqcheck --config job.yaml) > "$work/eq.log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
case $status in
  0) echo "PASS $ident-equiv $top equal to the design from reset, golden_x $golden_x ($seconds s)" ;;
  1) fail "$top differs from the design (see $work/eq.log, $seconds s)" ;;
  *) fail "$top no verdict, exit $status (see $work/eq.log, $seconds s)" ;;
esac
