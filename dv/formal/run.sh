#!/usr/bin/env bash
# =============================================================================
# run.sh : run the SymbiYosys proofs side by side and list the results
# =============================================================================
#
# Usage: dv/formal/run.sh [LIST], with FORMAL_DIR and FORMAL_JOBS optional.

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
list=${1:-$root/dv/formal/proofs.list}
out=$(mkdir -p "${FORMAL_DIR:-$root/build/formal}" && cd "${FORMAL_DIR:-$root/build/formal}" && pwd)
jobs=${FORMAL_JOBS:-4}

if ! command -v sby > /dev/null || ! command -v yosys > /dev/null; then
  echo "formal: sby or yosys not found"
  exit 1
fi

# -----------------------------------------------------------------------------
# Proof list
# -----------------------------------------------------------------------------
# Each line names the .sby file, its task, and "known" with a reason for a
# proof that fails on a listed RTL fault
names=()
files=()
tasks=()
known=()
while read -r file task rest; do
  [[ -z "$file" || "$file" == \#* ]] && continue
  names+=("${file%.sby}_$task")
  files+=("$file")
  tasks+=("$task")
  known+=("$rest")
done < "$list"

if [[ ${#names[@]} -eq 0 ]]; then
  echo "formal: no proofs in $list"
  exit 1
fi

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
cd "$root/dv/formal" || exit 1
started=$(date +%s)
for index in "${!names[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  name=${names[$index]}
  rm -rf "$out/$name"
  ( begin=$(date +%s)
    sby -f -d "$out/$name" "${files[$index]}" "${tasks[$index]}" > "$out/$name.log" 2>&1
    echo $(( $(date +%s) - begin )) > "$out/$name.seconds" ) &
done
wait

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
# A proof passes only when SymbiYosys reports PASS. ERROR, UNKNOWN, TIMEOUT
# and a missing status all fail the target.
status=0
printf '%-22s %-6s %-6s %-12s %-8s %-8s %s\n' proof mode depth engine seconds result note
for index in "${!names[@]}"; do
  name=${names[$index]}
  config=$out/$name/config.sby
  mode=$(awk '$1 == "mode" {print $2}' "$config" 2> /dev/null)
  depth=$(awk '$1 == "depth" {print $2}' "$config" 2> /dev/null)
  engine=$(awk '/^\[engines\]/ {getline; print $1 "-" $2}' "$config" 2> /dev/null)
  seconds=$(cat "$out/$name.seconds" 2> /dev/null)
  result=$(grep -o 'DONE ([A-Z]*' "$out/$name.log" 2> /dev/null | tail -1 | cut -c7-)
  result=${result:-ERROR}
  note=""
  # PDR needs no depth, and k-induction uses its depth for both steps
  if [[ "$mode" == "prove" && "$engine" == abc-pdr ]]; then
    depth="-"
  fi
  if [[ -n "${known[$index]}" ]]; then
    note="KNOWN FAILURE: ${known[$index]#known }"
    [[ "$result" == "PASS" ]] && note="listed known but passed" && status=1
  elif [[ "$result" != "PASS" ]]; then
    status=1
    note="see $out/$name.log"
  fi
  printf '%-22s %-6s %-6s %-12s %-8s %-8s %s\n' "$name" "${mode:-?}" "${depth:-?}" "${engine:-?}" \
    "${seconds:-?}" "$result" "$note"
  if [[ "$result" == "FAIL" ]]; then
    grep -E 'failed assertion|counterexample trace' "$out/$name.log" | sed 's/^.*summary: /    /'
  fi
done
echo "formal: $(( $(date +%s) - started )) s wall time, $jobs proofs at a time"
exit $status
