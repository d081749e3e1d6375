#!/usr/bin/env python3
# usage: dv/cover_points.py PLAN CHECKER DAT...
# Sums the cover properties of CHECKER over the coverage files, prints each count and fails when a
# cover point is never hit, when the plan names one the checker lacks, or the other way round.

import os
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)$")
PLAN_NAME = re.compile(r"``(cover_[a-z0-9_]+)``")
CHECKER_NAME = re.compile(r"^\s*(cover_[a-z0-9_]+)\s*:\s*$")


def fields(text):
    result = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            result[key] = value
    return result


def main():
    if len(sys.argv) < 4:
        print("usage: dv/cover_points.py PLAN CHECKER DAT...")
        return 1
    plan, checker, files = sys.argv[1], sys.argv[2], sys.argv[3:]

    with open(plan) as handle:
        planned = set(PLAN_NAME.findall(handle.read()))
    with open(checker) as handle:
        declared = {m.group(1) for m in map(CHECKER_NAME.match, handle) if m}

    counts = defaultdict(int)
    seen = set()
    problems = [f"{name} is missing" for name in files if not os.path.isfile(name)]
    for name in [name for name in files if os.path.isfile(name)]:
        with open(name, encoding="latin-1") as handle:
            for line in handle:
                match = POINT.match(line.rstrip("\n"))
                if not match:
                    continue
                point = fields(match.group(1))
                if os.path.normpath(point.get("f", "")) != os.path.normpath(checker):
                    continue
                if point.get("t") in ("line", "branch", "toggle", "expr"):
                    continue
                label = point.get("o", "")
                key = point.get("h", "").split("u_cover_points", 1)[-1].lstrip(".") or label
                counts[key] += int(match.group(2))
                seen.add(label)

    if not counts:
        problems.append(f"no cover point of {checker} was found in the coverage files")
    for name in sorted(declared - planned):
        problems.append(f"{name} is in {checker} but not in {plan}")
    for name in sorted(planned - declared):
        problems.append(f"{name} is in {plan} but not in {checker}")
    for name in sorted(declared - seen):
        if counts:
            problems.append(f"{name} has no count in the coverage files")

    unhit = 0
    for key in sorted(counts):
        print(f"{counts[key]:>10}  {key}")
        if counts[key] == 0:
            unhit += 1
    for problem in problems:
        print(problem)
    print(f"cover points: {len(counts) - unhit} hit, {unhit} never hit")
    return 1 if unhit or problems else 0


if __name__ == "__main__":
    sys.exit(main())
