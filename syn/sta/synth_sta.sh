#!/usr/bin/env bash
# =============================================================================
# synth_sta.sh : time the make synth netlist at the slow corner
# =============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
results=${RESULTS:-$root/build/flow/results/ihp-sg13g2/menominee/base}
out=${OUT_DIR:-$root/build/synth_sta}

export PDK_ROOT=${PDK_ROOT:-/opt/pdk}
export TMPDIR=/tmp

# Repair keeps the capacitance margin of the flow
CAP_MARGIN=$(sed -n 's/^export CAP_MARGIN *= *//p' "$root/syn/config.mk")
if [[ -z $CAP_MARGIN ]]; then
  echo "$(basename "$0"): no CAP_MARGIN in syn/config.mk" >&2
  exit 1
fi
export CAP_MARGIN

if [[ ! -f $results/1_synth.odb ]]; then
  echo "synth_sta.sh: no netlist $results/1_synth.odb, run make synth first" >&2
  exit 1
fi

mkdir -p "$out"
rm -f "$out"/*.txt
export RESULTS=$results OUT_DIR=$out SDC_FILE=$root/syn/constraint.sdc TOP=${TOP:-mnm_top}

openroad -no_init -threads "${STA_THREADS:-2}" -exit "$root/syn/sta/synth_sta.tcl" \
  > "$out/sta.log" 2>&1 || { tail -20 "$out/sta.log"; exit 1; }

if [[ ! -s $out/$TOP.sta.txt ]]; then
  echo "synth_sta.sh: no report in $out" >&2
  exit 1
fi
cat "$out/$TOP.sta.txt"

# Negative setup slack after repair fails the run
worst=$(sed -n 's/^worst slack max //p' "$out/sta.log")
if [[ -z $worst ]] || ! awk -v slack="$worst" 'BEGIN { exit !(slack ~ /^-?[0-9.]+$/) }' \
   || awk -v slack="$worst" 'BEGIN { exit !(slack < 0) }'; then
  echo "synth_sta.sh: worst setup slack ${worst:-unknown} ns" >&2
  exit 2
fi
