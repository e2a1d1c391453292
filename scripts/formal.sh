#!/usr/bin/env bash
# Run every SymbiYosys proof under dv/formal
#
# Usage: formal.sh [NAME...]   run the proofs whose file name (without .sby) is given, or all
# Each .sby file is run with all its tasks from its own folder, so a proof joins the target by
# being present. A proof passes only when sby reports PASS for every task within
# FORMAL_TIMEOUT seconds (default 900). FORMAL_JOBS proofs run at once.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}/formal
limit=${FORMAL_TIMEOUT:-900}
jobs=${FORMAL_JOBS:-$(($(nproc) / 2))}
[ "$jobs" -ge 1 ] || jobs=1
mkdir -p "$build"
export TMPDIR=/tmp

proofs=()
while IFS= read -r file; do
  name=$(basename "$file" .sby)
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  proofs+=("$file")
done < <(find "$root/dv/formal" -name '*.sby' | sort)

if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: no proof found"
  exit 1
fi

# Run one proof with its time limit and record its verdict
run_proof() {
  local file=$1 name dir start status verdict
  name=$(basename "$file" .sby)
  dir=$(dirname "$file")
  start=$(date +%s)
  (cd "$dir" && timeout "$limit" sby -f --prefix "$build/$name" "$name.sby") > "$build/$name.log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "DONE (PASS" "$build/$name.log"; then
    verdict=PASS
  elif [ $status -eq 124 ]; then
    verdict="TIMEOUT after ${limit} s"
  else
    verdict="FAIL ($(grep -o 'DONE ([A-Z]*' "$build/$name.log" | tail -n 1 | cut -c7-))"
  fi
  printf '%s\n%s\n' "$verdict" "$(($(date +%s) - start))" > "$build/$name.verdict"
}

for file in "${proofs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    sleep 1
  done
  echo "formal: starting $(basename "$file" .sby)"
  rm -f "$build/$(basename "$file" .sby).verdict"
  run_proof "$file" &
done
wait

# Report every proof; a missing verdict counts as a failure
failed=0
for file in "${proofs[@]}"; do
  name=$(basename "$file" .sby)
  if [ -f "$build/$name.verdict" ]; then
    verdict=$(sed -n 1p "$build/$name.verdict")
    seconds=$(sed -n 2p "$build/$name.verdict")
    [ "$verdict" = PASS ] || failed=$((failed + 1))
    echo "formal: $name $verdict in ${seconds} s"
    grep -E "summary: engine_[0-9]+ .*returned|Status: (passed|failed)" "$build/$name.log" | sed 's/^/    /' | cut -c1-160
  else
    echo "formal: $name has no verdict, see $build/$name.log"
    failed=$((failed + 1))
  fi
done
echo "formal: $((${#proofs[@]} - failed)) passed, $failed failed"
[ $failed -eq 0 ]
