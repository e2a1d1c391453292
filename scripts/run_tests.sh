#!/usr/bin/env bash
# Build and run the registered simulation tests
#
# Usage: run_tests.sh [--jobs N] [--only DIR[:TEST]] [--sources ROOT]
# Every folder under dv/ with a `tests` file (or the file named by TESTS_FILE, such as
# `long_tests`) is one testbench. Each line of that file is
# `<name> <plusargs...>`, or `xfail <name> <plusargs...>` for a failing test that is listed
# in doc/known_issues.rst. A test passes when the simulation exits 0, prints `TEST PASSED`
# and prints no line starting with `ERROR`.
#
# Every testbench is built with the proof properties of dv/formal/checkers.txt whose unit it
# holds, bound to that unit.
#
# Each simulation starts from its own random initial state, seeded with the CRC of
# `<bench>:<test>`. With COVERAGE=1 the testbenches are built with line and user coverage,
# and every simulation writes its own coverage file for `make coverage` to merge.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
jobs=$(nproc)
only=""
sources=$root
while [ $# -gt 0 ]; do
  case "$1" in
    --jobs) jobs=$2; shift 2 ;;
    --only) only=$2; shift 2 ;;
    --sources) sources=$(cd "$2" && pwd); shift 2 ;;
    *) echo "run_tests: unknown argument $1" >&2; exit 2 ;;
  esac
done

tests_file=${TESTS_FILE:-tests}
build=${BUILD_DIR:-$root/build}/tests
[ "$sources" != "$root" ] && build=$sources/build/tests
python=${PYTHON:-python3}
export PYTHON=$python
mkdir -p "$build"
build=$(cd "$build" && pwd)

coverage_args=()
if [ "${COVERAGE:-0}" = 1 ]; then
  coverage_args=(--coverage-line --coverage-user "$root/dv/coverage/exclusions.vlt")
fi

# Seed of one simulation: CRC of its bench and test name, never zero
seed_of() {
  local crc
  crc=$(printf '%s' "$1" | cksum | awk '{print $1}')
  echo $((crc % 2147483646 + 1))
}

# Name of a testbench folder in the build tree and in results
bench_name() {
  local name=${1#dv/}
  echo "${name//\//_}"
}

# List every file of a file list, following nested lists
expand_list() {
  local line
  while read -r line || [ -n "$line" ]; do
    case $line in
      -f\ *) expand_list "${line#-f }" ;;
      *.sv) echo "$line" ;;
    esac
  done < "$1"
}

# List the proof properties of dv/formal/checkers.txt whose unit a testbench holds
checker_list() {
  local files unit extra
  files=$(expand_list "$1")
  echo "+incdir+dv/formal"
  while read -r unit extra; do
    [[ -z "$unit" || "$unit" == \#* ]] && continue
    if echo "$files" | grep -qxF "$unit"; then
      echo "$extra" | tr ' ' '\n'
    fi
  done < dv/formal/checkers.txt
}

# Run one testbench folder and write one result line per test
run_bench() {
  local dir=$1 filter=$2
  local name
  name=$(bench_name "$dir")
  local out=$build/$name
  local top
  top=pbd_$(basename "$dir")_tb
  [ -f "$dir/top" ] && top=$(cat "$dir/top")
  local results=$out/results.txt
  rm -rf "$out/cases" "$results"
  mkdir -p "$out/cases"
  : > "$results"

  local lines=()
  while IFS= read -r line || [ -n "$line" ]; do
    line=${line%%#*}
    [ -z "${line// /}" ] && continue
    lines+=("$line")
  done < "$dir/$tests_file"

  local broken=""
  if [ -n "${REUSE_CASES_FROM:-}" ] && [ -d "$REUSE_CASES_FROM/$name/cases" ]; then
    echo "[$name] reusing prepared inputs"
    cp -r "$REUSE_CASES_FROM/$name/cases/." "$out/cases/"
  elif [ -x "$dir/prepare" ]; then
    echo "[$name] preparing inputs"
    if ! "$dir/prepare" "$out/cases" > "$out/prepare.log" 2>&1; then
      broken="prepare failed, see $out/prepare.log"
    fi
  fi

  if [ -z "$broken" ]; then
    checker_list "$dir/tb.f" > "$out/checkers.f"
    echo "[$name] building $top"
    if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique -O1 --build-jobs 2 \
        --Mdir "$out/obj" "${coverage_args[@]}" -f "$dir/tb.f" -f "$out/checkers.f" \
        --top-module "$top" -o sim \
        > "$out/build.log" 2>&1; then
      broken="build failed, see $out/build.log"
    fi
  fi

  local line xfail test args verdict rc seed
  local coverage_file=()
  rm -rf "$out/coverage"
  for line in "${lines[@]}"; do
    xfail=0
    read -r -a words <<< "$line"
    if [ "${words[0]}" = "xfail" ]; then
      xfail=1
      words=("${words[@]:1}")
    fi
    test=${words[0]}
    args=("${words[@]:1}")
    [ -n "$filter" ] && [ "$filter" != "$test" ] && continue
    seed=$(seed_of "$name:$test")

    if [ -n "$broken" ]; then
      verdict=broken
      echo "[$name] $test: $broken"
    else
      coverage_file=()
      if [ "${COVERAGE:-0}" = 1 ]; then
        mkdir -p "$out/coverage"
        coverage_file=(+verilator+coverage+file+"$out/coverage/$test.dat")
      fi
      echo "[$name] running $test (seed $seed)"
      (cd "$out" && timeout "${TEST_TIMEOUT:-900}" ./obj/sim +verilator+rand+reset+2 +verilator+seed+"$seed" \
        "${coverage_file[@]}" "${args[@]}" +cases="$out/cases" > "$out/$test.log" 2>&1)
      rc=$?
      if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$out/$test.log" \
          && ! grep -q '^ERROR' "$out/$test.log"; then
        verdict=pass
      elif [ $rc -eq 124 ]; then
        verdict=timeout
        echo "[$name] $test ran out of wall-clock time, see $out/$test.log"
      else
        verdict=fail
        echo "[$name] $test failed (exit $rc), see $out/$test.log"
      fi
    fi
    echo "$name:$test $verdict $xfail ${seed:-0}" >> "$results"
    if [ -n "${STOP_ON_FAIL:-}" ] && [ "$verdict" != pass ] && [ "$xfail" = 0 ]; then
      break
    fi
  done
}

cd "$sources"
benches=()
while IFS= read -r file; do
  benches+=("$(dirname "$file")")
done < <(find dv -name "$tests_file" -type f | sort)

filter_dir=""
filter_test=""
if [ -n "$only" ]; then
  filter_dir=${only%%:*}
  [ "$only" != "$filter_dir" ] && filter_test=${only#*:}
fi

for dir in "${benches[@]}"; do
  [ -n "$filter_dir" ] && [ "$filter_dir" != "$dir" ] && continue
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    sleep 1
  done
  run_bench "$dir" "$filter_test" &
done
wait

passed=0
failed=0
known=0
for dir in "${benches[@]}"; do
  [ -n "$filter_dir" ] && [ "$filter_dir" != "$dir" ] && continue
  name=$(bench_name "$dir")
  results=$build/$name/results.txt
  if [ ! -s "$results" ]; then
    echo "FAIL $name: no result recorded"
    failed=$((failed + 1))
    continue
  fi
  while read -r id verdict xfail seed; do
    if [ "$verdict" = pass ] && [ "$xfail" = 0 ]; then
      echo "PASS $id (seed $seed)"
      passed=$((passed + 1))
    elif [ "$verdict" != pass ] && [ "$xfail" = 1 ]; then
      echo "KNOWN $id (seed $seed, listed in doc/known_issues.rst)"
      known=$((known + 1))
    elif [ "$verdict" = pass ]; then
      echo "FAIL $id (seed $seed) passed but is marked xfail: update the known-issues list"
      failed=$((failed + 1))
    else
      echo "FAIL $id ($verdict, seed $seed)"
      failed=$((failed + 1))
    fi
  done < "$results"
done

echo "known failures: $known"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
