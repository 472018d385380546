#!/usr/bin/env bash
# =============================================================================
# pnr_check.sh : pass or fail one routed unit from its reports
# =============================================================================

set -uo pipefail

unit=${1:?usage: pnr_check.sh UNIT FLOW_DIR}
flow=${2:?usage: pnr_check.sh UNIT FLOW_DIR}
reports=$flow/reports/ihp-sg13g2/menominee/base
logs=$flow/logs/ihp-sg13g2/menominee/base
checks=$reports/6_mnm_checks.rpt
drc=$reports/5_route_drc.rpt
status=0

fail() {
  echo "pnr_check: $unit: $*" >&2
  status=1
}

# Value of one key of the final checks, or ? when it is missing or unparsed
value() {
  local found
  found=$(awk -v key="$1" '$1 == key { print $2 }' "$checks")
  if [[ $found =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    echo "$found"
  else
    echo "?"
  fi
}

for file in "$checks" "$drc"; do
  if [[ ! -f $file ]]; then
    echo "pnr_check: $unit: missing $file" >&2
    exit 1
  fi
done

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
cells=$(value cells)
flops=$(value flops)
macros=$(value macros)
area=$(value instance_area)
utilization=$(value utilization)
unrouted=$(value unrouted_nets)
max_cap=$(value max_cap_violations)
max_slew=$(value max_slew_violations)
violations=$(grep -c "violation type" "$drc")

# Wall time of the flow is the sum of its stage logs
seconds=$(cat "$logs"/*.log 2>/dev/null | awk '
  /^Elapsed time:/ {
    stamp = $3
    sub(/\[h:\]min:sec\./, "", stamp)
    count = split(stamp, part, ":")
    total += (count == 3) ? part[1] * 3600 + part[2] * 60 + part[3] : part[1] * 60 + part[2]
  }
  END { printf "%d", total }')

printf '%-14s %s\n' unit "$unit" cells "$cells" flops "$flops" macros "$macros" \
  "area_um2" "$area" "utilization" "$utilization" "unrouted" "$unrouted" "drc" "$violations" \
  "max_cap" "$max_cap" "max_slew" "$max_slew"

# -----------------------------------------------------------------------------
# Pass or fail
# -----------------------------------------------------------------------------
for figure in "$cells" "$flops" "$macros" "$area" "$utilization"; do
  [[ $figure != "?" ]] || fail "unparsed figure in $checks"
done
[[ $unrouted == 0 ]] || fail "$unrouted unrouted nets"
[[ $violations == 0 ]] || fail "$violations router DRC violations"
[[ $max_cap == 0 ]] || fail "$max_cap pins over their capacitance limit"
[[ $max_slew != "?" ]] || fail "unparsed slew count in $checks"

for corner in slow fast; do
  for check in setup hold recovery removal input_setup input_hold output_setup output_hold; do
    slack=$(value "${corner}_${check}_slack")
    printf '%-14s %s\n' "${corner}_${check}" "$slack"
    # A slack beyond a second, or none, means that no path was timed
    if [[ $slack == "?" ]] || awk -v slack="$slack" 'BEGIN { exit !(slack < 0 || slack > 1e6) }'; then
      fail "$corner $check slack $slack ns"
    fi
  done
done

printf '%-14s %s\n' "run_time_s" "$seconds"
exit $status
