#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the RTL with eqy
set -uo pipefail
cd "$(dirname "$0")/../.."

# With --shallow every module below the unit is a black box, which is sound only
# when the mutated file holds the unit itself
shallow=0
if [ "${1:-}" = --shallow ]; then
  shallow=1
  shift
fi
id=$1
unit=$2
shift 2
params=("$@")
build=${BUILD:-build}
table=dv/mutants/mutants.tsv
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "equiv $id: not in the table"; exit 2; }
IFS=$'\t' read -r _ file line _ old new _ _ <<<"$row"
if [ $shallow -eq 1 ] && ! grep -q "^module $unit\b" "$file"; then
  echo "equiv $id: --shallow needs $unit in $file"
  exit 2
fi

# Lay out the gold and the mutated copies of the RTL
work=$(realpath -m "$build/equiv/$id")
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r rtl "$work/gold/"
cp -r rtl "$work/gate/"

# Apply the fault, following its line through later edits
python3 dv/mutants/apply.py "$id" "$work/gate" || exit 2

# Read every RTL file with the unit on top, macros as black boxes
files=$(grep '^rtl/' rtl/mw_rtl.f | tr '\n' ' ')
models=$(ls dv/models/*.v | tr '\n' ' ')
overrides=""
for p in "${params[@]}"; do overrides="$overrides -G $p"; done
{
  for side in gold gate; do
    echo "[$side]"
    for m in $models; do echo "read_verilog -lib $(realpath "$m")"; done
    echo "read_slang -I $work/$side/rtl $(for f in $files; do printf '%s ' "$work/$side/$f"; done) --top $unit $overrides"
    echo "prep -top $unit"
    [ $shallow -eq 1 ] && echo "blackbox =A:top %n"
    echo
  done
  # Try one step first, which settles most partitions quickly, then PDR, which
  # handles the wide lane multiplexers that stall the SAT induction
  echo "[strategy comb]"
  echo "use sat"
  echo "depth 1"
  echo "timeout 60"
  echo
  echo "[strategy pdr]"
  echo "use sby"
  echo "engine abc pdr"
  echo "timeout 900"
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 5"
} >"$work/equiv.eqy"

echo "equiv $id: eqy on $unit ${params[*]}$([ $shallow -eq 1 ] && echo ', modules below it as black boxes')"
if (cd "$work" && TMPDIR=/tmp timeout 1800 eqy -f equiv.eqy -j "${EQUIV_JOBS:-$(nproc)}" >eqy.log 2>&1); then
  echo "equiv $id: proved equivalent"
  exit 0
fi
tail -5 "$work/eqy.log"
echo "equiv $id: not proved"
exit 1
