#!/usr/bin/env python3
# Cover point hits from merged Verilator coverage data, one line per cover point

import re
import sys
from collections import defaultdict


def main():
    data, plan = sys.argv[1], sys.argv[2]

    # Take the cover point ids from the test plan's table
    wanted = []
    for line in open(plan):
        match = re.match(r"\s+\* - CP(\d+)\s*$", line)
        if match:
            wanted.append(int(match.group(1)))

    # Sum every bin over the builds, by covergroup and bin
    bins = defaultdict(lambda: defaultdict(int))
    names = {}
    for line in open(data):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            continue
        fields = dict(f.split("\x02", 1) for f in match.group(1).split("\x01") if "\x02" in f)
        if fields.get("t") != "covergroup":
            continue
        group = fields["page"].split("/", 1)[1]
        point = re.match(r"cp(\d+)_", group)
        if not point:
            continue
        number = int(point.group(1))
        names[number] = group
        hierarchy = fields.get("h", "").split(".")
        label = ".".join(hierarchy[1:]) if len(hierarchy) > 1 else fields.get("bin", "")
        bins[number][label] += int(match.group(2))

    # Print one line per cover point, a miss when any of its bins has no hit
    missed = 0
    print(f"{'point':6} {'result':7} {'bins':>7} {'samples':>10}  covergroup")
    for number in wanted:
        if number not in bins:
            missed += 1
            print(f"CP{number:<4} {'MISSED':7} {'-':>7} {'-':>10}  no covergroup")
            continue
        counts = bins[number]
        hit = sum(1 for count in counts.values() if count)
        empty = sorted(label for label, count in counts.items() if not count)
        result = "hit" if not empty else "MISSED"
        missed += bool(empty)
        detail = f"{names[number]}" + (f", no hit: {', '.join(empty)}" if empty else "")
        # Count the samples once, on the bins of the first coverpoint
        first = min(counts, key=lambda label: label.split(".")[0])
        samples = sum(count for label, count in counts.items()
                      if label.split(".")[0] == first.split(".")[0])
        print(f"CP{number:<4} {result:7} {hit:>3}/{len(counts):<3} {samples:>10}  {detail}")
    print(f"cover points: {len(wanted) - missed} of {len(wanted)} hit")
    return 1 if missed else 0


sys.exit(main())
