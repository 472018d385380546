#!/usr/bin/env bash
# =============================================================================
# run.sh : synthesize one unit and time it at the slow corner
# =============================================================================

set -euo pipefail

unit=${1:?usage: run.sh UNIT}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build/sta}
out=$build/$unit

export PDK_ROOT=${PDK_ROOT:-/opt/pdk}
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp

# Repair keeps the capacitance margin of the flow
CAP_MARGIN=$(sed -n 's/^export CAP_MARGIN *= *//p' "$root/syn/config.mk")
if [[ -z $CAP_MARGIN ]]; then
  echo "$(basename "$0"): no CAP_MARGIN in syn/config.mk" >&2
  exit 1
fi
export CAP_MARGIN

# -----------------------------------------------------------------------------
# Unit file lists
# -----------------------------------------------------------------------------
case $unit in
  mnm_fe)                   list=fe/fe.f ;;
  mnm_tbase)                list=tbase/tbase.f ;;
  mnm_pwr)                  list=pwr/pwr.f ;;
  mnm_snap)                 list=snap/snap.f ;;
  mnm_acqcorr)              list=acq/acqcorr.f ;;
  mnm_acqctl)               list=acq/acqctl.f ;;
  mnm_trkeng | mnm_codegen) list=trk/trk.f ;;
  mnm_loop)                 list=loop/loop.f ;;
  mnm_loop_post)            list=loop/loop_post.f ;;
  mnm_host)                 list=host/host.f ;;
  mnm_top)                  list=mnm_top.f ;;
  *) echo "run.sh: unknown unit $unit" >&2; exit 1 ;;
esac

mkdir -p "$out"
rm -f "$out/$unit".*.txt
if [[ $unit == mnm_top ]]; then
  printf -- '-F %s\n' "$root/rtl/$list" > "$out/files.f"
else
  printf -- '%s\n-F %s\n-F %s\n' "$root/rtl/mnm_pkg.sv" "$root/rtl/common/common.f" \
    "$root/rtl/$list" > "$out/files.f"
fi
sdc=$root/syn/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis and timing
# -----------------------------------------------------------------------------
# Modules are kept above the same size as in the flow
keep=$(sed -n 's/^export SYNTH_MINIMUM_KEEP_SIZE *= *//p' "$root/syn/config.mk")
if [[ -z $keep ]]; then
  echo "run.sh: no SYNTH_MINIMUM_KEEP_SIZE in syn/config.mk" >&2
  exit 1
fi

export TOP=$unit OUT_DIR=$out FILE_LIST=$out/files.f SDC_FILE=$sdc CLOCK_PS=12219 KEEP_SIZE=$keep

yosys -q -l "$out/yosys.log" -c "$root/syn/sta/unit_syn.tcl" > /dev/null \
  || { grep -E -A8 "error|ERROR" "$out/yosys.log" | head -40; exit 1; }
openroad -no_init -threads "${STA_THREADS:-2}" -exit "$root/syn/sta/unit_sta.tcl" \
  > "$out/sta.log" 2>&1 || { tail -20 "$out/sta.log"; exit 1; }

for report in sta figures feedthrough; do
  if [[ ! -s $out/$unit.$report.txt ]]; then
    echo "run.sh: $unit: no $report report in $out" >&2
    exit 1
  fi
done
cat "$out/$unit.sta.txt" "$out/$unit.figures.txt"
echo
cat "$out/$unit.feedthrough.txt"

# Negative setup or recovery slack, or a missing figure, fails the run
if ! grep -qx 'figure_failures 0' "$out/$unit.figures.txt"; then
  echo "run.sh: $unit fails its timing figures" >&2
  exit 2
fi
