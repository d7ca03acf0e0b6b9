#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the RTL with eqy, the Yosys equiv passes or a miter
set -uo pipefail
cd "$(dirname "$0")/../.."

# read_slang flattens the unit unless told to keep its hierarchy. With --shallow
# the hierarchy is kept and every module below the unit is a black box, which is
# sound only when the mutated file holds the unit itself. With --passes one Yosys
# run proves every signal of the same name equal with the equiv passes, instead
# of eqy's runs per partition, which take hours on the larger units. With
# --miter nothing inside the unit is paired by name, for a fault in a register
# that both other methods would pair with a partner of another reset value.
# With --out-of-range slang reports a constant select out of range as a
# warning, for a generate loop that runs past its end, whose extra pass the
# language defines: its writes out of range are dropped and its reads give x.
# --open, with --shallow --miter, names modules below the unit that are read
# whole instead of boxed (--open mw_xbuf_replica,mw_fifo).
shallow=0
passes=0
miter=0
out_of_range=0
open=""
while :; do
  case "${1:-}" in
    --shallow) shallow=1 ;;
    --passes) passes=1 ;;
    --miter) miter=1 ;;
    --out-of-range) out_of_range=1 ;;
    --open)
      open=${2:?--open needs a list of modules}
      open=${open//,/ }
      shift
      ;;
    *) break ;;
  esac
  shift
done
id=$1
unit=$2
shift 2
params=("$@")
build=${BUILD:-build}
table=dv/mutants/mutants.tsv
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "equiv $id: not in the table"; exit 2; }
IFS=$'\t' read -r _ file line _ old new _ _ <<<"$row"
if [ $shallow -eq 1 ] && { ! grep -q "^module $unit\b" "$file" || [ "$(grep -c '^module ' "$file")" -ne 1 ]; }; then
  echo "equiv $id: --shallow needs $unit alone in $file"
  exit 2
fi
if [ -n "$open" ] && { [ $shallow -eq 0 ] || [ $miter -eq 0 ]; }; then
  echo "equiv $id: --open needs --shallow --miter"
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
[ $out_of_range -eq 1 ] && overrides="$overrides -Wno-error=range-oob -Wno-error=index-oob"

# Build a miter of the two copies and prove that their outputs never differ
# Every macro is cut out: its inputs become outputs that must agree and its
# outputs become inputs that both copies share. Both copies start with every
# register at zero, and x constants are read as zero in both.
# With --shallow every module below the unit is cut out the same way, except
# those named by --open, which are flattened into the unit. A module of a
# boxed instance is named after its place in the hierarchy (mw_fifo$...).
if [ $miter -eq 1 ]; then
  boxes="$unit/t:fake*"
  if [ $shallow -eq 1 ]; then
    overrides="$overrides --keep-hierarchy"
    boxes="$unit/t:* $unit/t:\$* %d"
    boxed="=A:top %n"
    for m in $open; do boxed="$boxed =$m %d =$m\$* %d"; done
  fi
  {
    for side in gold gate; do
      for m in $models; do echo "read_verilog -lib $(realpath "$m")"; done
      echo "read_slang -I $work/$side/rtl $(for f in $files; do printf '%s ' "$work/$side/$f"; done) --top $unit $overrides"
      echo "hierarchy -top $unit"
      for m in $open; do echo "select -assert-min 1 =$m =$m\$* %u"; done
      [ $shallow -eq 1 ] && echo "blackbox $boxed"
      echo "prep -top $unit"
      echo "flatten"
      echo "memory_map"
      echo "opt_clean"
      echo "expose -evert $boxes"
      echo "select -assert-none $boxes"
      echo "setundef -zero -init"
      echo "opt_clean"
      echo "rename $unit $side"
      [ $side = gold ] && echo "design -stash gold"
    done
    echo "design -copy-from gold -as gold gold"
    echo "miter -equiv -flatten -make_assert gold gate miter"
    echo "hierarchy -top miter"
    echo "techmap"
    echo "opt -fast"
    echo "setundef -zero"
    echo "opt_clean"
    echo "write_rtlil $work/miter.il"
  } >"$work/miter.ys"

  # Merge the registers that induction shows equal in both copies, then let PDR
  # find the invariant for the rest, which PDR alone had not found after 40 minutes
  # Write a counterexample with the Yosys simulator, because yices broke off
  # while replaying one on the large build's x buffer.
  {
    echo "[options]"
    echo "mode prove"
    echo "vcd_sim on"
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

  echo "equiv $id: SymbiYosys miter of $unit ${params[*]}, abc lcorr and pdr$([ $shallow -eq 1 ] && echo ', modules below it cut out')${open:+ but $open}"
  if ! (cd "$work" && TMPDIR=/tmp timeout 1800 yosys -q -l miter.log miter.ys >yosys.out 2>&1); then
    grep -h -E 'ERROR|error:' "$work/miter.log" "$work/yosys.out" | tail -3 | sed "s/^/equiv $id: /"
    echo "equiv $id: not proved (the miter did not build)"
    exit 1
  fi
  (cd "$work" && TMPDIR=/tmp timeout 3600 sby -f miter.sby >sby.log 2>&1)
  status=$?
  grep -E 'summary: (engine|Elapsed clock)|DONE' "$work/sby.log" | sed "s/^/equiv $id: /"
  if [ $status -eq 0 ] && grep -q 'DONE (PASS' "$work/sby.log"; then
    echo "equiv $id: proved equivalent"
    exit 0
  fi
  echo "equiv $id: not proved"
  exit 1
fi

# Read both copies in one Yosys run, compare them signal by signal and
# require every comparison proved
if [ $passes -eq 1 ]; then
  {
    for side in gold gate; do
      for m in $models; do echo "read_verilog -lib $(realpath "$m")"; done
      echo "read_slang -I $work/$side/rtl $(for f in $files; do printf '%s ' "$work/$side/$f"; done) --top $unit $overrides$([ $shallow -eq 1 ] && echo ' --keep-hierarchy')"
      echo "hierarchy -top $unit"
      [ $shallow -eq 1 ] && echo "blackbox =A:top %n"
      echo "prep -top $unit"
      [ $shallow -eq 0 ] && echo "flatten"
      echo "memory_map"
      echo "opt_clean"
      echo "rename $unit $side"
      [ $side = gold ] && echo "design -stash gold"
    done
    echo "design -copy-from gold -as gold gold"
    echo "equiv_make gold gate equiv"
    echo "hierarchy -top equiv"
    echo "async2sync"
  } >"$work/equiv.ys"

  # Merge identical logic first, which leaves few cells to prove on a large
  # unit. The merge can pair two signals that differ inside the mutated logic
  # and leave that pair unprovable, so a failed run is repeated without it.
  echo "equiv $id: Yosys equiv passes on $unit ${params[*]}$([ $shallow -eq 1 ] && echo ', modules below it as black boxes')"
  for merge in "equiv_struct -fwd -icells" ""; do
    {
      cat "$work/equiv.ys"
      [ -n "$merge" ] && echo "$merge"
      echo "equiv_simple"
      echo "equiv_induct"
      echo "equiv_status -assert"
    } >"$work/run.ys"
    if (cd "$work" && TMPDIR=/tmp timeout 3600 yosys -q -l equiv.log run.ys >yosys.out 2>&1); then
      grep -A2 'Found [0-9]* \$equiv cells' "$work/equiv.log" | sed "s/^/equiv $id: /"
      echo "equiv $id: proved equivalent${merge:+ (identical logic merged first)}"
      exit 0
    fi
    grep -h -E 'Unproven|ERROR|error:' "$work/equiv.log" "$work/yosys.out" | tail -3 | sed "s/^/equiv $id: /"
  done
  echo "equiv $id: not proved"
  exit 1
fi

# Write the eqy configuration
{
  for side in gold gate; do
    echo "[$side]"
    for m in $models; do echo "read_verilog -lib $(realpath "$m")"; done
    echo "read_slang -I $work/$side/rtl $(for f in $files; do printf '%s ' "$work/$side/$f"; done) --top $unit $overrides$([ $shallow -eq 1 ] && echo ' --keep-hierarchy')"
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
