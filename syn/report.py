#!/usr/bin/env python3
# Synthesis summary

import collections
import os
import re
import sys

UNIT_PREFIXES = ("sk_buf", "sk_frm", "sk_lkp", "sk_sac", "sk_seq", "sk_gcm", "sk_cbh", "sk_evt")
SECTIONS = ("setup", "wns", "tns", "failing", "hold", "hold_path", "paths", "end")
PATH_COUNT = 20
SEQUENTIAL = re.compile(r"DFF|DHL|DLL|fakeram|fakeregfile")


def base_name(module):
    return module.lstrip("\\").split("$", 1)[0]


def unit_of_module(module):
    base = base_name(module)
    if base.endswith("_top"):
        return "top"
    for prefix in UNIT_PREFIXES:
        if base == prefix or base.startswith(prefix + "_"):
            return prefix
    return None


# Read local cell counts of every module
def read_stat(path):
    modules = {}
    current = None
    in_cells = False
    in_subs = False
    with open(path) as handle:
        for line in handle:
            header = re.match(r"^=== (.+) ===$", line.strip())
            if header:
                name = header.group(1).lstrip("\\")
                current = None if name == "design hierarchy" else name
                in_cells = False
                in_subs = False
                if current:
                    modules[current] = {"cells": None, "types": collections.Counter(),
                                        "subs": collections.Counter(), "area": None}
                continue
            if not current:
                continue
            entry = modules[current]
            count = re.match(r"^\s+(\d+)\s+(?:\S+\s+)?cells$", line)
            if count and entry["cells"] is None:
                entry["cells"] = int(count.group(1))
                in_cells = True
                continue
            if re.search(r"\bsubmodules$", line) or re.match(r"^\s*$", line):
                in_cells = False
                in_subs = bool(re.search(r"\bsubmodules$", line))
                continue
            sub = re.match(r"^\s+(\d+)\s+-\s+(\S+)$", line)
            if in_subs and sub:
                entry["subs"][sub.group(2).lstrip("\\")] += int(sub.group(1))
                continue
            kind = re.match(r"^\s+(\d+)\s+(?:\S+\s+)?(\S+)$", line)
            if in_cells and kind and not kind.group(2)[0].isdigit():
                entry["types"][kind.group(2).lstrip("\\")] += int(kind.group(1))
                continue
            area = re.search(r"Chip area for (?:top )?module .*: ([\d.]+)", line)
            if area and entry["area"] is None:
                entry["area"] = float(area.group(1))
    return modules


# Count the instances of every module per unit, since identical instances
# share one module, also across units
def instance_counts(modules, top):
    counts = collections.Counter()

    def walk(name, unit, copies):
        counts[(name, unit)] += copies
        for kind, number in modules[name]["subs"].items():
            if kind in modules:
                walk(kind, unit_of_module(kind) or unit, copies * number)

    walk(top, "top", 1)
    return counts


# Find the unit that owns a module through its instance path
def assign_units(modules, top):
    by_path = {}
    for name in modules:
        parts = name.split("$", 1)
        by_path[parts[1] if len(parts) > 1 else name] = name
    owners = {}
    for name in modules:
        unit = unit_of_module(name)
        parts = name.split("$", 1)
        path = parts[1] if len(parts) > 1 else name
        while unit is None and "." in path:
            path = path.rsplit(".", 1)[0]
            parent = by_path.get(path)
            unit = unit_of_module(parent) if parent else None
        owners[name] = unit or ("top" if name == top else "common")
    return owners, by_path


# Walk a pin's hierarchical name down the kept modules
def unit_of_pin(pin, by_path, top):
    parts = re.split(r"[/.]", pin.replace("\\", ""))
    if len(parts) == 1:
        return "port"
    path = top
    unit = unit_of_module(top) or "top"
    for part in parts[:-1]:
        path = path + "." + part
        module = by_path.get(path)
        if module is None:
            continue
        found = unit_of_module(module)
        if found:
            unit = found
    return unit


# Split the timing report into its sections
def read_timing(path):
    sections = {}
    current = None
    with open(path) as handle:
        for line in handle:
            marker = re.match(r"^### (\w+)$", line.strip())
            if marker:
                current = marker.group(1)
                sections[current] = []
                continue
            if current:
                sections[current].append(line.rstrip("\n"))
    return sections


def first_number(lines):
    for line in lines:
        numbers = re.findall(r"-?\d+(?:\.\d+)?(?:e[-+]?\d+)?", line)
        if numbers:
            return float(numbers[-1])
    return None


# Collect start, end, slack, corner, capture edge, pins and cell depth of every path
def read_paths(lines):
    paths = []
    current = {}
    for line in lines:
        point = re.match(r"^(Startpoint|Endpoint): (\S+)", line)
        corner = re.match(r"^Corner: (\S+)", line)
        edge = re.match(r"^\s*(?:\d+\s+)?(-?[\d.]+)\s+-?[\d.]+\s+clock \S+ \(rise edge\)", line)
        pin = re.match(r"^\s*(?:\d+\s+)?-?[\d.]+\s+-?[\d.]+\s+[\^v]\s+(\S+)\s+\((\S+)\)", line)
        slack = re.match(r"^\s*(-?[\d.]+)\s+slack", line)
        if point:
            if point.group(1) == "Startpoint":
                current = {"pins": [], "depth": 0, "edges": []}
            current[point.group(1).lower()] = point.group(2)
        elif corner and "pins" in current:
            current["corner"] = corner.group(1)
        elif edge and "pins" in current:
            current["edges"].append(float(edge.group(1)))
        elif pin and "pins" in current:
            current["pins"].append(pin.group(1))
            cell = pin.group(2)
            if cell not in ("in", "out") and not SEQUENTIAL.search(cell):
                current["depth"] += 1
        elif slack and "startpoint" in current and "endpoint" in current:
            current["slack"] = float(slack.group(1))
            paths.append(current)
            current = {}
    return paths


def units_crossed(path, by_path, top):
    crossed = []
    for pin in path["pins"] or [path["startpoint"], path["endpoint"]]:
        unit = unit_of_pin(pin, by_path, top)
        if not crossed or crossed[-1] != unit:
            crossed.append(unit)
    return crossed


def main():
    if len(sys.argv) != 3:
        print("usage: report.py REPORTS_DIR TOP")
        return 2
    reports, top = sys.argv[1], sys.argv[2]
    passed = 0
    failed = 0

    # Count cells per unit
    print(f"synth-report: {top}: reading {reports}")
    stat_path = os.path.join(reports, "synth_stat.txt")
    modules = read_stat(stat_path) if os.path.exists(stat_path) else {}
    by_path = {}
    if top in modules and all(entry["cells"] is not None for entry in modules.values()):
        by_path = assign_units(modules, top)[1]
        counts = instance_counts(modules, top)
        totals = collections.defaultdict(collections.Counter)
        for (name, unit), copies in counts.items():
            entry = modules[name]
            macros = sum(n for kind, n in entry["types"].items() if kind.startswith("fake"))
            flops = sum(n for kind, n in entry["types"].items() if "DFF" in kind or "DHL" in kind)
            totals[unit]["cells"] += entry["cells"] * copies
            totals[unit]["macros"] += macros * copies
            totals[unit]["flops"] += flops * copies
            totals[unit]["area"] += (entry["area"] or 0.0) * copies
        print(f"{'unit':<10}{'cells':>10}{'flops':>10}{'macros':>8}{'area um2':>12}")
        grand = collections.Counter()
        for unit in sorted(totals):
            row = totals[unit]
            grand.update(row)
            print(f"{unit:<10}{row['cells']:>10}{row['flops']:>10}{row['macros']:>8}{row['area']:>12.0f}")
        print(f"{'total':<10}{grand['cells']:>10}{grand['flops']:>10}{grand['macros']:>8}{grand['area']:>12.0f}")
        macro_types = collections.Counter()
        for (name, unit), copies in counts.items():
            macro_types.update({kind: n * copies for kind, n in modules[name]["types"].items()
                                if kind.startswith("fake")})
        for kind in sorted(macro_types):
            print(f"macro {kind}: {macro_types[kind]}")
        passed += 1
    else:
        print(f"synth-report: FAIL cell statistics missing or unparsed in {stat_path}")
        failed += 1

    # Check that every timing section is present
    timing_path = os.path.join(reports, "sk_timing.rpt")
    sections = read_timing(timing_path) if os.path.exists(timing_path) else {}
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        print(f"synth-report: FAIL sections {' '.join(missing)} missing in {timing_path}")
        failed += 1
    else:
        passed += 1

    # State the corner and clock period of the worst setup path
    paths = read_paths(sections.get("paths", []))
    worst = paths[0] if paths else {}
    if worst.get("corner") and len(worst.get("edges", [])) == 2:
        period = worst["edges"][1] - worst["edges"][0]
        print(f"setup timed at corner {worst['corner']}, clock period {period:.0f} ps")
        passed += 1
    else:
        print(f"synth-report: FAIL corner or clock period of the worst path missing in {timing_path}")
        failed += 1

    # Read the slack figures
    for name, label in (("setup", "worst setup slack (ps)"), ("wns", "setup WNS (ps)"),
                        ("tns", "setup TNS (ps)"), ("hold", "worst hold slack (ps)")):
        value = first_number(sections.get(name, []))
        if value is None:
            print(f"synth-report: FAIL {label} missing in {timing_path}")
            failed += 1
        else:
            print(f"{label}: {value:.1f}")
            passed += 1

    # Sum the failing endpoints by unit
    failing = collections.defaultdict(list)
    for line in sections.get("failing", []):
        row = re.match(r"^(\S+) \(\S+\)\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+)", line)
        if row:
            failing[unit_of_pin(row.group(1), by_path, top)].append(float(row.group(2)))
    if failing:
        print(f"{'unit':<10}{'failing':>10}{'WNS ps':>10}{'TNS ps':>12}")
        for unit in sorted(failing, key=lambda name: min(failing[name])):
            slacks = failing[unit]
            print(f"{unit:<10}{len(slacks):>10}{min(slacks):>10.1f}{sum(slacks):>12.1f}")
    else:
        print("no failing endpoints")

    # List the worst paths with the units they cross
    if len(paths) == PATH_COUNT:
        print(f"{'slack':>9} {'depth':>5}  units crossed: startpoint -> endpoint")
        for path in paths:
            crossed = " > ".join(units_crossed(path, by_path, top))
            print(f"{path['slack']:>9.1f} {path['depth']:>5}  {crossed}: "
                  f"{path['startpoint']} -> {path['endpoint']}")
        passed += 1
    else:
        print(f"synth-report: FAIL expected {PATH_COUNT} paths, parsed {len(paths)}")
        failed += 1

    print(f"synth-report: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
