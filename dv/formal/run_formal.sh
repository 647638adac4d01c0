#!/usr/bin/env bash
# Proof runner
set -u

out=$(realpath -m "${BUILD_DIR:-build}")/formal
slack=${FORMAL_SLACK:-120}
jobs=${FORMAL_JOBS:-1}
root=$(pwd)
mkdir -p "$out"

# Print the time budget of one task of a proof file
budget_of() {
  (cd "$root/$(dirname "$1")" && sby --dumpcfg "$(basename "$1")" "$2") \
    | awk '$1 == "timeout" { print $2 }'
}

# Run the default tasks of one proof file, with a backstop in case a tool hangs past its budget
run_file() {
  local sby=$1 name limit=0 task budget
  name=$(basename "$sby" .sby)
  for task in $(cd "$root/$(dirname "$sby")" && sby --dumpdefaults "$name.sby"); do
    budget=$(budget_of "$sby" "$task")
    [ -n "$budget" ] || return 0
    [ "$budget" -gt "$limit" ] && limit=$budget
  done
  rm -rf "$out/$name"_*
  cd "$root/$(dirname "$sby")" || return 0
  local begin=$SECONDS
  timeout $((limit + slack)) sby -f --prefix "$out/$name" "$name.sby" >"$out/$name.log" 2>&1
  echo "formal: finished $name after $((SECONDS - begin))s"
  return 0
}

start=$SECONDS
passed=0
failed=0
echo "formal: load average at start $(cut -d' ' -f1-3 /proc/loadavg)"

# Start the proof files, at most FORMAL_JOBS at a time
for sby in "$@"; do
  echo "formal: starting $(basename "$sby" .sby)"
  run_file "$sby" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
done
wait

# Report every default task from its own status
for sby in "$@"; do
  name=$(basename "$sby" .sby)
  for task in $(cd "$root/$(dirname "$sby")" && sby --dumpdefaults "$name.sby"); do
    work="$out/${name}_$task"
    budget=$(budget_of "$sby" "$task")
    if [ -z "$budget" ]; then
      echo "FAIL formal-$name-$task: no time budget in $name.sby"
      failed=$((failed + 1))
      continue
    fi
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
