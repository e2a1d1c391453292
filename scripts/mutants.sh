#!/usr/bin/env bash
# Draw and run the one-line RTL mutants
#
# Usage: mutants.sh draw UNIT COUNT   add COUNT rows for UNIT (half control, half data)
#        mutants.sh run [ID...]       run the active rows, or the given ones
#        mutants.sh repoint           follow rows whose line moved in their file
#        mutants.sh fingerprint ID    hash the files that a row's outcome depends on
#
# The rows are deliberate test bugs. Each is applied to a copy of the sources in
# build/mutants/ and run against the testbench named in its row, never in the product.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
cd "$root"

# Fixed operator list, old text and new text separated by "@"; a leading "!" only matches
# a negation, never part of "!="
operators=(
  " == @ != "
  " != @ == "
  " && @ || "
  " || @ && "
  " < @ <= "
  " > @ >= "
  " >= @ > "
  " + 1'b1@ - 1'b1"
  " - 1'b1@ + 1'b1"
  " + 1@ + 2"
  " - 1@ - 2"
  "1'b1@1'b0"
  "1'b0@1'b1"
  "!@"
  " & @ | "
  " | @ & "
  " ^ @ & "
  ">>>@>>"
)
control_pattern='valid|ready|state|count|full|empty|free|owner|grant|release|pending|busy|done|enable|last|abort|stop'

# List candidate lines of a unit: file, line number, class
candidates() {
  local unit=$1 file number text
  for file in $(grep -v '^-' "rtl/$unit/$unit.f" | grep '\.sv$' | grep -v '_pkg\.sv$'); do
    awk -v file="$file" '
      /`ifndef SYNTHESIS/ { skip = 1 }
      /`endif/ { skip = 0 }
      skip { next }
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(input|output|logic|localparam|parameter|typedef|import|module|end|case|default)/ { next }
      /(<=|=)/ { print file "\t" NR }
    ' "$file"
  done | while IFS=$'\t' read -r file number; do
    text=$(sed -n "${number}p" "$file")
    if echo "$text" | grep -Eq "$control_pattern"; then
      echo -e "$file\t$number\tcontrol"
    else
      echo -e "$file\t$number\tdata"
    fi
  done
}

# Pick an applicable operator for a line
pick_operator() {
  local text=$1 entry old rhs
  # Only the right-hand side of an assignment is mutated.
  rhs=${text#*=}
  for entry in $(printf '%s\n' "${!operators[@]}" | shuf); do
    old=${operators[$entry]%%@*}
    if [ "$old" = "!" ]; then
      if echo "$rhs" | grep -Eq '![^=]'; then
        echo "$entry"
        return 0
      fi
    elif [ "$old" = " + 1" ] || [ "$old" = " - 1" ]; then
      if echo "$rhs" | grep -Eq " [-+] 1([^0-9']|\$)"; then
        [[ "$rhs" == *"$old"[^0-9\']* || "$rhs" == *"$old" ]] && echo "$entry" && return 0
      fi
    elif [[ "$rhs" == *"$old"* ]]; then
      echo "$entry"
      return 0
    fi
  done
  return 1
}

# Apply an operator to the first match on the right-hand side
apply_operator() {
  local text=$1 entry=$2 old new prefix rhs
  old=${operators[$entry]%%@*}
  new=${operators[$entry]#*@}
  prefix=${text%%=*}
  rhs=${text#*=}
  if [ "$old" = "!" ]; then
    rhs=$(echo "$rhs" | sed -E 's/!([^=])/\1/')
  elif [ "$old" = " + 1" ] || [ "$old" = " - 1" ]; then
    rhs=$(echo "$rhs" | sed -E "s/ ([-+]) 1([^0-9']|\$)/ \1 2\2/")
  else
    rhs=${rhs/"$old"/"$new"}
  fi
  echo "$prefix=$rhs"
}

# Testbench of a file: dv/unit/<second word of the module name>, else the unit's own
bench_of() {
  local file=$1 unit=$2 word
  word=$(basename "$file" .sv | cut -d_ -f2)
  if [ -d "dv/unit/$word" ]; then
    echo "dv/unit/$word"
  else
    echo "dv/unit/$unit"
  fi
}

draw() {
  local unit=$1 count=$2 class want drawn file number text entry
  if [ ! -f "$table" ]; then
    echo "# Deliberate test bugs: one-line RTL faults, each applied to a copy by scripts/mutants.sh" > "$table"
    printf 'id\tunit\tfile\tline\tclass\told\tnew\tbench\tkilled_by\n' >> "$table"
  fi
  local next
  # Number after the highest id, because rows whose line is gone leave the table
  next=$(($(grep -oP '^M\K[0-9]+(?=\t)' "$table" | sed 's/^0*//' | sort -n | tail -n 1) + 1))
  for class in control data; do
    if [ "$class" = control ]; then
      want=$(((count + 1) / 2))
    else
      want=$((count / 2))
    fi
    drawn=0
    while IFS=$'\t' read -r file number _; do
      [ $drawn -ge "$want" ] && break
      grep -q -P "\t$file\t$number\t" "$table" && continue
      text=$(sed -n "${number}p" "$file")
      entry=$(pick_operator "$text") || continue
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$next" "$unit" "$file" "$number" \
        "$class" "$text" "$(apply_operator "$text" "$entry")" "$(bench_of "$file" "$unit")" >> "$table"
      next=$((next + 1))
      drawn=$((drawn + 1))
    done < <(candidates "$unit" | awk -F'\t' -v class="$class" '$3 == class' | shuf)
    echo "mutants: drew $drawn $class lines in $unit"
  done
}

# Check that a row's line still holds its old text
row_in_place() {
  local id=$1 file number old
  IFS=$'\t' read -r _ _ file number _ old _ _ _ < <(grep -P "^$id\t" "$table")
  if [ ! -f "$file" ]; then
    echo "MOVED $id: $file is gone, the row must leave the table"
    return 1
  fi
  if [ "$(sed -n "${number}p" "$file")" != "$old" ]; then
    echo "MOVED $id: line $file:$number no longer holds the old text, run scripts/mutants.sh repoint"
    return 1
  fi
}

# Hash the table row and the files that its outcome depends on. A proved row depends on its
# proof and the sources the proof reads, a simulated row on the simulator and every file that
# its testbench's build and preparation read.
fingerprint() {
  local id=$1 row file bench proof files
  row=$(grep -P "^$id\t" "$table")
  [ -n "$row" ] || { echo "ERROR: $id is not in the mutant table" >&2; return 2; }
  IFS=$'\t' read -r _ _ file _ _ _ _ bench _ <<< "$row"
  proof=$root/dv/mutants/equiv/$id
  if grep -q -P "^$id\tEQUIVALENT" dv/mutants/outcomes 2> /dev/null; then
    files=$( (ls "$proof"/*.eqy "$proof"/*.sby "$proof"/*.ys "$proof"/*.sv 2> /dev/null
      (echo "$file"; grep -ohE 'gold/rtl/[A-Za-z0-9_/]+\.sv' "$proof"/* 2> /dev/null |
        sed 's|^gold/||') | sort -u) | sed "s|^$root/||")
    printf '%s\n' "$row" | sha256sum | sed 's/-$/table row/'
  else
    # Leave the killed_by column out, so that naming the killing test does not void the record
    files=$( (echo "$file"; scripts/run_tests.sh --list-inputs "$bench") | sort -u)
    printf '%s\n' "$row" | cut -f1-8 | sha256sum | sed 's/-$/table row/'
    verilator --version | sha256sum | sed 's/-$/simulator/'
  fi
  # shellcheck disable=SC2086
  sha256sum $files
}

# Record of a row's last outcome, and whether it still matches the current files
record_of() {
  if grep -q -P "^$1\tEQUIVALENT" dv/mutants/outcomes 2> /dev/null; then
    echo "dv/mutants/equiv/$1/proof.record"
  else
    echo "dv/mutants/records/$1.record"
  fi
}

record_matches() {
  local record
  record=$(record_of "$1")
  [ -f "$record" ] && diff -q <(grep -v -e '^#' -e '^outcome' "$record") <(fingerprint "$1") > /dev/null
}

# Name the first file whose hash differs from the record
record_difference() {
  local record
  record=$(record_of "$1")
  if [ ! -f "$record" ]; then
    echo "no record"
    return
  fi
  diff <(grep -v -e '^#' -e '^outcome' "$record") <(fingerprint "$1" 2>&1) |
    grep -m 1 '^[<>]' | awk '{ $1 = ""; $2 = ""; sub(/^ +/, ""); print $0 " changed" }'
}

write_record() {
  local id=$1 outcome=$2
  mkdir -p dv/mutants/records
  {
    echo "# Written by scripts/mutants.sh after a run of $id"
    echo "outcome $outcome"
    fingerprint "$id"
  } > "dv/mutants/records/$id.record.tmp" && mv "dv/mutants/records/$id.record.tmp" "dv/mutants/records/$id.record"
}

run_one() {
  local id=$1 unit file number old new bench work
  IFS=$'\t' read -r _ unit file number _ old new bench _ < <(grep -P "^$id\t" "$table")
  work=$root/build/mutants/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv scripts syn doc sw "$work/"
  if [ "$(sed -n "${number}p" "$work/$file")" != "$old" ]; then
    echo "MOVED $id: line $file:$number no longer holds the old text, run scripts/mutants.sh repoint"
    return 2
  fi
  python3 - "$work/$file" "$number" "$new" <<'PY'
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[number - 1] = new
open(path, "w").write("\n".join(lines))
PY
  # Try the test that killed the row last time before the whole testbench, because a build
  # repeated with the same sources is mostly taken from ccache
  local hint
  hint=$(sed -n 's/^outcome KILLED by [^:]*://p' "dv/mutants/records/$id.record" 2> /dev/null)
  [ -n "$hint" ] || hint=$(grep -P "^$id\t" "$table" | cut -f9 | sed -n 's/^[a-z_]*://p')
  if [ -n "$hint" ] && grep -qE "^(xfail )?$hint( |\$)" "$work/$bench/tests"; then
    COVERAGE=0 REUSE_CASES_FROM=$root/build/tests scripts/run_tests.sh --sources "$work" \
      --only "$bench:$hint" --jobs 1 > "$work/first.log" 2>&1
    if grep -qE '^FAIL .*\((fail|timeout)[,)]' "$work/first.log"; then
      cp "$work/first.log" "$work/run.log"
    fi
  fi
  if [ ! -f "$work/run.log" ]; then
    COVERAGE=0 STOP_ON_FAIL=1 REUSE_CASES_FROM=$root/build/tests \
      scripts/run_tests.sh --sources "$work" --only "$bench" --jobs 1 > "$work/run.log" 2>&1
  fi
  if grep -q "(broken" "$work/run.log"; then
    echo "NOBUILD $id: the mutant does not build, the row must leave the table"
    return 2
  fi
  local killer
  killer=$(grep -E '^FAIL .*\((fail|timeout)[,)]' "$work/run.log" | head -n 1 | awk '{print $2}')
  if [ -n "$killer" ]; then
    write_record "$id" "KILLED by $killer"
    echo "KILLED $id by $killer"
    return 0
  fi
  if ! grep -qE '^[0-9]+ passed, 0 failed' "$work/run.log"; then
    echo "ERROR $id: the run of $bench gave no verdict, see $work/run.log"
    return 2
  fi
  write_record "$id" "SURVIVED"
  echo "SURVIVED $id ($file:$number)"
  return 1
}

# Take a simulated row's outcome from its record
from_record() {
  local id=$1 outcome file number
  outcome=$(sed -n 's/^outcome //p' "$(record_of "$id")")
  IFS=$'\t' read -r _ _ file number _ < <(grep -P "^$id\t" "$table")
  case $outcome in
    KILLED\ by\ *)
      echo "KILLED $id ${outcome#KILLED } (recorded run, files unchanged)"
      return 0
      ;;
    SURVIVED)
      echo "SURVIVED $id ($file:$number, recorded run, files unchanged)"
      return 1
      ;;
  esac
  echo "ERROR $id: the record holds no outcome"
  return 2
}

# Move each row whose old text is no longer on its line to the one line near it that holds it
repoint() {
  local window=${REPOINT_WINDOW:-300} errors=0 id unit file number class old new bench killed
  local matches count first last
  local updated
  updated=$(mktemp)
  while IFS= read -r line; do
    if [[ ! "$line" =~ ^M[0-9]+$'\t' ]]; then
      printf '%s\n' "$line" >> "$updated"
      continue
    fi
    IFS=$'\t' read -r id unit file number class old new bench killed <<< "$line"
    if [ ! -f "$file" ]; then
      echo "repoint: $id: $file is gone"
      errors=$((errors + 1))
    elif [ "$(sed -n "${number}p" "$file")" != "$old" ]; then
      first=$((number > window ? number - window : 1))
      last=$((number + window))
      matches=$(OLD=$old awk -v first="$first" -v last="$last" \
        'NR >= first && NR <= last && $0 == ENVIRON["OLD"] { print NR }' "$file")
      count=$(echo "$matches" | grep -c .)
      if [ "$count" -eq 1 ]; then
        echo "repoint: $id: $file line $number moved to $matches"
        line=$(printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s' "$id" "$unit" "$file" "$matches" \
          "$class" "$old" "$new" "$bench" "$killed")
      else
        echo "repoint: $id: $count lines within $window of $file:$number hold the old text"
        errors=$((errors + 1))
      fi
    fi
    printf '%s\n' "$line" >> "$updated"
  done < "$table"
  cat "$updated" > "$table"
  rm -f "$updated"
  if [ $errors -gt 0 ]; then
    echo "repoint: $errors rows could not be followed and keep their line"
    return 1
  fi
  echo "repoint: every row holds its old text"
}

run() {
  local ids=("$@") active id status killed=0 survived=0 other=0 equivalent=0 open=0
  if [ ${#ids[@]} -eq 0 ]; then
    active=$(cat dv/mutants/active_units 2> /dev/null | grep -v '^#' | tr '\n' '|')
    active=${active%|}
    if [ -z "$active" ]; then
      echo "mutants: no unit is active yet"
      echo "0 killed, 0 survived"
      return 1
    fi
    mapfile -t ids < <(grep -P '^M[0-9]+\t' "$table" | awk -F'\t' -v units="^($active)\$" '$2 ~ units {print $1}')
  fi
  local waived
  waived=$(grep -v '^#' dv/mutants/waived 2> /dev/null | awk '{print $1}' | tr '\n' ' ')
  if [ "$(echo $waived | wc -w)" -gt 2 ]; then
    echo "mutants: more than two waivers in dv/mutants/waived"
    return 1
  fi
  local jobs=${MUTANT_JOBS:-$(($(nproc) / 2))}
  [ "$jobs" -ge 1 ] || jobs=1
  mkdir -p build/mutants
  local proof reason
  for id in "${ids[@]}"; do
    rm -f "build/mutants/$id.result" "build/mutants/$id.status"
    if ! row_in_place "$id" > "build/mutants/$id.result"; then
      echo 2 > "build/mutants/$id.status"
      continue
    fi

    # Take a row from its record while every file it depends on is unchanged
    proof=$(grep -P "^$id\tEQUIVALENT" dv/mutants/outcomes 2> /dev/null | cut -f2)
    if [ -z "${MUTANT_RERUN:-}" ] && record_matches "$id"; then
      echo "mutants: $id taken from $(record_of "$id")"
      if [ -n "$proof" ]; then
        echo "$proof" | sed "s/^EQUIVALENT by /EQUIVALENT $id by /;s/\$/ (recorded proof, files unchanged)/" \
          > "build/mutants/$id.result"
        echo 3 > "build/mutants/$id.status"
      else
        from_record "$id" > "build/mutants/$id.result"
        echo $? > "build/mutants/$id.status"
      fi
      continue
    fi
    reason=$(record_difference "$id")
    [ -n "${MUTANT_RERUN:-}" ] && reason="MUTANT_RERUN is set"

    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      sleep 2
    done
    if [ -n "$proof" ]; then
      echo "mutants: proving $id ($reason)"
      (
        if EQUIV_TIMEOUT=${EQUIV_TIMEOUT:-1800} scripts/mutants_equiv.sh "$id" > "build/mutants/$id.proof.log" 2>&1; then
          echo "$proof" | sed "s/^EQUIVALENT by /EQUIVALENT $id by /" > "build/mutants/$id.result"
          echo 3 > "build/mutants/$id.status"
        else
          echo "UNPROVED $id: the proof did not pass, see build/mutants/$id.proof.log" > "build/mutants/$id.result"
          echo 2 > "build/mutants/$id.status"
        fi
      ) &
      continue
    fi
    echo "mutants: running $id ($reason)"
    (run_one "$id" > "build/mutants/$id.result" 2>&1; echo $? > "build/mutants/$id.status") &
  done
  wait
  for id in "${ids[@]}"; do
    cat "build/mutants/$id.result"
    status=$(cat "build/mutants/$id.status")
    case $status in
      0) killed=$((killed + 1)) ;;
      3) equivalent=$((equivalent + 1)) ;;
      1)
        if [[ " $waived " == *" $id "* ]]; then
          echo "WAIVED $id (reason in dv/mutants/waived)"
        elif grep -q -P "^$id\tOPEN" dv/mutants/outcomes 2> /dev/null; then
          echo "OPEN $id (survivor not yet settled, listed in doc/known_issues.rst)"
          open=$((open + 1))
        else
          survived=$((survived + 1))
        fi
        ;;
      *) other=$((other + 1)) ;;
    esac
  done
  echo "mutants: $killed killed, $equivalent proved equivalent, $open open, $survived survived, $other not runnable"
  [ $survived -eq 0 ] && [ $other -eq 0 ]
}

case "${1:-}" in
  draw) shift; draw "$@" ;;
  run) shift; run "$@" ;;
  repoint) repoint ;;
  fingerprint) fingerprint "${2:?usage: mutants.sh fingerprint ID}" ;;
  *) echo "usage: mutants.sh draw UNIT COUNT | run [ID...] | repoint | fingerprint ID" >&2; exit 2 ;;
esac
