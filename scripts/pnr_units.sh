#!/usr/bin/env bash
# Lay out units one after another and check each netlist
#
# Usage: pnr_units.sh FILELIST MODULE...
#        UNIT_PARAMS_<module>="NAME VALUE ..." sets the parameters of one layout
#        UNIT_FLOW_<module>="NAME=VALUE ..." overrides its flow settings
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
filelist=${1:?usage: pnr_units.sh FILELIST MODULE...}
shift
[ $# -gt 0 ] || { echo "pnr: no unit to lay out" >&2; exit 1; }
python=${PYTHON:-python3}
logs=$root/build/pnr
mkdir -p "$logs"
summary=()
status=0

for design in "$@"; do
  variable=UNIT_PARAMS_$design
  params=${!variable:-}
  variable=UNIT_FLOW_$design
  settings=${!variable:-}
  log=$logs/$design.log
  echo "pnr: $design ${params:+with $params }started $(date -u +%H:%M:%S), log $log"
  start=$SECONDS

  # Lay out the unit, then check its routed netlist
  UNIT_PARAMS=$params UNIT_FLOW=$settings "$root/scripts/pnr.sh" "$design" "$filelist" 2>&1 | tee "$log"
  layout=${PIPESTATUS[0]}
  netlist=$logs/$design/results/asap7/$design/base/6_final.v
  if [ -f "$netlist" ]; then
    "$python" "$root/scripts/gates.py" --design "$design" 2>&1 | tee -a "$log"
    gates=${PIPESTATUS[0]}
  else
    gates=1
  fi

  # Name the outcome from the lines that the layout and the check print
  if [ "$layout" -eq 0 ]; then
    outcome="met the layout target"
  elif stage=$(grep -oE "^pnr: [a-z]+ failed" "$log" | tail -1) && [ -n "$stage" ]; then
    stage=${stage#pnr: }
    outcome="failed at ${stage% failed}"
  elif reason=$(grep -oE "misses the layout target: .*" "$log" | tail -1) && [ -n "$reason" ]; then
    outcome="missed the layout target (${reason#misses the layout target: })"
  else
    outcome="failed in the report ($(grep -E "^(pnr|report): " "$log" | tail -1))"
  fi
  if [ ! -f "$netlist" ]; then
    check="no routed netlist to check"
  elif [ "$gates" -eq 0 ]; then
    check="netlist check passed ($(grep -oE "^gates: $design passed: .*" "$log" | tail -1 | sed "s/^gates: $design passed: //"))"
  else
    check="netlist check FAILED"
  fi
  [ "$layout" -eq 0 ] && [ "$gates" -eq 0 ] || status=1
  minutes=$(((SECONDS - start + 30) / 60))
  summary+=("$(printf '%-22s %s, %s, %d min' "$design" "$outcome" "$check" "$minutes")")
  echo "pnr: $design done, $outcome, $check"
done

# Print one line a unit
echo
echo "pnr: summary of $# units"
printf '  %s\n' "${summary[@]}"
[ $status -eq 0 ] && echo "pnr: every unit met" || echo "pnr: FAILED, see the logs in $logs"
exit $status
