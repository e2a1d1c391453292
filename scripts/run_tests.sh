#!/usr/bin/env bash
# Build and run the simulation tests
#
# Usage: run_tests.sh [--jobs N] [--only DIR[:TEST]] [--sources ROOT]
#        run_tests.sh --list-inputs DIR
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
jobs=$(nproc)
only=""
sources=$root
list_inputs_of=""
while [ $# -gt 0 ]; do
  case "$1" in
    --jobs) jobs=$2; shift 2 ;;
    --only) only=$2; shift 2 ;;
    --sources) sources=$(cd "$2" && pwd); shift 2 ;;
    --list-inputs) list_inputs_of=$2; shift 2 ;;
    *) echo "run_tests: unknown argument $1" >&2; exit 2 ;;
  esac
done
[ "$jobs" -ge 1 ] || jobs=1

tests_file=${TESTS_FILE:-tests}
build=${BUILD_DIR:-$root/build}/tests
[ "$sources" != "$root" ] && build=$sources/build/tests
python=${PYTHON:-python3}
export PYTHON=$python
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Let Verilator's builds share compiled objects through ccache when it is installed
if [ -z "${OBJCACHE+set}" ] && command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-${BUILD_DIR:-$root/build}/ccache}
fi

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

# List the file lists themselves, following nested lists
list_lists() {
  local line
  echo "$1"
  while read -r line || [ -n "$line" ]; do
    case $line in
      -f\ *) list_lists "${line#-f }" ;;
    esac
  done < "$1"
}

# List every file that one testbench's build and preparation read. The preparation inputs
# are taken broadly (the whole model and every case script), because the scripts import each
# other across folders.
list_inputs() {
  local dir=$1
  {
    expand_list "$dir/tb.f"
    list_lists "$dir/tb.f"
    checker_list "$dir/tb.f" | grep -v '^+'
    echo dv/formal/checkers.txt
    find dv/formal -maxdepth 1 -name '*.svh'
    find "$dir" -maxdepth 1 -type f
    if [ -e "$dir/prepare" ]; then
      find dv/model -name requirements.txt -o -name '*.py' -not -path '*/__pycache__/*'
      find dv/unit rtl -name '*.py' -not -path '*/__pycache__/*'
      find dv/unit dv/top -name prepare
      [[ "$dir" == dv/top* ]] && find dv/tests/cases -type f
      echo doc/registers.rst
      echo sw/pbd_regs.h
    fi
  } | sort -u
}

# Write a status file in one step, so the scheduler never reads half of it
set_status() {
  printf '%s\n' "$2" > "$1.tmp" && mv "$1.tmp" "$1"
}

# Wall-clock and CPU seconds of a timed step, rounded up
cpu_seconds() {
  awk 'NF == 3 { printf "%d %d\n", $1 + 0.999, $2 + $3 + 0.999 }' "$1"
}

# Prepare the input files of one testbench
prepare_bench() {
  local b=$1
  local dir=${bench_dir[$b]} name=${bench_label[$b]} out=${bench_out[$b]}
  local TIMEFORMAT='%R %U %S'
  if [ -n "${REUSE_CASES_FROM:-}" ] && [ "$(cat "$REUSE_CASES_FROM/$name/prepare.status" 2> /dev/null)" = ok ]; then
    echo "[$name] reusing prepared inputs"
    if cp -r "$REUSE_CASES_FROM/$name/cases/." "$out/cases/"; then
      set_status "$out/prepare.status" ok
    else
      set_status "$out/prepare.status" "copying the prepared inputs failed"
    fi
  elif [ -x "$dir/prepare" ]; then
    echo "[$name] preparing inputs"
    if { time "$dir/prepare" "$out/cases" > "$out/prepare.log" 2>&1; } 2> "$out/times/prepare.raw"; then
      cpu_seconds "$out/times/prepare.raw" > "$out/times/prepare"
      echo "[$name] inputs prepared in $(cut -d' ' -f1 "$out/times/prepare") s"
      set_status "$out/prepare.status" ok
    else
      set_status "$out/prepare.status" "prepare failed, see $out/prepare.log"
    fi
  else
    set_status "$out/prepare.status" ok
  fi
}

# Build one testbench with Verilator
build_bench() {
  local b=$1
  local dir=${bench_dir[$b]} name=${bench_label[$b]} out=${bench_out[$b]}
  local top
  top=pbd_$(basename "$dir")_tb
  [ -f "$dir/top" ] && top=$(cat "$dir/top")
  checker_list "$dir/tb.f" > "$out/checkers.f"

  # Give the top-level build every core, because no top-level test can start before it ends
  local compile_jobs=$build_jobs
  [ "$dir" = dv/top ] && compile_jobs=$jobs
  echo "[$name] building $top"
  local TIMEFORMAT='%R %U %S'
  if { time verilator --binary --timing --assert -Wno-fatal -Werror-USERERROR -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -O1 --build-jobs "$compile_jobs" \
      --Mdir "$out/obj" "${coverage_args[@]}" -f "$dir/tb.f" -f "$out/checkers.f" \
      --top-module "$top" -o sim \
      > "$out/build.log" 2>&1; } 2> "$out/times/build.raw"; then
    cpu_seconds "$out/times/build.raw" > "$out/times/build"
    echo "[$name] built in $(cut -d' ' -f1 "$out/times/build") s"
    set_status "$out/build.status" ok
  else
    set_status "$out/build.status" "build failed, see $out/build.log"
  fi
}

# Run one simulation and write its result line
run_test() {
  local t=$1
  local b=${test_bench[$t]} test=${test_name[$t]} xfail=${test_xfail[$t]} seed=${test_seed[$t]}
  local name=${bench_label[$b]} out=${bench_out[$b]}
  local args coverage_file=() verdict rc
  read -r -a args <<< "${test_args[$t]}"
  if [ "${COVERAGE:-0}" = 1 ]; then
    coverage_file=(+verilator+coverage+file+"$out/coverage/$test.dat")
  fi
  echo "[$name] running $test (seed $seed)"
  local TIMEFORMAT='%R %U %S'
  { time (cd "$out" && timeout "${TEST_TIMEOUT:-900}" ./obj/sim +verilator+rand+reset+2 \
    +verilator+seed+"$seed" "${coverage_file[@]}" "${args[@]}" +cases="$out/cases" \
    > "$out/$test.log" 2>&1); } 2> "$out/times/$test.raw"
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
  cpu_seconds "$out/times/$test.raw" > "$out/times/$test"
  if [ -n "${STOP_ON_FAIL:-}" ] && [ "$verdict" != pass ] && [ "$xfail" = 0 ]; then
    touch "$out/stopped"
  fi
  set_status "$out/results/$test" "$name:$test $verdict $xfail $seed"
}

cd "$sources"
if [ -n "$list_inputs_of" ]; then
  [ -f "$list_inputs_of/tb.f" ] || { echo "run_tests: no testbench in $list_inputs_of" >&2; exit 2; }
  list_inputs "$list_inputs_of"
  exit
fi

all_benches=()
while IFS= read -r file; do
  all_benches+=("$(dirname "$file")")
done < <(find dv -name "$tests_file" -type f | sort)

filter_dir=""
filter_test=""
if [ -n "$only" ]; then
  filter_dir=${only%%:*}
  [ "$only" != "$filter_dir" ] && filter_test=${only#*:}
fi

# Collect the benches and their tests
bench_dir=()
bench_label=()
bench_out=()
test_bench=()
test_name=()
test_xfail=()
test_args=()
test_seed=()
test_expected=()
bench_tests=()
declare -A seen
duplicates=()
for dir in "${all_benches[@]}"; do
  [ -n "$filter_dir" ] && [ "$filter_dir" != "$dir" ] && continue
  b=${#bench_dir[@]}
  bench_dir+=("$dir")
  name=$(bench_name "$dir")
  bench_label+=("$name")
  out=$build/$name
  bench_out+=("$out")
  rm -rf "$out/cases" "$out/results" "$out/coverage" "$out/results.txt" "$out/stopped" \
    "$out/prepare.status" "$out/build.status" "$out/times/prepare" "$out/times/build"
  mkdir -p "$out/cases" "$out/results" "$out/times"
  [ "${COVERAGE:-0}" = 1 ] && mkdir -p "$out/coverage"

  while IFS= read -r line || [ -n "$line" ]; do
    line=${line%%#*}
    [ -z "${line// /}" ] && continue
    xfail=0
    read -r -a words <<< "$line"
    if [ "${words[0]}" = "xfail" ]; then
      xfail=1
      words=("${words[@]:1}")
    fi
    [ -n "$filter_test" ] && [ "$filter_test" != "${words[0]}" ] && continue
    if [ -n "${seen[$name:${words[0]}]:-}" ]; then
      duplicates+=("$name:${words[0]}")
      continue
    fi
    seen[$name:${words[0]}]=1
    test_bench+=("$b")
    test_name+=("${words[0]}")
    test_xfail+=("$xfail")
    test_args+=("${words[*]:1}")
    test_seed+=("$(seed_of "$name:${words[0]}")")

    # Expect a test to take as long as its last run. Without one, top-level tests are taken
    # as the longest, so that they start first and do not form a serial tail.
    if [ -s "$out/times/${words[0]}" ]; then
      test_expected+=("$(awk '{print $1; exit}' "$out/times/${words[0]}")")
    elif [ "$dir" = dv/top ]; then
      test_expected+=(60)
    else
      test_expected+=(5)
    fi
  done < "$dir/$tests_file"
done

# Split the cores between builds only when a single testbench is built
build_jobs=1
[ ${#bench_dir[@]} -eq 1 ] && build_jobs=$jobs

# Queue preparation and builds first, then the tests longest first
queue=()
for b in "${!bench_dir[@]}"; do
  [ "${bench_dir[$b]}" = dv/top ] && queue+=("build $b" "prepare $b")
done
for b in "${!bench_dir[@]}"; do
  [ "${bench_dir[$b]}" != dv/top ] && queue+=("build $b" "prepare $b")
done
while read -r _ t; do
  queue+=("test $t")
done < <(for t in "${!test_name[@]}"; do echo "${test_expected[$t]} $t"; done | sort -s -k1,1nr)
for b in "${!bench_dir[@]}"; do
  count=0
  for t in "${!test_name[@]}"; do
    [ "${test_bench[$t]}" = "$b" ] && count=$((count + 1))
  done
  bench_tests+=("$count")
done
echo "run_tests: ${#bench_dir[@]} testbenches, ${#test_name[@]} tests, $jobs jobs"

# Dispatch the queue into the job pool, skipping tests whose bench is not ready yet
started=$(date +%s)
while [ ${#queue[@]} -gt 0 ]; do
  running=$(jobs -rp | wc -l)
  running_before=$running
  dispatched=0
  for k in "${!queue[@]}"; do
    [ "$running" -ge "$jobs" ] && break
    kind=${queue[$k]% *}
    index=${queue[$k]#* }
    case $kind in
      prepare)
        prepare_bench "$index" &
        running=$((running + 1))
        ;;
      build)
        build_bench "$index" &
        running=$((running + 1))
        ;;
      test)
        b=${test_bench[$index]}
        out=${bench_out[$b]}
        [ -f "$out/prepare.status" ] && [ -f "$out/build.status" ] || continue
        id="${bench_label[$b]}:${test_name[$index]}"
        broken=$(grep -hv '^ok$' "$out/prepare.status" "$out/build.status" | head -n 1)
        if [ -n "$broken" ]; then
          echo "[${bench_label[$b]}] ${test_name[$index]}: $broken"
          set_status "$out/results/${test_name[$index]}" \
            "$id broken ${test_xfail[$index]} ${test_seed[$index]}"
        elif [ -f "$out/stopped" ]; then
          set_status "$out/results/${test_name[$index]}" \
            "$id stopped ${test_xfail[$index]} ${test_seed[$index]}"
        else
          run_test "$index" &
          running=$((running + 1))
        fi
        ;;
    esac
    unset "queue[$k]"
    dispatched=1
  done
  queue=("${queue[@]}")
  [ ${#queue[@]} -eq 0 ] && break
  if [ $dispatched = 0 ] && [ "$running_before" -eq 0 ]; then
    echo "run_tests: ${#queue[@]} tasks wait on a build or preparation that never finished"
    break
  fi
  sleep 0.5
done
wait
echo "run_tests: all jobs done in $(($(date +%s) - started)) s"

# Report every test in the order of its tests file
passed=0
failed=0
known=0
for id in "${duplicates[@]}"; do
  echo "FAIL $id: named twice in its tests file"
  failed=$((failed + 1))
done
for b in "${!bench_dir[@]}"; do
  : > "${bench_out[$b]}/results.txt"
done
for t in "${!test_name[@]}"; do
  b=${test_bench[$t]}
  id=${bench_label[$b]}:${test_name[$t]}
  result=${bench_out[$b]}/results/${test_name[$t]}
  if [ ! -s "$result" ]; then
    echo "FAIL $id: no result recorded"
    failed=$((failed + 1))
    continue
  fi
  cat "$result" >> "${bench_out[$b]}/results.txt"
  read -r id verdict xfail seed < "$result"
  if [ "$verdict" = stopped ]; then
    echo "STOPPED $id (seed $seed, not run after an earlier failure)"
  elif [ "$verdict" = pass ] && [ "$xfail" = 0 ]; then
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
done
for b in "${!bench_dir[@]}"; do
  if [ "${bench_tests[$b]}" -eq 0 ]; then
    echo "FAIL ${bench_label[$b]}: no test found"
    failed=$((failed + 1))
  fi
done
if [ ${#bench_dir[@]} -eq 0 ]; then
  echo "FAIL ${only:-dv}: no testbench found"
  failed=$((failed + 1))
fi

# Sum the CPU seconds of each testbench's steps in this run
for b in "${!bench_dir[@]}"; do
  out=${bench_out[$b]}
  tests_cpu=$(cat "$out"/results/* 2> /dev/null | awk '$2 != "broken" && $2 != "stopped" {print $1}' |
    sed 's/^[^:]*://' | while read -r test; do cat "$out/times/$test"; done | awk '{s += $2} END {print s + 0}')
  echo "cpu: ${bench_label[$b]} prepare $(awk '{print $2}' "$out/times/prepare" 2> /dev/null || echo 0) s," \
    "build $(awk '{print $2}' "$out/times/build" 2> /dev/null || echo 0) s, tests $tests_cpu s"
done

echo "known failures: $known"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
