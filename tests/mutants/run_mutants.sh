#!/usr/bin/env bash
# run_mutants.sh: applies each deliberate fault of mutants.tsv to a copy of rtl/ and runs its test.
# Killed only if the test fails for a reason other than a build error or a wall-clock time-out;
# an eqy row counts only if eqy proves the copy equivalent. Exits 1 on an unwaived survivor,
# a row that cannot be applied or run, or a named test that fails on the unchanged RTL.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/tests/mutants/mutants.tsv
build=${B:-build}
[[ $build == /* ]] || build=$root/$build
work=$build/mutants
rm -rf "$work"
mkdir -p "$work"

# A scratch copy of the RTL, with the tests linked in, built and run with the Makefile's own rules.
make_copy() { mkdir -p "$1" && cp -r "$root/rtl" "$1/" && ln -s "$root/tests" "$1/tests"; }
run_test() { make -s -f "$root/Makefile" -C "$1" B="$1/build" "run/$2/$3" >/dev/null 2>&1; }
verdict() { cat "$1/build/logs/$2.$3.res" 2>/dev/null; }

killed=0 survived=0 proved=0 waived=0 errors=0 rows=0 control=0
[ -f "$table" ] || { echo "missing $table"; exit 1; }
make_copy "$work/base"
for pair in $(grep -v '^#' "$table" | tail -n +2 | cut -f7 | grep -v '^eqy:' | sort -u); do
  run_test "$work/base" "${pair%%:*}" "${pair#*:}"
  if [ "$(verdict "$work/base" "${pair%%:*}" "${pair#*:}")" != "PASS $pair" ]; then
    echo "baseline: $pair does not pass on the unchanged RTL"
    errors=$((errors + 1))
  fi
done

while IFS=$'\t' read -r id file line class old new test waiver; do
  case $id in '#'* | '' | id) continue ;; esac
  rows=$((rows + 1))
  [ "$class" = control ] && control=$((control + 1))
  dir=$work/$id sim=${test%%:*} name=${test#*:}
  make_copy "$dir"
  text=$(sed -n "${line}p" "$dir/$file" 2>/dev/null)
  if [ -z "$old" ] || [ "$old" = "$new" ] || [[ $text != *"$old"* ]]; then
    echo "$id ERROR: old text not found on $file:$line, or new text the same"
    errors=$((errors + 1))
    continue
  fi
  MUTANT=${text/"$old"/"$new"} awk -v n="$line" 'NR == n { print ENVIRON["MUTANT"]; next } 1' \
    "$root/$file" >"$dir/$file"
  if [ "$sim" = eqy ]; then
    cp -r "$root/rtl" "$dir/gold"
    (cd "$dir" && eqy -j 2 -f "$root/tests/mutants/$name.eqy" -d eqy >eqy.log 2>&1)
    if grep -q 'DONE (PASS, rc=0)' "$dir/eqy.log"; then
      result=equivalent reason="proved by $name.eqy"
    else
      result=survived reason="eqy did not prove it: $(tail -n 1 "$dir/eqy.log")"
    fi
  else
    run_test "$dir" "$sim" "$name"
    res=$(verdict "$dir" "$sim" "$name")
    case $res in
      "PASS $test") result=survived reason="test passed" ;;
      "FAIL $test build error"*) result=error reason="build error" ;;
      "FAIL $test time-out"*) result=survived reason=${res#FAIL "$test" } ;;
      "FAIL $test "*) result=killed reason=${res#FAIL "$test" } ;;
      *) result=error reason="no verdict from $test" ;;
    esac
  fi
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
    error) errors=$((errors + 1)) ;;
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
echo "$killed killed, $survived survived ($proved proved equivalent, $waived waived)"
[ "$errors" -eq 0 ]
