#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy of the RTL and run its test
# =============================================================================
#
# Usage: dv/mutants/run.sh [table]
#
# Each row of the table (default dv/mutants/table.tsv) holds
#   file, line, old text, new text, test [, kind | equivalent: proof |
#   waived: reason | known: reason]
# separated by tabs. A row is applied to a copy of rtl/ and dv/ in
# build/mutants/<row>/ and the named test runs against the copy. A failing
# test kills the mutant. A build error or a wall-clock time-out does not.
# A row marked equivalent runs the named SymbiYosys proof of
# dv/mutants/equiv/ instead of its test, with the unmutated file kept in
# original/ of the copy. Only a passing proof counts, and a failed, errored
# or undecided one leaves the mutant a survivor.
# The script fails if the table is empty, if a row cannot be applied or run,
# or if a mutant survives that is neither waived nor listed as a known issue
# awaiting a new test.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${1:-$root/dv/mutants/table.tsv}
work=$root/build/mutants

if [[ ! -f $table ]]; then
  echo "run.sh: no table $table" >&2
  exit 1
fi

rows=()
while IFS= read -r entry; do
  [[ -z $entry || $entry == \#* ]] && continue
  rows+=("$entry")
done <"$table"

# Each row builds its own copy, but the copies share the compiler cache of
# the main build, so a row recompiles little more than the file it changes
# and is mostly simulation. Rows run side by side, one per core.
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=$root
parallel=${MUTANT_JOBS:-$(nproc)}
((parallel < 1)) && parallel=1

run_row() {
  local row=$1 entry=$2
  local file line old new test note copy status
  IFS=$'\t' read -r file line old new test note <<<"$entry"
  copy=$work/$row
  rm -rf "$copy"
  mkdir -p "$copy"
  rsync -a --exclude __pycache__ "$root/rtl" "$root/dv" "$copy/"
  mkdir -p "$(dirname "$copy/original/$file")"
  cp "$root/$file" "$copy/original/$file"

  # Apply at the recorded line, or at the one line that still holds the text
  if ! python3 - "$copy/$file" "$line" "$old" "$new" >"$copy/apply.log" 2>&1 <<'EOF2'; then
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
EOF2
    printf 'broken\trow %d: %s:%s cannot be applied\n' "$row" "$file" "$line" >"$copy/verdict"
    return
  fi

  # Equivalence proof in place of the test
  if [[ $note =~ ^equivalent:\ *([^\ ]+\.sby) ]]; then
    local proof=${BASH_REMATCH[1]} result
    if ! command -v sby >/dev/null || ! command -v yosys >/dev/null; then
      printf 'broken\trow %d: %s:%s not run, sby or yosys not found\n' "$row" "$file" "$line" >"$copy/verdict"
      return
    fi
    (cd "$copy/dv/mutants/equiv" && sby -f -d "$copy/proof" "$proof") </dev/null >"$copy/run.log" 2>&1
    result=$(grep -o 'DONE ([A-Z]*' "$copy/run.log" | tail -1 | cut -c7-)
    if [[ $result == PASS ]]; then
      printf 'equivalent\trow %d: %s:%s proved equivalent by %s\n' "$row" "$file" "$line" "$proof" \
        >"$copy/verdict"
    else
      printf 'survived\trow %d: %s:%s SURVIVED, %s gave %s, see %s/run.log\n' "$row" "$file" "$line" \
        "$proof" "${result:-no result}" "$copy" >"$copy/verdict"
    fi
    return
  fi

  python3 "$copy/dv/run_tests.py" --root "$copy" --build-dir "$copy/build" --tests "$test" \
    --jobs 1 --results "$copy/results.tsv" </dev/null >"$copy/run.log" 2>&1
  status=$(cut -f2 "$copy/results.tsv" 2>/dev/null || echo "no result")

  case $status in
    fail)
      printf 'killed\trow %d: %s:%s killed by %s\n' "$row" "$file" "$line" "$test" >"$copy/verdict" ;;
    pass)
      if [[ $note =~ ^waived:\ *[^\ ] ]]; then
        printf 'waived\trow %d: %s:%s survived, %s\n' "$row" "$file" "$line" "$note" >"$copy/verdict"
      elif [[ $note =~ ^known:\ *[^\ ] ]]; then
        printf 'known\trow %d: %s:%s SURVIVED %s, listed as a known issue: %s\n' "$row" "$file" "$line" \
          "$test" "${note#known: }" >"$copy/verdict"
      else
        printf 'survived\trow %d: %s:%s SURVIVED %s\n' "$row" "$file" "$line" "$test" >"$copy/verdict"
      fi ;;
    *)
      printf 'broken\trow %d: %s:%s not run (%s), see %s/run.log\n' "$row" "$file" "$line" "$status" \
        "$copy" >"$copy/verdict" ;;
  esac
}

for index in "${!rows[@]}"; do
  while (($(jobs -rp | wc -l) >= parallel)); do
    wait -n
  done
  run_row "$((index + 1))" "${rows[$index]}" &
done
wait

declare -A count=([killed]=0 [equivalent]=0 [survived]=0 [waived]=0 [known]=0 [broken]=0)
for index in "${!rows[@]}"; do
  verdict_file=$work/$((index + 1))/verdict
  if [[ -f $verdict_file ]]; then
    IFS=$'\t' read -r verdict message <"$verdict_file"
  else
    verdict=broken
    message="row $((index + 1)): no verdict"
  fi
  echo "$message"
  count[$verdict]=$((count[$verdict] + 1))
done

echo "mutants: ${#rows[@]} rows, ${count[killed]} killed, ${count[equivalent]} proved equivalent," \
  "${count[survived]} survived," \
  "${count[waived]} waived, ${count[known]} known survivors, ${count[broken]} not run"
if [[ ${#rows[@]} -eq 0 || ${count[survived]} -ne 0 || ${count[broken]} -ne 0 ]]; then
  exit 1
fi
