#!/usr/bin/env bash
# run_mutants.sh WORK TABLE ID: applies deliberate fault ID of TABLE to a copy of rtl/ in WORK/ID,
# runs its killing test (or eqy) and records the verdict in WORK/ID.res.
# run_mutants.sh WORK TABLE: prints each row's verdict and the totals; exits 1 on an unwaived
# survivor, a row that could not be applied or run, a killing test that does not pass on the
# unchanged RTL (this build's own run of it), or a table that is not 30 rows, half control.
# run_mutants.sh --check TABLE...: exits 1 if a row's old text is not on its line (seconds; lint).
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
if [ "${1:-}" = --check ]; then
  shift
  bad=0 rows=0
  for table in "$@"; do
    [ -f "$table" ] || { echo "missing $table"; bad=1; continue; }
    while IFS=$'\t' read -r id file line class old new test waiver; do
      case $id in '#'* | '' | id) continue ;; esac
      rows=$((rows + 1))
      text=$(sed -n "${line}p" "$root/$file" 2>/dev/null)
      if [ -z "$old" ] || [ "$old" = "$new" ] || [[ $text != *"$old"* ]]; then
        echo "$table: $id: old text not found on $file:$line, or new text the same"
        bad=1
      fi
    done <"$table"
  done
  echo "mutant tables: $rows rows checked in $# tables"
  exit $bad
fi
work=$1 table=$2 one=${3:-}
build=${B:-build}
[[ $build == /* ]] || build=$root/$build
[[ $work == /* ]] || work=$root/$work
[[ $table == /* ]] || table=$root/$table
[ -f "$table" ] || { echo "missing $table"; exit 1; }
mkdir -p "$work"

# Killed only if the test fails for a reason other than a build error or a wall-clock time-out;
# an eqy row counts only if eqy proves the copy equivalent. Each eqy run has a wall-clock limit
# (EQY_TIMEOUT seconds, 900 by default), so an undecided proof cannot stall the campaign; a run
# stopped at the limit is a survivor, never a proof.
eqy_timeout=${EQY_TIMEOUT:-900}
if [ -n "$one" ]; then
  row=$(awk -F'\t' -v id="$one" '!/^#/ && $1 == id' "$table")
  IFS=$'\t' read -r id file line class old new test waiver <<<"$row"
  dir=$work/$one sim=${test%%:*} name=${test#*:}
  rm -rf "$dir" "$work/$one.res"
  # A scratch copy of the RTL, with the tests linked in, built and run with the Makefile's own rules.
  mkdir -p "$dir" && cp -r "$root/rtl" "$dir/" && ln -s "$root/tests" "$dir/tests"
  text=$(sed -n "${line}p" "$dir/$file" 2>/dev/null)
  if [ -z "$row" ] || [ -z "$old" ] || [ "$old" = "$new" ] || [[ $text != *"$old"* ]]; then
    result=error reason="old text not found on $file:$line, or new text the same"
  else
    MUTANT=${text/"$old"/"$new"} awk -v n="$line" 'NR == n { print ENVIRON["MUTANT"]; next } 1' \
      "$root/$file" >"$dir/$file"
    if [ "$sim" = eqy ]; then
      cp -r "$root/rtl" "$dir/gold"
      (cd "$dir" && timeout -k 30 "$eqy_timeout" eqy -j 2 -f "$(dirname "$table")/$name.eqy" -d eqy \
        >eqy.log 2>&1)
      eqy_status=$?
      if [ "$eqy_status" -eq 124 ] || [ "$eqy_status" -eq 137 ]; then
        result=survived reason="eqy did not decide within $eqy_timeout s"
      elif grep -q 'DONE (PASS, rc=0)' "$dir/eqy.log"; then
        result=equivalent reason="proved by $name.eqy"
      else
        result=survived reason="eqy did not prove it: $(tail -n 1 "$dir/eqy.log")"
      fi
    else
      make -s -f "$root/Makefile" -C "$dir" B="$dir/build" "run/$sim/$name" >/dev/null 2>&1
      res=$(cat "$dir/build/logs/$sim.$name.res" 2>/dev/null)
      case $res in
        "PASS $test") result=survived reason="test passed" ;;
        "FAIL $test build error"*) result=error reason="build error" ;;
        "FAIL $test time-out"*) result=survived reason=${res#FAIL "$test" } ;;
        "FAIL $test "*) result=killed reason=${res#FAIL "$test" } ;;
        *) result=error reason="no verdict from $test" ;;
      esac
    fi
  fi
  printf '%s\t%s\n' "$result" "$reason" >"$work/$one.res"
  exit 0
fi

killed=0 survived=0 proved=0 waived=0 errors=0 rows=0 control=0
for pair in $(grep -v '^#' "$table" | tail -n +2 | cut -f7 | grep -v '^eqy:' | sort -u); do
  if [ "$(cat "$build/logs/${pair%%:*}.${pair#*:}.res" 2>/dev/null)" != "PASS $pair" ]; then
    echo "baseline: $pair does not pass on the unchanged RTL"
    errors=$((errors + 1))
  fi
done
while IFS=$'\t' read -r id file line class old new test waiver; do
  case $id in '#'* | '' | id) continue ;; esac
  rows=$((rows + 1))
  [ "$class" = control ] && control=$((control + 1))
  IFS=$'\t' read -r result reason <"$work/$id.res" 2>/dev/null || result=error reason="no verdict"
  case $result in
    killed) killed=$((killed + 1)) ;;
    equivalent) survived=$((survived + 1)) proved=$((proved + 1)) ;;
    survived)
      survived=$((survived + 1))
      if [ "$waiver" != - ] && [ -n "$waiver" ]; then
        waived=$((waived + 1)) result="survived, waived ($waiver)"
      else
        errors=$((errors + 1))
      fi
      ;;
    *) result=error errors=$((errors + 1)) ;;
  esac
  printf '%-4s %-8s %-34s %-24s %s: %s\n' "$id" "$class" "${file#rtl/}:$line" "$test" "$result" "$reason"
done <"$table"

if [ "$rows" -ne 30 ] || [ "$control" -ne 15 ]; then
  echo "table: $rows rows, $control control; the requirement is 30 rows, half of them control"
  errors=$((errors + 1))
fi
if [ "$waived" -gt 2 ]; then
  echo "table: $waived survivors waived; at most two may be"
  errors=$((errors + 1))
fi
echo "$(basename "$table"): $killed killed, $survived survived ($proved proved equivalent, $waived waived)"
[ "$errors" -eq 0 ]
