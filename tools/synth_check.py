#!/usr/bin/env python3
"""Fails a synthesis run on a late clock-gate enable or on a negative headline
slack (usage: synth_check.py OUT_DIR TOP RESULTS_RST)."""

import re
import sys

ENABLE_PIN = re.compile(r"/ENA$")


def fail(message):
    print(f"synth_check: FAIL {message}")
    return 1


def headline(summary_text):
    match = re.search(r"FLOW-040\].*?the clock of \d+ ps is (met with|missed by) (\d+) ps",
                      summary_text)
    if not match:
        return None
    slack = int(match.group(2))
    return slack if match.group(1) == "met with" else -slack


def estimate_paths(estimate_text):
    paths = []
    for match in re.finditer(r"^Path from (\S+) to (\S+): .*slack (-?[\d.]+)$", estimate_text,
                             re.MULTILINE):
        paths.append((match.group(1), match.group(2), float(match.group(3))))
    return paths


def enable_endpoints(enables_text):
    ends = []
    for match in re.finditer(r"^Endpoint (\S+), slack (-?[\d.]+)", enables_text, re.MULTILINE):
        ends.append((match.group(1), float(match.group(2))))
    return ends


def listed_slack(results_text, top):
    # The results table is a list-table whose rows start with the top's name
    lines = results_text.splitlines()
    for index, line in enumerate(lines):
        if line.strip() == f"* - ``{top}``":
            cells = []
            for cell in lines[index + 1:index + 8]:
                stripped = cell.strip()
                if stripped.startswith("* -"):
                    break
                if stripped.startswith("- "):
                    cells.append(stripped[2:].strip())
            # Cells, area, slack (estimate), slack (ideal clock), macros, target
            if len(cells) >= 5 and cells[-1] == f"``make synth-{top[4:]}``":
                try:
                    return int(cells[2].replace(",", ""))
                except ValueError:
                    return None
    return None


def main(argv):
    if len(argv) != 4:
        print("usage: synth_check.py OUT_DIR TOP RESULTS_RST")
        return 2
    out_dir, top, results = argv[1], argv[2], argv[3]
    try:
        summary_text = open(f"{out_dir}/summary.rpt").read()
        estimate_text = open(f"{out_dir}/estimate.rpt").read()
        enables_text = open(f"{out_dir}/enables.rpt").read()
        results_text = open(results).read()
    except OSError as error:
        return fail(f"{top}: {error}")

    status = 0
    slack = headline(summary_text)
    if slack is None:
        return fail(f"{top}: no FLOW-040 slack in summary.rpt")

    for start, end, path_slack in estimate_paths(estimate_text):
        if ENABLE_PIN.search(end) and path_slack < 0:
            status = fail(f"{top}: clock-gate enable {end} has {path_slack:.1f} ps by the "
                          f"estimate, from {start}")

    ends = enable_endpoints(enables_text)
    for end, end_slack in ends:
        if end_slack < 0:
            status = fail(f"{top}: clock-gate enable {end} has {end_slack:.1f} ps at ideal clocks")

    if slack < 0:
        status = fail(f"{top}: headline slack {slack} ps misses the clock")

    # The results table's figure is shown for comparison only
    listed = listed_slack(results_text, top)

    worst = min((end_slack for _, end_slack in ends), default=None)
    worst_text = "none" if worst is None else f"{worst:.1f} ps"
    listed_text = "not listed" if listed is None else f"listed {listed} ps"
    print(f"synth_check: {top} headline {slack} ps ({listed_text}), {len(ends)} clock-gate "
          f"enables, worst at ideal clocks {worst_text}: {'FAIL' if status else 'PASS'}")
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))
