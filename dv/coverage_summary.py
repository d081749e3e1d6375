#!/usr/bin/env python3
# usage: dv/coverage_summary.py DAT WAIVERS MIN_PERCENT [--detail FILE]
# Reads Verilator's merged coverage file. A line counts once, however many instances run it, and so
# does a branch (an if, else, conditional or case arm); the lcov file counts each instance apart.

import argparse
import os
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)$")
UNBUILT = "dv/coverage_off.vlt"
UNITS = ["fft", "slv", "ic", "map", "ilv", "dec", "ctl", "sch", "common", "top"]


def read_file_list(path):
    names = set()
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].split("#")[0].strip()
            if line.startswith("-f "):
                names |= read_file_list(line[3:].strip())
            elif line and not line.startswith(("+", "-")):
                names.add(os.path.normpath(line))
    return names


def read_waivers(path):
    waivers = []
    problems = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(.*)$", line)
            if not match or not match.group(4).strip():
                problems.append(f"{path}:{number}: an exclusion needs a path and a reason")
                continue
            name, first, last, reason = match.groups()
            if not os.path.isfile(name):
                problems.append(f"{path}:{number}: {name} does not exist")
                continue
            first = int(first) if first else 1
            last = int(last) if last else (first if match.group(2) else 1 << 30)
            waivers.append((os.path.normpath(name), first, last, reason))
    return waivers, problems


def read_unbuilt(path):
    names = set()
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                match = re.match(r'^\s*coverage_off\s+-file\s+"\*?([^"]+)"', line)
                if match:
                    names.add(os.path.normpath(match.group(1)))
    return names


def is_structural(path):
    with open(path) as handle:
        text = re.sub(r"/\*.*?\*/", "", handle.read(), flags=re.S)
    text = re.sub(r"//.*", "", text)
    return not re.search(r"\b(always|always_ff|always_comb|always_latch|initial|function|task)\b", text)


def fields(text):
    result = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            result[key] = value
    return result


def unit_of(name):
    parts = name.split("/")
    if len(parts) >= 3 and parts[0] == "rtl" and parts[1] in UNITS:
        return parts[1]
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dat")
    parser.add_argument("waivers")
    parser.add_argument("minimum", type=float)
    parser.add_argument("--detail", help="write the uncovered lines and branches here")
    args = parser.parse_args()

    macros = read_file_list("rtl/macros_sim.f") if os.path.isfile("rtl/macros_sim.f") else set()
    waivers, problems = read_waivers(args.waivers)
    used = set()

    # a file left out of the coverage build must carry a whole-file waiver with its reason
    unbuilt = read_unbuilt(UNBUILT)
    for name in sorted(unbuilt):
        whole = [index for index, (path, first, last, _) in enumerate(waivers)
                 if path == name and first == 1 and last == 1 << 30]
        if whole:
            used.update(whole)
        else:
            problems.append(f"{UNBUILT}: {name} has no whole-file waiver in {args.waivers}")

    def waived(name, line):
        for index, (path, first, last, _) in enumerate(waivers):
            if path == name and first <= line <= last:
                used.add(index)
                return True
        return False

    lines = defaultdict(dict)
    branches = defaultdict(dict)
    with open(args.dat, encoding="latin-1") as handle:
        for raw in handle:
            match = POINT.match(raw.rstrip("\n"))
            if not match:
                continue
            point = fields(match.group(1))
            name = os.path.normpath(point.get("f", ""))
            if not unit_of(name) or name in macros:
                continue
            count = int(match.group(2))
            line = int(point.get("l", "0"))
            if point.get("t") not in ("line", "branch"):
                continue
            arm = point.get("t") == "branch" or point.get("o") == "case"
            if arm and not waived(name, line):
                key = (line, point.get("n", ""), point.get("o", ""))
                branches[name][key] = branches[name].get(key, 0) + count
            # the lines of an arm belong to its branch point
            for part in point.get("S", str(line)).split(","):
                first, _, last = part.partition("-")
                for number in range(int(first), int(last or first) + 1):
                    if not waived(name, number):
                        lines[name][number] = lines[name].get(number, 0) + count

    # a design file that no test compiled is not covered at all; a file of instances and continuous
    # assignments alone has no line or branch that Verilator counts
    structural = set()
    for name in sorted(read_file_list("rtl/pfd.f") - macros):
        whole = any(path == name and first == 1 and last == 1 << 30 for path, first, last, _ in waivers)
        if name.endswith(".v") and unit_of(name) and name not in lines and not whole:
            if is_structural(name):
                structural.add(name)
            else:
                problems.append(f"{name} was not measured by any test")

    for index, (path, first, last, _) in enumerate(waivers):
        if index not in used:
            problems.append(f"{args.waivers}: {path}:{first} excludes nothing that was measured")

    if not lines:
        print("coverage: no RTL line was measured")
        return 1

    per_unit = {unit: [0, 0, 0, 0] for unit in UNITS}
    detail = []
    print(f"{'file':<44} {'lines':>18} {'branches':>18}")
    for name in sorted(set(lines) | set(branches)):
        hit_lines = sum(1 for count in lines[name].values() if count > 0)
        hit_branches = sum(1 for count in branches[name].values() if count > 0)
        total = per_unit[unit_of(name)]
        total[0] += hit_lines
        total[1] += len(lines[name])
        total[2] += hit_branches
        total[3] += len(branches[name])
        print(f"{name:<44} {percent(hit_lines, len(lines[name])):>18} "
              f"{percent(hit_branches, len(branches[name])):>18}")
        for line, count in sorted(lines[name].items()):
            if count == 0:
                detail.append(f"{name}:{line}: line not run")
        for (line, point, arm), count in sorted(branches[name].items()):
            if count == 0:
                detail.append(f"{name}:{line}: {arm} arm not taken (point {point})")

    print()
    failed = False
    for unit in UNITS:
        hit_lines, all_lines, hit_branches, all_branches = per_unit[unit]
        if all_lines == 0:
            if any(unit_of(name) == unit for name in structural):
                print(f"{unit:<8} instances and continuous assignments only, nothing to count")
            else:
                print(f"{unit:<8} no line measured")
                failed = True
            continue
        line_share = 100.0 * hit_lines / all_lines
        branch_share = 100.0 * hit_branches / all_branches if all_branches else 100.0
        low = line_share < args.minimum or branch_share < args.minimum
        failed = failed or low
        print(f"{unit:<8} lines {percent(hit_lines, all_lines):>18}  branches "
              f"{percent(hit_branches, all_branches):>18}  {'BELOW' if low else 'ok'}")

    totals = [sum(values[i] for values in per_unit.values()) for i in range(4)]
    print(f"{'total':<8} lines {percent(totals[0], totals[1]):>18}  branches "
          f"{percent(totals[2], totals[3]):>18}  (required {args.minimum:g}% per unit)")

    if structural:
        print("instances and continuous assignments only: " + ", ".join(sorted(structural)))

    if args.detail:
        with open(args.detail, "w") as handle:
            handle.write("\n".join(detail) + "\n")
        print(f"uncovered lines and branches: {args.detail}")

    for problem in problems:
        print(problem)
    return 1 if failed or problems else 0


def percent(hit, total):
    share = 100.0 * hit / total if total else 100.0
    return f"{share:5.1f}% ({hit}/{total})"


if __name__ == "__main__":
    sys.exit(main())
