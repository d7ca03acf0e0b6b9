#!/usr/bin/env bash
# Draw RTL lines for mutation and append their rows to the mutant table
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:-30}
seed=${2:-mweru-spmv}
files=${3:-'rtl/mw_*.v'}
# Draw from both classes, or from control or datapath lines only
only=${4:-both}
# Keep only the lines last changed by these commits, when any are named
commits=${5:-}
table=dv/mutants/mutants.tsv

# Operators in the order they are tried on a line: old, new
old_ops=(' == ' ' != ' ' && ' ' || ' ' >= ' ' > ' ' < ' ' + ' ' - ' ' & ' ' | ' "1'b1" "1'b0")
new_ops=(' != ' ' == ' ' || ' ' && ' ' > ' ' >= ' ' <= ' ' - ' ' + ' ' | ' ' & ' "1'b0" "1'b1")
control='valid|ready|state|count|done|abort|idle|last|first|full|empty|grant|credit|busy|halt|fence|pending|err'

# List candidate lines as file<TAB>line<TAB>text
candidates() {
  # shellcheck disable=SC2086
  grep -n -H -E "( == | != | && | \|\| | >= | > | < | \+ | - | & | \| |1'b[01])" $files |
    grep -v -E ':[0-9]+:\s*(//|`|localparam|parameter|input|output|wire|reg |integer|genvar|module|\$)' |
    sed -E 's/^([^:]+):([0-9]+):/\1\t\2\t/' |
    if [ -n "$commits" ]; then grep -F -f <(changed_lines); else cat; fi
}

# List the lines of the named commits as file<TAB>line<TAB>
changed_lines() {
  local file ids
  ids=$(for commit in $commits; do git rev-parse "$commit"; done | tr '\n' ' ')
  # shellcheck disable=SC2086
  for file in $files; do
    git blame -s -l "$file" | awk -v file="$file" -v ids=" $ids" '
      { sha = $1; sub(/^\^/, "", sha); line = $2; sub(/\).*/, "", line) }
      index(ids, " " sha " ") { print file "\t" line "\t" }'
  done
}

seen=$(mktemp)
[ -f "$table" ] && grep '^M' "$table" | cut -f2,3 >"$seen"
random_source() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }

pick() {
  candidates | grep -v -F -f <(sed 's/$/\t/' "$seen") | grep -E "$1" "$2" |
    shuf -n "$3" --random-source=<(random_source)
}

if [ ! -f "$table" ]; then
  echo "# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL, never to the product" >"$table"
  printf 'id\tfile\tline\tclass\told\tnew\ttest\tcheck\n' >>"$table"
fi
next=$(($(grep '^M' "$table" | cut -f1 | tr -d M | sort -n | tail -1) + 1))

# Append one row with the first operator that applies
add_row() {
  local file=$1 line=$2 text=$3 class=$4 i old new test
  for i in "${!old_ops[@]}"; do
    old=${old_ops[$i]}
    new=${new_ops[$i]}
    if [[ "$text" == *"$old"* ]]; then
      case "$file" in
        rtl/mw_fp_add.v | rtl/mw_fp_round.v | rtl/mw_fp_lzc.v | rtl/mw_fp_unpack.v) test=test-fp-add ;;
        rtl/mw_fp_mul.v | rtl/mw_fp_csa.v) test=test-fp-mul ;;
        rtl/mw_racc*.v) test=test-racc ;;
        rtl/mw_comb*.v) test=test-comb ;;
        rtl/mw_ybuf*.v) test=test-ybuf ;;
        rtl/mw_ecc_*.v) test=test-xbuf ;;
        rtl/mw_decode*.v) test=test-decode ;;
        rtl/mw_fetch*.v | rtl/mw_rd_mgr.v) test=test-fetch ;;
        rtl/mw_xbuf*.v) test=test-xbuf ;;
        rtl/mw_fifo.v | rtl/mw_ram_1r1w.v) test=test-fifo ;;
        rtl/mw_ram_sp.v) test=test-xbuf ;;
        rtl/mw_pwr.v) test=test-pwr ;;
        rtl/mw_cmd_cnt.v) test=test-cnt ;;
        *) test=test-top-small ;;
      esac
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\ttest\n' "M$next" "$file" "$line" "$class" \
        "$(echo "$text" | sed -E 's/^\s+//')" "$(echo "${text/"$old"/"$new"}" | sed -E 's/^\s+//')" \
        "$test" >>"$table"
      next=$((next + 1))
      return
    fi
  done
}

half=$((count / 2))
[ "$only" = control ] && half=$count
[ "$only" = datapath ] && half=0
while IFS=$'\t' read -r file line text; do add_row "$file" "$line" "$text" control; done \
  < <(pick "$control" -i "$half")
while IFS=$'\t' read -r file line text; do add_row "$file" "$line" "$text" datapath; done \
  < <(pick "$control" -iv "$((count - half))")
rm -f "$seen"
echo "draw: table has $(grep -c '^M' "$table") rows"
