#!/usr/bin/env python3
# Coverage results of a run

import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

KNOWN_ISSUES = "doc/known_issues.rst"
TEST_PLAN = "doc/verification.rst"
EXCLUSIONS = "dv/cover/exclusions.tsv"


def points(path):
    for line in open(path):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if match:
            key = match.group(1)
            yield dict(f.split("\x02", 1) for f in key.split("\x01") if "\x02" in f), int(
                match.group(2))


def write_points(path, entries):
    with open(path, "w") as data:
        data.write("# SystemC::Coverage-3\n")
        for key, count in sorted(entries):
            data.write(f"C '{key}' {count}\n")


def figure(hit, total):
    return f"{100.0 * hit / total:5.1f}% ({hit}/{total})" if total else "-"


FIRST_FAILURE = re.compile(r"(\[\d+\] )?(ERROR|FAIL|%Error|%Fatal)")


# Find the first error line of a test log, with the scope line that can follow it
def first_failure(path, result):
    if not os.path.exists(f"{path}/log"):
        return result
    found = None
    for line in open(f"{path}/log", errors="replace"):
        line = line.rstrip("\n")
        if found is not None:
            if line[:1] in (" ", "\t"):
                found += " " + line.strip()
            break
        if FIRST_FAILURE.match(line):
            found = line
    return found if found is not None else result


def tally(out, tests):
    known, failed = {}, 0
    for line in open(KNOWN_ISSUES):
        if not line.startswith("- test "):
            continue
        match = re.match(r"- test ``([^`]+)`` fails ``([^`]+)``:", line)
        if match:
            known[match.group(1)] = match.group(2)
        else:
            failed += 1
            print(f"FAIL known-issues list: no failure named in: {line.rstrip()}")
    passed, known_failing = [], 0
    for name in tests:
        path = os.path.join(out, "tests", name)
        result = open(f"{path}/result").read().strip() if os.path.exists(f"{path}/result") else ""
        if result.startswith("PASS") and not os.path.exists(f"{path}/coverage.dat"):
            result = f"FAIL {name}: passed but wrote no coverage data"
        if result.startswith("PASS"):
            passed.append(f"{path}/coverage.dat")
            if name in known:
                print(f"note: {name} passes but is listed as a known issue")
            continue
        result = result or f"FAIL {name}: no result"
        first = first_failure(path, result)
        if name in known and known[name] in first:
            known_failing += 1
            print(f"known failing: {name} fails {known[name]}")
        else:
            failed += 1
            print(result)
            if name in known:
                print(f"  listed as failing with {known[name]}, but failed first with: {first[:200]}")
    print(f"known failing tests, not counted and not merged: {known_failing}")
    print(f"{len(passed)} passed, {failed} failed")
    return passed, failed


def read_exclusions():
    rules = []
    for number, text in enumerate(open(EXCLUSIONS), 1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = text.rstrip("\n").split("\t")
        if len(parts) != 3 or not parts[2].strip():
            sys.exit(f"{EXCLUSIONS}:{number}: expected file, line text and reason, tab-separated")
        rules.append({"files": parts[0], "text": parts[1].strip(), "points": 0, "lines": 0})
    return rules


def main():
    out, goal = sys.argv[1], float(sys.argv[2])
    tests = open(os.path.join(out, "tests.txt")).read().split()
    problems = []

    # Count the tests and merge the data of those that passed
    merged, failed = tally(out, tests)
    if failed:
        problems.append(f"{failed} tests failed")
    if not merged:
        print("coverage: no test passed, so there is no data")
        print("coverage: target not met")
        return 1
    all_data = os.path.join(out, "all.dat")
    subprocess.run(["verilator_coverage", "--write", all_data, *merged], check=True)

    # Fold the copies of a point from every build and instance into one, keyed by its source,
    # because Verilator keys a point by hierarchy and by the module's parameter set
    folded = defaultdict(int)
    for fields, count in points(all_data):
        fields["f"] = os.path.normpath(fields["f"])
        fields.pop("h", None)
        fields["page"] = fields["page"].split("__")[0]
        folded["".join(f"\x01{k}\x02{v}" for k, v in fields.items())] += count

    # Check that each exclusion still names a line of its files
    rules = read_exclusions()
    sources = {}
    for rule in rules:
        for name in glob.glob(rule["files"]):
            sources[name] = [line.strip() for line in open(name)]
            rule["lines"] += (rule["text"] == "*" or rule["text"] in sources[name])

    def excluded(fields):
        for rule in rules:
            if fnmatch.fnmatch(fields["f"], rule["files"]):
                number = int(fields["l"])
                lines = sources.get(fields["f"], [])
                if rule["text"] == "*" or 0 < number <= len(lines) and lines[number - 1] == rule[
                        "text"]:
                    rule["points"] += 1
                    return True
        return False

    # Keep the line and branch points of the RTL that no exclusion removes
    rtl = []
    for key, count in folded.items():
        fields = dict(f.split("\x02", 1) for f in key.split("\x01") if "\x02" in f)
        if fields["f"].startswith("rtl/") and fields["t"] in ("line", "branch"):
            if not excluded(fields):
                rtl.append((key, count, fields))
    rtl_data = os.path.join(out, "rtl.dat")
    write_points(rtl_data, [(key, count) for key, count, _ in rtl])
    print("exclusions:")
    for rule in rules:
        print(f"  {rule['files']} {rule['text']!r}: {rule['points']} points")
        if not rule["lines"] or not rule["points"]:
            problems.append(f"exclusion {rule['files']} {rule['text']!r} matches nothing")

    # Sum the points of each file and unit
    files = defaultdict(lambda: [0, 0, 0, 0])
    for _, count, fields in rtl:
        column = 0 if fields["t"] == "line" else 2
        files[fields["f"]][column] += count > 0
        files[fields["f"]][column + 1] += 1
    units = defaultdict(lambda: [0, 0, 0, 0])
    for name, counts in files.items():
        units[name.split("/")[1]] = [a + b for a, b in zip(units[name.split("/")[1]], counts)]
    print(f"{'unit':12} {'lines':>22} {'branches':>22}")
    for unit, counts in sorted(units.items()):
        print(f"{unit:12} {figure(*counts[:2]):>22} {figure(*counts[2:]):>22}")
    print(f"files under {goal:.0f}%:")
    for name, counts in sorted(files.items()):
        if any(counts[i + 1] and 100.0 * counts[i] < goal * counts[i + 1] for i in (0, 2)):
            print(f"  {name}: lines {figure(*counts[:2])}, branches {figure(*counts[2:])}")

    # Take the totals from Verilator's own summary of the kept points
    summary = subprocess.run(["verilator_coverage", rtl_data], capture_output=True, text=True,
                             check=True).stdout
    print(summary.rstrip())
    totals = dict(re.findall(r"^\s*(line|branch)\s*:\s*([\d.]+)%", summary, re.M))
    if set(totals) != {"line", "branch"}:
        problems.append("no line or branch total in the summary")
    for kind, value in totals.items():
        if float(value) < goal:
            problems.append(f"{kind} points at {value}%, under {goal:.0f}%")
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotated"),
                    "--annotate-min", "1", rtl_data], capture_output=True, check=True)

    # Report each cover point of the test plan, hit when every bin of its covergroup is
    wanted = [int(n) for n in re.findall(r"^\s+\* - CP(\d+)\s*$", open(TEST_PLAN).read(), re.M)]
    bins = defaultdict(lambda: defaultdict(int))
    for fields, count in points(all_data):
        group = fields["page"].split("/", 1)[-1]
        match = re.match(r"cp(\d+)_", group)
        if fields.get("t") == "covergroup" and match:
            hierarchy = fields.get("h", "").split(".")
            label = ".".join(hierarchy[1:]) if len(hierarchy) > 1 else fields.get("bin", "")
            bins[int(match.group(1))][(group, label)] += count
    missed = []
    for number in wanted:
        counts = bins.get(number, {})
        empty = sorted(label for (_, label), count in counts.items() if not count)
        groups = sorted({group for group, _ in counts})
        if not counts:
            print(f"CP{number:<3} MISSED  no covergroup")
        elif empty:
            print(f"CP{number:<3} MISSED  {', '.join(groups)}, no hit: {', '.join(empty)}")
        else:
            # Count the samples on the bins of the first coverpoint, which every sample reaches
            first = min(label.split(".")[0] for _, label in counts)
            samples = sum(count for (_, label), count in counts.items()
                          if label.split(".")[0] == first)
            print(f"CP{number:<3} hit     {', '.join(groups)}, {len(counts)} bins, "
                  f"{samples} samples")
        if not counts or empty:
            missed.append(f"CP{number}")
    print(f"cover points: {len(wanted) - len(missed)} of {len(wanted)} hit")
    if missed or not wanted:
        problems.append(f"cover points missed: {', '.join(missed) or 'none in the test plan'}")

    # Processor time of the builds and tests of this run
    cpu = {}
    for kind in ("builds", "tests"):
        names = open(os.path.join(out, f"{kind}.txt")).read().split()
        paths = [os.path.join(out, kind, name, "cpu") for name in names]
        cpu[kind] = sum(float(value) for path in paths if os.path.exists(path)
                        for value in open(path).read().split()[:2])
    print(f"coverage: processor time {cpu['builds']:.0f} s in builds, {cpu['tests']:.0f} s in tests")

    if problems:
        print("coverage: target not met: " + "; ".join(problems))
        return 1
    print(f"coverage: target met, lines {totals['line']}%, branches {totals['branch']}%, "
          f"{len(wanted)} cover points hit")
    return 0


sys.exit(main())
