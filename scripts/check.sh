#!/usr/bin/env bash
# Run lint, tests, mutants and elaboration, with elaboration in the background
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mkdir -p build
status=0

# Start the elaboration check, which runs on one core for a few minutes
echo "check: starting elab in the background"
make --no-print-directory elab > build/elab.log 2>&1 &
elab_pid=$!

echo "check: lint"
if make --no-print-directory lint; then
  lint=ok
else
  lint=failed
  status=1
fi

echo "check: tests"
make --no-print-directory test 2>&1 | tee build/test.log
test_status=${PIPESTATUS[0]}
[ $test_status -eq 0 ] || status=1

echo "check: mutants"
if make --no-print-directory mutants; then
  mutants=ok
else
  mutants=failed
  status=1
fi

echo "check: waiting for elab"
if wait $elab_pid; then
  elab=ok
else
  elab=failed
  status=1
  tail -n 40 build/elab.log
fi

echo "check: lint $lint, elab $elab, mutants $mutants"
grep -E '^[0-9]+ passed, [0-9]+ failed' build/test.log | tail -n 1
exit $status
