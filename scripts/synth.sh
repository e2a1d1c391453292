#!/usr/bin/env bash
# Synthesize one block with the OpenROAD flow on ASAP7 and report its timing
#
# Usage: synth.sh [MODULE [FILELIST]]   default pbd_top with rtl/top/top.f
#        UNIT_PARAMS="NAME VALUE ..." sets parameters of MODULE (a reduced size)
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
design=${1:-pbd_top}
filelist=${2:-rtl/top/top.f}
build=$root/build/synth/$design
cores=${NUM_CORES:-$(nproc)}
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth: FLOW_HOME does not point to the OpenROAD flow" >&2
  exit 1
fi

# Expand a file list, following nested -f entries
expand() {
  local line
  while IFS= read -r line || [ -n "$line" ]; do
    case "$line" in
      "" | "#"*) ;;
      "-f "*) expand "${line#-f }" ;;
      "+define+"*) ;;
      *) echo "$root/$line" ;;
    esac
  done < "$root/$1"
}

mkdir -p "$build"
cd "$build"
files=$(expand "$filelist" | tr '\n' ' ')
echo "synth: $design from $(echo "$files" | wc -w) files on $cores cores${UNIT_PARAMS:+, parameters $UNIT_PARAMS}"
# Remove the previous results so that a failed run never reports a stale netlist
rm -rf results/asap7/"$design" reports/asap7/"$design" logs/asap7/"$design" objects/asap7/"$design"
rm -f sta.log sta_*.txt sta_constraints.sdc
echo "${UNIT_PARAMS:-}" > unit_params.txt
status=0
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/asap7/config.mk" \
  PBD_ROOT="$root" DESIGN_NAME="$design" VERILOG_FILES="$files" \
  NUM_CORES="$cores" VERILOG_TOP_PARAMS="${UNIT_PARAMS:-}" synth > synth.log 2>&1 || status=$?
grep -E "^(Error|ERROR)|Elapsed" synth.log || true
if [ $status -ne 0 ]; then
  echo "synth: flow failed with status $status, see $build/synth.log" >&2
  exit $status
fi

netlist=results/asap7/$design/base/1_2_yosys.v
echo "synth: netlist $netlist"

# Time data pins of the synthesized netlist at the slow corner
echo "synth: timing at the slow corner, see $build/sta.log"
PBD_NETLIST=$netlist PBD_DESIGN=$design PBD_ROOT=$root PBD_REPORTS=$build \
  sta -exit "$root/syn/asap7/sta_synth.tcl" > sta.log 2>&1 || {
  echo "synth: timing failed, see $build/sta.log" >&2
  exit 1
}

# Summarize area and timing from the reports
"${PYTHON:-python3}" "$root/scripts/synth_report.py" --design "$design" --build "$build"
