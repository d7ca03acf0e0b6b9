#!/usr/bin/env bash
# Compare the headers of two verilated models

# Exit 0 when both folders hold the same headers with the same contents
model=$(cd "$1" && pwd) || exit 1
reference=$(cd "$2" 2>/dev/null && pwd) || exit 1
cd "$model" || exit 1
[ "$(ls -- *.h)" = "$(cd "$reference" && ls -- *.h)" ] || exit 1
for header in *.h; do
  cmp -s "$header" "$reference/$header" || exit 1
done
