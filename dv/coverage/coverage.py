#!/usr/bin/env python3
# ============================================================================
# coverage.py : line, branch and cover point coverage of the RTL
# ============================================================================

import argparse
import collections
import os
import shlex
import subprocess
import sys
import time

ROOT = os.getcwd()
GOAL = 90.0


def read_lines(path):
    with open(path) as handle:
        return [line.split("#", 1)[0].strip() for line in handle if line.split("#", 1)[0].strip()]


# ----------------------------------------------------------------------------
# Build step
# ----------------------------------------------------------------------------

def wrap_build(data_dir, command):
    # Runs of one binary share the work folder, so each is given a data file of its own
    obj_dir = command[command.index("-Mdir") + 1]
    binary = os.path.join(obj_dir, "sim")
    for path in (binary, binary + ".bin"):
        if os.path.exists(path):
            os.remove(path)
    if subprocess.call(command) != 0:
        return 1
    os.replace(binary, binary + ".bin")
    test = command[command.index("--top-module") + 1][3:]
    with open(binary, "w") as script:
        script.write('#!/bin/sh\nexec "$0.bin" "+verilator+coverage+file+%s/%s_$$.dat" "$@"\n'
                     % (data_dir, test))
    os.chmod(binary, 0o755)
    return 0


# ----------------------------------------------------------------------------
# Data
# ----------------------------------------------------------------------------

def read_points(path):
    # Counts are summed over instances. A line is hit when any line or branch point on it was.
    points = collections.Counter()
    with open(path) as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rpartition("' ")
            fields = dict(item.split("\002", 1) for item in key.strip("\001").split("\001"))
            kind = fields.get("page", "").split("/")[0][2:]
            name = os.path.relpath(os.path.realpath(fields["f"]), ROOT)
            if kind in ("line", "branch"):
                for part in fields.get("S", fields["l"]).split(","):
                    first, _, last = part.partition("-")
                    for number in range(int(first), int(last or first) + 1):
                        points[("line", name, number, "", "")] = max(
                            points[("line", name, number, "", "")], int(count))
            if kind != "line":
                points[(kind, name, int(fields["l"]), fields.get("n", ""),
                        fields.get("o", ""))] += int(count)
    return points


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
# Main
# ----------------------------------------------------------------------------

def main():
    if len(sys.argv) > 2 and sys.argv[1] == "--wrap-build":
        return wrap_build(sys.argv[2], sys.argv[3:])
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--file-list", dest="file_lists", action="append", default=[])
    parser.add_argument("--report-only", action="store_true")
    for option, default in (("--sim-build", ""), ("--top-params", ""), ("--jobs", "2"),
                            ("--build-dir", "build/coverage"), ("--rtl-list", "rtl/mps_rtl.f"),
                            ("--exclusions", "dv/coverage/exclusions.txt"),
                            ("--skip", "dv/coverage/skipped.txt")):
        parser.add_argument(option, default=default)
    args = parser.parse_args()
    build_dir = os.path.join(ROOT, args.build_dir)
    data_dir = os.path.join(build_dir, "data")
    os.makedirs(data_dir, exist_ok=True)
    exclusions = read_exclusions(args.exclusions)
    known = dict((line.split(" ", 1) + [""])[:2] for line in read_lines("dv/known_failures.txt"))

    # Runs
    start = time.time()
    build = "%s %s --wrap-build %s %s" % (shlex.quote(sys.executable), shlex.quote(__file__),
                                          data_dir, args.sim_build)
    command = [sys.executable, "dv/run_tests.py", "--tests"] + args.tests + [
        "--sim-build", build, "--top-params", args.top_params,
        "--build-dir", args.build_dir, "--jobs", args.jobs]
    command += [word for name in args.file_lists for word in ("--file-list", name)]
    skipped = {line.split(None, 1)[0] for line in read_lines(args.skip)}
    command += ["--only"] + [test + "/" + line.split()[0] for test in args.tests
                             for line in read_lines(os.path.join("dv", test, "runs.txt"))
                             if test + "/" + line.split()[0] not in skipped]
    if not args.report_only:
        for name in os.listdir(data_dir):
            os.remove(os.path.join(data_dir, name))
        with open(os.path.join(build_dir, "runs.log"), "w") as log:
            subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
    with open(os.path.join(build_dir, "runs.log")) as log:
        summary = log.read().strip().splitlines()[-1:] or ["no runner output"]
    data = sorted(os.path.join(data_dir, name) for name in os.listdir(data_dir))
    print("runs: %s, %d data files, %.0f s" % (summary[0], len(data), time.time() - start))

    # Merge
    merged = os.path.join(build_dir, "merged.dat")
    if data:
        subprocess.check_call(["verilator_coverage", "--write", merged] + data)
        subprocess.check_call(["verilator_coverage", "--write-info",
                               os.path.join(build_dir, "merged.info"), merged])
    points = read_points(merged) if data else {}

    # Figures per unit over the RTL list only
    sources = [name for name in read_lines(args.rtl_list) if name.endswith(".sv")]
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (kind, name, line, _, comment), count in sorted(points.items()):
        if kind not in ("line", "branch") or name not in sources:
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
    with open(os.path.join(build_dir, "missed.txt"), "w") as handle:
        handle.write("\n".join(missed) + "\n")
    percent = lambda hit, total: 100.0 * hit / total if total else 0.0
    print("%-8s %8s %8s %8s %8s %8s %8s" % ("unit", "lines", "hit", "line %", "branches", "hit",
                                            "branch %"))
    for unit in sorted(totals, key=lambda key: (key == "total", key)):
        lines, lines_hit, branches, hit = totals[unit]
        print("%-8s %8d %8d %8.1f %8d %8d %8.1f" % (unit, lines, lines_hit, percent(lines_hit, lines),
                                                  branches, hit, percent(hit, branches)))

    # Checks
    total = totals["total"]
    cover = [count for key, count in points.items() if key[0] not in ("line", "branch")]
    checks = [("coverage/line", total[0] > 0 and percent(total[1], total[0]) >= GOAL,
               "%.1f%% of %d lines" % (percent(total[1], total[0]), total[0])),
              ("coverage/branch", total[2] > 0 and percent(total[3], total[2]) >= GOAL,
               "%.1f%% of %d branches" % (percent(total[3], total[2]), total[2]))]
    if cover:
        hit = sum(count > 0 for count in cover)
        checks.append(("coverage/cover", hit == len(cover), "%d of %d hit" % (hit, len(cover))))
    else:
        print("coverage/cover            NOT COUNTED  no cover property or covergroup in the runs")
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
