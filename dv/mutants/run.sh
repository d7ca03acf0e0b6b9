#!/usr/bin/env bash
# Check one mutant row on a copy of the tree
set -uo pipefail
cd "$(dirname "$0")/../.."

id=$1
build=${BUILD:-build}
table=dv/mutants/mutants.tsv
proofs=dv/mutants/proofs.tsv
outcomes=$build/mutants/outcome
mkdir -p "$outcomes"
rm -f "$outcomes/$id"

# Write the outcome that make mutants counts, then exit
# Status 0 is a kill, a proof or a waived row, 1 a survivor or a failed proof, 2 an error.
finish() {
  local outcome=$1 status=$2 message=$3
  printf '%s\t%s\n' "$outcome" "$message" >"$outcomes/$id"
  echo "mutant $id: $message"
  exit "$status"
}

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || finish failed 2 "not in the table"
IFS=$'\t' read -r _ file line _ old new test check <<<"$row"
case "$check" in
  test | proof | waived) ;;
  *) finish failed 2 "check column holds '$check', not test, proof or waived" ;;
esac

# Copy the tracked tree and any uncommitted RTL
work=$build/mutants/$id
rm -rf "$work"
mkdir -p "$work"
git ls-files -co --exclude-standard | grep -v "^$build/" | tar -cf - -T - | tar -xf - -C "$work"

# Apply the fault, following its line through later edits
placed=$(python3 dv/mutants/apply.py "$id" "$work") || finish failed 2 "does not apply"
echo "$placed"
placed_line=$(sed -E -n 's/.* line ([0-9]+) \(placed by .*/\1/p' <<<"$placed")

# Tell from slang's syntax tree whether a build elaborates a line of a file
elaborates() {
  awk -v file="\"$2\"," -v line="$3" '
    $1 == "\"source_file\":" { name = $2 }
    $1 == "\"source_line\":" && name == file && $2 + 0 == line { found = 1; exit }
    $1 == "\"source_file_start\":" { start_name = $2 }
    $1 == "\"source_line_start\":" { start = $2 + 0 }
    $1 == "\"source_line_end\":" && start_name == file && start <= line && line <= $2 + 0 { found = 1; exit }
    END { exit !found }' "$1"
}

# Elaborate both builds of the copy with slang, as make lint and make elab do
# Verilator builds a copy whose generate loop runs past its end, with warnings, so
# only slang tells that such a copy does not build. A proof row also needs the list of
# builds that elaborate its line, which is read from slang's syntax tree.
# A proof row whose proofs read the copy with out-of-range selects as warnings is
# elaborated the same way, because its loop runs one pass past its end.
elaborating=()
relax=()
lines=""
[ "$check" = proof ] && lines=$(awk -F'\t' -v id="$id" '$1 == id' "$proofs" 2>/dev/null)
if awk -F'\t' '$3 ~ /--out-of-range/ { found = 1 } END { exit !found }' <<<"$lines"; then
  relax=(-Wno-error=range-oob -Wno-error=index-oob)
fi
for kind in large small; do
  tree=()
  [ "$check" = proof ] && tree=(--ast-json "ast-$kind.json" --ast-json-source-info)
  if ! (cd "$work" && ${SLANG:-slang} --quiet --top mw_spmv_top -f "rtl/mw_$kind.f" dv/models/*.v "${relax[@]}" "${tree[@]}") \
    >"$work/slang-$kind.log" 2>&1; then
    grep -m 3 'error' "$work/slang-$kind.log" | sed "s/^/mutant $id: /"
    finish failed 2 "build error (slang rejects the $kind build)"
  fi
  if [ "$check" = proof ]; then
    elaborates "$work/ast-$kind.json" "$file" "$placed_line" && elaborating+=("$kind")
    rm -f "$work/ast-$kind.json"
  fi
done

# Prove a proof row with every line that proofs.tsv holds for it
if [ "$check" = proof ]; then
  [ -n "$placed_line" ] || finish failed 2 "apply.py gave no line"
  [ -n "$lines" ] || finish failed 1 "marked proof, but $proofs has no line for it"
  awk -F'\t' 'NF != 5 || $3 == "" || $4 == "" || $5 == "" { bad = 1 }
    $2 != "small" && $2 != "large" { bad = 1 }
    END { exit bad }' <<<"$lines" ||
    finish failed 2 "a line of $proofs does not hold id, small or large, options, unit and parameters"
  for kind in "${elaborating[@]}"; do
    awk -F'\t' -v kind="$kind" '$2 == kind { found = 1 } END { exit !found }' <<<"$lines" ||
      finish failed 1 "the $kind build elaborates line $placed_line of $file, but $proofs has no $kind line"
  done
  echo "mutant $id: line $placed_line of $file is elaborated by the builds: ${elaborating[*]:-none}"
  find "$work" -mindepth 1 -maxdepth 1 ! -name 'slang-*.log' -exec rm -rf {} +

  # Run the proofs in order, each held to the memory a CI proof may use
  number=0
  while IFS=$'\t' read -r _ kind options unit parameters; do
    number=$((number + 1))
    [ "$options" = - ] && options=""
    [ "$parameters" = - ] && parameters=""

    log=$work/proof-$number-$kind.log
    echo "mutant $id: proof $number, $kind build: equiv.sh${options:+ $options} $id $unit $parameters"
    SECONDS=0
    # shellcheck disable=SC2086
    (ulimit -v "${MUTANT_PROOF_MEMORY:-7000000}" &&
      EQUIV_JOBS=${EQUIV_JOBS:-2} dv/mutants/equiv.sh $options "$id" "$unit" $parameters) >"$log" 2>&1
    status=$?
    cat "$log"
    if [ $status -ne 0 ] || ! grep -q "equiv $id: proved equivalent" "$log"; then
      finish failed 1 "not proved by proof $number ($kind build, $unit, $SECONDS s)"
    fi
    echo "mutant $id: proof $number proved in $SECONDS s"
  done <<<"$lines"
  finish proved 0 "proved equivalent by $number proof$([ $number -ne 1 ] && echo s)"
fi

# Share the packed case images when the caller names them
shared=()
[ -n "${MUTANT_CASES:-}" ] && shared=("MW_CASE_OUT=$MUTANT_CASES")

# Name the tree's own harness builds, so that a copy with a changed model compiles it at -O1
shared+=("TB_REFERENCE=$(cd "$build" && pwd)")

# Run the catching test; a build error or a wall-clock time-out is no kill
log=$work/run.log
echo "mutant $id: running $test"
SECONDS=0
# Keep each copy's harness compile and runs narrow, since several mutants run at once
# A top-level suite and the decoder and combiner benches stop at their first failure,
# which is all a kill needs. The copy's make drops the caller's flags, because a -k from
# CI would run the other parts of a unit test (the second build of test-decode, say)
# after the part that killed the row.
timeout 2400 env -u MAKEFLAGS MW_STOP_AT_FAILURE=1 make -C "$work" BUILD=build TB_COMPILE_JOBS=2 TB_JOBS=2 TB_RUN_FLAGS=--fail-fast \
  "${shared[@]}" "$test" >"$log" 2>&1
status=$?
if [ $status -eq 124 ]; then
  finish failed 2 "time-out ($test, $SECONDS s)"
elif grep -q "Exiting due to" "$log"; then
  finish failed 2 "build error ($test, $SECONDS s)"
elif [ $status -ne 0 ]; then
  # Keep only the log of a killed copy, since CI runs every row and each copy holds a harness
  find "$work" -mindepth 1 -maxdepth 1 ! -name run.log -exec rm -rf {} +
  finish killed 0 "killed by $test in $SECONDS s"
elif [ "$check" = waived ]; then
  finish waived 0 "survived $test, waived ($SECONDS s)"
fi
finish failed 1 "survived $test ($SECONDS s)"
