#!/usr/bin/env python3
# Line and branch figures of the RTL from merged Verilator coverage data

import fnmatch
import os
import re
import sys
from collections import defaultdict


def parse(key):
    return dict(f.split("\x02", 1) for f in key.split("\x01") if "\x02" in f)


def join(fields):
    return "".join(f"\x01{k}\x02{v}" for k, v in fields.items())


def figure(hit, total):
    return f"{100.0 * hit / total:5.1f}% ({hit}/{total})" if total else "    -"


def read_exclusions(path):
    rules = []
    for number, text in enumerate(open(path), 1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = text.rstrip("\n").split("\t")
        if len(parts) != 3 or not parts[2].strip():
            sys.exit(f"{path}:{number}: expected file, text and reason separated by tabs")
        rules.append({"files": parts[0], "text": parts[1], "reason": parts[2], "used": 0})
    return rules


def main():
    out, goal, exclusion_file = sys.argv[1], float(sys.argv[2]), sys.argv[3]
    rules = read_exclusions(exclusion_file)

    # Fold every build's copy of a point into one, keyed by its source and not by its instance
    # or the parameter set that Verilator appends to the module's name
    points = defaultdict(int)
    for line in open(os.path.join(out, "all.dat")):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            continue
        fields = parse(match.group(1))
        fields["f"] = os.path.normpath(fields["f"])
        fields.pop("h", None)
        fields["page"] = fields["page"].split("__")[0]
        points[join(fields)] += int(match.group(2))

    # Drop the excluded points, matched by file and by the text of their first line
    sources = {}

    def source_line(name, number):
        if name not in sources:
            sources[name] = open(name).read().split("\n") if os.path.exists(name) else []
        lines = sources[name]
        return lines[number - 1] if 0 < number <= len(lines) else ""

    def excluded(fields):
        for rule in rules:
            if not fnmatch.fnmatch(fields["f"], rule["files"]):
                continue
            if rule["text"] == "*" or rule["text"] in source_line(fields["f"], int(fields["l"])):
                rule["used"] += 1
                return True
        return False

    rtl = {}
    for key, count in points.items():
        fields = parse(key)
        if not fields["f"].startswith("rtl/") or fields["t"] not in ("line", "branch"):
            continue
        if excluded(fields):
            continue
        rtl[key] = count
    with open(os.path.join(out, "rtl.dat"), "w") as data:
        data.write("# SystemC::Coverage-3\n")
        for key, count in sorted(rtl.items()):
            data.write(f"C '{key}' {count}\n")

    # Count a line as covered when every point on it is, as the annotation does, and each branch
    # arm as a point
    lines = defaultdict(lambda: defaultdict(lambda: True))
    branches = defaultdict(lambda: [0, 0])
    by_unit = defaultdict(list)
    for key, count in rtl.items():
        fields = parse(key)
        name = fields["f"]
        by_unit[name.split("/")[1]].append((key, count))
        numbers = {int(fields["l"])}
        for part in filter(None, fields.get("S", "").split(",")):
            first, _, last = part.partition("-")
            numbers.update(range(int(first), int(last or first) + 1))
        for number in numbers:
            lines[name][number] &= count > 0
        if fields["t"] == "branch":
            branches[name][0] += count > 0
            branches[name][1] += 1

    # Keep the merged data of each unit beside the total
    os.makedirs(os.path.join(out, "units"), exist_ok=True)
    for unit, entries in by_unit.items():
        with open(os.path.join(out, "units", f"{unit}.dat"), "w") as data:
            data.write("# SystemC::Coverage-3\n")
            for key, count in sorted(entries):
                data.write(f"C '{key}' {count}\n")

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
    for name, counts in sorted(per_file.items(),
                               key=lambda item: item[1][0] / max(item[1][1], 1))[:8]:
        print(f"  {name:40} lines {figure(*counts[:2])}, branches {figure(*counts[2:])}")

    # Report the exclusions and flag those that no longer match anything
    print("exclusions:")
    for rule in rules:
        state = f"{rule['used']} points" if rule["used"] else "matches nothing"
        print(f"  {rule['files']} {rule['text']!r}: {state}")

    user = [0, 0]
    for key, count in points.items():
        fields = parse(key)
        if fields["t"] == "user":
            user[0] += count > 0
            user[1] += 1
    print(f"cover statements of the checkers: {user[0]} of {user[1]} hit")

    line_pct = 100.0 * total[0] / max(total[1], 1)
    branch_pct = 100.0 * total[2] / max(total[3], 1)
    met = line_pct >= goal and branch_pct >= goal
    verdict = (f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
               f"{goal:.0f}% of lines and branches {'met' if met else 'not met'}")
    open(os.path.join(out, "verdict"), "w").write(verdict + "\n")
    open(os.path.join(out, "met"), "w").write("1" if met else "0")


main()
