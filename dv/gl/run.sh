#!/usr/bin/env bash
# =============================================================================
# run.sh : gate-level test of the synthesized netlist in Icarus
# =============================================================================

set -euo pipefail

netlist=${1:?usage: run.sh NETLIST [BUILD_DIR]}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${2:-$root/build/gl}
cells=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

if [[ ! -s $netlist ]]; then
  echo "run.sh: no netlist $netlist, run make synth first" >&2
  exit 1
fi
mkdir -p "$build"

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# The macro models are the ones the RTL benches use, and the timing checks of
# the cell models are left out, so the netlist runs with zero delays
iverilog -g2012 -gno-specify -o "$build/mnm_gl_tb.vvp" -s mnm_gl_tb \
  "$root/dv/gl/mnm_gl_tb.v" "$netlist" "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" \
  "$root/rtl/common/sim/mnm_sram_model.sv" "$root"/rtl/common/sim/RM_IHPSG13_*.sv \
  > "$build/build.log" 2>&1 || { grep -v "sorry: ifnone" "$build/build.log" | head -40; exit 1; }

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
status=0
count=0
while read -r name bench plusargs budget marker; do
  [[ -z $name || $name == \#* ]] && continue
  [[ $plusargs == - ]] && plusargs=
  count=$((count + 1))
  start=$(date +%s)
  if vvp -n "$build/$bench.vvp" +cycles="$budget" $plusargs > "$build/$name.log" 2>&1 \
     && grep -q "^GL PASS" "$build/$name.log"; then
    result=pass
  else
    result=fail
  fi
  if [[ $result == fail && ${marker:-} == known ]]; then
    result="fail (known)"
  elif [[ $result == fail ]]; then
    status=1
    grep -E "ERROR|FAIL" "$build/$name.log" | head -20
  fi
  echo "$name: $result in $(( $(date +%s) - start )) s, $(grep -o '^[0-9]* core cycles' "$build/$name.log" || echo 'no cycle count')"
done < "$root/dv/gl/gl.list"

if [[ $count == 0 ]]; then
  echo "run.sh: no test in dv/gl/gl.list" >&2
  exit 1
fi
exit $status
