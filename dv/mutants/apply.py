#!/usr/bin/env python3
# Apply one mutant row to a copy of the RTL
import argparse
import csv
import difflib
import subprocess
import sys


def git(*args):
    result = subprocess.run(["git", *args], capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def row_of(table, ident):
    with open(table) as handle:
        for fields in csv.reader(handle, delimiter="\t", quoting=csv.QUOTE_NONE):
            if fields and fields[0] == ident:
                return fields
    return None


def mapped_line(table, ident, path, line, lines):
    """Map the row's line from the file as it stood when the row was committed."""
    log = git("log", "--reverse", "--format=%H", "-G", f"^{ident}\t", "--", table)
    if not log:
        return None
    old = git("show", f"{log.split()[0]}:{path}")
    if old is None:
        return None
    matcher = difflib.SequenceMatcher(None, old.split("\n"), lines, autojunk=False)
    for start_old, start_new, size in matcher.get_matching_blocks():
        if start_old < line <= start_old + size:
            return line - start_old + start_new
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ident")
    parser.add_argument("copy", help="root of the copy to mutate")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    row = row_of(args.table, args.ident)
    if row is None:
        sys.exit(f"mutant {args.ident}: not in the table")
    path, line, old, new = row[1], int(row[2]), row[4], row[5]
    target = f"{args.copy}/{path}"
    lines = open(target).read().split("\n")

    # Use the recorded line while it holds the old text; after later edits,
    # follow it through the diff from the file the row was drawn on, and only
    # then by its text, which must be unique
    holds = lambda n: n is not None and 0 < n <= len(lines) and lines[n - 1].strip() == old
    how = "line"
    if not holds(line):
        line, how = mapped_line(args.table, args.ident, path, line, lines), "diff"
    if not holds(line):
        matches = [n for n, text in enumerate(lines, 1) if text.strip() == old]
        line, how = (matches[0], "text") if len(matches) == 1 else (None, None)
    if not holds(line):
        sys.exit(f"mutant {args.ident}: line gone from {path}")

    lines[line - 1] = lines[line - 1].replace(old, new)
    open(target, "w").write("\n".join(lines))
    print(f"mutant {args.ident}: {path} line {line} (placed by {how})")


main()
