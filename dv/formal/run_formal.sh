#!/usr/bin/env bash
# Proof runner
set -u

out=$(realpath -m "${BUILD_DIR:-build}")/formal
slack=${FORMAL_SLACK:-120}
root=$(pwd)
export TMPDIR=${TMPDIR:-/tmp}
mkdir -p "$out"

start=$SECONDS
passed=0
failed=0
echo "formal: load average at start $(cut -d' ' -f1-3 /proc/loadavg)"

for sby in "$@"; do
  name=$(basename "$sby" .sby)
  dir=$(dirname "$sby")
  cd "$root/$dir"

  # Read the default tasks and their time budgets
  tasks=$(sby --dumpdefaults "$name.sby" | tr "\n" " ")
  limit=0
  for task in $tasks; do
    budget=$(sby --dumpcfg "$name.sby" "$task" | awk '$1 == "timeout" { print $2 }')
    if [ -z "$budget" ]; then
      echo "FAIL formal-$name-$task: no time budget in $name.sby"
      failed=$((failed + 1))
      continue 2
    fi
    [ "$budget" -gt "$limit" ] && limit=$budget
  done

  # Run the default tasks, with a backstop in case a tool hangs past its own budget
  echo "formal: $name (${tasks% }), budget ${limit}s"
  rm -rf "$out/$name"_*
  timeout $((limit + slack)) sby -f --prefix "$out/$name" "$name.sby" >"$out/$name.log" 2>&1
  cd "$root"

  # Report every task from its own status
  for task in $tasks; do
    work="$out/${name}_$task"
    budget=$(cd "$dir" && sby --dumpcfg "$name.sby" "$task" | awk '$1 == "timeout" { print $2 }')
    status=$(cut -d' ' -f1 "$work/status" 2>/dev/null)
    took=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$work/logfile.txt" 2>/dev/null | tail -1)
    if [ "$status" = "PASS" ]; then
      echo "PASS formal-$name-$task (${took}s of ${budget}s)"
      passed=$((passed + 1))
    else
      echo "FAIL formal-$name-$task: ${status:-no result} after ${took:-?}s, budget ${budget}s"
      failed=$((failed + 1))
    fi
  done
done

echo "formal: load average at end $(cut -d' ' -f1-3 /proc/loadavg)"
echo "formal: $passed passed, $failed failed, wall $((SECONDS - start))s"
[ $failed -eq 0 ]
