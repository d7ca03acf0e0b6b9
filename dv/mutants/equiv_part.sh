#!/usr/bin/env bash
# Miter of a partly flattened unit
set -uo pipefail
cd "$(dirname "$0")/../.."

# Take the modules to flatten, then the row, the unit and its parameters
flat=()
while [ "${1:-}" = --flatten ]; do
  flat+=("$2")
  shift 2
done
if [ $# -lt 2 ]; then
  echo "usage: $0 [--flatten MODULE]... <id> <unit> [PARAM=value ...]"
  exit 2
fi
id=$1
unit=$2
shift 2
params=("$@")
build=${BUILD:-build}
table=dv/mutants/mutants.tsv
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "equiv $id: not in the table"; exit 2; }
IFS=$'\t' read -r _ file _ _ _ _ _ _ <<<"$row"

# Refuse a mutated file that holds a module left as a box
for module in $(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$file"); do
  case " $unit ${flat[*]} " in
    *" $module "*) ;;
    *)
      echo "equiv $id: $file holds $module, which would be a box"
      exit 2
      ;;
  esac
done

# Lay out the gold and the mutated copies of the RTL
work=$(realpath -m "$build/equiv_part/$id")
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r rtl "$work/gold/"
cp -r rtl "$work/gate/"

# Apply the fault, following its line through later edits
python3 dv/mutants/apply.py "$id" "$work/gate" || exit 2

# Collect the sources, the macro models and the overrides
files=$(grep '^rtl/' rtl/mw_rtl.f | tr '\n' ' ')
models=$(ls dv/models/*.v | tr '\n' ' ')
overrides=""
for p in "${params[@]}"; do overrides="$overrides -G $p"; done
inline=""
for module in "${flat[@]}"; do inline="$inline =$module %d =$module\$* %d"; done

# Cut every other module below the unit out of each copy
# A box is cut out like a macro in equiv.sh --miter: its inputs become outputs
# that must agree and its outputs become inputs that both copies share. Each
# copy is read by its own Yosys run, which numbers private names from the same
# start, and its boxes are written out before any pass, for the check below.
for side in gold gate; do
  {
    for m in $models; do echo "read_verilog -lib $(realpath "$m")"; done
    echo "read_slang -I $work/$side/rtl $(for f in $files; do printf '%s ' "$work/$side/$f"; done) --top $unit $overrides --keep-hierarchy"
    echo "hierarchy -top $unit"
    echo "select -set boxes =A:top %n =A:blackbox %d$inline"
    echo "select @boxes"
    echo "write_rtlil -selected $work/boxes_$side.il"
    echo "select -clear"
    echo "setattr -mod -set keep_hierarchy 1 @boxes"
    echo "prep -top $unit"
    echo "flatten"
    echo "memory_map"
    echo "opt_clean"
    echo "expose -evert $unit/t:* $unit/t:\$* %d"
    echo "select -assert-none $unit/t:* $unit/t:\$* %d"
    echo "setundef -zero -init"
    echo "opt_clean"
    echo "rename $unit $side"
    echo "select $side"
    echo "write_rtlil -selected $work/$side.il"
  } >"$work/$side.ys"
done

# Join the copies in a miter whose assertion fails when any output differs
{
  echo "read_rtlil $work/gold.il"
  echo "read_rtlil $work/gate.il"
  echo "miter -equiv -flatten -make_assert gold gate miter"
  echo "hierarchy -top miter"
  echo "techmap"
  echo "opt -fast"
  echo "setundef -zero"
  echo "opt_clean"
  echo "write_rtlil $work/miter.il"
} >"$work/miter.ys"

# Merge the registers that induction shows equal in both copies, then let PDR
# find the invariant for the rest
{
  echo "[options]"
  echo "mode prove"
  echo
  echo "[engines]"
  echo "abc lcorr; pdr"
  echo
  echo "[script]"
  echo "read_rtlil miter.il"
  echo "prep -top miter"
  echo
  echo "[files]"
  echo "$work/miter.il"
} >"$work/miter.sby"

# Build the miter
echo "equiv $id: SymbiYosys miter of $unit ${params[*]}, ${flat[*]:-nothing} flattened, other modules cut out"
for step in gold gate miter; do
  if ! (cd "$work" && TMPDIR=/tmp timeout 1800 yosys -q -l $step.log $step.ys >$step.out 2>&1); then
    grep -h -E 'ERROR|error:' "$work/$step.log" "$work/$step.out" | tail -3 | sed "s/^/equiv $id: /"
    echo "equiv $id: not proved (the $step run failed)"
    exit 1
  fi
done

# Require the same boxes in both copies, source locations aside
for side in gold gate; do
  grep -v '^ *attribute \\src ' "$work/boxes_$side.il" >"$work/boxes_$side.cmp"
done
count=$(grep -c '^module ' "$work/boxes_gold.cmp")
if ! cmp -s "$work/boxes_gold.cmp" "$work/boxes_gate.cmp"; then
  echo "equiv $id: a box differs between the copies ($(diff "$work/boxes_gold.cmp" "$work/boxes_gate.cmp" | grep -c '^[<>]') lines)"
  echo "equiv $id: not proved"
  exit 1
fi
echo "equiv $id: $count box modules identical in both copies"

# Prove the miter
(cd "$work" && TMPDIR=/tmp timeout 3600 sby -f miter.sby >sby.log 2>&1)
status=$?
grep -E 'summary: (engine|Elapsed clock)|DONE' "$work/sby.log" | sed "s/^/equiv $id: /"
if [ $status -eq 0 ] && grep -q 'DONE (PASS' "$work/sby.log"; then
  echo "equiv $id: proved equivalent"
  exit 0
fi
echo "equiv $id: not proved"
exit 1
