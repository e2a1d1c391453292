#!/usr/bin/env bash
# Prove a surviving mutant equivalent
#
# Usage: mutants_equiv.sh ID
# The proof in dv/mutants/equiv/ID/ (ID.eqy or ID.sby) reads the original sources from gold/
# and the mutated copy from gate/, both made here under the build folder. EQY_JOBS sets
# how many eqy partitions are proved at once.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
id=${1:?usage: mutants_equiv.sh ID}
proof=$root/dv/mutants/equiv/$id
work=${BUILD_DIR:-$root/build}/equiv/$id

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

# Copy the sources twice
echo "equiv $id: copying sources to $work"
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r "$root/rtl" "$work/gold/"
cp -r "$root/rtl" "$work/gate/"
cp "$proof"/* "$work/"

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
cd "$work" || exit 2
export TMPDIR=/tmp
if [ -f "$id.eqy" ]; then
  echo "equiv $id: running eqy on $id.eqy"
  eqy -f ${EQY_JOBS:+-j "$EQY_JOBS"} -d eqy "$id.eqy" > eqy.log 2>&1
  tail -n 3 eqy.log
  if grep -q "Successfully proved designs equivalent" eqy.log && grep -q "DONE (PASS" eqy.log; then
    echo "EQUIVALENT $id"
    exit 0
  fi
elif [ -f "$id.sby" ]; then
  echo "equiv $id: running sby on $id.sby"
  sby -f -d sby "$id.sby" > sby.log 2>&1
  tail -n 3 sby.log
  if [ "$(awk '{print $1}' sby/status 2> /dev/null)" = PASS ]; then
    echo "EQUIVALENT $id"
    exit 0
  fi
else
  echo "ERROR: no $id.eqy or $id.sby in dv/mutants/equiv/$id"
  exit 2
fi
echo "NOT PROVED $id, see $work"
exit 1
