#!/usr/bin/env bash
# Apply one mutant to a copy of the tree and run its catching test
set -uo pipefail
cd "$(dirname "$0")/../.."

id=$1
build=${BUILD:-build}
table=dv/mutants/mutants.tsv
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "mutant $id: not in the table"; exit 2; }
IFS=$'\t' read -r _ file line _ old new test _ <<<"$row"

# Copy the tracked tree and any uncommitted RTL
work=$build/mutants/$id
rm -rf "$work"
mkdir -p "$work"
git ls-files -co --exclude-standard | grep -v "^$build/" | tar -cf - -T - | tar -xf - -C "$work"

# Apply the fault, following its line through later edits
python3 dv/mutants/apply.py "$id" "$work" || exit 2

# Elaborate both builds of the copy with slang, as make lint and make elab do
# Verilator drops an instance that a generate loop places past its end, so only
# slang tells that such a copy does not build.
for kind in large small; do
  if ! (cd "$work" && ${SLANG:-slang} --quiet --top mw_spmv_top -f "rtl/mw_$kind.f" dv/models/*.v) \
    >"$work/slang-$kind.log" 2>&1; then
    echo "mutant $id: build error (slang rejects the $kind build)"
    grep -m 3 'error' "$work/slang-$kind.log" | sed "s/^/mutant $id: /"
    exit 2
  fi
done

# Share the packed case images when the caller names them
cases=()
[ -n "${MUTANT_CASES:-}" ] && cases=("MW_CASE_OUT=$MUTANT_CASES")

# Run the catching test; a build error or a wall-clock time-out is no kill
log=$work/run.log
echo "mutant $id: running $test"
SECONDS=0
# Keep each copy's harness compile and runs narrow, since several mutants run at once
# A top-level suite stops at its first failure, which is all a kill needs.
timeout 2400 make -C "$work" BUILD=build TB_COMPILE_JOBS=2 TB_JOBS=2 TB_RUN_FLAGS=--fail-fast \
  "${cases[@]}" "$test" >"$log" 2>&1
status=$?
if [ $status -eq 124 ]; then
  echo "mutant $id: time-out ($test, $SECONDS s)"
  exit 2
elif grep -q "Exiting due to" "$log"; then
  echo "mutant $id: build error ($test, $SECONDS s)"
  exit 2
elif [ $status -ne 0 ]; then
  echo "mutant $id: killed by $test in $SECONDS s"
  # Keep only the log of a killed copy, since CI runs every row and each copy holds a harness
  find "$work" -mindepth 1 -maxdepth 1 ! -name run.log -exec rm -rf {} +
  exit 0
fi
echo "mutant $id: survived $test ($SECONDS s)"
exit 1
