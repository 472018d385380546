#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy of the RTL and run its test
# =============================================================================
#
# Usage: dv/mutants/run.sh [table]
#
# Each row of the table (default dv/mutants/table.tsv) holds
#   file, line, old text, new text, test [, waived: reason]
# separated by tabs. A row is applied to a copy of rtl/ and dv/ in
# build/mutants/<row>/ and the named test runs against the copy. A failing
# test kills the mutant. A build error or a wall-clock time-out does not.
# The script fails if the table is empty, if a row cannot be applied or run,
# or if a mutant survives without a waiver.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${1:-$root/dv/mutants/table.tsv}
work=$root/build/mutants
jobs=${JOBS:-2}

if [[ ! -f $table ]]; then
  echo "run.sh: no table $table" >&2
  exit 1
fi

killed=0
survived=0
waived=0
broken=0
row=0

while IFS=$'\t' read -r file line old new test note; do
  [[ -z $file || $file == \#* ]] && continue
  row=$((row + 1))
  copy=$work/$row
  rm -rf "$copy"
  mkdir -p "$copy"
  rsync -a --exclude __pycache__ "$root/rtl" "$root/dv" "$copy/"

  # Apply at the recorded line, or at the one line that still holds the text
  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'EOF'; then
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
matches = [index for index, text in enumerate(lines) if text.strip() == old]
index = number - 1 if 0 < number <= len(lines) and lines[number - 1].strip() == old else None
if index is None and len(matches) == 1:
    index = matches[0]
    print(f"  moved from line {number} to {index + 1}")
if index is None:
    sys.exit(f"  line gone: {old}")
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
open(path, "w").write("\n".join(lines))
EOF
    echo "row $row: $file:$line cannot be applied"
    broken=$((broken + 1))
    continue
  fi

  python3 "$copy/dv/run_tests.py" --root "$copy" --build-dir "$copy/build" --tests "$test" \
    --jobs "$jobs" --results "$copy/results.tsv" </dev/null >"$copy/run.log" 2>&1
  status=$(cut -f2 "$copy/results.tsv" 2>/dev/null || echo "no result")

  case $status in
    fail)
      echo "row $row: $file:$line killed by $test"
      killed=$((killed + 1))
      ;;
    pass)
      if [[ $note =~ ^waived:\ *[^\ ] ]]; then
        echo "row $row: $file:$line survived, $note"
        waived=$((waived + 1))
      else
        echo "row $row: $file:$line SURVIVED $test"
        survived=$((survived + 1))
      fi
      ;;
    *)
      echo "row $row: $file:$line not run ($status), see $copy/run.log"
      broken=$((broken + 1))
      ;;
  esac
done <"$table"

echo "mutants: $row rows, $killed killed, $survived survived, $waived waived, $broken not run"
if [[ $row -eq 0 || $survived -ne 0 || $broken -ne 0 ]]; then
  exit 1
fi
