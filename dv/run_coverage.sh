#!/usr/bin/env bash
# Line, branch and cover point coverage in Verilator
set -u

known=${KNOWN:-doc/known_issues.rst}
out=${BUILD_DIR:-build}/coverage
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-1200}
goal=${COVER_GOAL:-90}
root=$(pwd)
lists=("$@")
[ ${#lists[@]} -eq 0 ] && lists=(dv/unit/units.list dv/tests/tests.list)
rm -rf "$out/data" "$out/tests" "$out/annotated" "$out/units"
mkdir -p "$out/builds" "$out/tests" "$out/data"
out=$(cd "$out" && pwd)
start=$SECONDS

# Say whether a file list reads the top level, following nested lists
reads_top() {
  local flist=$1 dir line
  dir=$(dirname "$flist")
  while read -r line; do
    case "$line" in
      -F* | -f*)
        reads_top "$dir/$(echo "${line#-[Ff]}" | tr -d ' ')" && return 0
        ;;
      *top/gob_top.sv) return 0 ;;
    esac
  done <"$flist"
  return 1
}

# Split each test line into its build and its run, leaving out the known failures
: >"$out/runs.new"
: >"$out/skipped.txt"
grep -hvE '^\s*(#|$)' "${lists[@]}" | while read -r name flist top seed rest; do
  if grep -q "^- test \`\`$name\`\`:" "$known"; then
    echo "$name" >>"$out/skipped.txt"
    continue
  fi
  build="" run="" defines=""
  for word in $rest; do
    case "$word" in
      -D* | -G*) build="$build $word" defines="$defines $word" ;;
      *.c) build="$build $root/$word" ;;
      *) run="$run $word" ;;
    esac
  done
  key=$(echo "$top $(basename "$(dirname "$flist")") $(basename "$flist" .f)$defines" |
    sed -E 's#[^A-Za-z0-9]+#_#g')
  # Bind the cover points into every build of the top level
  reads_top "$flist" && build="$build -F dv/cover/files.f"
  echo "$key $flist $top$build" >>"$out/builds.new"
  echo "$name $key $seed$run" >>"$out/runs.new"
done

# Build first the configurations that most tests share
sort "$out/builds.new" | uniq -c | sort -s -k1,1nr | sed -E 's/^ *[0-9]+ //' >"$out/builds.txt"
rm -f "$out/builds.new"

# Start the longest tests first, by the times of the last run
touch "$out/times.txt"
awk 'FILENAME == ARGV[1] { took[$1] = $2; next } { print (($1 in took) ? took[$1] : 0), $0 }' \
  "$out/times.txt" "$out/runs.new" | sort -s -k1,1nr | cut -d' ' -f2- >"$out/runs.txt"
rm -f "$out/runs.new"
echo "coverage: $(wc -l <"$out/runs.txt") tests in $(wc -l <"$out/builds.txt") builds," \
  "$(wc -l <"$out/skipped.txt") known failures left out"

# List the sources of a build from Verilator's dependency file and its C files
sources() {
  local dir=$1 word
  shift
  if ! ls "$dir"/*__ver.d >/dev/null 2>&1; then
    echo "$dir/no_dependency_file"
    return
  fi
  sed -e 's/^[^:]*://' -e 's/\\$//' "$dir"/*__ver.d | tr ' ' '\n' | grep -v '^$'
  for word in "$@"; do
    case "$word" in *.c) echo "$word" ;; esac
  done
}

# Build one configuration with line, branch and user coverage
build_one() {
  local key=$1 flist=$2 top=$3
  shift 3
  local dir="$out/builds/$key" begin=$SECONDS args=() word

  # Keep a build whose binary is newer than every source that Verilator read and every C file
  if [ -x "$dir/V$key" ] && [ -z "$(sources "$dir" "$@" | while read -r word; do
    [ ! -e "$word" ] || [ "$word" -nt "$dir/V$key" ] && echo "$word"; done | head -1)" ]; then
    echo "kept $key"
    touch "$dir.done"
    return
  fi
  rm -rf "$dir" "$dir.done" "$out/builds/$key.log"
  mkdir -p "$dir"

  # Compile DPI-C files as C, because Verilator would compile them as C++ and mangle their names
  for word in "$@"; do
    case "$word" in
      *.c)
        cc -O2 -c -o "$dir/$(basename "$word" .c).o" "$word" >>"$out/builds/$key.log" 2>&1
        args+=("$dir/$(basename "$word" .c).o")
        ;;
      *) args+=("$word") ;;
    esac
  done

  # Waive FUNCTIMECTL because the unit testbenches call a fail task, which holds no timing
  # control, from functions. Waive IMPURE because the far unit testbench's tasks with ref
  # arguments write module variables, which Verilator then leaves to the call order.
  # Keep the processor time of the build for the run's estimate
  local TIMEFORMAT="%U %S"
  { time verilator --binary --timing --assert --coverage-line --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style -Wno-FUNCTIMECTL -Wno-IMPURE -j 1 \
    -F "$flist" --top-module "$top" "${args[@]}" -Mdir "$dir" -o "V$key" \
    >>"$out/builds/$key.log" 2>&1; } 2>"$out/builds/$key.cpu"
  if [ -x "$dir/V$key" ]; then
    echo "built $key ($((SECONDS - begin))s)"
  else
    echo "FAIL build $key: $(grep -m1 -E '%Error|error:' "$out/builds/$key.log" | cut -c1-200)"
  fi
  touch "$dir.done"
}

# Run one test, with its seed and a random start state where the list asks for one
run_one() {
  local name=$1 key=$2 seed=$3
  shift 3
  local dir="$out/tests/$name" binary="$out/builds/$key/V$key" args=() word
  mkdir -p "$dir"
  for word in "$@"; do
    case "$word" in
      rinit | rinit=*) args+=("+verilator+rand+reset+2") ;;
      *) args+=("$word") ;;
    esac
  done
  while [ ! -e "$out/builds/$key.done" ]; do
    sleep 5
  done
  if [ ! -x "$binary" ]; then
    echo "FAIL $name: build $key failed" | tee "$dir/result"
    return
  fi
  local begin=$SECONDS rc TIMEFORMAT="%U %S"
  { time { (cd "$dir" && timeout "$limit" "$binary" "+verilator+seed+$seed" \
    "+verilator+coverage+file+$out/data/$name.dat" "${args[@]}") >"$dir/log" 2>&1; }; } \
    2>"$dir/cpu"
  rc=$?
  echo "$((SECONDS - begin))" >"$dir/took"
  if [ $rc -eq 0 ] && grep -q "^PASS" "$dir/log"; then
    echo "PASS $name ($((SECONDS - begin))s)" >"$dir/result"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $name: wall-clock limit of ${limit}s" >"$dir/result"
  else
    echo "FAIL $name: exit $rc, $(grep -m1 -E '^(FAIL|.*%Error)' "$dir/log" | cut -c1-200)" \
      >"$dir/result"
  fi
  cat "$dir/result"
}
# Queue the tests of each build behind the build after it, so that tests start early and
# seldom wait for a build under way
export -f sources build_one run_one
export out limit root
rm -f "$out"/builds/*.done
awk 'FILENAME == ARGV[1] { build[++builds] = $0; next }
     { tests[$2] = tests[$2] "run_one " $0 "\n" }
     END {
       for (index_ = 1; index_ <= builds + 1; index_++) {
         if (index_ <= builds) print "build_one " build[index_]
         if (index_ > 1) {
           split(build[index_ - 1], words, " ")
           printf "%s", tests[words[1]]
         }
       }
     }' "$out/builds.txt" "$out/runs.txt" >"$out/queue.txt"
xargs -P "$jobs" -L 1 bash -c '"$@"' _ <"$out/queue.txt"

# Tally the tests and keep their times for the next run
failed=0
passed=0
while read -r name _; do
  [ -f "$out/tests/$name/took" ] && echo "$name $(cat "$out/tests/$name/took")"
done <"$out/runs.txt" >"$out/times.new"
mv "$out/times.new" "$out/times.txt"
while read -r name _; do
  case "$(cat "$out/tests/$name/result" 2>/dev/null)" in
    PASS*) passed=$((passed + 1)) ;;
    *)
      failed=$((failed + 1))
      echo "failed: $(cat "$out/tests/$name/result" 2>/dev/null || echo "$name: no result")"
      ;;
  esac
done <"$out/runs.txt"

# Estimate a run from scratch on more cores, counting a kept build at its last build time
while read -r key _; do
  cat "$out/builds/$key.cpu" 2>/dev/null
done <"$out/builds.txt" | awk '{ cpu += $1 + $2 } END { printf "%.0f\n", cpu }' >"$out/build_cpu"
cat "$out"/tests/*/cpu 2>/dev/null | awk -v builds="$(cat "$out/build_cpu")" '
  { cpu += $1 + $2 }
  END { printf "coverage: builds %.0f s and tests %.0f s of processor time, about %.0f s on 8 cores\n",
               builds, cpu, (builds + cpu) / 8 }'

# Merge the data, sum it per unit and annotate the RTL
echo "coverage: merging $(ls "$out/data" | wc -l) data files"
rm -f "$out/all.dat" "$out/met" "$out/verdict"
if ls "$out/data"/*.dat >/dev/null 2>&1; then
  verilator_coverage --write "$out/all.dat" "$out/data"/*.dat
  python3 dv/cover/coverage_summary.py "$out" "$goal" dv/cover/exclusions.tsv
  verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/rtl.dat" \
    >"$out/annotate.log" 2>&1 &&
    echo "coverage: annotated RTL in $out/annotated" ||
    echo "FAIL coverage: annotation, see $out/annotate.log"
  python3 dv/cover/cover_points.py "$out/all.dat" doc/verification.rst >"$out/cover_points.txt"
  points=$?
  cat "$out/cover_points.txt"
else
  points=1
fi

echo "coverage run took $((SECONDS - start))s"
echo "$passed passed, $failed failed"
if [ -s "$out/verdict" ]; then
  verdict=$(cat "$out/verdict")
  [ $points -ne 0 ] && verdict="$verdict, and cover points missed"
  [ $failed -ne 0 ] && verdict="$verdict, from a run in which $failed tests failed"
  echo "$verdict"
else
  echo "coverage: no figures, so the coverage target is not met"
fi
[ $failed -eq 0 ] && [ $points -eq 0 ] && [ "$(cat "$out/met" 2>/dev/null)" = 1 ]
