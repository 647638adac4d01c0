#!/usr/bin/env bash
# Test runner for the simulator
set -u

list=${1:-dv/tests/tests.list}
known=${2:-doc/known_issues.rst}
out=${BUILD_DIR:-build}/tests
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-1200}
root=$(pwd)
mkdir -p "$out"

# Run one test line: NAME FILELIST TOP SEED [+plusarg|file.c|-DNAME|-GNAME=V|rinit|rinit=MODULE]...
run_one() {
  local name=$1 flist=$2 top=$3 seed=$4
  shift 4
  local dir="$out/$name" args=() extra
  mkdir -p "$dir"
  for extra in "$@"; do
    case "$extra" in
      rinit) args+=("--two-state=random:$seed" "--two-state-module" "gob_top") ;;
      rinit=*) args+=("--two-state=random:$seed" "--two-state-module" "${extra#rinit=}") ;;
      *.c) args+=("$root/$extra") ;;
      *) args+=("$extra") ;;
    esac
  done
  local start=$SECONDS
  ( cd "$dir" && timeout "$limit" poppy sim -F "$root/$flist" --top "$top" --seed "$seed" \
      "${args[@]}" ) >"$dir/log" 2>&1
  local rc=$?
  local took=$((SECONDS - start))
  if [ $rc -eq 0 ] && grep -q "^PASS" "$dir/log"; then
    echo "PASS $name (${took}s)" >"$dir/result"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $name: wall-clock limit of ${limit}s" >"$dir/result"
  else
    echo "FAIL $name: exit $rc, $(grep -m1 -E '^(FAIL|%?Error|.*[Ee]rror)' "$dir/log" | cut -c1-160)" >"$dir/result"
  fi
  cat "$dir/result"
}
export -f run_one
export out root limit

grep -vE '^\s*(#|$)' "$list" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

# Tally, with known failures taken from the known-issues list
passed=0
failed=0
known_failing=0
while read -r name _; do
  result=$(cat "$out/$name/result" 2>/dev/null || echo "FAIL $name: no result")
  reason=$(grep -E "^- test \`\`$name\`\`" "$known" 2>/dev/null | head -1 | sed 's/^- test ``[^`]*``: *//')
  case "$result" in
    PASS*)
      passed=$((passed + 1))
      [ -n "$reason" ] && echo "note: $name passes but is listed as a known issue"
      ;;
    *)
      if [ -n "$reason" ]; then
        known_failing=$((known_failing + 1))
        echo "known failing: $name ($reason)"
      else
        failed=$((failed + 1))
        echo "$result"
      fi
      ;;
  esac
done < <(grep -vE '^\s*(#|$)' "$list")
echo "known failing tests, not counted: $known_failing"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
