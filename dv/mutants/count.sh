#!/usr/bin/env bash
# Count the recorded outcomes of mutant rows
set -uo pipefail
cd "$(dirname "$0")/../.."

build=${BUILD:-build}
table=dv/mutants/mutants.tsv
outcomes=$build/mutants/outcome
killed=0
proved=0
waived=0
failed=0
status=0

# Read the outcome that run.sh wrote for each row
for id in "$@"; do
  outcome=failed
  message="no outcome recorded"
  [ -f "$outcomes/$id" ] && IFS=$'\t' read -r outcome message <"$outcomes/$id"
  case "$outcome" in
    killed) killed=$((killed + 1)) ;;
    proved) proved=$((proved + 1)) ;;
    waived)
      waived=$((waived + 1))
      echo "mutants: $id $message"
      ;;
    *)
      failed=$((failed + 1))
      known=""
      grep -q "^mutant $id #" dv/tests/known_issues.txt && known=" (listed in dv/tests/known_issues.txt)"
      echo "mutants: $id FAILED$known, $message"
      status=1
      ;;
  esac
done

# Allow at most two waived rows in the whole table
marked=$(awk -F'\t' '/^M/ && $8 == "waived"' "$table" | wc -l)
if [ "$marked" -gt 2 ]; then
  echo "mutants: FAILED, $marked rows of the table are waived and at most 2 may be"
  status=1
fi

total=$(grep -c '^M' "$table")
[ $# -ne "$total" ] && echo "mutants: $# of the $total rows of the table were selected"
echo "mutants: $# rows, $killed killed, $proved proved, $waived waived, $failed failed"
exit $status
