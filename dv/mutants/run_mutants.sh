#!/usr/bin/env bash
# Mutant runner
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
build=${BUILD_DIR:-build}
[[ $build == /* ]] || build=$root/$build
out=$build/mutants
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-600}
seed=${MUTANT_SEED:-gairdner-obe}
units="common conflate csr far hazard ingress level ordtab recenter side snap"
mutant_count=30
control_count=15

# List candidate lines as FILE:LINE:KIND:TEXT, from every unit file or from the files named
# A line is a candidate when it holds logic and its trimmed text occurs once in its file. It is
# control when it holds a condition (if, case, a case label, a loop, a ?: select, or a logical or
# relational operator) or assigns a signal named as a valid, ready, enable, state, select,
# request, grant or flag, and data otherwise.
candidates() {
  local files=("$@")
  local unit
  if [ ${#files[@]} -eq 0 ]; then
    for unit in $units; do
      files+=(rtl/"$unit"/*.sv)
    done
  fi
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

# Read the table: ID FILE OLD NEW KIND TEST DRAWN [WAIVER]
rows() {
  grep -vE '^\s*(#|$)' "$table" | grep -v '^id	'
}

# Count the places where a text occurs in a file
count_text() {
  OLD=$2 awk 'BEGIN { o = ENVIRON["OLD"] }
    { s = $0; while ((i = index(s, o)) > 0) { n++; s = substr(s, i + length(o)) } }
    END { print n + 0 }' "$1" 2>/dev/null || echo 0
}

# Find a test line by name in the two lists
test_line() {
  grep -hE "^$1[[:space:]]" "$root/dv/tests/tests.list" "$root/dv/unit/units.list"
}

# Write a fault into a line, by the first rule that changes it
# Control lines get a flipped compare, logic operator, condition or bit, data lines a flipped
# bit, fill or arithmetic operator. Either kind falls back to a negated select condition and
# then to an inverted right-hand side.
fault_for() {
  local kind=$1 raw=$2 index new
  local control_from=(" == " " != " " && " " || " "if (!" "if (" " < " " > " "1'b1" "1'b0")
  local control_to=(" != " " == " " || " " && " "if (" "if (!" " <= " " >= " "1'b0" "1'b1")
  local data_from=("1'b1" "1'b0" " + " " - " " ^ " " | " " & " "'0;" "'1;")
  local data_to=("1'b0" "1'b1" " - " " + " " | " " & " " | " "'1;" "'0;")
  local -n from=${kind}_from to=${kind}_to
  for index in "${!from[@]}"; do
    new=${raw/"${from[$index]}"/"${to[$index]}"}
    if [ "$new" != "$raw" ]; then
      echo "$new"
      return 0
    fi
  done
  if [[ $raw =~ ^(.*[^=!<>](<=|=)[[:space:]]*)([^?=]*[^?[:space:]])[[:space:]]*\?(.*)$ ]]; then
    echo "${BASH_REMATCH[1]}!(${BASH_REMATCH[3]}) ?${BASH_REMATCH[4]}"
    return 0
  fi
  if [[ $raw =~ ^(.*[^=!<>](<=|=))[[:space:]]*([^;]+)\;(.*)$ ]]; then
    if [ "$kind" = control ]; then
      echo "${BASH_REMATCH[1]} !(${BASH_REMATCH[3]});${BASH_REMATCH[4]}"
    else
      echo "${BASH_REMATCH[1]} ~(${BASH_REMATCH[3]});${BASH_REMATCH[4]}"
    fi
    return 0
  fi
  return 1
}

# Replace mutants whose old text no longer occurs exactly once
# A mutant whose text only changed its spacing keeps its line. Any other is drawn again among
# the candidates of its file and kind, or of its unit folder once the file is gone, leaving out
# lines that hold another mutant. The candidates are shuffled with the draw's random source and
# the first line that a fault rule can change, and whose text occurs once, is taken.
redraw() {
  local write=0 head id file old new kind test drawn waiver path squeezed hits line raw
  local list picked place unit_files taken_here=()
  if [ "${1:-}" = --write ]; then
    write=1
    shift
  fi
  head=$(git -C "$root" rev-parse --short HEAD)
  if [ -n "$(git -C "$root" status --porcelain -- rtl)" ]; then
    echo "ERROR: rtl/ has changes that are not committed, so no commit names the lines drawn"
    return 1
  fi
  for id in "$@"; do
    IFS=$'\t' read -r _ file old new kind test drawn waiver < <(rows | grep -P "^$id\t")
    if [ -z "${file:-}" ]; then
      echo "ERROR $id: not in the table"
      return 1
    fi
    path=$root/$file
    if [ -f "$path" ] && [ "$(count_text "$path" "$old")" = 1 ]; then
      echo "$id: the old text is still in $file, nothing to do"
      continue
    fi

    # Keep the line if only its spacing changed
    picked=""
    if [ -f "$path" ]; then
      squeezed=$(tr -s ' \t' ' ' <<<"$old" | sed 's/^ //; s/ $//')
      hits=$(tr -s ' \t' ' ' <"$path" | grep -cF -- "$squeezed")
      if [ "$hits" = 1 ]; then
        line=$(tr -s ' \t' ' ' <"$path" | grep -nF -- "$squeezed" | cut -d: -f1)
        raw=$(sed -n "${line}p" "$path")
        new=$(sed 's/^[ \t]*//' <<<"$raw" | tr -s ' \t' ' ' | SQ=$squeezed NQ=$(tr -s ' \t' ' ' <<<"$new" | sed 's/^ //; s/ $//') \
          awk '{ i = index($0, ENVIRON["SQ"]); print substr($0, 1, i - 1) ENVIRON["NQ"] substr($0, i + length(ENVIRON["SQ"])) }')
        new="$(sed 's/[^ \t].*//' <<<"$raw")$new"
        old=$raw
        picked="respaced"
      fi
    fi

    # Draw a line again in the same file, or in the same unit folder
    if [ -z "$picked" ]; then
      for place in file unit; do
        if [ $place = file ]; then
          [ -f "$path" ] || continue
          list=$(candidates "$file")
        else
          mapfile -t unit_files < <(cd "$root" && ls "$(dirname "$file")"/*.sv)
          list=$(candidates "${unit_files[@]}")
        fi
        while IFS= read -r line; do
          raw=${line#*:*:*:}
          local target=${line%%:*}
          rows | cut -f2,3 | while IFS=$'\t' read -r other_file other_old; do
            [ "$other_file" = "$target" ] && [[ $raw == *"$other_old"* ]] && echo taken
          done | grep -q taken && continue
          printf '%s\n' "${taken_here[@]}" | grep -qxF -- "$target:$raw" && continue
          [ "$(count_text "$root/$target" "$raw")" = 1 ] || continue
          new=$(fault_for "$kind" "$raw") || continue
          old=$raw
          file=$target
          picked="drawn"
          break
        done < <(grep "^[^:]*:[0-9]*:$kind:" <<<"$list" | shuf --random-source=<(yes "$seed"))
        [ -n "$picked" ] && break
      done
    fi
    if [ -z "$picked" ]; then
      echo "ERROR $id: no $kind line left to draw in $(dirname "$file")"
      return 1
    fi

    taken_here+=("$file:$old")

    # Print the new row, and write it into the table when asked
    if [ "$picked" = drawn ]; then
      test=-
      waiver=""
    fi
    printf '%s: %s on %s, test %s\n' "$id" "$picked" "$head" "$test"
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$old" "$new" "$kind" "$test" "$head" "$waiver"
    if [ $write = 1 ]; then
      ROW=$(printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s' "$id" "$file" "$old" "$new" "$kind" "$test" "$head" "$waiver") \
        ID=$id awk -F'\t' '$1 == ENVIRON["ID"] { print ENVIRON["ROW"]; next } { print }' "$table" >"$table.new" \
        && mv "$table.new" "$table"
    fi
  done
}

# Apply one mutant to a copy and check that it changed exactly one place
apply_mutant() {
  local dir=$1 file=$2 old=$3 new=$4
  rm -rf "$dir"
  mkdir -p "$dir/copy" "$dir/build"
  cp -r "$root/rtl" "$root/dv" "$root/include" "$root/tools" "$dir/copy/"
  local target="$dir/copy/$file"
  if [ ! -f "$target" ]; then
    echo "no file $file"
    return 1
  fi
  local count
  count=$(count_text "$target" "$old")
  if [ "$count" != 1 ]; then
    echo "old text found $count times in $file"
    return 1
  fi
  OLD=$old NEW=$new awk 'BEGIN { o = ENVIRON["OLD"]; r = ENVIRON["NEW"] }
    { i = index($0, o); if (i > 0) $0 = substr($0, 1, i - 1) r substr($0, i + length(o)); print }' \
    "$target" >"$target.new" && mv "$target.new" "$target"
  if cmp -s "$root/$file" "$target"; then
    echo "the mutant leaves $file unchanged"
    return 1
  fi
}

# Run one test line in a tree and print its verdict
# Only a check, an assertion or the cycle watchdog kills. A wall-clock time-out, a build error,
# a crash or a run that ends without a verdict is an error.
run_test() {
  local tree=$1 dir=$2 test=$3 line result rc=0 verdict
  line=$(test_line "$test")
  if [ "$(grep -c . <<<"$line")" != 1 ]; then
    echo "ERROR (test $test is named $(grep -c . <<<"$line") times in the test lists)"
    return
  fi
  if grep -qE "^- test \`\`$test\`\`" "$root/doc/known_issues.rst"; then
    echo "ERROR ($test is a known failure and cannot show a kill)"
    return
  fi
  echo "$line" >"$dir/test.list"
  (cd "$tree" && BUILD_DIR="$dir/build" JOBS=1 TEST_TIMEOUT=$limit \
    bash tools/run_tests.sh "$dir/test.list" /dev/null) >"$dir/runner.log" 2>&1
  result=$(cat "$dir/build/tests/$test/result" 2>/dev/null || echo "FAIL $test: no result")
  [[ $result =~ exit\ ([0-9]+) ]] && rc=${BASH_REMATCH[1]}
  if [[ $result == PASS* ]]; then
    echo "PASS ($test passed)"
  elif [[ $result == *"wall-clock limit"* ]]; then
    echo "ERROR (time-out: $test hit the wall-clock limit of ${limit}s)"
  else
    verdict=$(bash "$root/tools/sim_verdict.sh" "$dir/build/tests/$test/log" "$rc")
    case "$verdict" in
      assertion* | watchdog* | check*) echo "FAIL ($verdict)" ;;
      *) echo "ERROR ($test: $verdict)" ;;
    esac
  fi
}

# Prove a mutant equivalent with eqy, from a config whose @GOLD@ and @GATE@ name the two trees
run_proof() {
  local dir=$1 config=$2
  if ! command -v eqy >/dev/null; then
    echo "ERROR (eqy is not installed)"
    return
  fi
  sed -e "s#@GOLD@#$root#g" -e "s#@GATE@#$dir/copy#g" "$root/dv/mutants/$config" >"$dir/proof.eqy"
  (cd "$dir" && eqy -f -j 1 -d proof proof.eqy) >"$dir/proof.log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && [ -f "$dir/proof/PASS" ]; then
    echo "EQUIVALENT (eqy proved $config)"
  elif [ -f "$dir/proof/FAIL" ]; then
    echo "SURVIVED (eqy did not prove $config)"
  else
    echo "ERROR (eqy ended with exit $rc on $config)"
  fi
}

# Run the test of a mutant, or its proof, in a copy
run_one() {
  local id=$1 file=$2 old=$3 new=$4 test=$5 dir=$6
  local start=$SECONDS verdict why
  echo "start $id: $test on $file"
  if why=$(apply_mutant "$dir" "$file" "$old" "$new"); then
    case "$test" in
      eqy:*) verdict=$(run_proof "$dir" "${test#eqy:}") ;;
      -) verdict="ERROR (no test chosen)" ;;
      *)
        verdict=$(run_test "$dir/copy" "$dir" "$test")
        verdict=${verdict/#PASS/SURVIVED}
        verdict=${verdict/#FAIL/KILLED}
        ;;
    esac
  else
    verdict="ERROR ($why)"
  fi
  echo "${verdict%% *} $id $((SECONDS - start)) ${verdict#* }" | tee "$dir/result"
}

# Run a test on the sources as they are, which it must pass
run_base() {
  local test=$1 dir=$out/base/$1 start=$SECONDS verdict
  rm -rf "$dir"
  mkdir -p "$dir"
  verdict=$(run_test "$root" "$dir" "$test")
  echo "${verdict%% *} base-$test $((SECONDS - start)) ${verdict#* }" | tee "$dir/result"
}

# Run a job line: base TEST, or ID FILE OLD NEW TEST DIR
run_job() {
  if [ "$1" = base ]; then
    run_base "$2"
  else
    run_one "$@"
  fi
}
export -f run_job run_one run_base run_test run_proof apply_mutant count_text test_line
export out root limit

# Feed job lines to the pool, NUL separated, six fields each
run_pool() {
  xargs -0 -n 6 -P "$jobs" bash -c 'run_job "$@"' _
}

case "${1:-}" in
  --help | -h)
    echo "usage: run_mutants.sh [--draw | --list | --redraw [--write] ID... | --try ID TEST... | ID...]"
    echo "  --draw    list the candidate lines and draw 15 control and 15 data lines from them"
    echo "  --list    print the mutants and their tests without running them"
    echo "  --redraw  replace mutants whose old text is gone, and with --write update the table"
    echo "  --try     run one mutant against each test named and show the fastest kill"
    echo "  ID...     run only these mutants, or every one when none is named"
    exit 0
    ;;
  --draw)
    draw
    exit 0
    ;;
  --list)
    rows | cut -f1,2,5,6,7
    exit 0
    ;;
  --redraw)
    shift
    redraw "$@"
    exit $?
    ;;
  --try)
    shift
    id=$1
    shift
    IFS=$'\t' read -r _ file old new _ _ < <(rows | grep -P "^$id\t")
    mkdir -p "$out/try/$id"
    echo "trying $id on $# tests, $jobs at a time"
    for test in "$@"; do
      printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$old" "$new" "$test" "$out/try/$id/$test"
    done | run_pool | grep --line-buffered -v "^start"
    echo "results of $id:"
    for test in "$@"; do
      echo "  $test: $(cat "$out/try/$id/$test/result" 2>/dev/null || echo "ERROR $id 0 (no result)")"
    done
    fastest=$(for test in "$@"; do
      echo "$test $(cat "$out/try/$id/$test/result" 2>/dev/null)"
    done | awk '$2 == "KILLED"' | sort -k4,4n -s | head -1)
    echo "fastest kill of $id: ${fastest:-none}"
    exit 0
    ;;
esac

# Check the table before running it
ids=$(rows | cut -f1)
if [ -n "$(sort <<<"$ids" | uniq -d)" ]; then
  echo "FAIL mutants: the table repeats $(sort <<<"$ids" | uniq -d | tr '\n' ' ')"
  exit 1
fi
if [ $# -gt 0 ]; then
  pattern=$(printf '%s\n' "$@" | sed 's/.*/^&\t/')
  selected=$(rows | grep -f <(echo "$pattern"))
else
  selected=$(rows)
  total=$(grep -c . <<<"$selected")
  control=$(cut -f5 <<<"$selected" | grep -c '^control$')
  if [ "$total" != $mutant_count ] || [ "$control" != $control_count ]; then
    echo "FAIL mutants: the table holds $total mutants with $control control, not $mutant_count with $control_count"
    exit 1
  fi
fi
mkdir -p "$out"
tests=$(cut -f6 <<<"$selected" | grep -v -e '^eqy:' -e '^-$' | sort -u)
echo "mutants: $(grep -c . <<<"$selected") to run after $(grep -c . <<<"$tests") clean runs of their tests," \
  "$jobs at a time, results in $out"

# Run each test on the clean sources and each mutant on its own copy, in one pool
# The proofs take longest, so they start first, then the clean runs and the mutants' tests.
start=$SECONDS
{
  while IFS=$'\t' read -r id file old new _kind test _drawn _waiver; do
    [[ $test == eqy:* ]] && printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$old" "$new" "$test" "$out/$id"
  done <<<"$selected"
  for test in $tests; do
    printf 'base\0%s\0\0\0\0\0' "$test"
  done
  while IFS=$'\t' read -r id file old new _kind test _drawn _waiver; do
    [[ $test == eqy:* ]] || printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$old" "$new" "$test" "$out/$id"
  done <<<"$selected"
} | run_pool | grep --line-buffered -v "^start"
took=$((SECONDS - start))

# Tally, with the clean runs and the waivers of the table
killed=0
equivalent=0
survived=0
waived=0
errors=0
echo "mutant results:"
while IFS=$'\t' read -r id file _old _new kind test _drawn waiver; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo "ERROR $id 0 (no result)")
  base=$(cat "$out/base/$test/result" 2>/dev/null || echo "PASS")
  if [[ $result == KILLED* ]] && [[ $base != PASS* ]]; then
    result="ERROR $id 0 (the test fails without the mutant: ${base#* * * })"
  fi
  echo "  $kind $file: $result"
  case "$result" in
    KILLED*) killed=$((killed + 1)) ;;
    EQUIVALENT*) equivalent=$((equivalent + 1)) ;;
    SURVIVED*)
      survived=$((survived + 1))
      if [ -n "${waiver:-}" ]; then
        waived=$((waived + 1))
        echo "    waived: $waiver"
      fi
      ;;
    *) errors=$((errors + 1)) ;;
  esac
done <<<"$selected"
for test in $tests; do
  base=$(cat "$out/base/$test/result" 2>/dev/null || echo "ERROR base-$test 0 (no result)")
  if [[ $base != PASS* ]]; then
    echo "  clean run: $base"
    errors=$((errors + 1))
  fi
done
echo "run time: $took s with $jobs jobs"
echo "summary: $killed killed, $equivalent equivalent, $survived survived ($waived waived), $errors errors"
[ $errors -eq 0 ] && [ $survived -eq $waived ] && [ $waived -le 2 ]
