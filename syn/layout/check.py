#!/usr/bin/env python3
"""Reads a layout's sign-off report and fails on any miss or unreadable line."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
PATTERNS = {
    "count": re.compile(r"^(cells|macros|constraints|unrouted|opens|drc) (\d+)$"),
    "slack": re.compile(r"^(setup|hold) (\w+) worst (-?\d+(?:\.\d+)?) total (-?\d+(?:\.\d+)?)$"),
}


def read_report(path):
    counts = {}
    slacks = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if match := PATTERNS["count"].match(line):
            counts[match[1]] = int(match[2])
        elif match := PATTERNS["slack"].match(line):
            # A miss under 0.05 ps is printed as -0.0, which float() takes as no miss
            worst = float(match[3])
            if match[3].startswith("-") and worst == 0:
                worst = -0.01
            slacks[(match[1], match[2])] = (worst, float(match[4]))
        else:
            raise ValueError(f"{path}:{number}: cannot read '{line}'")
    return counts, slacks


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check.py REPORTS_DIR UNIT")
    reports = Path(sys.argv[1])
    unit = sys.argv[2]
    failures = []

    try:
        counts, slacks = read_report(reports / "signoff.rpt")
    except (OSError, ValueError) as error:
        sys.exit(f"FAIL {unit}: {error}")

    for name in ("cells", "macros", "constraints", "unrouted", "opens", "drc"):
        if name not in counts:
            failures.append(f"no {name} line")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if (check, corner) not in slacks:
                failures.append(f"no {check} line for {corner}")
    if failures:
        sys.exit(f"FAIL {unit}: " + ", ".join(failures))

    # The router's own count of violations must agree
    router_drc = reports / "5_route_drc.rpt"
    if not router_drc.exists():
        sys.exit(f"FAIL {unit}: {router_drc} missing")
    router_violations = router_drc.read_text().lower().count("violation type")

    for name in ("constraints", "unrouted", "opens", "drc"):
        if counts[name]:
            failures.append(f"{name} {counts[name]}")
    if router_violations:
        failures.append(f"router drc {router_violations}")
    for (check, corner), (worst, total) in sorted(slacks.items()):
        if worst < 0:
            failures.append(f"{check} {corner} {worst:.1f} ps (total {total:.1f})")

    figures = " ".join(
        f"{check}_{corner} {slacks[(check, corner)][0]:.1f}"
        for check in ("setup", "hold")
        for corner in CORNERS
    )
    print(f"{unit}: cells {counts['cells']} macros {counts['macros']} {figures} ps, "
          f"constraints {counts['constraints']}, unrouted {counts['unrouted']}, "
          f"opens {counts['opens']}, drc {counts['drc']}")
    if failures:
        sys.exit(f"FAIL {unit}: " + ", ".join(failures))
    print(f"PASS {unit}")


if __name__ == "__main__":
    main()
