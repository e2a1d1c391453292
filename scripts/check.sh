#!/usr/bin/env bash
# Run lint, elaboration, the tests with coverage, the coverage report, the proofs and the mutants
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mkdir -p build
status=0
start=$(date +%s)

# Print how long a part took since the check started
elapsed() {
  echo "check: $1 after $(($(date +%s) - start)) s"
}

# Start lint, elaboration and the proofs beside the tests. They take one core each for a few
# minutes, and starting them first keeps them out of the serial tail at the end.
echo "check: starting lint, elab and formal in the background"
make --no-print-directory lint > build/lint.log 2>&1 &
lint_pid=$!
make --no-print-directory elab > build/elab.log 2>&1 &
elab_pid=$!
FORMAL_JOBS=${FORMAL_JOBS:-1} make --no-print-directory formal > build/formal.log 2>&1 &
formal_pid=$!

# Build the tests once with coverage, so the coverage report needs no second run
echo "check: tests with coverage"
COVERAGE=1 make --no-print-directory test 2>&1 | tee build/test.log
test_status=${PIPESTATUS[0]}
[ $test_status -eq 0 ] || status=1
elapsed "tests done"

echo "check: coverage"
if make --no-print-directory coverage-report > build/coverage.log 2>&1; then
  coverage=ok
else
  coverage=failed
  status=1
fi
tail -n 40 build/coverage.log

echo "check: mutants"
if make --no-print-directory mutants; then
  mutants=ok
else
  mutants=failed
  status=1
fi
elapsed "mutants done"

echo "check: waiting for lint"
if wait $lint_pid; then
  lint=ok
else
  lint=failed
  status=1
fi
cat build/lint.log

echo "check: waiting for formal"
if wait $formal_pid; then
  formal=ok
else
  formal=failed
  status=1
fi
grep '^formal:' build/formal.log
elapsed "formal done"

echo "check: waiting for elab"
if wait $elab_pid; then
  elab=ok
else
  elab=failed
  status=1
  tail -n 40 build/elab.log
fi

echo "check: lint $lint, elab $elab, coverage $coverage, formal $formal, mutants $mutants"
echo "check: $(($(date +%s) - start)) s"
grep -E '^[0-9]+ passed, [0-9]+ failed' build/test.log | tail -n 1
exit $status
