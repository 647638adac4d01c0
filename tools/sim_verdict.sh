#!/usr/bin/env bash
# Simulator log verdict
set -u

# Take a test log of run_tests.sh and its exit code, and print one of: pass, build REASON,
# crash REASON, assertion NAME, watchdog, check REASON or none
log=$1
rc=${2:-0}

if [ ! -s "$log" ]; then
  echo "none (no log)"
  exit 0
fi

# Sort by the first sign found, from the most to the least certain
# poppy prints "Time:" with the first message of a running simulation, so an error line
# without it comes from the compiler or the elaborator.
if [ "$rc" -eq 0 ] && grep -q '^PASS' "$log"; then
  echo "pass"
elif [ "$rc" -ge 128 ] || grep -qiE 'segmentation fault|core dumped|internal error|panic' "$log"; then
  echo "crash (exit $rc)"
elif grep -qE '^[^ ]+:[0-9]+: error:' "$log" && ! grep -q 'Time:' "$log"; then
  echo "build $(grep -m1 -E '^[^ ]+:[0-9]+: error:' "$log" | sed 's/.*: error: //' | cut -c1-100)"
elif grep -q 'ProcAssertFail' "$log"; then
  name=$(grep -m1 -A1 'ProcAssertFail' "$log" | sed -n 's/.*Scope: //p' | head -1)
  echo "assertion ${name##*.}"
elif grep -qiE '^(FAIL |FATAL: .*FAIL).*watchdog' "$log"; then
  echo "watchdog"
elif grep -qE '^(FAIL |FATAL: .*FAIL|ERROR: .*/dv/)' "$log"; then
  echo "check $(grep -m1 -E '^(FAIL |FATAL: .*FAIL|ERROR: .*/dv/)' "$log" | sed 's/^[A-Z]*: [^ ]*: //' | cut -c1-100)"
else
  echo "none (exit $rc)"
fi
