#!/usr/bin/env bash
# Synthesize one block with the OpenROAD flow on ASAP7 and report its timing
#
# Usage: synth.sh [MODULE [FILELIST]]   default pbd_top with rtl/top/top.f
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
design=${1:-pbd_top}
filelist=${2:-rtl/top/top.f}
build=$root/build/synth/$design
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
echo "synth: $design from $(echo "$files" | wc -w) files"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/asap7/config.mk" \
  PBD_ROOT="$root" DESIGN_NAME="$design" VERILOG_FILES="$files" \
  NUM_CORES="$(nproc)" synth 2>&1 | tee synth.log | grep -E "^(Error|ERROR)|Elapsed" || true

netlist=$(ls results/asap7/"$design"/base/1_synth.v 2> /dev/null || ls results/asap7/"$design"/base/1_2_yosys.v)
echo "synth: netlist $netlist"
grep -E "Chip area|cells$" reports/asap7/"$design"/base/synth_stat.txt | tail -n 3 || true

# Time data pins of the synthesized netlist at the slow corner
PBD_NETLIST=$netlist PBD_DESIGN=$design PBD_ROOT=$root \
  sta -exit "$root/syn/asap7/sta_synth.tcl" 2>&1 | grep -v -E "STA-1212|Warning 1212" | tee sta.log
