#!/usr/bin/env bash
# One coverage test in Verilator
set -u
name=$1 binary=$2 out=$3
shift 3
dir=$out/tests/$name
rm -rf "$dir"
mkdir -p "$dir"

if [ ! -x "$binary" ]; then
  echo "FAIL $name: build $(basename "$(dirname "$binary")") failed" | tee "$dir/result"
  exit 0
fi

# Run in the test's own folder and find case files from the top of the tree
export GOB_ROOT=$PWD
start=$SECONDS
TIMEFORMAT="%U %S"
{ time (cd "$dir" && timeout "${TEST_TIMEOUT:-1200}" "$binary" \
  +verilator+coverage+file+coverage.dat "$@" >log 2>&1); } 2>"$dir/cpu"
rc=$?

# Pass only with a clean exit and the testbench's PASS line
took=$((SECONDS - start))
if [ $rc -eq 0 ] && grep -q '^PASS' "$dir/log"; then
  echo "PASS $name (${took}s)"
elif [ $rc -eq 124 ]; then
  echo "FAIL $name: wall-clock limit of ${TEST_TIMEOUT:-1200}s"
else
  echo "FAIL $name: exit $rc, $(grep -m1 -E '^FAIL|%Error|%Fatal' "$dir/log" | cut -c1-160)"
fi | tee "$dir/result"
grep -q '^PASS' "$dir/result" && touch "$dir/passed"
exit 0
