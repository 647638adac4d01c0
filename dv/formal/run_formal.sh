#!/usr/bin/env bash
# Proof task runner
set -u

out=$(realpath -m "${BUILD_DIR:-build}")/formal
known=${FORMAL_KNOWN:-doc/known_issues.rst}
slack=${FORMAL_SLACK:-120}
root=$(pwd)
mkdir -p "$out/results"

# Read one option of a task from its expanded configuration
option_of() {
  awk -v key="$1" '$1 == key { print $2; exit }' <<<"$2"
}

# Pull the seconds out of one of the summary lines of an sby log
seconds_of() {
  sed -n "s/.*summary: Elapsed $1 time.*(\([0-9]*\)).*/\1/p" "$2" 2>/dev/null | tail -1
}

run_task() {
  local proof=${1%%.*} task=${1#*.}
  local dir="$root/dv/formal/$proof" name="formal-$proof-$task"
  local result="$out/results/$proof.$task" log="$out/${proof}_$task.log"
  # Give every task a prefix of its own, because the tasks of one proof run at once and sby
  # keeps one status database per prefix, which they would otherwise share
  local base="$out/tasks/${proof}_$task"
  local work="$base/${proof}_$task"
  rm -f "$result"

  # Refuse a task that cannot be read or has no budget
  local cfg
  if ! cfg=$(cd "$dir" 2>/dev/null && sby --dumpcfg "$proof.sby" "$task" 2>&1) || [ -z "$cfg" ]; then
    echo "FAIL $name: no such task in dv/formal/$proof/$proof.sby" | tee "$result"
    return 0
  fi
  local mode depth budget
  mode=$(option_of mode "$cfg")
  depth=$(option_of depth "$cfg")
  budget=$(option_of timeout "$cfg")
  if [ -z "$budget" ] || [ -z "$depth" ]; then
    echo "FAIL $name: no depth or time budget in $proof.sby" | tee "$result"
    return 0
  fi

  # Run the task with a backstop past its own budget, in case a tool hangs
  echo "formal: starting $name, $mode to depth $depth, budget ${budget}s"
  rm -rf "$base"
  mkdir -p "$base"
  (cd "$dir" && timeout $((budget + slack)) sby -f --prefix "$base/$proof" "$proof.sby" "$task") \
    >"$log" 2>&1
  local rc=$?

  # Take the status, times and reached covers from the task's own files
  local status wall cpu reached note=""
  status=$(cut -d' ' -f1 "$work/status" 2>/dev/null)
  wall=$(seconds_of clock "$work/logfile.txt")
  cpu=$(seconds_of process "$work/logfile.txt")
  if [ "$mode" = cover ]; then
    reached=$(grep -c 'Reached cover statement' "$work/logfile.txt" 2>/dev/null)
    local last
    last=$(sed -n 's/.*Reached cover statement.* in step \([0-9]*\).*/\1/p' "$work/logfile.txt" \
      2>/dev/null | sort -n | tail -1)
    note=", ${reached:-0} covers reached${last:+ by step $last}"
  fi
  local times="wall ${wall:-?}s, cpu ${cpu:-?}s of budget ${budget}s"
  if [ "$status" = PASS ] && [ $rc -eq 0 ] && [ -n "$cpu" ]; then
    echo "PASS $name: $mode depth $depth, $times$note" >"$result"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $name: stopped ${slack}s past its budget, $times" >"$result"
  else
    echo "FAIL $name: ${status:-no status} (exit $rc), $mode depth $depth, $times$note" >"$result"
  fi
  echo "formal: finished $name, $(cut -d' ' -f1 "$result")"
}

summary() {
  local passed=0 failed=0 known_failing=0 id name line reason
  for id in "$@"; do
    name="formal-${id%%.*}-${id#*.}"
    line=$(cat "$out/results/$id" 2>/dev/null || echo "FAIL $name: no result")
    reason=$(grep -E "^- test \`\`$name\`\`" "$known" 2>/dev/null | head -1)
    echo "$line"
    case "$line" in
      PASS*) passed=$((passed + 1)) ;;
      *)
        if [ -n "$reason" ]; then
          known_failing=$((known_failing + 1))
          echo "known failing: $name, listed in the known issues and not counted"
        else
          failed=$((failed + 1))
        fi
        ;;
    esac
  done
  [ $known_failing -gt 0 ] && echo "formal: known failing tasks, not counted: $known_failing"
  echo "formal: $passed passed, $failed failed"
  [ $failed -eq 0 ] && [ $# -gt 0 ]
}

case "${1:-}" in
  run) run_task "$2" ;;
  summary) shift; summary "$@" ;;
  *) echo "usage: run_formal.sh run PROOF.TASK | summary PROOF.TASK..." >&2; exit 2 ;;
esac
