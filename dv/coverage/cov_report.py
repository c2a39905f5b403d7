#!/usr/bin/env python3
"""Coverage report of the merged Verilator data."""

import argparse
import collections
import os
import sys

BUILDS = {"tb_egress": "egress", "tb_ingress": "ingress"}


def fail(message):
    print(f"coverage: {message}")
    sys.exit(2)


def parse_lines(spec, first):
    lines = set()
    for part in spec.split(",") if spec else [str(first)]:
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_data(path):
    points = []
    try:
        with open(path, encoding="utf-8", errors="replace") as data:
            for number, text in enumerate(data, 1):
                if not text.startswith("C '"):
                    continue
                body, _, count = text.rstrip("\n").rpartition("' ")
                fields = {}
                for item in body[3:].split("\x01"):
                    if "\x02" in item:
                        key, value = item.split("\x02", 1)
                        fields[key] = value
                if "t" not in fields or not count.strip().isdigit():
                    fail(f"cannot parse line {number} of {path}")
                fields["count"] = int(count)
                points.append(fields)
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    if not points:
        fail(f"no coverage points in {path}")
    return points


def read_table(path, columns):
    rows = []
    try:
        with open(path, encoding="utf-8") as table:
            for number, text in enumerate(table, 1):
                if not text.strip() or text.startswith("#"):
                    continue
                cells = [cell.strip() for cell in text.rstrip("\n").split("\t")]
                if len(cells) != columns or not all(cells):
                    fail(f"{path} line {number}: expected {columns} tab-separated columns")
                rows.append(cells)
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    return rows


class Source:
    def __init__(self):
        self.cache = {}

    def line(self, path, number):
        if path not in self.cache:
            try:
                with open(path, encoding="utf-8", errors="replace") as source:
                    self.cache[path] = source.read().split("\n")
            except OSError:
                self.cache[path] = []
        text = self.cache[path]
        return text[number - 1] if 0 < number <= len(text) else ""

    def function(self, path, name):
        self.line(path, 1)
        start = 0
        for number, text in enumerate(self.cache[path], 1):
            words = text.replace("(", " ").replace(";", " ").split()
            if not start and words[:1] == ["function"] and name in words:
                start = number
            elif start and words[:1] == ["endfunction"]:
                return start, number
        return 0, -1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--missed", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    points = read_data(args.data)
    exclusions = read_table(args.exclusions, 4)
    plan = read_table(args.points, 3)
    allowed = {(build, name): reason for build, name, reason in read_table(args.missed, 3)}
    source = Source()

    # Merge the instances and parameter sets of each RTL point
    merged = {}
    for point in points:
        path = point.get("f", "")
        if point["t"] not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        key = (path, int(point["l"]), point.get("n", ""), point["t"], point.get("o", ""))
        entry = merged.setdefault(key, {"count": 0, "lines": parse_lines(point.get("S"), point["l"])})
        entry["count"] += point["count"]
    if not merged:
        fail("no RTL line or branch points in the data")

    # Apply the exclusions by file and source text, or by whole function
    used = collections.Counter()
    excluded = set()
    for key in merged:
        path, number, _, kind, _ = key
        text = source.line(path, number)
        for index, (rule_path, pattern, kinds, _) in enumerate(exclusions):
            if path != rule_path or kinds not in ("both", kind):
                continue
            if pattern.startswith("function "):
                span = source.function(path, pattern.split()[1])
                matched = span[0] <= number <= span[1]
            else:
                matched = pattern in text
            if matched:
                excluded.add(key)
                used[index] += 1
                break
    for index, (rule_path, pattern, _, _) in enumerate(exclusions):
        if not used[index]:
            print(f"coverage: exclusion matches no point: {rule_path} '{pattern}'")

    # Count lines, where a line is hit when every block that holds it ran
    line_state = {}
    branch = collections.defaultdict(lambda: [0, 0])
    for key, entry in merged.items():
        if key in excluded:
            continue
        path, _, _, kind, _ = key
        if kind == "line":
            for number in entry["lines"]:
                hit = line_state.get((path, number), True)
                line_state[(path, number)] = hit and entry["count"] > 0
        else:
            branch[path][0] += 1
            branch[path][1] += entry["count"] > 0

    lines = collections.defaultdict(lambda: [0, 0])
    for (path, _), hit in line_state.items():
        lines[path][0] += 1
        lines[path][1] += hit

    def unit_of(path):
        return path.split("/")[1]

    def percent(pair):
        return 100.0 * pair[1] / pair[0] if pair[0] else 100.0

    units = sorted({unit_of(path) for path in list(lines) + list(branch)})
    short = []
    total_lines = [0, 0]
    total_branches = [0, 0]
    print(f"{'unit':8} {'lines':>18} {'branches':>18}")
    for unit in units:
        unit_lines = [0, 0]
        unit_branches = [0, 0]
        for path, pair in lines.items():
            if unit_of(path) == unit:
                unit_lines = [unit_lines[0] + pair[0], unit_lines[1] + pair[1]]
        for path, pair in branch.items():
            if unit_of(path) == unit:
                unit_branches = [unit_branches[0] + pair[0], unit_branches[1] + pair[1]]
        total_lines = [total_lines[0] + unit_lines[0], total_lines[1] + unit_lines[1]]
        total_branches = [total_branches[0] + unit_branches[0], total_branches[1] + unit_branches[1]]
        print(f"{unit:8} {unit_lines[1]:6}/{unit_lines[0]:<6} {percent(unit_lines):5.1f}% "
              f"{unit_branches[1]:6}/{unit_branches[0]:<6} {percent(unit_branches):5.1f}%")
        for name, pair in (("lines", unit_lines), ("branches", unit_branches)):
            if percent(pair) < args.target:
                short.append(f"{unit} {name} at {percent(pair):.1f}%, below {args.target:.0f}%")
    print(f"{'total':8} {total_lines[1]:6}/{total_lines[0]:<6} {percent(total_lines):5.1f}% "
          f"{total_branches[1]:6}/{total_branches[0]:<6} {percent(total_branches):5.1f}%")
    print(f"coverage: {len(excluded)} points excluded by {len(exclusions)} rules")
    for name, pair in (("lines", total_lines), ("branches", total_branches)):
        if percent(pair) < args.target:
            short.append(f"total {name} at {percent(pair):.1f}%, below {args.target:.0f}%")

    # List the files that miss the most lines
    print("coverage: files by missed lines")
    ranked = [item for item in lines.items() if item[1][1] < item[1][0]]
    ranked = sorted(ranked, key=lambda item: item[1][1] - item[1][0])[:10]
    for path, pair in ranked:
        print(f"  {pair[0] - pair[1]:5} missed of {pair[0]:5}  {path}")

    # Report each cover point of the plan
    hits = collections.defaultdict(int)
    for point in points:
        if point["t"] != "user":
            continue
        top = point.get("h", "").split(".")[0]
        if top in BUILDS:
            hits[(BUILDS[top], point.get("o", ""))] += point["count"]
    missed = []
    planned = set()
    for build, name, description in plan:
        if build not in BUILDS.values():
            fail(f"{args.points}: unknown build {build}")
        key = (build, name)
        planned.add(key)
        if key not in hits:
            state = "missed (not built)"
        elif hits[key] == 0:
            state = "missed"
        else:
            state = f"hit {hits[key]}"
        if state.startswith("missed"):
            missed.append(key)
            if key in allowed:
                state += ", listed"
        print(f"  {build:8} {name:24} {state:20} {description}")
    print(f"coverage: {len(plan) - len(missed)} of {len(plan)} cover points hit, "
          f"{len([key for key in missed if key in allowed])} missed and listed in {args.missed}")

    # Hold the list of missed points to the points still missed
    for key in missed:
        if key not in allowed:
            short.append(f"cover point {key[1]} ({key[0]}) missed and not listed in {args.missed}")
    for key in sorted(allowed):
        if key not in planned:
            short.append(f"cover point {key[1]} ({key[0]}) in {args.missed} is not in {args.points}")
        elif key not in missed:
            short.append(f"cover point {key[1]} ({key[0]}) is hit, remove it from {args.missed}")

    for item in short:
        print(f"coverage: FAILED: {item}")
    if short:
        sys.exit(1)
    print(f"coverage: target of {args.target:.0f}% met, every cover point hit or listed")


if __name__ == "__main__":
    main()
