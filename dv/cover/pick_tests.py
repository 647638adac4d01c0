#!/usr/bin/env python3
# Coverage test pick for CI

import os
import re
import sys
from collections import defaultdict

USAGE = "pick_tests.py COVERAGE_FOLDER TEST... (prints the picked tests and their processor time)"


def test_points(path):
    # Fold each point by its source, as the summary does, and keep the RTL line and branch
    # points and the covergroup bins of the cover points
    found = set()
    for line in open(path):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match or match.group(2) == "0":
            continue
        fields = dict(f.split("\x02", 1) for f in match.group(1).split("\x01") if "\x02" in f)
        kind = fields.get("t")
        page = fields.get("page", "")
        if kind in ("line", "branch"):
            source = os.path.normpath(fields.get("f", ""))
            if source.startswith("rtl/") and not source.startswith("rtl/chk/"):
                found.add((kind, source, fields.get("l"), fields.get("n"), page.split("__")[0],
                           fields.get("o")))
        elif kind == "covergroup":
            group = page.split("/", 1)[-1]
            if re.match(r"cp\d+_", group):
                hierarchy = fields.get("h", "").split(".")
                label = ".".join(hierarchy[1:]) if len(hierarchy) > 1 else fields.get("bin", "")
                found.add(("bin", group, label))
    return found


def main():
    if len(sys.argv) < 3:
        sys.exit(USAGE)
    out, names = sys.argv[1], sys.argv[2:]

    # Read the points and processor time of every test that passed
    reach = {}
    cost = {}
    for name in names:
        folder = os.path.join(out, "tests", name)
        if not os.path.exists(os.path.join(folder, "passed")):
            print(f"# {name}: no pass in {out}, left out of the pick", file=sys.stderr)
            continue
        reach[name] = test_points(os.path.join(folder, "coverage.dat"))
        cost[name] = sum(float(value) for value in open(os.path.join(folder, "cpu")).read().split()[:2])
    # Every point must be reached once, and a cover point bin twice where two tests reach it,
    # so that one test whose traffic changes does not leave a cover point missed
    need = defaultdict(int)
    for points in reach.values():
        for point in points:
            need[point] += 1
    need = {point: min(count, 2 if point[0] == "bin" else 1) for point, count in need.items()}
    print(f"# {len(reach)} tests reach {len(need)} points", file=sys.stderr)

    def missing(names):
        got = defaultdict(int)
        for name in names:
            for point in points_of[name]:
                got[point] += 1
        return sum(max(0, count - got[point]) for point, count in need.items())

    # Pick tests greedily by needed hits per processor second until no hit is missing
    points_of = dict(reach)
    left = dict(need)
    picked = []
    while any(left.values()):
        def gain(name):
            return sum(1 for point in points_of[name] if left.get(point, 0) > 0)
        best = max((name for name in points_of if name not in picked),
                   key=lambda name: (gain(name) / max(cost[name], 0.5), name))
        hits = gain(best)
        if not hits:
            break
        picked.append(best)
        for point in points_of[best]:
            if left.get(point, 0) > 0:
                left[point] -= 1
        print(f"# {best}: {hits} needed hits, {cost[best]:.1f} s", file=sys.stderr)

    # Drop any pick that the others can spare, costliest first
    chosen = set(picked)
    for name in sorted(picked, key=lambda name: -cost[name]):
        if missing(chosen - {name}) == 0:
            chosen.remove(name)
            print(f"# {name}: dropped, the other picks reach its points", file=sys.stderr)

    total = sum(cost[name] for name in chosen)
    print(f"# {len(chosen)} tests, {total:.0f} s of processor time in tests", file=sys.stderr)
    print("# Tests of make coverage-ci, picked by dv/cover/pick_tests.py")
    for name in sorted(chosen):
        print(name)


main()
