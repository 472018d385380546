#!/usr/bin/env bash
# =============================================================================
# synth_sta.sh : time the make synth netlist and check its crossings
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

for report in sta figures crossings; do
  if [[ ! -s $out/$TOP.$report.txt ]]; then
    echo "synth_sta.sh: no $report report in $out" >&2
    exit 1
  fi
done
cat "$out/$TOP.sta.txt" "$out/$TOP.figures.txt"
echo
grep -v '^PASS' "$out/$TOP.crossings.txt"

# Negative setup or recovery slack at either corner, a missing figure and a
# crossing through logic each fail the run
status=0
if ! grep -qx 'figure_failures 0' "$out/$TOP.figures.txt"; then
  echo "synth_sta.sh: $TOP fails its timing figures" >&2
  status=2
fi
if ! grep -qx 'crossing_failures 0' "$out/$TOP.crossings.txt"; then
  echo "synth_sta.sh: $TOP fails its crossing check, see $out/$TOP.crossings.txt" >&2
  status=2
fi
exit $status
