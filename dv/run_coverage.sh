#!/usr/bin/env bash
# Line and branch coverage run in Verilator
set -u

known=${KNOWN:-doc/known_issues.rst}
out=${BUILD_DIR:-build}/coverage
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-1200}
goal=${COVER_GOAL:-90}
root=$(pwd)
lists=("$@")
[ ${#lists[@]} -eq 0 ] && lists=(dv/unit/units.list dv/tests/tests.list)
rm -rf "$out/data" "$out/tests" "$out/annotated"
mkdir -p "$out/builds" "$out/tests" "$out/data"
out=$(cd "$out" && pwd)
start=$SECONDS

# Split each test line into its build and its run, leaving out the known failures
: >"$out/runs.txt"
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
  echo "$key $flist $top$build" >>"$out/builds.new"
  echo "$name $key $seed$run" >>"$out/runs.txt"
done
sort -u "$out/builds.new" >"$out/builds.txt"
rm -f "$out/builds.new"
echo "coverage: $(wc -l <"$out/runs.txt") tests in $(wc -l <"$out/builds.txt") builds," \
  "$(wc -l <"$out/skipped.txt") known failures left out"

# Build one configuration with line, branch and user coverage
build_one() {
  local key=$1 flist=$2 top=$3
  shift 3
  local dir="$out/builds/$key" begin=$SECONDS args=() word

  # Keep a build whose binary is newer than every source
  if [ -x "$dir/V$key" ] && [ -z "$(find rtl dv include -newer "$dir/V$key" -type f \
    \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.c' -o -name '*.h' \) | head -1)" ]; then
    echo "kept $key"
    return
  fi
  rm -f "$dir/V$key" "$out/builds/$key.log"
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
  verilator --binary --timing --assert --coverage-line --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style -Wno-FUNCTIMECTL -Wno-IMPURE -j 1 \
    -F "$flist" --top-module "$top" "${args[@]}" -Mdir "$dir" -o "V$key" >>"$out/builds/$key.log" 2>&1
  if [ -x "$dir/V$key" ]; then
    echo "built $key ($((SECONDS - begin))s)"
  else
    echo "FAIL build $key: $(grep -m1 -E '%Error|error:' "$out/builds/$key.log" | cut -c1-200)"
  fi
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
  if [ ! -x "$binary" ]; then
    echo "FAIL $name: build $key failed" | tee "$dir/result"
    return
  fi
  local begin=$SECONDS
  (cd "$dir" && timeout "$limit" "$binary" "+verilator+seed+$seed" \
    "+verilator+coverage+file+$out/data/$name.dat" "${args[@]}") >"$dir/log" 2>&1
  local rc=$?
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
export -f build_one run_one
export out limit
xargs -P "$jobs" -L 1 bash -c 'build_one "$@"' _ <"$out/builds.txt"
export root
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$out/runs.txt"

# Tally the tests
failed=0
passed=0
while read -r name _; do
  case "$(cat "$out/tests/$name/result" 2>/dev/null)" in
    PASS*) passed=$((passed + 1)) ;;
    *)
      failed=$((failed + 1))
      echo "failed: $(cat "$out/tests/$name/result" 2>/dev/null || echo "$name: no result")"
      ;;
  esac
done <"$out/runs.txt"

# Merge the data and annotate the RTL
echo "coverage: merging $(ls "$out/data" | wc -l) data files"
verilator_coverage --write "$out/all.dat" "$out/data"/*.dat
python3 - "$out" "$goal" <<'EOF'
import os, re, sys
from collections import defaultdict

out, goal = sys.argv[1], float(sys.argv[2])

# Fold every build's copy of a point into one, keyed by its source and not by its instance or
# the parameter set that Verilator appends to the module's name
points = defaultdict(int)
for line in open(os.path.join(out, "all.dat")):
    match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
    if not match:
        continue
    fields = dict(f.split("\x02", 1) for f in match.group(1).split("\x01") if "\x02" in f)
    fields["f"] = os.path.normpath(fields["f"])
    fields.pop("h", None)
    fields["page"] = fields["page"].split("__")[0]
    key = "".join(f"\x01{k}\x02{v}" for k, v in fields.items())
    points[key] += int(match.group(2))

# Keep the RTL, leaving out the checkers
def parse(key):
    return dict(f.split("\x02", 1) for f in key.split("\x01") if "\x02" in f)

rtl = {}
user = [0, 0]
for key, count in points.items():
    fields = parse(key)
    if fields["t"] == "user":
        user[0] += count > 0
        user[1] += 1
    if fields["f"].startswith("rtl/") and not fields["f"].startswith("rtl/chk/") \
            and fields["t"] in ("line", "branch"):
        rtl[key] = count
with open(os.path.join(out, "rtl.dat"), "w") as data:
    data.write("# SystemC::Coverage-3\n")
    for key, count in sorted(rtl.items()):
        data.write(f"C '{key}' {count}\n")

# Count a line as covered when every point on it is, as the annotation does, and each branch
# arm as a point
lines = defaultdict(lambda: defaultdict(lambda: True))
branches = defaultdict(lambda: [0, 0])
for key, count in rtl.items():
    fields = parse(key)
    name = fields["f"]
    numbers = {int(fields["l"])}
    for part in filter(None, fields.get("S", "").split(",")):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    for number in numbers:
        lines[name][number] &= count > 0
    if fields["t"] == "branch":
        branches[name][0] += count > 0
        branches[name][1] += 1

def figure(hit, total):
    return f"{100.0 * hit / total:5.1f}% ({hit}/{total})" if total else "    -"

per_file = {}
for name in sorted(set(lines) | set(branches)):
    per_file[name] = (sum(lines[name].values()), len(lines[name]), *branches[name])
units = defaultdict(lambda: [0, 0, 0, 0])
for name, counts in per_file.items():
    unit = name.split("/")[1]
    units[unit] = [a + b for a, b in zip(units[unit], counts)]
total = [sum(counts[i] for counts in units.values()) for i in range(4)]

print(f"{'unit':12} {'lines':>22} {'branches':>22}")
for unit, counts in sorted(units.items()):
    print(f"{unit:12} {figure(*counts[:2]):>22} {figure(*counts[2:]):>22}")
print(f"{'total':12} {figure(*total[:2]):>22} {figure(*total[2:]):>22}")
print("least covered files, by lines:")
for name, counts in sorted(per_file.items(), key=lambda item: item[1][0] / max(item[1][1], 1))[:8]:
    print(f"  {name:40} lines {figure(*counts[:2])}, branches {figure(*counts[2:])}")
print(f"cover statements of the checkers: {user[0]} of {user[1]} hit")

line_pct = 100.0 * total[0] / max(total[1], 1)
branch_pct = 100.0 * total[2] / max(total[3], 1)
met = line_pct >= goal and branch_pct >= goal
verdict = (f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
           f"{goal:.0f}% of lines and branches {'met' if met else 'not met'}")
open(os.path.join(out, "verdict"), "w").write(verdict + "\n")
open(os.path.join(out, "met"), "w").write("1" if met else "0")
EOF
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/rtl.dat" >"$out/annotate.log" 2>&1 \
  && echo "coverage: annotated RTL in $out/annotated" \
  || echo "FAIL coverage: annotation, see $out/annotate.log"

echo "coverage run took $((SECONDS - start))s"
echo "$passed passed, $failed failed"
if [ -s "$out/verdict" ]; then
  verdict=$(cat "$out/verdict")
  [ $failed -ne 0 ] && verdict="$verdict, from a run in which $failed tests failed"
  echo "$verdict"
else
  echo "coverage: no figures, so 90% of lines and branches not met"
fi
[ $failed -eq 0 ] && [ "$(cat "$out/met" 2>/dev/null)" = 1 ]
