#!/usr/bin/env bash
# coverage_report.sh OUT_DIR FLIST COVER_SV DAT...: merges Verilator coverage data, prints line and
# branch coverage of each RTL file of the file list FLIST and in total, and the count of each cover
# property of COVER_SV. Fails unless both totals reach 90%, every cover property was hit, and every
# exclusion in the waiver file has its reason. An empty COVER_SV (none registered) is reported.
set -u -o pipefail
out=$1 flist=$2 cover_sv=$3
shift 3
limit=90
waivers=rtl/coverage_waivers.vlt
status=0
fail() {
  echo "coverage: FAIL $*"
  status=1
}
command -v verilator_coverage >/dev/null || { echo "coverage: FAIL missing tool verilator_coverage"; exit 1; }
[ $# -gt 0 ] || { echo "coverage: FAIL no coverage data given"; exit 1; }
for dat in "$@" "$flist" ${cover_sv:+"$cover_sv"} "$waivers"; do
  [ -s "$dat" ] || { echo "coverage: FAIL missing or empty $dat"; exit 1; }
done
mkdir -p "$out"

# Every exclusion has a comment line, its reason, just above it.
awk '/^[ \t]*coverage_off/ && prev !~ /^[ \t]*\/\// { print FILENAME ":" FNR ": exclusion without reason"; bad = 1 }
     { prev = $0 } END { exit bad }' "$waivers" || fail "$waivers"

# A point counts once for all instances of its module and all tests: drop the hierarchy field,
# which Verilator writes last in each key, and merge the points that are then the same.
verilator_coverage --write "$out/merged.dat" "$@" || { echo "coverage: FAIL merge"; exit 1; }
sed "s/\x01h\x02[^']*'/'/" "$out/merged.dat" >"$out/flat.dat"
for key in f t; do
  ! grep -a -v '^#' "$out/flat.dat" | grep -a -q -v -F "$(printf '\001%s\002' $key)" ||
    { echo "coverage: FAIL a point without its $key field"; exit 1; }
done
verilator_coverage --write "$out/module.dat" "$out/flat.dat" || { echo "coverage: FAIL merge"; exit 1; }

# summary DAT: "line_hit line_all branch_hit branch_all" from verilator_coverage's own summary.
summary() {
  verilator_coverage --report summary "$1" | awk '
    $1 ~ /^(line|branch)$/ && $2 == ":" && match($0, /\( *[0-9]+\/ *[0-9]+\)/) {
      split(substr($0, RSTART + 1, RLENGTH - 2), part, "/"); got[$1] = (part[1] + 0) " " (part[2] + 0)
    }
    END { if (!("line" in got) || !("branch" in got)) exit 1; print got["line"], got["branch"] }'
}
pct() { awk -v hit="$1" -v all="$2" 'BEGIN { if (all == 0) print "n/a"; else printf "%.1f%%", 100 * hit / all }'; }
points() { grep -a -F "$(printf '\001f\002')$1" "$2"; }

header="# SystemC::Coverage-3"
printf '%-34s %-22s %-22s\n' file "line (hit/all)" "branch (hit/all)"
sum_lh=0 sum_la=0 sum_bh=0 sum_ba=0
for file in $(grep -E '^rtl/.*\.v$' "$flist"); do
  { echo "$header"; points "$file$(printf '\001')" "$out/module.dat"; } >"$out/file.dat"
  # Every build compiles the whole file list, so a file without points has no procedural code
  # and no ?: (fast_compressor.v is wiring only); it is listed, and adds nothing to the total.
  if [ "$(wc -l <"$out/file.dat")" -le 1 ]; then
    printf '%-34s %s\n' "$file" "no line or branch points"
    continue
  fi
  read -r lh la bh ba < <(summary "$out/file.dat") || { fail "$file: summary not parsed"; continue; }
  printf '%-34s %-22s %-22s\n' "$file" "$(pct "$lh" "$la") ($lh/$la)" "$(pct "$bh" "$ba") ($bh/$ba)"
  sum_lh=$((sum_lh + lh)) sum_la=$((sum_la + la)) sum_bh=$((sum_bh + bh)) sum_ba=$((sum_ba + ba))
done
{ echo "$header"; points rtl/ "$out/module.dat"; } >"$out/rtl.dat"
if read -r lh la bh ba < <(summary "$out/rtl.dat"); then
  printf '%-34s %-22s %-22s\n' total "$(pct "$lh" "$la") ($lh/$la)" "$(pct "$bh" "$ba") ($bh/$ba)"
  [ "$lh $la $bh $ba" = "$sum_lh $sum_la $sum_bh $sum_ba" ] ||
    fail "total differs from the sum of the files: a point lies in an RTL file outside $flist"
  [ "$la" -gt 0 ] && [ $((100 * lh)) -ge $((limit * la)) ] || fail "line coverage below $limit%"
  [ "$ba" -gt 0 ] && [ $((100 * bh)) -ge $((limit * ba)) ] || fail "branch coverage below $limit%"
else
  fail "total summary not parsed"
fi
grep -a -v '^#' "$out/rtl.dat" | tr '\001\002' '|=' | sed -E "s/^C '(.*)' ([0-9]+)$/\1|count=\2/" |
  awk -F'|' '{ delete field; for (i = 2; i <= NF; i++) { split($i, kv, "="); field[kv[1]] = kv[2] } }
    field["count"] == "0" { print "unhit: " field["f"] ":" field["l"] " " field["t"] " " field["o"] }'

# Cover properties: each label of the cover-point file must be in the data and hit.
if [ -z "$cover_sv" ]; then
  echo "cover properties: NOT CHECKED, no cover-point file registered for $flist"
  [ "$status" -eq 0 ] && echo "coverage: PASS (lines and branches only)"
  exit "$status"
fi
labels=$(grep -oE '^[[:space:]]*cp_[a-z0-9_]+[[:space:]]*:' "$cover_sv" | tr -d ' :')
[ -n "$labels" ] || fail "no cover property labels found in $cover_sv"
hit=0 total=0
for label in $labels; do
  total=$((total + 1))
  counts=$(points "$cover_sv" "$out/module.dat" |
    grep -a -F "$(printf '\001t\002user')" | grep -a -F "$(printf '\001o\002')$label$(printf '\001')" |
    awk '{ print $NF }')
  if [ -z "$counts" ]; then
    fail "cover $label: missing from the data"
  elif [ "$(echo "$counts" | awk '{ s += $1 } END { print s }')" -eq 0 ]; then
    fail "cover $label: not hit"
  else
    hit=$((hit + 1))
    printf 'cover %-32s %s\n' "$label" "$(echo "$counts" | awk '{ s += $1 } END { print s }')"
  fi
done
echo "cover properties hit: $hit of $total"
[ "$status" -eq 0 ] && echo "coverage: PASS"
exit "$status"
