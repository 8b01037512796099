#!/usr/bin/env python3
# ============================================================================
# coverage.py : line, branch and cover point coverage of the RTL
# ============================================================================

import argparse
import collections
import os
import subprocess
import sys
import time

ROOT = os.getcwd()
GOAL = 90.0


def read_lines(path):
    with open(path) as handle:
        return [line.split("#", 1)[0].strip() for line in handle if line.split("#", 1)[0].strip()]


# ----------------------------------------------------------------------------
# Data
# ----------------------------------------------------------------------------

def read_records(path):
    records = []
    with open(path) as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rstrip("\n").rpartition("' ")
            fields = dict(item.split("\002", 1) for item in key.strip("\001").split("\001"))
            records.append((fields, int(count)))
    return records


def code_points(records):
    # Counts are summed over instances. A line is hit when any line or branch point on it was.
    points = collections.Counter()
    for fields, count in records:
        kind = fields.get("page", "").split("/")[0][2:]
        if kind not in ("line", "branch"):
            continue
        name = os.path.relpath(os.path.realpath(fields["f"]), ROOT)
        for part in fields.get("S", fields["l"]).split(","):
            first, _, last = part.partition("-")
            for number in range(int(first), int(last or first) + 1):
                key = ("line", name, number, "", "")
                points[key] = max(points[key], count)
        if kind == "branch":
            points[("branch", name, int(fields["l"]), fields.get("n", ""),
                    fields.get("o", ""))] += count
    return points


def cover_points(records):
    """Cover properties as <module>.<label>, summed over instances and parameter
    sets, and covergroup bins as <file>.<covergroup>.<coverpoint>.<bin>."""
    points = collections.Counter()
    unnamed = []
    for fields, count in records:
        page = fields.get("page", "")
        where = "%s:%s" % (os.path.relpath(fields.get("f", "?"), ROOT), fields.get("l", "?"))
        if page.startswith("v_user/"):
            module = page.split("/", 1)[1].split("__", 1)[0]
            label = fields.get("o", "")
            if label in ("", "cover"):
                unnamed.append(where)
                continue
            points[module + "." + label] += count
        elif page.startswith("v_covergroup/"):
            stem = os.path.splitext(os.path.basename(fields.get("f", "")))[0]
            if not stem or not fields.get("h"):
                unnamed.append(where)
                continue
            points[stem + "." + fields["h"]] += count
    return points, unnamed


def read_plan(path):
    plan = {}
    problems = []
    for line in read_lines(path):
        words = line.split(None, 1)
        if len(words) < 2:
            problems.append("plan line without a reason or '-': " + line)
        elif words[0] in plan:
            problems.append("plan point listed twice: " + words[0])
        else:
            plan[words[0]] = words[1].strip()
    return plan, problems


def read_exclusions(path):
    ranges = []
    for line in read_lines(path):
        words = line.split(None, 2)
        if len(words) < 3:
            sys.exit("exclusion without a reason: " + line)
        first, _, last = words[1].partition("-")
        ranges.append((words[0], int(first), int(last or first), words[2]))
    return ranges


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def code_totals(points, sources, exclusions):
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (kind, name, line, _, comment), count in sorted(points.items()):
        if name not in sources:
            continue
        if any(name == path and first <= line <= last for path, first, last, _ in exclusions):
            continue
        unit = name.split("/")[1] if name.count("/") > 1 else "pkg"
        column = 0 if kind == "line" else 2
        for key in (unit, "total"):
            totals[key][column] += 1
            totals[key][column + 1] += count > 0
        if count == 0:
            missed.append("%s:%d %s %s" % (name, line, kind, comment))
    return totals, missed


def check_code(points, sources, exclusions, build_dir):
    totals, missed = code_totals(points, sources, exclusions)
    with open(os.path.join(build_dir, "missed.txt"), "w") as handle:
        handle.write("\n".join(missed) + "\n")

    print("%-8s %8s %8s %8s %8s %8s %8s" % ("unit", "lines", "hit", "line %", "branches", "hit",
                                            "branch %"))
    for unit in sorted(totals, key=lambda key: (key == "total", key)):
        lines, lines_hit, branches, hit = totals[unit]
        print("%-8s %8d %8d %8.1f %8d %8d %8.1f" % (unit, lines, lines_hit, percent(lines_hit, lines),
                                                  branches, hit, percent(hit, branches)))
    total = totals["total"]
    return [("coverage/line", total[0] > 0 and percent(total[1], total[0]) >= GOAL,
             "%.1f%% of %d lines" % (percent(total[1], total[0]), total[0])),
            ("coverage/branch", total[2] > 0 and percent(total[3], total[2]) >= GOAL,
             "%.1f%% of %d branches" % (percent(total[3], total[2]), total[2]))]


def print_groups(groups, sources, exclusions):
    # A group counts only the points of its own builds, so code that only
    # one size elaborates is missing from the other group's totals
    print("%-22s %8s %8s %8s %8s %8s %8s" % ("runs", "lines", "hit", "line %", "branches", "hit",
                                             "branch %"))
    for label, paths in groups:
        points = collections.Counter()
        for path in paths:
            for key, count in code_points(read_records(path)).items():
                points[key] = max(points[key], count) if key[0] == "line" else points[key] + count
        lines, lines_hit, branches, hit = code_totals(points, sources, exclusions)[0]["total"]
        print("%-22s %8d %8d %8.1f %8d %8d %8.1f" % (label, lines, lines_hit,
                                                   percent(lines_hit, lines), branches, hit,
                                                   percent(hit, branches)))


def check_cover(points, unnamed, plan, problems):
    problems = list(problems)
    problems += ["cover point without a label at " + where for where in sorted(set(unnamed))]
    problems += ["not in the plan: " + name for name in sorted(set(points) - set(plan))]
    problems += ["not in the coverage data: " + name for name in sorted(set(plan) - set(points))]
    required = [name for name, reason in plan.items() if reason == "-"]
    waived = [name for name in plan if name not in required]
    problems += ["required, not hit: " + name for name in sorted(required)
                 if name in points and points[name] == 0]
    for name in sorted(waived):
        state = "hit %d times" % points[name] if points.get(name) else "not hit"
        print("cover %-44s %s, may stay unhit: %s" % (name, state, plan[name]))
    for problem in problems:
        print("cover " + problem)
    hit = sum(1 for name in plan if points.get(name, 0) > 0)
    detail = "%d of %d points hit, %d required, %d listed with a reason" % (
        hit, len(plan), len(required), len(waived))
    if not plan and not points:
        problems.append("empty")
        detail = "no cover point in the plan or in the coverage data"
    return [("coverage/cover", not problems, detail)]


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--file-list", dest="file_lists", action="append", default=[])
    parser.add_argument("--from-test", help="build folder of make test whose runs are counted")
    parser.add_argument("--coverage-flags", default="")
    parser.add_argument("--coverage-skip", default="dv/coverage/skipped.txt")
    for option, default in (("--sim-build", ""), ("--top-params", ""), ("--jobs", "2"),
                            ("--build-dir", "build/coverage"),
                            ("--exclusions", "dv/coverage/exclusions.txt"),
                            ("--plan", "dv/coverage/cover_plan.txt")):
        parser.add_argument(option, default=default)
    parser.add_argument("--rtl-list", dest="rtl_lists", action="append",
                        help="file lists of the RTL whose lines count (default: the switch "
                        "and the cell link)")
    args = parser.parse_args()
    args.rtl_lists = args.rtl_lists or ["rtl/mps_rtl.f", "rtl/mps_link.f"]
    build_dir = os.path.join(ROOT, args.build_dir)
    os.makedirs(build_dir, exist_ok=True)
    exclusions = read_exclusions(args.exclusions)
    known = dict((line.split(" ", 1) + [""])[:2] for line in read_lines("dv/known_failures.txt"))
    skipped = {line.split(None, 1)[0] for line in read_lines(args.coverage_skip)}

    # Runs, or those of make test
    start = time.time()
    run_dir = os.path.join(ROOT, args.from_test) if args.from_test else build_dir
    data_dir = os.path.join(run_dir, "coverage")
    if not args.from_test:
        command = [sys.executable, "dv/run_tests.py", "--tests"] + args.tests + [
            "--sim-build", args.sim_build, "--top-params", args.top_params,
            "--build-dir", args.build_dir, "--jobs", args.jobs,
            "--coverage-dir", os.path.relpath(data_dir, ROOT),
            "--coverage-flags", args.coverage_flags, "--coverage-skip", args.coverage_skip]
        command += [word for name in args.file_lists for word in ("--file-list", name)]
        if os.path.isdir(data_dir):
            for name in os.listdir(data_dir):
                os.remove(os.path.join(data_dir, name))
        with open(os.path.join(build_dir, "runs.log"), "w") as log:
            subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
    results_path = os.path.join(run_dir, "results.txt")
    if not os.path.exists(results_path):
        print("no results of the runs in %s" % os.path.relpath(run_dir, ROOT))
        print("0 passed, 1 failed")
        return 1
    results = read_lines(results_path)

    # Every run of the per-landing list must have run, and every passing run
    # must have left data; failing runs stop before writing it. Runs of the
    # regression lists count when the results hold them.
    checks = []
    data = []
    at_64_ports = {}
    listed = set()
    for test in args.tests:
        for kind in ("runs", "regress"):
            path = os.path.join("dv", test, kind + ".txt")
            for line in read_lines(path) if os.path.exists(path) else []:
                name = test + "/" + line.split()[0]
                at_64_ports[name] = "-GNUM_PORTS=64" in line.split()
                if kind == "runs":
                    listed.add(name)
    missing = sorted(listed - skipped - {line.split()[0] for line in results})
    for line in results:
        words = line.split()
        if "/" not in words[0] or words[0].split("/")[0] not in args.tests:
            continue
        path = os.path.join(data_dir, words[0].replace("/", "__") + ".dat")
        if words[0] in skipped:
            continue
        if words[1] == "PASS" and not os.path.exists(path):
            missing.append(words[0])
        elif os.path.exists(path):
            data.append(path)
    print("runs: %s, %d data files, %.0f s" % (results[-1], len(data), time.time() - start))
    detail = "%d runs not run or without coverage data" % len(missing)
    checks.append(("coverage/data", bool(data) and not missing,
                   detail + (": " + " ".join(missing) if missing else "")))

    # Merge
    merged = os.path.join(build_dir, "merged.dat")
    records = []
    if data:
        subprocess.check_call(["verilator_coverage", "--write", merged] + data)
        subprocess.check_call(["verilator_coverage", "--write-info",
                               os.path.join(build_dir, "merged.info"), merged])
        records = read_records(merged)

    # Figures per unit over the RTL list only, then the cover plan
    sources = [name for rtl_list in args.rtl_lists for name in read_lines(rtl_list)
               if name.endswith(".sv")]
    checks += check_code(code_points(records), sources, exclusions, build_dir)

    # The checks take every run together, so a point is hit when a run of
    # either size hit it. Each size is also given alone.
    large = [path for path in data
             if at_64_ports.get(os.path.basename(path)[:-4].replace("__", "/"), False)]
    if large and len(large) < len(data):
        print_groups([("runs at 64 ports", large),
                      ("runs below 64 ports", [path for path in data if path not in large]),
                      ("all runs", data)], sources, exclusions)
    plan, problems = read_plan(args.plan)
    points, unnamed = cover_points(records)
    checks += check_cover(points, unnamed, plan, problems)

    passed = failed = expected = 0
    for name, ok, detail in checks:
        state = "PASS" if ok else "FAIL"
        if ok:
            passed += 1
        elif name in known:
            expected += 1
            detail += ", known failure (%s)" % known[name].strip()
        else:
            failed += 1
        print("%-25s %-12s %s" % (name, state, detail))
    if expected:
        print("%d known failures, listed in the README's known issues" % expected)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
