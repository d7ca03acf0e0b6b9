#!/usr/bin/env bash
# Run one proof and print its result
# Usage: dv/formal/run.sh <unit>[-<task>] [reason it is a known failure]
set -uo pipefail
cd "$(dirname "$0")/../.."

proof=$1
known=${2:-}
unit=${proof%%-*}
task=""
[ "$proof" != "$unit" ] && task=${proof#*-}
build=${BUILD:-build}
dir=$build/formal/$proof
log=$dir.log
export TMPDIR=${TMPDIR:-/tmp}

# Name the mode, and the depth of a bounded proof
mode=$(awk '$1 == "mode" {print $2; exit}' "dv/formal/$unit.sby")
depth=$(awk '$1 == "depth" {print $2; exit}' "dv/formal/$unit.sby")
what="$mode"
[ "$mode" = bmc ] && what="bmc, depth $depth"

# Run the proof
if ! command -v sby > /dev/null; then
  echo "formal: $proof FAIL (sby not found)"
  exit 1
fi
mkdir -p "$build/formal"
echo "formal: $proof running ($what)"
start=$(date +%s)
# The outer limit only catches a stage that the .sby time-out does not cover
timeout 900 sby -f -d "$dir" "dv/formal/$unit.sby" $task > "$log" 2>&1
seconds=$(($(date +%s) - start))

# Read the verdict from the last DONE line
status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$log" | tail -n 1)
[ -n "$status" ] || status=NONE
failed=$(sed -n 's/.*failed assertion \([^ ]*\) .*/\1/p' "$log" | sort -u | tr '\n' ' ')

if [ -n "$known" ]; then
  if [ "$status" = FAIL ]; then
    echo "KNOWN formal: $proof: $known (fails ${failed}in $seconds s, trace in $dir)"
    exit 0
  elif [ "$status" = PASS ]; then
    echo "UNEXPECTED PASS formal: $proof ($seconds s): remove it from FORMAL_KNOWN"
    exit 0
  fi
fi

if [ "$status" = PASS ]; then
  echo "formal: $proof PASS ($what, $seconds s)"
  exit 0
fi
echo "formal: $proof $status ($what, $seconds s, log $log)"
[ -n "$failed" ] && echo "formal: $proof failed ${failed}(trace in $dir)"
exit 1
