#!/usr/bin/env bash
# Draw and run the one-line RTL mutants
#
# Usage: mutants.sh draw UNIT COUNT   add COUNT rows for UNIT (half control, half data)
#        mutants.sh run [ID...]       run the active rows, or the given ones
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

run_one() {
  local id=$1 unit file number old new bench work current
  IFS=$'\t' read -r _ unit file number _ old new bench _ < <(grep -P "^$id\t" "$table")
  work=$root/build/mutants/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv scripts syn doc sw "$work/"
  current=$(sed -n "${number}p" "$work/$file")
  if [ "$current" != "$old" ]; then
    # A line that only moved is found again by its text when it is unique
    local matches
    matches=$(grep -nxF -- "$old" "$work/$file" | cut -d: -f1)
    if [ "$(echo "$matches" | grep -c .)" -ne 1 ]; then
      echo "MISSING $id: line $file:$number is gone, the row must leave the table"
      return 2
    fi
    number=$matches
  fi
  python3 - "$work/$file" "$number" "$new" <<'PY'
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[number - 1] = new
open(path, "w").write("\n".join(lines))
PY
  COVERAGE=0 STOP_ON_FAIL=1 REUSE_CASES_FROM=$root/build/tests \
    scripts/run_tests.sh --sources "$work" --only "$bench" --jobs 1 > "$work/run.log" 2>&1
  if grep -q "(broken" "$work/run.log"; then
    echo "NOBUILD $id: the mutant does not build, the row must leave the table"
    return 2
  fi
  local killer
  killer=$(grep -E '^FAIL .*\(fail[,)]' "$work/run.log" | head -n 1 | awk '{print $2}')
  if [ -n "$killer" ]; then
    echo "KILLED $id by $killer"
    return 0
  fi
  echo "SURVIVED $id ($file:$number)"
  return 1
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
  local proof
  for id in "${ids[@]}"; do
    # Rows proved equivalent are not simulated. A recorded proof stands while the proof and the
    # sources it reads are unchanged, and is run again within its time limit otherwise.
    proof=$(grep -P "^$id\tEQUIVALENT" dv/mutants/outcomes 2> /dev/null | cut -f2)
    if [ -n "$proof" ]; then
      if [ -z "${MUTANT_REPROVE:-}" ] && scripts/mutants_equiv.sh --check "$id"; then
        echo "$proof" | sed "s/^EQUIVALENT by /EQUIVALENT $id by /;s/\$/ (recorded proof, sources unchanged)/" \
          > "build/mutants/$id.result"
        echo 3 > "build/mutants/$id.status"
        continue
      fi
      while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
        sleep 2
      done
      echo "mutants: proving $id"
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
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      sleep 2
    done
    echo "mutants: running $id"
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
  *) echo "usage: mutants.sh draw UNIT COUNT | run [ID...]" >&2; exit 2 ;;
esac
