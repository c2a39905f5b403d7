#!/usr/bin/env python3
# Unit layout summary and limit check

import os
import re
import sys

CORNERS = ("WC", "BC")
NUMBER = r"-?\d+(?:\.\d+)?(?:e[-+]?\d+)?"
END_ROW = re.compile(r"^\S+(?: \([^)]*\))?\s+(" + NUMBER + r")\s+(" + NUMBER + r")\s+(" + NUMBER
                     + r") \((MET|VIOLATED)\)$")
END_SKIP = re.compile(r"^(|-+|No paths found\.|(max|min)_delay/(setup|hold) group \S+|"
                      r"\s*Required\s+Actual|Endpoint\s+.*Slack)$")
POWER_ROW = re.compile(r"^(Sequential|Combinational|Clock|Macro|Pad|Total)\s+(" + NUMBER
                       + r")\s+(" + NUMBER + r")\s+(" + NUMBER + r")\s+(" + NUMBER + r")(\s+\S+%)?$")
POWER_SKIP = re.compile(r"^(|-+|Group\s+Internal\s+Switching\s+Leakage\s+Total|"
                        r"\s+Power\s+Power\s+Power\s+Power \(Watts\)|(\s+\d+\.\d+%)+)$")


def fail(message):
    print(f"pnr: {message}")
    sys.exit(1)


# Split the report into its sections
def read_sections(path):
    if not os.path.isfile(path):
        fail(f"missing report {path}")
    sections = {}
    name = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            header = re.match(r"^### (.+)$", line)
            if header:
                name = header.group(1)
                sections[name] = []
            elif name is None:
                fail(f"text before the first section: {line}")
            else:
                sections[name].append(line)
    if "end" not in sections:
        fail("report is cut off (no end section)")
    return sections


def section(sections, name):
    if name not in sections:
        fail(f"missing section {name}")
    return sections[name]


# Read the slack of every endpoint row
def end_slacks(lines, name):
    slacks = []
    for line in lines:
        row = END_ROW.match(line.strip())
        if row:
            # A slack printed as 0.000 can still be a violation
            slack = float(row.group(3))
            if row.group(4) == "VIOLATED":
                slack = min(slack, -0.001)
            slacks.append(slack)
        elif not END_SKIP.match(line.strip()):
            fail(f"unparsed line in {name}: {line}")
    return slacks


def read_power(lines, name):
    total = None
    for line in lines:
        row = POWER_ROW.match(line)
        if row:
            if row.group(1) == "Total":
                total = float(row.group(5))
        elif not POWER_SKIP.match(line):
            fail(f"unparsed line in {name}: {line}")
    if total is None:
        fail(f"no total in {name}")
    return total


# Take the violation count of the last detailed routing pass
def read_drc(log_dir):
    path = os.path.join(log_dir, "5_2_route.log")
    if not os.path.isfile(path):
        fail(f"missing routing log {path}")
    count = None
    complete = False
    with open(path) as handle:
        for line in handle:
            found = re.search(r"Number of violations = (\d+)", line)
            if found:
                count = int(found.group(1))
            if "Complete detail routing." in line:
                complete = True
    if count is None or not complete:
        fail(f"detailed routing did not finish in {path}")
    return count


def main():
    if len(sys.argv) != 3:
        fail("usage: layout_report.py REPORT_DIR UNIT")
    report_dir, unit = sys.argv[1], sys.argv[2]
    sections = read_sections(os.path.join(report_dir, "sk_layout.rpt"))

    summary = {}
    for line in section(sections, "summary"):
        pair = re.match(r"^(\w+) (\S+)$", line)
        if not pair:
            fail(f"unparsed line in summary: {line}")
        summary[pair.group(1)] = pair.group(2)
    for key in ("parasitics", "macros", "core_area_um2", "design_area_um2", "utilization_percent",
                "unrouted_nets"):
        if key not in summary:
            fail(f"summary lacks {key}")

    drc = read_drc(report_dir.replace(os.sep + "reports" + os.sep, os.sep + "logs" + os.sep))

    unconstrained = [line for line in section(sections, "constraints") if line.strip()]

    misses = []
    print(f"pnr: {unit}, parasitics from {summary['parasitics']}")
    print(f"  {'corner':6} {'setup WNS':>10} {'TNS':>9} {'fails':>6} {'worst':>8}"
          f" {'hold WNS':>9} {'TNS':>9} {'fails':>6} {'worst':>8} {'power':>9}")
    for corner in CORNERS:
        setup_worst = end_slacks(section(sections, f"setup_worst {corner}"), f"setup_worst {corner}")
        setup_fail = [s for s in end_slacks(section(sections, f"setup_failing {corner}"), f"setup_failing {corner}") if s < 0]
        hold_worst = end_slacks(section(sections, f"hold_worst {corner}"), f"hold_worst {corner}")
        hold_fail = [s for s in end_slacks(section(sections, f"hold_failing {corner}"), f"hold_failing {corner}") if s < 0]
        if not setup_worst or not hold_worst:
            fail(f"no timed path at {corner}")
        power = read_power(section(sections, f"power {corner}"), f"power {corner}")
        if min(setup_worst) < 0 and not setup_fail:
            misses.append(f"worst setup path fails at {corner} but no failing endpoint is listed")
        if min(hold_worst) < 0 and not hold_fail:
            misses.append(f"worst hold path fails at {corner} but no failing endpoint is listed")
        if setup_fail:
            misses.append(f"{len(setup_fail)} setup endpoints fail at {corner}")
        if hold_fail:
            misses.append(f"{len(hold_fail)} hold endpoints fail at {corner}")
        print(f"  {corner:6} {min(0.0, min(setup_worst)):8.1f}ps {sum(setup_fail) / 1000:7.3f}ns "
              f"{len(setup_fail):6} {min(setup_worst):6.1f}ps {min(0.0, min(hold_worst)):7.1f}ps "
              f"{sum(hold_fail) / 1000:7.3f}ns {len(hold_fail):6} {min(hold_worst):6.1f}ps "
              f"{power * 1000:7.2f}mW")
    print(f"  DRC violations after detailed routing: {drc}")
    print(f"  core area: {float(summary['core_area_um2']):,.1f} um2, cell and macro area "
          f"{float(summary['design_area_um2']):,.1f} um2, utilization {summary['utilization_percent']}%")
    print(f"  macros: {summary['macros']}, unrouted nets: {summary['unrouted_nets']}")
    if summary["parasitics"] != "extracted":
        misses.append("no extracted parasitics")
    if drc:
        misses.append(f"{drc} DRC violations")
    if int(summary["unrouted_nets"]):
        misses.append(f"{summary['unrouted_nets']} unrouted nets")
    if unconstrained:
        misses.append(f"{len(unconstrained)} lines of unconstrained inputs or endpoints")
        for line in unconstrained[:20]:
            print(f"  {line}")
    if misses:
        fail(f"{unit} misses: " + ", ".join(misses))
    print(f"pnr: {unit} meets its limits")


if __name__ == "__main__":
    main()
