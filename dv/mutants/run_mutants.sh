#!/usr/bin/env bash
# Mutant runner
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
build=${BUILD_DIR:-build}
[[ $build == /* ]] || build=$root/$build
out=$build/mutants
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-1200}
seed=${MUTANT_SEED:-gairdner-obe}
units="common conflate csr far hazard ingress level ordtab recenter side snap"

# List candidate lines as FILE:LINE:KIND:TEXT
# A line is a candidate when it holds logic and its trimmed text occurs once in its file. It is
# control when it holds a condition (if, case, a case label, a loop, a ?: select, or a logical or
# relational operator) or assigns a signal named as a valid, ready, enable, state, select,
# request, grant or flag, and data otherwise.
candidates() {
  local files=()
  local unit
  for unit in $units; do
    files+=(rtl/"$unit"/*.sv)
  done
  (cd "$root" && LC_ALL=C awk '
    BEGIN {
      E = "([^A-Za-z_0-9]|$)"
      decl = "^(module|endmodule|interface|endinterface|package|endpackage|import|export|typedef|" \
             "localparam|parameter|input|output|inout|ref|logic|wire|reg|bit|byte|int|integer|" \
             "genvar|function|endfunction|task|endtask|generate|endgenerate|modport|struct|enum|" \
             "union|always_ff|always_comb|always_latch|initial|automatic|static)" E
      cond = "^((end[ \t]+)?else[ \t]+if|if|for|case|casez|casex|unique|unique0|priority|while)" E
      ctlname = "(valid|ready|vld|rdy|_en$|_en_|enable|state|sel|busy|full|empty|grant|gnt|req|" \
                "ack|hit|stall|park|push|pop|_we|_re$|start|done|pend|fire|take|hold|stale|live|" \
                "clear|flag)"
    }
    FNR == 1 { in_block = 0 }
    {
      line = $0
      sub(/\/\/.*$/, "", line)
      gsub(/^[ \t]+|[ \t]+$/, "", line)
      seen[FILENAME SUBSEP line]++
      if (in_block) { if (line ~ /\*\//) in_block = 0; next }
      if (line ~ /^\/\*/) { if (line !~ /\*\//) in_block = 1; next }
      if (line == "" || line ~ /^`/) next
      if (line ~ decl) next
      if (line ~ ("^(begin|end|endcase|join|else)" E) && line !~ /if[ \t]*\(/ && line !~ /=/) next
      if (line ~ /^(default[ \t]*:)?[ \t]*(begin)?$/) next
      if (line ~ /^[.)#(}{]/) next
      if (line ~ /^[0-9]*'"'"'?[hdbo]?[0-9A-Fa-f_]+[ \t]*,?$/) next
      if (line ~ /^[A-Za-z_][A-Za-z_0-9:]*[ \t]+(#[ \t]*\(|[A-Za-z_][A-Za-z_0-9]*[ \t]*\()/ \
          && line !~ cond && line !~ /^(return|assign)[ \t]/) next
      if (line ~ /^[A-Za-z_][A-Za-z_0-9:.]*([ \t]*\[[^]]*\])*[ \t]+[A-Za-z_][A-Za-z_0-9]*([ \t]*\[[^]]*\])*[ \t]*[;,]?$/ \
          && line !~ /^(return|assign)[ \t]/) next
      if (line ~ /^[A-Za-z_][A-Za-z_0-9]*[ \t]*,?$/) next
      if (line ~ /^[A-Z_0-9]+[ \t]*=[^;]*,?$/ && line !~ /;/) next

      kind = "data"
      body = line
      sub(/^assign[ \t]+/, "", body)
      lhs = ""
      rhs = body
      if (match(body, /^[A-Za-z_][A-Za-z_0-9.]*(\[[^]]*\])*(\.[A-Za-z_0-9]+(\[[^]]*\])*)*[ \t]*(<=|=)/)) {
        lhs = substr(body, 1, RLENGTH)
        sub(/[ \t]*(<=|=)$/, "", lhs)
        rhs = substr(body, RLENGTH + 1)
      }
      if (line ~ cond || line ~ /\?/) kind = "control"
      else if (lhs == "" && line ~ /^[A-Za-z_0-9'"'"'.{}, \[\]:-]+[ \t]*:[^:=]/ && line !~ /^[A-Za-z_0-9]+::/) kind = "control"
      else if (rhs ~ /&&|\|\||==|!=|<|>|!/) kind = "control"
      else if (lhs != "" && tolower(lhs) ~ ctlname) kind = "control"
      n++
      c_file[n] = FILENAME
      c_line[n] = FNR
      c_kind[n] = kind
      c_text[n] = line
      c_raw[n] = $0
    }
    END {
      for (i = 1; i <= n; i++) {
        if (seen[c_file[i] SUBSEP c_text[i]] == 1) {
          printf "%s:%d:%s:%s\n", c_file[i], c_line[i], c_kind[i], c_raw[i]
        }
      }
    }' "${files[@]}")
}

# Draw 15 lines of each kind with a fixed random source
draw() {
  local list kind
  list=$(candidates)
  echo "candidates: $(grep -c . <<<"$list") lines," \
    "$(grep -c '^[^:]*:[0-9]*:control:' <<<"$list") control and $(grep -c '^[^:]*:[0-9]*:data:' <<<"$list") data"
  for kind in control data; do
    echo "drawn $kind lines:"
    grep "^[^:]*:[0-9]*:$kind:" <<<"$list" | shuf -n 15 --random-source=<(yes "$seed")
  done
}

# Read the table: ID FILE OLD NEW KIND TEST [WAIVER]
rows() {
  grep -vE '^\s*(#|$)' "$table" | grep -v '^id	'
}

# Find a test line by name in the two lists
test_line() {
  grep -hE "^$1[[:space:]]" "$root/dv/tests/tests.list" "$root/dv/unit/units.list" | head -1
}

# Apply one mutant to a copy and run its test there
run_one() {
  local id=$1 file=$2 old=$3 new=$4 test=$5
  local dir="$out/$id"
  echo "start $id: $test on $file"
  rm -rf "$dir"
  mkdir -p "$dir/copy" "$dir/build"

  # Copy the sources, the register header and the test runner
  cp -r "$root/rtl" "$root/dv" "$root/include" "$root/tools" "$dir/copy/"
  local target="$dir/copy/$file"

  # Replace the old text, which must occur exactly once
  local count
  count=$(OLD=$old awk 'BEGIN { o = ENVIRON["OLD"] } { s = $0; while ((i = index(s, o)) > 0) { n++; s = substr(s, i + length(o)) } } END { print n + 0 }' "$target" 2>/dev/null)
  if [ ! -f "$target" ] || [ "$count" != 1 ]; then
    echo "ERROR $id: old text found ${count:-0} times in $file" | tee "$dir/result"
    return
  fi
  OLD=$old NEW=$new awk 'BEGIN { o = ENVIRON["OLD"]; r = ENVIRON["NEW"] }
    { i = index($0, o); if (i > 0) $0 = substr($0, 1, i - 1) r substr($0, i + length(o)); print }' \
    "$target" >"$target.new" && mv "$target.new" "$target"
  if cmp -s "$root/$file" "$target"; then
    echo "ERROR $id: the mutant leaves $file unchanged" | tee "$dir/result"
    return
  fi

  # Run the named test in the copy
  local line
  line=$(test_line "$test")
  if [ -z "$line" ]; then
    echo "ERROR $id: no test named $test" | tee "$dir/result"
    return
  fi
  if grep -qE "^- test \`\`$test\`\`" "$root/doc/known_issues.rst"; then
    echo "ERROR $id: $test is a known failure and cannot show a kill" | tee "$dir/result"
    return
  fi
  echo "$line" >"$dir/test.list"
  (cd "$dir/copy" && BUILD_DIR="$dir/build" JOBS=1 TEST_TIMEOUT=$limit \
    bash tools/run_tests.sh "$dir/test.list" /dev/null) >"$dir/runner.log" 2>&1
  local log="$dir/build/tests/$test/log"
  local result
  result=$(cat "$dir/build/tests/$test/result" 2>/dev/null || echo "FAIL $test: no result")

  # Sort the outcome: only a check, an assertion or the cycle watchdog kills
  # A build error never reaches the first time stamp, and a crash ends on a signal.
  local rc=0 reason
  [[ $result =~ exit\ ([0-9]+) ]] && rc=${BASH_REMATCH[1]}
  if [[ $result == PASS* ]]; then
    echo "SURVIVED $id ($test passed)" >"$dir/result"
  elif [[ $result == *"wall-clock limit"* ]]; then
    echo "UNDECIDED $id (time-out: $test hit the wall-clock limit of ${limit}s)" >"$dir/result"
  elif [ "$rc" -ge 128 ] || grep -qiE 'segmentation fault|core dumped|internal error|panic' "$log"; then
    echo "UNDECIDED $id (simulator crash, exit $rc)" >"$dir/result"
  elif grep -qE '^[^ ]+:[0-9]+: error:' "$log" && ! grep -q 'Time:' "$log"; then
    reason=$(grep -m1 -E '^[^ ]+:[0-9]+: error:' "$log" | sed 's/.*: error: //' | cut -c1-100)
    echo "UNDECIDED $id (build error: $reason)" >"$dir/result"
  elif grep -q 'ProcAssertFail' "$log"; then
    reason=$(grep -m1 -A1 'ProcAssertFail' "$log" | sed -n 's/.*Scope: //p' | head -1)
    echo "KILLED $id (assertion ${reason##*.})" >"$dir/result"
  elif grep -qiE '^(FAIL |FATAL: .*FAIL).*watchdog' "$log"; then
    echo "KILLED $id (cycle watchdog)" >"$dir/result"
  elif grep -qE '^(FAIL |FATAL: .*FAIL|ERROR: .*/dv/)' "$log"; then
    reason=$(grep -m1 -E '^(FAIL |ERROR: .*/dv/)' "$log" | sed 's/^ERROR: [^ ]*: //' | cut -c1-100)
    echo "KILLED $id (check: $reason)" >"$dir/result"
  else
    echo "UNDECIDED $id ($test ended without a verdict, exit $rc)" >"$dir/result"
  fi
  cat "$dir/result"
}
export -f run_one test_line
export out root limit

case "${1:-}" in
  --help | -h)
    echo "usage: run_mutants.sh [--draw | --list | ID...]"
    echo "  --draw  list the candidate lines and draw 15 control and 15 data lines from them"
    echo "  --list  print the mutants and their tests without running them"
    echo "  ID...   run only these mutants, or every one when none is named"
    exit 0
    ;;
  --draw)
    draw
    exit 0
    ;;
  --list)
    rows | cut -f1,2,5,6
    exit 0
    ;;
esac

# Choose the mutants to run
mkdir -p "$out"
if [ $# -gt 0 ]; then
  pattern=$(printf '%s\n' "$@" | sed 's/.*/^&\t/')
  selected=$(rows | grep -f <(echo "$pattern"))
else
  selected=$(rows)
fi
echo "mutants: $(grep -c . <<<"$selected") to run, $jobs at a time, results in $out"

# Run each mutant on its own copy
start=$SECONDS
while IFS=$'\t' read -r id file old new _kind test _waiver; do
  printf '%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$old" "$new" "$test"
done <<<"$selected" | xargs -0 -n 5 -P "$jobs" bash -c 'run_one "$@"' _

# Tally, with waivers taken from the table
killed=0
survived=0
undecided=0
waived=0
echo "mutant results:"
while IFS=$'\t' read -r id file _old _new kind test waiver; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo "UNDECIDED $id (no result)")
  echo "  $kind $file: $result"
  case "$result" in
    KILLED*) killed=$((killed + 1)) ;;
    SURVIVED*)
      survived=$((survived + 1))
      if [ -n "${waiver:-}" ]; then
        waived=$((waived + 1))
        echo "    waived: $waiver"
      fi
      ;;
    *) undecided=$((undecided + 1)) ;;
  esac
done <<<"$selected"
echo "run time: $((SECONDS - start)) s"
echo "$killed killed, $survived survived, $undecided not decided"
[ $undecided -eq 0 ] && [ $survived -eq $waived ] && [ $waived -le 2 ]
