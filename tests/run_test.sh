#!/usr/bin/env bash
# run_test.sh LOGBASE TEST BUILT_STAMP COMMAND...: one simulation run under a time limit.
# Passes only with exit status 0, a "RESULT: PASS TEST" line and no failure or error line;
# writes the verdict to LOGBASE.res and the output to LOGBASE.log.
set -u
log_base=$1 test=$2 stamp=$3
shift 3
sim=$(basename "$log_base")
pair="${sim%%.*}:$test"
mkdir -p "$(dirname "$log_base")"
rm -f "$log_base.res"
start=$SECONDS
if [ ! -f "$stamp" ]; then
  echo "build error: $stamp missing" >"$log_base.log"
  reason="build error"
else
  timeout --kill-after=10 "${RUN_TIMEOUT:-600}" "$@" >"$log_base.log" 2>&1 </dev/null
  status=$?
  fail_line=$(grep -m1 '^RESULT: FAIL' "$log_base.log")
  error_line=$(grep -m1 -E '^(\[[0-9]+\] )?%Error|^(ERROR|FATAL):' "$log_base.log")
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    reason="time-out after ${RUN_TIMEOUT:-600} s"
  elif [ -n "$fail_line" ]; then
    reason=${fail_line#RESULT: FAIL }
  elif [ -n "$error_line" ]; then
    reason=$error_line
  elif [ "$status" -ne 0 ]; then
    reason="exit status $status"
  elif ! grep -q -E "^RESULT: PASS $test[[:space:]]*\$" "$log_base.log"; then
    reason="no RESULT: PASS line"
  else
    reason=""
  fi
fi
if [ -z "$reason" ]; then
  echo "PASS $pair" >"$log_base.res"
else
  echo "FAIL $pair $reason" >"$log_base.res"
fi
printf '%-60s %4d s\n' "$(cat "$log_base.res")" $((SECONDS - start))
