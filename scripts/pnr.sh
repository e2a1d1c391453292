#!/usr/bin/env bash
# Place and route one unit with the OpenROAD flow on ASAP7
#
# Usage: pnr.sh MODULE [FILELIST]   default file list rtl/top/top.f
#        RESUME=1 pnr.sh MODULE       continue a stopped run
#        UNIT_PARAMS="NAME VALUE ..." sets parameters of MODULE (a reduced size)
#        UNIT_FLOW="NAME=VALUE ..." overrides flow settings of config.mk for MODULE
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
design=${1:?usage: pnr.sh MODULE [FILELIST]}
filelist=${2:-rtl/top/top.f}
build=$root/build/pnr/$design
cores=${NUM_CORES:-$(nproc)}
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FLOW_HOME does not point to the OpenROAD flow" >&2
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

# Remove the previous run so that a failed stage never leaves stale reports. RESUME=1 keeps the
# stages that a stopped run finished, for a run stopped on a loaded machine with the same
# sources and settings, because make does not see a changed setting.
if [ "${RESUME:-0}" = 1 ] && [ -d "$build" ]; then
  echo "pnr: resuming the run in $build"
  rm -f "$build"/pnr_*.txt
else
  rm -rf "$build"
fi
mkdir -p "$build"
cd "$build"
echo "${UNIT_PARAMS:-}" > unit_params.txt
read -r -a flow_settings <<< "${UNIT_FLOW:-}"
files=$(expand "$filelist" | tr '\n' ' ')
echo "pnr: $design from $(echo "$files" | wc -w) files on $cores cores in $build${UNIT_PARAMS:+, parameters $UNIT_PARAMS}${UNIT_FLOW:+, settings $UNIT_FLOW}"

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/asap7/config.mk" \
    WORK_HOME="$build" PBD_ROOT="$root" PBD_REPORTS="$build" DESIGN_NAME="$design" \
    VERILOG_FILES="$files" NUM_CORES="$cores" VERILOG_TOP_PARAMS="${UNIT_PARAMS:-}" \
    POST_FINAL_REPORT_TCL="$root/syn/asap7/pnr_report.tcl" "${flow_settings[@]}" "$@"
}

# Run the stages one at a time, each with its own log. The final report is asked for by its log
# file, because the flow's finish target would also merge a GDS that nothing here reads.
for stage in synth floorplan place cts route report; do
  target=$stage
  [ "$stage" = report ] && target=$build/logs/asap7/$design/base/6_report.log
  echo "pnr: $stage started $(date -u +%H:%M:%S)"
  start=$SECONDS
  if ! flow "$target" > "$build/flow_$stage.log" 2>&1; then
    grep -E "^(Error|ERROR|\[ERROR)" "$build/flow_$stage.log" | head -20 >&2 || true
    echo "pnr: $stage failed, see $build/flow_$stage.log" >&2
    exit 1
  fi
  echo "pnr: $stage done in $((SECONDS - start)) s"
done

# Summarize the routed unit from the flow's reports
"${PYTHON:-python3}" "$root/scripts/pnr_report.py" --design "$design" --build "$build"
