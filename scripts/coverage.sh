#!/usr/bin/env bash
# Merge the coverage files of the last coverage run and report lines, branches and cover points
#
# Line and branch figures are taken over rtl/ with lcov. Exclusions, each with its reason,
# are in dv/coverage/exclusions.vlt. Cover points are read from the merged database and are
# reported hit or missed by name. The target fails below COVERAGE_TARGET percent (90) of lines
# or branches, or when no coverage file or no cover point exists. A missed cover point is
# reported and listed in doc/known_issues.rst.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}
out=$build/coverage
target=${COVERAGE_TARGET:-90}
python=${PYTHON:-python3}
cd "$root"
mkdir -p "$out"
rm -f "$out"/*.dat "$out"/*.info

# Gather every simulation's file
mapfile -t files < <(find "$build/tests" -path '*/coverage/*.dat' -type f 2> /dev/null | sort)
if [ ${#files[@]} -eq 0 ]; then
  echo "coverage: no coverage files under $build/tests, run make coverage"
  exit 1
fi
echo "coverage: merging ${#files[@]} files"
verilator_coverage --write "$out/merged.dat" "${files[@]}" || exit 1
verilator_coverage --write-info "$out/all.info" "$out/merged.dat" || exit 1

# Keep the design files only
lcov --quiet --rc branch_coverage=1 --extract "$out/all.info" 'rtl/*' \
  --output-file "$out/rtl.info" || exit 1
lcov --rc branch_coverage=1 --list "$out/rtl.info" > "$out/files.txt" 2>&1
lcov --rc branch_coverage=1 --summary "$out/rtl.info" > "$out/summary.txt" 2>&1
cat "$out/summary.txt"

lines=$(grep -E '^ *lines' "$out/summary.txt" | grep -oE '[0-9.]+%' | head -n 1 | tr -d %)
branches=$(grep -E '^ *branches' "$out/summary.txt" | grep -oE '[0-9.]+%' | head -n 1 | tr -d %)
if [ -z "$lines" ] || [ -z "$branches" ]; then
  echo "coverage: the lcov summary could not be read"
  exit 1
fi

# Report the cover points by name, summed over instances and tests
"$python" - "$out/merged.dat" > "$out/cover_points.txt" << 'PY'
import re
import sys

counts = {}
for line in open(sys.argv[1]):
    match = re.match(r"C '(.*)' (\d+)$", line.strip())
    if not match:
        continue
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
    if fields.get("t") != "user":
        continue
    name = fields.get("o", "")
    module = fields.get("page", "").split("/")[-1]
    key = f"{module}.{name}"
    counts[key] = counts.get(key, 0) + int(match.group(2))
for key in sorted(counts):
    state = "HIT" if counts[key] else "MISSED"
    print(f"{state:6} {key} {counts[key]}")
PY
cat "$out/cover_points.txt"
hit=$(grep -c '^HIT' "$out/cover_points.txt")
missed=$(grep -c '^MISSED' "$out/cover_points.txt")
if [ $((hit + missed)) -eq 0 ]; then
  echo "coverage: no cover point in the coverage database"
  exit 1
fi

echo "coverage: lines ${lines}%, branches ${branches}% (target ${target}%), cover points ${hit} hit, ${missed} missed"
echo "coverage: per-file figures in $out/files.txt"
awk -v l="$lines" -v b="$branches" -v t="$target" 'BEGIN { exit !(l >= t && b >= t) }'
