#!/usr/bin/env bash
# Test runner for the simulator
set -u

list=${1:-dv/tests/tests.list}
known=${2:-doc/known_issues.rst}
out=${BUILD_DIR:-build}/tests
builds=${BUILD_DIR:-build}/sim
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-1200}
build_limit=${BUILD_TIMEOUT:-600}
mode=${SIM_BUILD:-each}
root=$(pwd)
[[ $builds == /* ]] || builds=$root/$builds
mkdir -p "$out"

# Lint classes that the compiled benches leave as warnings. FUNCTIMECTL: the unit benches call
# a fail task, which holds no timing control, from functions. IMPURE: the far unit bench's tasks
# with ref arguments write module variables.
VERILATE_OPTS=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-FUNCTIMECTL -Wno-IMPURE)

# Name the build of a test line from its file list, top, defines and C files. A line with
# rinit has no build, because its random two-state start is an option of the compile. A line
# with alone has none either, so that it keeps the random stream of poppy sim, in which the
# failure it was written for was found.
build_key() {
  local flist=$2 top=$3 word key
  shift 4
  key="${flist%.f} $top"
  for word in "$@"; do
    case "$word" in
      rinit | rinit=* | alone) echo "-"; return ;;
      -D* | -G*) key="$key $word" ;;
      *.c) word=${word##*/} key="$key ${word%.c}" ;;
    esac
  done
  echo "$key" | sed -E 's#^dv/(unit/)?##; s#/files##; s# -[DG]# #g; s#[^A-Za-z0-9]+#_#g; s#_$##'
}

# Compile one build: KEY FILELIST TOP [-DNAME|-GNAME=V|file.c]...
build_one() {
  local key=$1 flist=$2 top=$3 args=() extra
  shift 3
  local dir="$builds/$key"
  rm -rf "$dir"
  mkdir -p "$dir"
  local start=$SECONDS object

  # Compile C files as C, since the simulator's own make compiles a .c file as C++
  for extra in "$@"; do
    case "$extra" in
      *.c)
        object=$dir/$(basename "${extra%.c}").o
        cc -O2 -c -o "$object" "$root/$extra" >>"$dir/log" 2>&1 || {
          echo "FAIL build $key: cc $extra, $(grep -m1 error: "$dir/log" | cut -c1-120)" | tee "$dir/failed"
          return
        }
        args+=("$object")
        ;;
      *) args+=("$extra") ;;
    esac
  done

  ( cd "$dir" && timeout "$build_limit" poppy verilate "${VERILATE_OPTS[@]}" -F "$root/$flist" \
      --top-module "$top" "${args[@]}" -Mdir obj -o Vsim ) >>"$dir/log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && [ -x "$dir/obj/Vsim" ]; then
    echo "built $key ($((SECONDS - start))s)"
  else
    echo "FAIL build $key: exit $rc, $(grep -m1 -E '%Error|error:' "$dir/log" | cut -c1-160)" | tee "$dir/failed"
  fi
}

# Run one test line: NAME FILELIST TOP SEED [+plusarg|file.c|-DNAME|-GNAME=V|rinit|rinit=MODULE|alone]...
run_one() {
  local name=$1 flist=$2 top=$3 seed=$4
  local key=-
  [ "$mode" = once ] && key=$(build_key "$@")
  shift 4
  local dir="$out/$name" args=() plusargs=() extra
  mkdir -p "$dir"
  for extra in "$@"; do
    case "$extra" in
      rinit) args+=("--two-state=random:$seed" "--two-state-module" "gob_top") ;;
      rinit=*) args+=("--two-state=random:$seed" "--two-state-module" "${extra#rinit=}") ;;
      alone) ;;
      *.c) args+=("$root/$extra") ;;
      +*) args+=("$extra") plusargs+=("$extra") ;;
      *) args+=("$extra") ;;
    esac
  done
  local start=$SECONDS rc

  # Run on the build's binary, or compile and run at once
  if [ "$key" != - ]; then
    if [ -f "$builds/$key/failed" ] || [ ! -x "$builds/$key/obj/Vsim" ]; then
      echo "FAIL $name: build $key failed" | tee "$dir/result"
      return
    fi
    ( cd "$dir" && timeout "$limit" "$builds/$key/obj/Vsim" "+verilator+seed+$seed" \
        "${plusargs[@]}" ) >"$dir/log" 2>&1
    rc=$?
  else
    ( cd "$dir" && timeout "$limit" poppy sim -F "$root/$flist" --top "$top" --seed "$seed" \
        "${args[@]}" ) >"$dir/log" 2>&1
    rc=$?
  fi
  local took=$((SECONDS - start))
  if [ $rc -eq 0 ] && grep -q "^PASS" "$dir/log"; then
    echo "PASS $name (${took}s)" >"$dir/result"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $name: wall-clock limit of ${limit}s" >"$dir/result"
  else
    # Skip the binary's own note on assertions, which names an error callback
    echo "FAIL $name: exit $rc, $(grep -v '^assertions:' "$dir/log" | grep -m1 -E '^(FAIL|%?Error|.*[Ee]rror)' | cut -c1-160)" >"$dir/result"
  fi
  cat "$dir/result"
}
export -f build_key build_one run_one
export out builds root limit build_limit mode VERILATE_OPTS_TEXT="${VERILATE_OPTS[*]}"

# Compile each build once, one job a build
if [ "$mode" = once ]; then
  mkdir -p "$builds"
  grep -vE '^\s*(#|$)' "$list" | while read -r name flist top seed rest; do
    # shellcheck disable=SC2086
    key=$(build_key "$name" "$flist" "$top" "$seed" $rest)
    [ "$key" = - ] && continue
    words=""
    for word in $rest; do
      case "$word" in -D* | -G* | *.c) words="$words $word" ;; esac
    done
    echo "$key $flist $top$words"
  done | sort -u -k1,1 >"$builds/builds.list"
  echo "builds: $(grep -c . "$builds/builds.list") to compile for $(grep -cvE '^\s*(#|$)' "$list") tests"
  xargs -P "$jobs" -L 1 bash -c 'read -ra VERILATE_OPTS <<<"$VERILATE_OPTS_TEXT"; build_one "$@"' _ \
    <"$builds/builds.list"
fi

grep -vE '^\s*(#|$)' "$list" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

# Print the first failure of a test: the first line of its log that reports an error, with the
# location line that follows the simulator's assertion messages, or its result when the log has
# no such line
first_failure() {
  local name=$1 result=$2 text=
  [ -f "$out/$name/log" ] && text=$(awk '
    found { if (/^[ \t]/) { sub(/^[ \t]+/, ""); line = line " " $0 } ; exit }
    /^(\[[0-9]+\] )?(ERROR|FAIL|FATAL|%Error|%Fatal)/ { line = $0; found = 1 }
    END { if (found) print line }' "$out/$name/log")
  echo "${text:-$result}"
}

# Read the known-issues list. An entry names its test and the text that its first failure
# must contain: - test ``NAME`` fails ``TEXT``: reason
declare -A known_text
passed=0
failed=0
known_failing=0
if [ -r "$known" ]; then
  while IFS= read -r line; do
    if [[ $line =~ ^-\ test\ \`\`([^\`]+)\`\`\ fails\ \`\`([^\`]+)\`\`: ]]; then
      known_text[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
    else
      failed=$((failed + 1))
      echo "FAIL known-issues list: no failure named in: $line"
    fi
  done < <(grep -E '^- test ' "$known")
else
  failed=$((failed + 1))
  echo "FAIL known-issues list: cannot read $known"
fi

# Tally, with a failure excused only where it is the one that the list names
while read -r name _; do
  result=$(cat "$out/$name/result" 2>/dev/null || echo "FAIL $name: no result")
  text=${known_text[$name]:-}
  case "$result" in
    PASS*)
      passed=$((passed + 1))
      [ -n "$text" ] && echo "note: $name passes but is listed as a known issue"
      ;;
    *)
      first=$(first_failure "$name" "$result")
      echo "$first" >"$out/$name/first_failure" 2>/dev/null
      if [ -n "$text" ] && [[ $first == *"$text"* ]]; then
        known_failing=$((known_failing + 1))
        echo "known failing: $name fails $text"
      else
        failed=$((failed + 1))
        echo "$result"
        [ -n "$text" ] && echo "  listed as failing with $text, but failed first with: ${first:0:200}"
      fi
      ;;
  esac
done < <(grep -vE '^\s*(#|$)' "$list")
echo "known failing tests, not counted: $known_failing"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
