#!/usr/bin/env bash
# Prove a surviving mutant equivalent
#
# Usage: mutants_equiv.sh ID          run the proof
#        mutants_equiv.sh --check ID  exit 0 when the recorded proof still applies
# The proof in dv/mutants/equiv/ID/ (ID.eqy, ID.sby or a Yosys equivalence script ID.ys)
# reads the original sources from gold/ and the mutated copy from gate/, both made here under
# the build folder. EQY_JOBS sets how many eqy partitions are proved at once, and
# EQUIV_TIMEOUT limits the wall-clock time of the proof in seconds.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
check_only=0
if [ "${1:-}" = --check ]; then
  check_only=1
  shift
fi
id=${1:?usage: mutants_equiv.sh [--check] ID}
proof=$root/dv/mutants/equiv/$id
work=${BUILD_DIR:-$root/build}/equiv/$id
record=$proof/proof.record

# Hash the table row, the proof files, the mutated file and the design sources the proof reads
fingerprint() {
  (cd "$root" && scripts/mutants.sh fingerprint "$id")
}

if [ ! -d "$proof" ]; then
  echo "ERROR: no proof folder dv/mutants/equiv/$id"
  exit 2
fi
row=$(grep -P "^$id\t" "$table")
if [ -z "$row" ]; then
  echo "ERROR: $id is not in the mutant table"
  exit 2
fi
IFS=$'\t' read -r _ _ file number _ old new _ _ <<< "$row"

if [ $check_only = 1 ]; then
  if [ -f "$record" ] && diff -q <(grep -v '^#' "$record") <(fingerprint) > /dev/null; then
    exit 0
  fi
  exit 1
fi

# Copy the sources twice
echo "equiv $id: copying sources to $work"
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r "$root/rtl" "$work/gold/"
cp -r "$root/rtl" "$work/gate/"
cp "$proof"/*.{eqy,sby,ys,sv} "$work/" 2> /dev/null

# Apply the mutant to the gate copy, finding a moved line by its text
python3 - "$work/gate/$file" "$number" "$old" "$new" << 'PY' || exit 2
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[number - 1] != old:
    matches = [i for i, line in enumerate(lines) if line == old]
    if len(matches) != 1:
        print(f"ERROR: line {number} of {path} no longer holds the mutated text")
        sys.exit(1)
    number = matches[0] + 1
lines[number - 1] = new
open(path, "w").write("\n".join(lines))
print(f"equiv: mutated line {number} of {path.split('/gate/')[-1]}")
PY

# Run the proof
proved=0
cd "$work" || exit 2
export TMPDIR=/tmp
if [ -f "$id.eqy" ]; then
  echo "equiv $id: running eqy on $id.eqy"
  timeout "${EQUIV_TIMEOUT:-3600}" eqy -f ${EQY_JOBS:+-j "$EQY_JOBS"} -d eqy "$id.eqy" > eqy.log 2>&1
  tail -n 3 eqy.log
  if grep -q "Successfully proved designs equivalent" eqy.log && grep -q "DONE (PASS" eqy.log; then
    proved=1
  fi
elif [ -f "$id.sby" ]; then
  echo "equiv $id: running sby on $id.sby"
  timeout "${EQUIV_TIMEOUT:-3600}" sby -f -d sby "$id.sby" > sby.log 2>&1
  tail -n 3 sby.log
  if [ "$(awk '{print $1}' sby/status 2> /dev/null)" = PASS ]; then
    proved=1
  fi
elif [ -f "$id.ys" ]; then
  echo "equiv $id: running yosys on $id.ys"
  timeout "${EQUIV_TIMEOUT:-3600}" yosys -q -l yosys.log -s "$id.ys" > /dev/null 2>&1
  status=$?
  grep -E "equivalent|unproven" yosys.log | tail -n 3
  if [ $status -eq 0 ] && grep -q "Equivalence successfully proven" yosys.log; then
    proved=1
  fi
else
  echo "ERROR: no $id.eqy, $id.sby or $id.ys in dv/mutants/equiv/$id"
  exit 2
fi
if [ $proved = 1 ]; then
  # Record what was proved, so that make mutants re-runs the proof only when it changes
  {
    echo "# Written by scripts/mutants_equiv.sh after a passing proof of $id"
    fingerprint
  } > "$record"
  echo "EQUIVALENT $id"
  exit 0
fi
echo "NOT PROVED $id, see $work"
exit 1
