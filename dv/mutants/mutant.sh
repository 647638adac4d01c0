#!/usr/bin/env bash
# Mutant row runner
set -u

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
root=$(pwd)
out=${BUILD_DIR:-build}/mutants
[[ $out == /* ]] || out=$root/$out

# Run one test line in a copy, printing pass, kill REASON or error REASON
# Only a check, an assertion or the cycle watchdog kills. A build error, a crash, a log with no
# verdict and the wall-clock limit are errors.
run_test() {
  local dir=$1 test=$2 result verdict
  grep -hE "^$test[[:space:]]" dv/unit/units.list dv/tests/tests.list >"$dir/test.list"
  [ "$(grep -c . "$dir/test.list")" = 1 ] || { echo "error $test is not named once in the test lists"; return; }
  (cd "$dir/copy" && BUILD_DIR=$dir/build JOBS=1 TEST_TIMEOUT=${MUTANT_TEST_TIMEOUT:-600} \
    bash tools/run_tests.sh "$dir/test.list" /dev/null) >"$dir/runner.log" 2>&1
  result=$(cat "$dir/build/tests/$test/result" 2>/dev/null || echo "FAIL no result")
  case $result in
    PASS*) echo "pass" ;;
    *wall-clock*) echo "error ${result#*: }" ;;
    *)
      verdict=$(bash tools/sim_verdict.sh "$dir/build/tests/$test/log" "$(sed -n 's/.*: exit \([0-9]*\),.*/\1/p' <<<"$result")")
      case $verdict in
        assertion* | watchdog* | check*) echo "kill $verdict" ;;
        *) echo "error $verdict" ;;
      esac
      ;;
  esac
}

# Apply a row to its copy, then prove it or run its test, which must pass without it
run_row() {
  local dir=$out/$1 file old new test waiver verdict rc
  IFS=$'\t' read -r _ file old new _ test _ waiver < <(awk -F'\t' -v id="$1" '$1 == id' "$table")
  count=$(grep -oF -e "$old" "$dir/copy/$file" 2>/dev/null | wc -l)
  [ "$count" = 1 ] || { echo "ERROR the old text occurs $count times in $file"; return; }
  OLD=$old NEW=$new awk 'BEGIN { o = ENVIRON["OLD"]; r = ENVIRON["NEW"] }
    { i = index($0, o); if (i > 0) $0 = substr($0, 1, i - 1) r substr($0, i + length(o)); print }' \
    "$file" >"$dir/copy/$file"
  cmp -s "$file" "$dir/copy/$file" && { echo "ERROR the new text leaves $file unchanged"; return; }
  verible-verilog-format --flagfile=verible.flags --verify "$dir/copy/$file" >/dev/null 2>&1 \
    || { echo "ERROR the new text is not a formatted line"; return; }

  # Prove the gold sources and the mutated copy equivalent
  if [[ $test == eqy:* ]]; then
    [ -f "dv/mutants/${test#eqy:}" ] || { echo "ERROR no configuration ${test#eqy:}"; return; }
    sed -e "s#@GOLD@#$root#g" -e "s#@GATE@#$dir/copy#g" "dv/mutants/${test#eqy:}" >"$dir/proof.eqy"
    (cd "$dir" && timeout "${MUTANT_PROOF_TIMEOUT:-1200}" eqy -f -j 1 -d proof proof.eqy) >"$dir/proof.log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && [ -f "$dir/proof/PASS" ]; then
      echo "EQUIVALENT eqy proved ${test#eqy:}"
    elif [ -f "$dir/proof/FAIL" ]; then
      echo "SURVIVED eqy found a difference with ${test#eqy:}"
    else
      echo "ERROR eqy gave no verdict (exit $rc, 124 is the wall-clock limit)"
    fi
    return
  fi

  # Run the test
  verdict=$(cat "$out/base/$test/verdict" 2>/dev/null || echo "error no clean run")
  [ "$verdict" = pass ] || { echo "ERROR $test does not pass without the mutant ($verdict)"; return; }
  verdict=$(run_test "$dir" "$test")
  case $verdict in
    pass) [ -n "$waiver" ] && echo "WAIVED $test passes: $waiver" || echo "SURVIVED $test passes" ;;
    kill*) echo "KILLED $test: ${verdict#kill }" ;;
    *) echo "ERROR $test: ${verdict#error }" ;;
  esac
}

# Count the verdicts of the rows named, per unit and in all
tally() {
  for id in "$@"; do
    unit=$(awk -F'\t' -v id="$id" '$1 == id { split($2, p, "/"); print p[2] }' "$table")
    echo "$unit $(cat "$out/$id/result" 2>/dev/null || echo "ERROR $id no result")"
  done | sort -s -k1,1 | awk -v waivers="$(awk -F'\t' '$1 ~ /^m[0-9]+$/ && $8 != ""' "$table" | grep -c .)" '
    / no result$/ { print $2, $3, "no result" }
    !($1 in count) { units[++nu] = $1 }
    { count[$1]++; seen[$1, $2]++; total[$2]++ }
    END {
      n = split("KILLED killed EQUIVALENT equivalent WAIVED waived SURVIVED survived ERROR errors", k)
      if (waivers > 2) { print "ERROR the table waives " waivers " mutants, more than two"; total["ERROR"]++ }
      for (u = 1; u <= nu; u++) {
        line = "unit " units[u] ":"
        for (i = 1; i < n; i += 2) line = line sprintf(" %d %s%s", seen[units[u], k[i]], k[i + 1], i < n - 1 ? "," : "")
        print line
      }
      line = "mutants:"
      for (i = 1; i < n; i += 2) line = line sprintf(" %d %s%s", total[k[i]], k[i + 1], i < n - 1 ? "," : "")
      print line
      exit (total["SURVIVED"] + total["ERROR"] > 0)
    }'
}

start=$SECONDS
case ${1:-} in
  base)
    mkdir -p "$out/base/$2"
    rm -rf "$out/base/$2/copy" && mkdir "$out/base/$2/copy" && cp -r rtl dv include tools "$out/base/$2/copy/"
    run_test "$out/base/$2" "$2" >"$out/base/$2/verdict"
    echo "BASE $2 $(cat "$out/base/$2/verdict") ($((SECONDS - start)) s)"
    ;;
  row)
    mkdir -p "$out/$2"
    rm -rf "$out/$2/copy" && mkdir "$out/$2/copy" && cp -r rtl dv include tools "$out/$2/copy/"
    verdict=$(run_row "$2")
    echo "${verdict%% *} $2 $((SECONDS - start))s ${verdict#* }" | tee "$out/$2/result"
    ;;
  tally)
    shift
    tally "$@"
    ;;
  *)
    echo "usage: mutant.sh base TEST | row ID | tally ID..."
    exit 2
    ;;
esac
