#!/usr/bin/env python3
# ============================================================================
# check.py : pass or fail of routed blocks from their reports
# ============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack\s+\((MET|VIOLATED)\)")
START = re.compile(r"^Startpoint:\s+(\S+)")
END = re.compile(r"^Endpoint:\s+(\S+)")
COUNT = re.compile(r"^(signal nets|unrouted nets|wiring faults|instances|logic cells)\s+(\d+)$")


class ReportError(Exception):
    pass


def read_sections(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    sections = {}
    title = None
    for line in path.read_text().splitlines():
        if line.startswith("==== "):
            title = line[5:].strip()
            sections[title] = []
        elif title is not None:
            sections[title].append(line)
    return sections


def parse_paths(lines, title):
    """Start, end and slack of each path in a report_checks text."""
    paths = []
    start = end = None
    for line in lines:
        if match := START.match(line):
            start = match.group(1)
        elif match := END.match(line):
            end = match.group(1)
        elif match := SLACK.match(line):
            if start is None or end is None:
                raise ReportError(f"slack without start or end in '{title}'")
            paths.append((start, end, float(match.group(1))))
            start = end = None
    if start is not None or end is not None:
        raise ReportError(f"path without slack in '{title}'")
    return paths


def no_paths(lines):
    return any(line.strip() == "No paths found." for line in lines)


def check_block(folder):
    name = folder.name
    reports = folder / "reports" / "asap7" / name / "base"
    result = {"block": name, "faults": [], "failing": []}

    sections = read_sections(reports / "signoff.rpt")
    for corner in CORNERS:
        for check in CHECKS:
            worst_title = f"{check} {corner} worst"
            failing_title = f"{check} {corner} failing"
            for title in (worst_title, failing_title):
                if title not in sections:
                    raise ReportError(f"section '{title}' missing")
            worst = parse_paths(sections[worst_title], worst_title)
            if not worst:
                raise ReportError(f"no timed path in '{worst_title}'")
            slack = min(path[2] for path in worst)
            result[f"{check} {corner}"] = slack
            failing = parse_paths(sections[failing_title], failing_title)
            if not failing and not no_paths(sections[failing_title]):
                raise ReportError(f"unparsed section '{failing_title}'")
            if slack < 0 and not failing:
                raise ReportError(f"negative slack but no failing path in '{failing_title}'")
            for start, end, path_slack in failing:
                result["failing"].append((corner, check, start, end, path_slack))
            if slack < 0:
                result["faults"].append(f"{check} slack {slack} ps at {corner}")

    counts = {}
    for title in ("routing", "cells", "wiring"):
        if title not in sections:
            raise ReportError(f"section '{title}' missing")
        for line in sections[title]:
            if match := COUNT.match(line.strip()):
                counts[match.group(1)] = int(match.group(2))
    for title in ("cells", "wiring"):
        lines = [line for line in sections[title] if line.strip()]
        if lines[-1:] != ["end"]:
            raise ReportError(f"section '{title}' cut short")
    for key in ("signal nets", "unrouted nets", "wiring faults", "instances", "logic cells"):
        if key not in counts:
            raise ReportError(f"line '{key}' missing")
    if counts["signal nets"] == 0:
        raise ReportError("no signal nets")
    result.update(counts)
    if counts["unrouted nets"]:
        result["faults"].append(f"{counts['unrouted nets']} unrouted nets")
    if counts["wiring faults"]:
        result["faults"].append(f"{counts['wiring faults']} wiring faults")

    # Router DRC: an empty report means no violation
    drc = reports / "5_route_drc.rpt"
    if not drc.is_file():
        raise ReportError(f"missing report {drc}")
    text = drc.read_text()
    violations = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    if text.strip() and violations == 0:
        raise ReportError(f"unparsed DRC report {drc}")
    result["drc"] = violations
    if violations:
        result["faults"].append(f"{violations} DRC violations")

    # Equivalence: the exit code of the checker, 0 only
    status = folder / "equiv" / "status"
    if not status.is_file():
        raise ReportError(f"missing equivalence status {status}")
    code = status.read_text().strip()
    if not code.isdigit():
        raise ReportError(f"unparsed equivalence status '{code}'")
    result["equiv"] = "equal" if code == "0" else f"not proved (exit {code})"
    if code != "0":
        result["faults"].append(f"equivalence not proved (exit {code})")
    return result


def main(folders):
    passed = True
    header = "block     cells  setup WC  hold WC  setup BC  hold BC  DRC  unrouted  equivalence"
    print(header)
    for folder in map(Path, folders):
        try:
            result = check_block(folder)
        except ReportError as error:
            print(f"{folder.name:<7} FAIL: {error}")
            passed = False
            continue
        print(f"{result['block']:<7} {result['logic cells']:>7} "
              f"{result['setup WC']:>9.1f} {result['hold WC']:>8.1f} "
              f"{result['setup BC']:>9.1f} {result['hold BC']:>8.1f} "
              f"{result['drc']:>4} {result['unrouted nets']:>9}  {result['equiv']}")
        for corner, check, start, end, slack in result["failing"]:
            print(f"  failing {check} {corner}: {start} -> {end} slack {slack:.1f} ps")
        if result["faults"]:
            print(f"  FAIL: {'; '.join(result['faults'])}")
            passed = False
    print("pnr PASS" if passed else "pnr FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: check.py BLOCK_FOLDER...")
    sys.exit(main(sys.argv[1:]))
